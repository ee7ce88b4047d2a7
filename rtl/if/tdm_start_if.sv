// Job starts held by tdm_ingest

interface tdm_start_if;
  import tdm_pkg::*;

  logic [$clog2(JOB_QUEUE_DEPTH + 1)-1:0] held_starts;

  modport ctl(input held_starts);
  modport unit(output held_starts);

endinterface
