// Preprocessing flush and commit link

interface tdm_pre_if;
  import tdm_pkg::*;

  logic flush;
  logic commit;
  logic keep;
  logic [SEQ_W-1:0] commit_seq;
  logic [PRB_W-1:0] commit_prb;

  modport qr(
    output flush,
    input commit,
    input keep,
    input commit_seq,
    input commit_prb
  );

  modport lll(
    input flush,
    output commit,
    output keep,
    output commit_seq,
    output commit_prb
  );

endinterface
