rtl/ctl/tdm_ctl_pkg.sv
rtl/ctl/tdm_ctl_axil.sv
rtl/ctl/tdm_ctl_queue.sv
rtl/ctl/tdm_ctl_ring.sv
rtl/ctl/tdm_ctl_log.sv
rtl/ctl/tdm_ctl_push.sv
rtl/ctl/tdm_ctl.sv
