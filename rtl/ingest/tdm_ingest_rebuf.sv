// RE buffer and release sequencer

module tdm_ingest_rebuf
  import tdm_pkg::*;
  import tdm_ingest_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                          cmd_valid,
    output logic                          cmd_ready,
    input  tdm_cmd_e                      cmd_kind,
    input  tdm_job_t                      cmd_job,
    input  logic     [         PRB_W-1:0] cmd_prb,
    input  logic     [         PRB_W-1:0] cmd_prb_end,
    input  logic                          cmd_first,
    input  logic                          cmd_last,
    input  logic     [               1:0] cmd_beat,
    input  logic     [AXIS_IN_DATA_W-1:0] cmd_data,

    input logic     abort,
    input logic     inject,
    input logic     stream_job_valid,
    input tdm_job_t stream_job,

    input  logic                                  start_valid,
    input  logic     [                 SEQ_W-1:0] start_seq,
    input  logic                                  started_valid,
    input  tdm_job_t                              started_job,
    input  logic     [$clog2(STARTED_JOBS+1)-1:0] started_count,
    output logic                                  started_pop,
    output logic                                  cleanup,

    tdm_stream_if.src re_o,

    output logic                   parity_error,
    output logic [TAG_W+PRB_W-1:0] parity_info,
    output logic                   busy
);

  localparam int unsigned Q_PTR_W = $clog2(RELEASE_DEPTH);
  localparam int unsigned Q_COUNT_W = $clog2(RELEASE_DEPTH + 1);
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned STARTED_COUNT_W = $clog2(STARTED_JOBS + 1);
  localparam logic [RE_IDX_W-1:0] LAST_RE = RE_IDX_W'(RE_PER_PRB - 1);

  typedef enum logic [1:0] {
    CL_QUEUE,
    CL_OPEN_JOB,
    CL_STREAM_JOB,
    CL_STARTED
  } cleanup_e;

  // Token template ahead of the RAM read
  typedef struct packed {
    tdm_job_t job;
    logic [PRB_W-1:0] prb;
    logic [RE_IDX_W-1:0] re_idx;
    logic first_of_prb;
    logic last_of_prb;
    logic first_of_job;
    logic last_of_job;
    logic erased;
    logic no_state;
    logic marker;
  } head_t;

  // Write side
  logic prb_open;
  tdm_job_t open_job;
  logic [PRB_W-1:0] open_prb;
  logic open_first;
  logic open_last;
  logic [RE_IDX_W-1:0] open_count;
  logic [2:0][AXIS_IN_DATA_W-1:0] stage;
  logic [REBUF_ADDR_W-1:0] write_ptr;
  logic [REBUF_ADDR_W-1:0] base_ptr;
  logic [REBUF_COUNT_W-1:0] count;
  logic [REBUF_COUNT_W-1:0] count_base;
  logic [REBUF_COUNT_W-1:0] count_up;
  logic [REBUF_COUNT_W-1:0] count_down;
  logic [REBUF_COUNT_W-1:0] count_kept;
  logic [REBUF_COUNT_W-1:0] count_stepped;
  logic re_complete;
  logic space;
  logic write_take;
  logic rewind;
  logic inject_pending;

  // Write stage
  logic write_valid;
  logic [REBUF_ADDR_W-1:0] write_addr;
  logic [RE_WORD_W-1:0] write_data;
  logic [NUM_ANT-1:0] write_parity;

  // Release queue
  tdm_release_t queue[RELEASE_DEPTH];
  logic [Q_PTR_W-1:0] q_head;
  logic [Q_COUNT_W-1:0] q_count;
  logic q_push;
  tdm_release_t q_entry;
  logic q_pop;
  tdm_release_t head;
  logic later_data;

  // Sequencer
  logic entry_started;
  logic [PRB_W-1:0] seq_prb;
  logic [PRB_W-1:0] entry_prb;
  logic [RE_IDX_W-1:0] seq_re;
  tdm_job_t out_job;
  logic out_open;
  cleanup_e cleanup_step;
  logic stream_job_held;
  tdm_job_t held_job;
  logic [STARTED_COUNT_W-1:0] markers_left;
  logic read_ptr_step;
  logic [REBUF_ADDR_W-1:0] read_ptr;
  logic can_issue;
  logic issue;
  logic issue_read;
  head_t issue_token;
  logic issue_marker;
  tdm_job_t marker_job;
  logic marker_first;
  logic drop_entry;
  logic step_needs_marker;
  logic [JOB_QUEUE_DEPTH-1:0] closed;

  // Read stage and output FIFO
  logic read_valid;
  logic read_data;
  head_t read_token;
  logic [RE_WORD_W-1:0] ram_rdata;
  logic [NUM_ANT-1:0] ram_rparity;
  logic read_perr;
  tdm_re_t out_word;
  logic [OUT_COUNT_W-1:0] out_count;
  logic out_space;

  // Wrap a buffer pointer
  function automatic logic [REBUF_ADDR_W-1:0] next_slot(logic [REBUF_ADDR_W-1:0] ptr);
    return (ptr == REBUF_ADDR_W'(REBUF_RES - 1)) ? '0 : ptr + REBUF_ADDR_W'(1);
  endfunction

  // Even parity of each antenna sample pair
  function automatic logic [NUM_ANT-1:0] antenna_parity(logic [RE_WORD_W-1:0] data);
    logic [NUM_ANT-1:0] parity;
    for (int unsigned antenna = 0; antenna < NUM_ANT; antenna++) begin
      parity[antenna] = ^data[2*IN_W*antenna+:2*IN_W];
    end
    return parity;
  endfunction

  // Queue slot for the PRB being received is reserved when it opens
  assign re_complete = (cmd_beat == 2'd3);
  assign space = (count != REBUF_COUNT_W'(REBUF_RES));

  always_comb begin
    cmd_ready = 1'b0;
    write_take = 1'b0;
    rewind = 1'b0;
    q_push = 1'b0;
    q_entry = '0;

    if (abort) begin
      // Accepted REs of a cut PRB leave erased, the last one closing the PRB
      if (prb_open && open_count != '0) begin
        q_push = 1'b1;
        q_entry.job = open_job;
        q_entry.prb = open_prb;
        q_entry.prb_end = open_prb;
        q_entry.re_last = open_count - RE_IDX_W'(1);
        q_entry.first = open_first;
        q_entry.dead = 1'b1;
      end
    end else if (cmd_valid) begin
      case (cmd_kind)
        CMD_OPEN: begin
          cmd_ready = (q_count != Q_COUNT_W'(RELEASE_DEPTH));
        end
        CMD_WORD: begin
          cmd_ready  = !re_complete || space;
          write_take = re_complete && space;
        end
        CMD_CLOSE: begin
          cmd_ready = space;
          write_take = space;
          q_push = space;
          q_entry.job = open_job;
          q_entry.prb = open_prb;
          q_entry.prb_end = open_prb;
          q_entry.re_last = LAST_RE;
          q_entry.first = open_first;
          q_entry.last = open_last;
        end
        CMD_BREAK: begin
          // Drop the PRB's data and send it erased
          cmd_ready = 1'b1;
          rewind = 1'b1;
          q_push = 1'b1;
          q_entry.job = open_job;
          q_entry.prb = open_prb;
          q_entry.prb_end = open_prb;
          q_entry.re_last = LAST_RE;
          q_entry.fill = 1'b1;
          q_entry.first = open_first;
          q_entry.last = open_last;
        end
        CMD_FILL: begin
          cmd_ready = (q_count != Q_COUNT_W'(RELEASE_DEPTH));
          q_push = cmd_ready;
          q_entry.job = cmd_job;
          q_entry.prb = cmd_prb;
          q_entry.prb_end = cmd_prb_end;
          q_entry.re_last = LAST_RE;
          q_entry.fill = 1'b1;
          q_entry.first = cmd_first;
          q_entry.last = cmd_last;
        end
        default: begin
          cmd_ready = 1'b1;
        end
      endcase
    end
  end

  // Next count for each write and read decision. Both decisions arrive late, the read one through the
  // release queue, so they only pick among sums that start from registers.
  assign count_base = count - (rewind ? REBUF_COUNT_W'(open_count) : '0);
  assign count_up = count_base + REBUF_COUNT_W'(1);
  assign count_down = count_base - REBUF_COUNT_W'(1);
  assign count_kept = write_take ? count_up : count_base;
  assign count_stepped = write_take ? count_base : count_down;

  // Write side state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prb_open <= 1'b0;
      open_count <= '0;
      write_ptr <= '0;
      base_ptr <= '0;
      count <= '0;
      write_valid <= 1'b0;
      inject_pending <= 1'b0;
    end else begin
      write_valid <= write_take;
      if (write_take) begin
        inject_pending <= inject;
      end else if (inject) begin
        inject_pending <= 1'b1;
      end

      if (abort) begin
        prb_open <= 1'b0;
      end else if (cmd_valid && cmd_ready) begin
        if (cmd_kind == CMD_OPEN) begin
          prb_open   <= 1'b1;
          open_count <= '0;
          base_ptr   <= write_ptr;
        end else if (cmd_kind == CMD_CLOSE || cmd_kind == CMD_BREAK) begin
          prb_open <= 1'b0;
        end
      end

      if (rewind) begin
        write_ptr <= base_ptr;
      end else if (write_take) begin
        write_ptr  <= next_slot(write_ptr);
        open_count <= open_count + RE_IDX_W'(1);
      end

      count <= read_ptr_step ? count_stepped : count_kept;
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_valid && cmd_ready && cmd_kind == CMD_OPEN) begin
      open_job   <= cmd_job;
      open_prb   <= cmd_prb;
      open_first <= cmd_first;
      open_last  <= cmd_last;
    end
    if (cmd_valid && cmd_ready && cmd_kind != CMD_FILL && !re_complete) begin
      stage[cmd_beat] <= cmd_data;
    end
    if (write_take) begin
      write_addr <= write_ptr;
      write_data <= {cmd_data, stage[2], stage[1], stage[0]};
      write_parity <= antenna_parity(
          {cmd_data, stage[2], stage[1], stage[0]}
      ) ^ NUM_ANT'(inject_pending);
    end
  end

  // Release queue
  assign head = queue[q_head];

  always_comb begin
    later_data = 1'b0;
    for (int unsigned position = 1; position < RELEASE_DEPTH; position++) begin
      if (Q_COUNT_W'(position) < q_count
          && !queue[Q_PTR_W'(q_head + Q_PTR_W'(position))].fill
          && queue[Q_PTR_W'(q_head + Q_PTR_W'(position))].job.seq == head.job.seq) begin
        later_data = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      q_head  <= '0;
      q_count <= '0;
    end else begin
      if (q_pop) begin
        q_head <= q_head + Q_PTR_W'(1);
      end
      q_count <= q_count + Q_COUNT_W'(q_push) - Q_COUNT_W'(q_pop);
    end
  end

  always_ff @(posedge clk) begin
    // Every held entry belongs to an ended job after an abort
    if (abort) begin
      for (int unsigned slot = 0; slot < RELEASE_DEPTH; slot++) begin
        queue[slot].dead <= 1'b1;
      end
    end
    if (q_push) begin
      queue[Q_PTR_W'(q_head+Q_PTR_W'(q_count))] <= q_entry;
    end
  end

  // Sequencer
  assign can_issue = !abort && (out_count + OUT_COUNT_W'(read_valid) < OUT_COUNT_W'(OUT_DEPTH));

  // PRB of the entry being issued, ahead of the marker select, so that the step to the next PRB
  // does not wait for the late marker decision
  assign entry_prb = entry_started ? seq_prb : head.prb;

  // Closing token still owed by the current cleanup step
  always_comb begin
    case (cleanup_step)
      CL_OPEN_JOB: step_needs_marker = out_open && !closed[out_job.seq];
      CL_STREAM_JOB: step_needs_marker = stream_job_held && !closed[held_job.seq];
      CL_STARTED: step_needs_marker = (markers_left != '0) && started_valid;
      default: step_needs_marker = 1'b0;
    endcase
  end

  always_comb begin
    issue = 1'b0;
    issue_read = 1'b0;
    issue_marker = 1'b0;
    marker_job = out_job;
    marker_first = 1'b0;
    drop_entry = 1'b0;
    q_pop = 1'b0;
    started_pop = 1'b0;
    read_ptr_step = 1'b0;

    issue_token = '0;
    issue_token.job = head.job;
    issue_token.prb = entry_prb;
    issue_token.re_idx = seq_re;
    issue_token.first_of_prb = (seq_re == '0);
    issue_token.last_of_prb = (seq_re == head.re_last);
    issue_token.first_of_job = head.first && !entry_started && (seq_re == '0);
    if (head.dead) begin
      issue_token.last_of_job = !head.fill && (seq_re == head.re_last) && !later_data
                                && !closed[head.job.seq];
    end else begin
      issue_token.last_of_job = head.last && (issue_token.prb == head.prb_end)
                                && (seq_re == head.re_last);
    end
    issue_token.erased   = head.fill || head.dead;
    issue_token.no_state = head.dead;

    if (q_count != '0) begin
      if (!entry_started && seq_re == '0 && out_open && !closed[out_job.seq]
          && head.job.seq != out_job.seq) begin
        // A job left open by an abort is closed with a marker first
        issue_marker = can_issue;
      end else if (head.dead && head.fill && seq_re == '0) begin
        drop_entry = 1'b1;
        q_pop = 1'b1;
      end else if (can_issue && (head.fill || head.dead || !write_valid)) begin
        issue = 1'b1;
        issue_read = !head.fill && !head.dead;
        read_ptr_step = !head.fill;
        if (seq_re == head.re_last
            && (head.dead || !head.fill || issue_token.prb == head.prb_end)) begin
          q_pop = 1'b1;
        end
      end
    end else if (cleanup) begin
      issue_marker = can_issue && step_needs_marker;
      if (cleanup_step == CL_STREAM_JOB) begin
        marker_job   = held_job;
        marker_first = 1'b1;
      end else if (cleanup_step == CL_STARTED) begin
        marker_job   = started_job;
        marker_first = 1'b1;
        started_pop  = issue_marker;
      end
    end

    if (issue_marker) begin
      issue_token = '0;
      issue_token.job = marker_job;
      issue_token.prb = marker_job.first_prb;
      issue_token.first_of_job = marker_first;
      issue_token.last_of_job = 1'b1;
      issue_token.erased = 1'b1;
      issue_token.no_state = 1'b1;
      issue_token.marker = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_started <= 1'b0;
      seq_prb <= '0;
      seq_re <= '0;
      out_job <= '0;
      out_open <= 1'b0;
      read_ptr <= '0;
      cleanup <= 1'b0;
      cleanup_step <= CL_QUEUE;
      stream_job_held <= 1'b0;
      held_job <= '0;
      markers_left <= '0;
    end else begin
      if (read_ptr_step) begin
        read_ptr <= next_slot(read_ptr);
      end

      if (issue_marker) begin
        out_job  <= marker_job;
        out_open <= 1'b0;
      end else if (drop_entry) begin
        // The dropped job still needs its closing token
        out_job  <= head.job;
        out_open <= 1'b1;
      end else if (issue) begin
        out_job  <= head.job;
        out_open <= !issue_token.last_of_job;
        if (q_pop) begin
          entry_started <= 1'b0;
          seq_re <= '0;
        end else if (seq_re == head.re_last) begin
          entry_started <= 1'b1;
          seq_prb <= entry_prb + PRB_W'(1);
          seq_re <= '0;
        end else begin
          entry_started <= 1'b1;
          seq_prb <= entry_prb;
          seq_re <= seq_re + RE_IDX_W'(1);
        end
      end

      // Abort cleanup, in stream order. A second abort keeps the stream job still owed a marker.
      if (abort) begin
        cleanup <= 1'b1;
        cleanup_step <= CL_QUEUE;
        if (stream_job_valid) begin
          stream_job_held <= 1'b1;
          held_job <= stream_job;
        end
        markers_left <= started_count;
      end else if (cleanup && q_count == '0 && !step_needs_marker) begin
        case (cleanup_step)
          CL_QUEUE: cleanup_step <= CL_OPEN_JOB;
          CL_OPEN_JOB: cleanup_step <= CL_STREAM_JOB;
          CL_STREAM_JOB: begin
            stream_job_held <= 1'b0;
            cleanup_step <= CL_STARTED;
          end
          default: begin
            cleanup <= 1'b0;
            cleanup_step <= CL_QUEUE;
          end
        endcase
      end else if (cleanup && issue_marker && cleanup_step == CL_STARTED) begin
        markers_left <= markers_left - STARTED_COUNT_W'(1);
      end
    end
  end

  // Jobs whose closing token has been issued
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      closed <= '1;
    end else begin
      for (int unsigned seq = 0; seq < JOB_QUEUE_DEPTH; seq++) begin
        if (start_valid && start_seq == SEQ_W'(seq)) begin
          closed[seq] <= 1'b0;
        end else if ((issue || issue_marker) && issue_token.last_of_job
                     && issue_token.job.seq == SEQ_W'(seq)) begin
          closed[seq] <= 1'b1;
        end
      end
    end
  end

  // One-port RAM, the registered write wins
  tdm_ram_sp #(
      .DEPTH(REBUF_RES),
      .WIDTH(RE_WORD_W),
      .MACRO_DEPTH(256),
      .MACRO_WIDTH(256)
  ) u_data (
      .clk(clk),
      .en(write_valid || issue_read),
      .we(write_valid),
      .addr(write_valid ? write_addr : read_ptr),
      .wdata(write_data),
      .rdata(ram_rdata)
  );

  tdm_ram_sp #(
      .DEPTH(REBUF_RES),
      .WIDTH(NUM_ANT)
  ) u_parity (
      .clk(clk),
      .en(write_valid || issue_read),
      .we(write_valid),
      .addr(write_valid ? write_addr : read_ptr),
      .wdata(write_parity),
      .rdata(ram_rparity)
  );

  // Read stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
    end else begin
      read_valid <= issue || issue_marker;
    end
  end

  always_ff @(posedge clk) begin
    if (issue || issue_marker) begin
      read_token <= issue_token;
      read_data  <= issue_read;
    end
  end

  assign read_perr = read_data && (antenna_parity(ram_rdata) != ram_rparity);

  always_comb begin
    out_word = '0;
    out_word.job = read_token.job;
    out_word.prb = read_token.prb;
    out_word.re_idx = read_token.re_idx;
    out_word.first_of_prb = read_token.first_of_prb;
    out_word.last_of_prb = read_token.last_of_prb;
    out_word.first_of_job = read_token.first_of_job;
    out_word.last_of_job = read_token.last_of_job;
    out_word.erased = read_token.erased || read_perr;
    out_word.no_state = read_token.no_state;
    out_word.marker = read_token.marker;
    if (read_data && !read_perr) begin
      out_word.y = ram_rdata;
    end
  end

  assign parity_error = read_valid && read_perr;
  assign parity_info  = {read_token.job.tag, read_token.prb};

  // Output word straight from a register, away from the read select of the FIFO
  tdm_fifo #(
      .T(tdm_re_t),
      .DEPTH(OUT_DEPTH),
      .HEAD_REGISTER(1'b1)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(read_valid),
      .in_ready(out_space),
      .in_data(out_word),
      .out_valid(re_o.valid),
      .out_ready(re_o.ready),
      .out_data(re_o.data),
      .count(out_count)
  );

  // Issue credits keep the output FIFO from overflowing
  logic unused_out_space;
  assign unused_out_space = out_space;

  assign busy = prb_open || (q_count != '0) || (count != '0) || read_valid || re_o.valid
                || cleanup || write_valid;

endmodule
