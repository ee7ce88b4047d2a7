-f rtl/tdm_top.f
-f rtl/checkers/tdm_common_checkers.f
-f rtl/checkers/tdm_ctl_checkers.f
-f rtl/checkers/tdm_ingest_checkers.f
-f rtl/checkers/tdm_qr_checkers.f
-f rtl/checkers/tdm_lll_checkers.f
-f rtl/checkers/tdm_state_buf_checkers.f
-f rtl/checkers/tdm_search_checkers.f
-f rtl/checkers/tdm_llr_checkers.f
-f rtl/checkers/tdm_out_checkers.f
rtl/checkers/tdm_cover_ctl.sv
rtl/checkers/tdm_cover_top.sv
rtl/checkers/tdm_cover_search.sv
