// Input stream framing

module tdm_ingest_frame
  import tdm_pkg::*;
  import tdm_ingest_pkg::*;
#(
    parameter  int unsigned BEATS  = CH_BEATS,
    localparam int unsigned BEAT_W = $clog2(BEATS)
) (
    input logic clk,
    input logic rst_n,

    input  logic                  beat_valid,
    output logic                  beat_ready,
    input  tdm_beat_t             beat,
    output logic      [TAG_W-1:0] beat_tag,

    input  logic     head_valid,
    input  logic     head_pending,
    input  tdm_job_t head_job,
    input  logic     later_match,
    input  logic     start_match,
    output logic     head_pop,
    input  logic     hold,
    input  logic     abort,

    output logic                          cmd_valid,
    input  logic                          cmd_ready,
    output tdm_cmd_e                      cmd_kind,
    output tdm_job_t                      cmd_job,
    output logic     [         PRB_W-1:0] cmd_prb,
    output logic     [         PRB_W-1:0] cmd_prb_end,
    output logic                          cmd_first,
    output logic                          cmd_last,
    output logic     [        BEAT_W-1:0] cmd_beat,
    output logic     [AXIS_IN_DATA_W-1:0] cmd_data,

    output tdm_job_t                   job,
    output logic                       job_active,
    output logic                       active,
    output logic                       error,
    output logic     [TAG_W+PRB_W-1:0] error_info
);

  localparam logic [BEAT_W-1:0] LAST_BEAT = BEAT_W'(BEATS - 1);

  typedef enum logic [1:0] {
    ST_WAIT_JOB,
    ST_WAIT_PRB,
    ST_PRB,
    ST_DRAIN
  } state_e;

  state_e state;
  state_e state_next;
  tdm_job_t job_next;
  logic job_active_next;
  logic [PRB_W-1:0] last_prb;
  logic [PRB_W-1:0] last_prb_next;
  logic [PRB_W-1:0] next_prb;
  logic [PRB_W-1:0] next_prb_next;
  logic [PRB_W-1:0] cur_prb;
  logic [PRB_W-1:0] cur_prb_next;
  logic [BEAT_W-1:0] beat_count;
  logic [BEAT_W-1:0] beat_count_next;
  logic hunt;
  logic hunt_next;
  logic first_pending;
  logic first_pending_next;
  logic beat_logged;
  logic fault;

  logic sop;
  logic soj;
  logic [PRB_W-1:0] beat_prb;
  logic [PRB_W-1:0] head_last;

  // Decode the beat
  assign sop = beat.user[0];
  assign soj = beat.user[1];
  assign beat_prb = beat.user[2+:PRB_W];
  assign beat_tag = beat.user[2+PRB_W+:TAG_W];
  assign head_last = head_job.first_prb + head_job.prb_count - PRB_W'(1);

  // Close the job after its last PRB
  function automatic logic ends_job(logic [PRB_W-1:0] prb, logic [PRB_W-1:0] final_prb);
    return prb == final_prb;
  endfunction

  always_comb begin
    state_next = state;
    job_next = job;
    job_active_next = job_active;
    last_prb_next = last_prb;
    next_prb_next = next_prb;
    cur_prb_next = cur_prb;
    beat_count_next = beat_count;
    hunt_next = hunt;
    first_pending_next = first_pending;

    beat_ready = 1'b0;
    head_pop = 1'b0;
    fault = 1'b0;
    cmd_valid = 1'b0;
    cmd_kind = CMD_WORD;
    cmd_job = job;
    cmd_prb = cur_prb;
    cmd_prb_end = cur_prb;
    cmd_first = (cur_prb == job.first_prb);
    cmd_last = (cur_prb == last_prb);
    cmd_beat = beat_count;
    cmd_data = beat.data;

    if (abort) begin
      state_next = ST_WAIT_JOB;
      job_active_next = 1'b0;
      hunt_next = 1'b1;
      first_pending_next = 1'b0;
    end else if (beat_valid) begin
      case (state)
        ST_WAIT_JOB: begin
          if (!sop || !soj) begin
            // Not a job start, so drop it, and log it unless hunting after an abort
            beat_ready = 1'b1;
            if (!hunt) begin
              fault = 1'b1;
              state_next = ST_DRAIN;
            end
          end else if (hold) begin
            beat_ready = 1'b0;
          end else if (!head_valid) begin
            // A start with no job queued is dropped silently
            beat_ready = !head_pending;
          end else if (beat_tag == head_job.tag || later_match) begin
            // A later job's tag starts the job ahead of it at once, erases all of it and keeps
            // the beat. Its erased records hold channel entries, which only its REs can free once
            // it has started, so a long job would otherwise wait for entries forever.
            fault = (beat_tag != head_job.tag);
            head_pop = 1'b1;
            job_next = head_job;
            job_active_next = 1'b1;
            last_prb_next = head_last;
            next_prb_next = head_job.first_prb;
            first_pending_next = (beat_tag == head_job.tag);
            hunt_next = 1'b0;
            state_next = ST_WAIT_PRB;
          end else if (hunt) begin
            beat_ready = 1'b1;
          end else begin
            // A tag this stream may not start
            fault = 1'b1;
            beat_ready = 1'b1;
            state_next = ST_DRAIN;
          end
        end

        ST_WAIT_PRB: begin
          if (!sop) begin
            fault = 1'b1;
            beat_ready = 1'b1;
            state_next = ST_DRAIN;
          end else if (soj && !first_pending && start_match) begin
            // Erase the rest of this job, then check the beat again as a job start
            fault = 1'b1;
            cmd_valid = 1'b1;
            cmd_kind = CMD_FILL;
            cmd_prb = next_prb;
            cmd_prb_end = last_prb;
            cmd_first = (next_prb == job.first_prb);
            cmd_last = 1'b1;
            if (cmd_ready) begin
              job_active_next = 1'b0;
              state_next = ST_WAIT_JOB;
            end
          end else if (soj && !first_pending) begin
            // Stray start of job: erase the expected PRB, drain it and stay in this job
            fault = 1'b1;
            cmd_valid = 1'b1;
            cmd_kind = CMD_FILL;
            cmd_prb = next_prb;
            cmd_prb_end = next_prb;
            cmd_first = (next_prb == job.first_prb);
            cmd_last = ends_job(next_prb, last_prb);
            if (cmd_ready) begin
              beat_ready = 1'b1;
              next_prb_next = next_prb + PRB_W'(1);
              job_active_next = !ends_job(next_prb, last_prb);
              state_next = ST_DRAIN;
            end
          end else if (beat_prb == next_prb && beat.last) begin
            // A PRB that ends on its first beat is erased, and the stream drains
            fault = 1'b1;
            cmd_valid = 1'b1;
            cmd_kind = CMD_FILL;
            cmd_prb = beat_prb;
            cmd_prb_end = beat_prb;
            cmd_first = (beat_prb == job.first_prb);
            cmd_last = ends_job(beat_prb, last_prb);
            if (cmd_ready) begin
              beat_ready = 1'b1;
              first_pending_next = 1'b0;
              next_prb_next = beat_prb + PRB_W'(1);
              job_active_next = !ends_job(beat_prb, last_prb);
              state_next = ST_DRAIN;
            end
          end else if (beat_prb == next_prb) begin
            cmd_valid = 1'b1;
            cmd_kind = CMD_OPEN;
            cmd_prb = beat_prb;
            cmd_prb_end = beat_prb;
            cmd_first = (beat_prb == job.first_prb);
            cmd_last = (beat_prb == last_prb);
            cmd_beat = '0;
            if (cmd_ready) begin
              beat_ready = 1'b1;
              first_pending_next = 1'b0;
              cur_prb_next = beat_prb;
              beat_count_next = BEAT_W'(1);
              state_next = ST_PRB;
            end
          end else if (beat_prb > next_prb && beat_prb <= last_prb) begin
            // Skipped PRBs are erased as missing, then the beat is taken
            fault = 1'b1;
            cmd_valid = 1'b1;
            cmd_kind = CMD_FILL;
            cmd_prb = next_prb;
            cmd_prb_end = beat_prb - PRB_W'(1);
            cmd_first = (next_prb == job.first_prb);
            cmd_last = 1'b0;
            if (cmd_ready) begin
              next_prb_next = beat_prb;
            end
          end else begin
            fault = 1'b1;
            beat_ready = 1'b1;
            first_pending_next = 1'b0;
            state_next = ST_DRAIN;
          end
        end

        ST_PRB: begin
          if (sop || beat.last || beat_count == LAST_BEAT) begin
            cmd_valid = 1'b1;
            if (!sop && beat.last && beat_count == LAST_BEAT) begin
              cmd_kind = CMD_CLOSE;
            end else begin
              fault = 1'b1;
              cmd_kind = CMD_BREAK;
            end
            if (cmd_ready) begin
              // A start-of-PRB beat is checked again as the next PRB
              beat_ready = !sop;
              next_prb_next = cur_prb + PRB_W'(1);
              job_active_next = !ends_job(cur_prb, last_prb);
              if (fault && !sop) begin
                state_next = ST_DRAIN;
              end else if (ends_job(cur_prb, last_prb)) begin
                state_next = ST_WAIT_JOB;
              end else begin
                state_next = ST_WAIT_PRB;
              end
            end
          end else begin
            cmd_valid = 1'b1;
            cmd_kind  = CMD_WORD;
            if (cmd_ready) begin
              beat_ready = 1'b1;
              beat_count_next = beat_count + BEAT_W'(1);
            end
          end
        end

        ST_DRAIN: begin
          if (!sop) begin
            beat_ready = 1'b1;
          end else begin
            state_next = job_active ? ST_WAIT_PRB : ST_WAIT_JOB;
          end
        end

        default: begin
          state_next = ST_WAIT_JOB;
        end
      endcase
    end
  end

  // Log one event per beat
  assign error = fault && !beat_logged;
  assign error_info = {(sop && soj) ? beat_tag : job.tag, sop ? beat_prb : cur_prb};
  assign active = job_active || (state == ST_PRB);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= ST_WAIT_JOB;
      job_active <= 1'b0;
      hunt <= 1'b0;
      first_pending <= 1'b0;
      beat_logged <= 1'b0;
    end else begin
      state <= state_next;
      job_active <= job_active_next;
      hunt <= hunt_next;
      first_pending <= first_pending_next;
      beat_logged <= !abort && !beat_ready && (beat_logged || fault);
    end
  end

  // Job and position
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job <= '0;
      last_prb <= '0;
      next_prb <= '0;
      cur_prb <= '0;
      beat_count <= '0;
    end else begin
      job <= job_next;
      last_prb <= last_prb_next;
      next_prb <= next_prb_next;
      cur_prb <= cur_prb_next;
      beat_count <= beat_count_next;
    end
  end

endmodule
