// Channel buffer read port

interface tdm_chan_rd_if;
  import tdm_pkg::*;

  logic req;
  logic [CH_ENTRY_W-1:0] entry;
  logic [CH_ADDR_W-1:0] addr;
  logic gnt;
  logic rvalid;
  logic [AXIS_IN_DATA_W-1:0] rdata;
  logic perr;

  modport requester(
    output req,
    output entry,
    output addr,
    input gnt,
    input rvalid,
    input rdata,
    input perr
  );

  modport server(
    input req,
    input entry,
    input addr,
    output gnt,
    output rvalid,
    output rdata,
    output perr
  );

endinterface
