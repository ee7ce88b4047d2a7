rtl/pkg/tdm_pkg.sv
rtl/if/tdm_bank_load_if.sv
rtl/if/tdm_chan_rd_if.sv
rtl/if/tdm_ctl_if.sv
rtl/if/tdm_pre_if.sv
rtl/if/tdm_start_if.sv
rtl/if/tdm_state_rd_if.sv
rtl/if/tdm_state_wr_if.sv
rtl/if/tdm_stream_if.sv
-f rtl/common/common.f
-f rtl/ctl/tdm_ctl.f
-f rtl/ingest/tdm_ingest.f
-f rtl/qr/tdm_qr.f
-f rtl/lll/tdm_lll.f
-f rtl/state_buf/tdm_state_buf.f
-f rtl/search/tdm_search.f
-f rtl/llr/tdm_llr.f
-f rtl/out/tdm_out.f
rtl/top/tdm_top.sv
