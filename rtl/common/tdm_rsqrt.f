rtl/common/tdm_rsqrt_rom.sv
rtl/common/tdm_rsqrt.sv
