rtl/qr/tdm_qr_load.sv
rtl/qr/tdm_qr_noise.sv
rtl/qr/tdm_qr_product.sv
rtl/qr/tdm_qr_compress.sv
rtl/qr/tdm_qr_column_row.sv
rtl/qr/tdm_qr_column_tree.sv
rtl/qr/tdm_qr_column.sv
rtl/qr/tdm_qr_list.sv
rtl/qr/tdm_qr_scale.sv
rtl/qr/tdm_qr.sv
