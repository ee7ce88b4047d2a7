// Coefficient bank load port, one per consumer

interface tdm_bank_load_if;
  import tdm_pkg::*;

  logic wr_valid;
  logic wr_bank;
  logic [SADDR_W-1:0] wr_addr;
  logic [SWORD_W-1:0] wr_data;
  logic set_valid;
  logic set_erase;
  logic set_recomputed;
  logic [SEQ_W+PRB_W-1:0] set_tag;
  logic [1:0] bank_free;

  modport loader(
    output wr_valid,
    output wr_bank,
    output wr_addr,
    output wr_data,
    output set_valid,
    output set_erase,
    output set_recomputed,
    output set_tag,
    input bank_free
  );

  modport consumer(
    input wr_valid,
    input wr_bank,
    input wr_addr,
    input wr_data,
    input set_valid,
    input set_erase,
    input set_recomputed,
    input set_tag,
    output bank_free
  );

endinterface
