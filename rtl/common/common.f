rtl/common/tdm_fifo.sv
rtl/common/tdm_elastic.sv
rtl/common/tdm_ram_macro.sv
rtl/common/tdm_ram_sp_tiles.sv
rtl/common/tdm_ram_sp.sv
rtl/common/tdm_rsqrt_rom.sv
rtl/common/tdm_rsqrt.sv
