[tasks]
depth4 prove
depth3 prove
depth1 prove
depth4_registered prove
depth3_registered prove
depth4_head prove
depth3_head prove
depth1_head prove

[options]
prove: mode prove

[engines]
abc pdr

[script]
depth4: read_slang tdm_fifo.sv tdm_fifo_formal.sv --top tdm_fifo_formal -G DEPTH=4 -G FWFT=1
depth3: read_slang tdm_fifo.sv tdm_fifo_formal.sv --top tdm_fifo_formal -G DEPTH=3 -G FWFT=1
depth1: read_slang tdm_fifo.sv tdm_fifo_formal.sv --top tdm_fifo_formal -G DEPTH=1 -G FWFT=1
depth4_registered: read_slang tdm_fifo.sv tdm_fifo_formal.sv --top tdm_fifo_formal -G DEPTH=4 -G FWFT=0
depth3_registered: read_slang tdm_fifo.sv tdm_fifo_formal.sv --top tdm_fifo_formal -G DEPTH=3 -G FWFT=0
depth4_head: read_slang tdm_fifo.sv tdm_fifo_formal.sv --top tdm_fifo_formal -G DEPTH=4 -G FWFT=1 -G HEAD_REGISTER=1
depth3_head: read_slang tdm_fifo.sv tdm_fifo_formal.sv --top tdm_fifo_formal -G DEPTH=3 -G FWFT=1 -G HEAD_REGISTER=1
depth1_head: read_slang tdm_fifo.sv tdm_fifo_formal.sv --top tdm_fifo_formal -G DEPTH=1 -G FWFT=1 -G HEAD_REGISTER=1
prep -top tdm_fifo_formal

[files]
../../rtl/common/tdm_fifo.sv
tdm_fifo_formal.sv
