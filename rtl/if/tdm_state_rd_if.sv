// State buffer read port

interface tdm_state_rd_if;
  import tdm_pkg::*;

  logic avail;
  logic rd_en;
  logic [SADDR_W-1:0] rd_addr;
  logic rvalid;
  logic [SWORD_W-1:0] rdata;
  logic perr;
  logic repaired;
  logic pop;
  logic invalidate;

  modport reader(
    input avail,
    output rd_en,
    output rd_addr,
    input rvalid,
    input rdata,
    input perr,
    input repaired,
    output pop,
    output invalidate
  );

  modport buffer(
    output avail,
    input rd_en,
    input rd_addr,
    output rvalid,
    output rdata,
    output perr,
    output repaired,
    input pop,
    input invalidate
  );

endinterface
