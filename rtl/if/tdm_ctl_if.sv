// Control and status sideband, one per unit

interface tdm_ctl_if;
  import tdm_pkg::*;

  tdm_cfg_t cfg;
  logic abort;
  logic [1:0] inject;
  logic [JOB_QUEUE_DEPTH-1:0] ended;
  logic [JOB_QUEUE_DEPTH-1:0] queue_valid;
  logic [JOB_QUEUE_DEPTH-1:0][TAG_W-1:0] queue_tag;
  tdm_event_t event_hit;
  logic [TAG_W+PRB_W-1:0] event_info;
  logic busy;
  logic prb_done;

  modport ctl(
    output cfg,
    output abort,
    output inject,
    output ended,
    output queue_valid,
    output queue_tag,
    input event_hit,
    input event_info,
    input busy,
    input prb_done
  );

  modport unit(
    input cfg,
    input abort,
    input inject,
    input ended,
    input queue_valid,
    input queue_tag,
    output event_hit,
    output event_info,
    output busy,
    output prb_done
  );

endinterface
