// State buffer write port

interface tdm_state_wr_if;
  import tdm_pkg::*;

  logic valid;
  logic [SADDR_W-1:0] addr;
  logic [SWORD_W-1:0] data;
  logic commit;
  logic redo;
  logic drop;
  logic ready;
  logic [$clog2(STATE_ENTRIES + 1)-1:0] free;

  modport writer(
    output valid,
    output addr,
    output data,
    output commit,
    output redo,
    output drop,
    input ready,
    input free
  );

  modport buffer(
    input valid,
    input addr,
    input data,
    input commit,
    input redo,
    input drop,
    output ready,
    output free
  );

endinterface
