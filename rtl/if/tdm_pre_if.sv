// Preprocessing flush and commit link

interface tdm_pre_if;
  import tdm_pkg::*;

  logic flush;
  logic commit;
  logic keep;
  logic hold;
  logic requeue;
  logic [SEQ_W-1:0] commit_seq;
  logic [PRB_W-1:0] commit_prb;
  logic [SEQ_W-1:0] keep_seq;
  logic [PRB_W-1:0] keep_prb;

  modport qr(
    output flush,
    input commit,
    input keep,
    input hold,
    input requeue,
    input commit_seq,
    input commit_prb,
    input keep_seq,
    input keep_prb
  );

  modport lll(
    input flush,
    output commit,
    output keep,
    output hold,
    output requeue,
    output commit_seq,
    output commit_prb,
    output keep_seq,
    output keep_prb
  );

endinterface
