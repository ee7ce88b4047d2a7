// Channel buffer

module tdm_ingest_chbuf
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
    input  logic     [     CH_BEAT_W-1:0] cmd_beat,
    input  logic     [AXIS_IN_DATA_W-1:0] cmd_data,

    input logic                       abort,
    input logic [JOB_QUEUE_DEPTH-1:0] ended,
    input logic                       inject,

    tdm_stream_if.src     prb_o,
    tdm_chan_rd_if.server chan_rd,
    tdm_stream_if.dst     chan_free_i,

    output tdm_chan_oldest_t oldest,

    output logic busy
);

  localparam int unsigned SLOT_W = $clog2(CH_SLOTS);
  localparam int unsigned ABORT_WAIT = 2;
  localparam int unsigned READ_WAIT_W = $clog2(CH_BEATS + 1);
  localparam logic [READ_WAIT_W-1:0] READ_WAIT_LAST = READ_WAIT_W'(CH_BEATS - 1);

  // Entry ownership
  logic [CHBUF_PRBS-1:0] allocated;
  logic [CHBUF_PRBS-1:0] zombie;
  logic [SEQ_W-1:0] entry_seq[CHBUF_PRBS];
  logic [PRB_W-1:0] entry_prb[CHBUF_PRBS];
  logic [CHBUF_PRBS-1:0] entry_erased;
  tdm_chan_free_t free;
  logic [CHBUF_PRBS-1:0] free_mask;
  logic [CH_ENTRY_W-1:0] open_entry;
  logic [1:0] abort_wait;

  // Allocation order, older[i][j] set when entry i was taken before entry j
  logic [CHBUF_PRBS-1:0][CHBUF_PRBS-1:0] older;
  logic [CHBUF_PRBS-1:0] live;
  logic [CHBUF_PRBS-1:0] first_live;

  // Erased-PRB fill
  logic fill_active;
  logic [PRB_W-1:0] fill_prb;
  logic [PRB_W-1:0] want_prb;
  logic pick_found;
  logic [CH_ENTRY_W-1:0] pick_entry;

  // Record output
  logic record_valid;
  logic record_ready;
  tdm_prb_info_t record;
  logic allocate;
  logic inject_pending;

  // Write stage
  logic write_take;
  logic [CH_ENTRY_W-1:0] write_entry;
  logic write_valid;
  logic write_bank;
  logic [CH_BANK_ADDR_W-1:0] write_addr;
  logic [AXIS_IN_DATA_W-1:0] write_data;
  logic [CH_FIELDS-1:0] write_parity;

  // Read wait bound
  logic read_blocked;
  logic [READ_WAIT_W-1:0] read_wait;
  logic write_hold;

  // Read stages
  logic read_bank;
  logic [CH_BANK_ADDR_W-1:0] read_addr;
  logic read_q;
  logic read_bank_q;
  logic [1:0][AXIS_IN_DATA_W-1:0] bank_rdata;
  logic [1:0][CH_FIELDS-1:0] bank_rparity;

  // Word address of an entry
  function automatic logic [CH_BANK_ADDR_W-1:0] word_addr(logic [SLOT_W-1:0] slot,
                                                          logic [CH_ADDR_W-1:0] word);
    logic [CH_BANK_ADDR_W-1:0] base;
    base = CH_BANK_ADDR_W'(slot);
    return (base << 5) + base + CH_BANK_ADDR_W'(word);
  endfunction

  // Even parity of each 16-bit field
  function automatic logic [CH_FIELDS-1:0] field_parity(logic [AXIS_IN_DATA_W-1:0] data);
    logic [CH_FIELDS-1:0] parity;
    for (int unsigned field = 0; field < CH_FIELDS; field++) begin
      parity[field] = ^data[16*field+:16];
    end
    return parity;
  endfunction

  // Free entry in the bank of the PRB, lowest slot first
  assign want_prb = fill_active ? fill_prb : cmd_prb;

  always_comb begin
    pick_found = 1'b0;
    pick_entry = '0;
    for (int slot = CH_SLOTS - 1; slot >= 0; slot--) begin
      if (!allocated[{SLOT_W'(slot), want_prb[0]}]) begin
        pick_found = 1'b1;
        pick_entry = {SLOT_W'(slot), want_prb[0]};
      end
    end
  end

  // Command handling
  always_comb begin
    cmd_ready = 1'b0;
    record_valid = 1'b0;
    allocate = 1'b0;
    write_take = 1'b0;
    record = '0;
    record.job = cmd_job;
    record.prb = cmd_prb;
    record.chan_entry = open_entry;
    record.first_of_job = cmd_first;
    record.last_of_job = cmd_last;

    if (cmd_valid) begin
      case (cmd_kind)
        CMD_OPEN: begin
          cmd_ready  = pick_found && !write_hold;
          allocate   = cmd_ready;
          write_take = cmd_ready;
        end
        CMD_WORD: begin
          cmd_ready  = !write_hold;
          write_take = !write_hold;
        end
        CMD_CLOSE: begin
          cmd_ready = record_ready && !write_hold;
          record_valid = !write_hold;
          write_take = cmd_ready;
        end
        CMD_BREAK: begin
          cmd_ready = record_ready;
          record_valid = 1'b1;
          record.flags.erased = 1'b1;
        end
        CMD_FILL: begin
          // One erased record per cycle, each holding an entry of its bank
          record_valid = pick_found;
          record.prb = want_prb;
          record.chan_entry = pick_entry;
          record.first_of_job = cmd_first && (want_prb == cmd_prb);
          record.last_of_job = cmd_last && (want_prb == cmd_prb_end);
          record.flags.erased = 1'b1;
          allocate = pick_found && record_ready;
          cmd_ready = allocate && (want_prb == cmd_prb_end);
        end
        default: begin
          cmd_ready = 1'b1;
        end
      endcase
    end
  end

  // Entry table
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      allocated <= '0;
      zombie <= '0;
      open_entry <= '0;
      fill_active <= 1'b0;
      fill_prb <= '0;
      abort_wait <= '0;
    end else begin
      if (abort) begin
        zombie <= allocated;
        fill_active <= 1'b0;
        abort_wait <= 2'(ABORT_WAIT);
      end else begin
        if (abort_wait != '0) begin
          abort_wait <= abort_wait - 2'd1;
        end

        // Entries of ended jobs go back once their job is closed
        for (int unsigned entry = 0; entry < CHBUF_PRBS; entry++) begin
          if (abort_wait == '0 && zombie[entry] && !ended[entry_seq[entry]]) begin
            allocated[entry] <= 1'b0;
            zombie[entry] <= 1'b0;
          end
        end

        for (int unsigned entry = 0; entry < CHBUF_PRBS; entry++) begin
          if (chan_free_i.valid && free_mask[entry]) begin
            allocated[entry] <= 1'b0;
            zombie[entry] <= 1'b0;
          end
        end

        if (allocate) begin
          allocated[pick_entry] <= 1'b1;
        end
        if (allocate && cmd_kind == CMD_OPEN) begin
          open_entry <= pick_entry;
        end

        if (cmd_valid && cmd_kind == CMD_FILL && allocate) begin
          fill_active <= !cmd_ready;
          fill_prb <= want_prb + PRB_W'(1);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (allocate) begin
      entry_seq[pick_entry] <= cmd_job.seq;
      entry_prb[pick_entry] <= record.prb;
      entry_erased[pick_entry] <= record.flags.erased;
    end
    if (cmd_valid && cmd_kind == CMD_BREAK && cmd_ready) begin
      entry_erased[open_entry] <= 1'b1;
    end
  end

  // Order of allocation, the new entry younger than every other
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      older <= '0;
    end else if (allocate) begin
      for (int unsigned entry = 0; entry < CHBUF_PRBS; entry++) begin
        older[pick_entry][entry] <= 1'b0;
        older[entry][pick_entry] <= (CH_ENTRY_W'(entry) != pick_entry);
      end
    end
  end

  // Oldest live entry. The loader consumes state entries in allocation order and releases each
  // channel entry before it reads the next header, so this names the PRB of the next entry
  // without reading it.
  assign live = allocated & ~zombie;

  always_comb begin
    for (int unsigned entry = 0; entry < CHBUF_PRBS; entry++) begin
      first_live[entry] = live[entry];
      for (int unsigned other = 0; other < CHBUF_PRBS; other++) begin
        if (live[other] && older[other][entry]) begin
          first_live[entry] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      oldest <= '0;
    end else begin
      oldest <= '0;
      for (int unsigned entry = 0; entry < CHBUF_PRBS; entry++) begin
        if (first_live[entry]) begin
          oldest.valid <= 1'b1;
          oldest.seq <= entry_seq[entry];
          oldest.prb <= entry_prb[entry];
          oldest.entry <= CH_ENTRY_W'(entry);
          oldest.erased <= entry_erased[entry];
        end
      end
    end
  end

  // Entries to release. A release by name comes from a PRB whose state header could not be
  // read, and matches only a live entry, because an entry of an ended job may share its name.
  assign free = chan_free_i.data;

  always_comb begin
    for (int unsigned entry = 0; entry < CHBUF_PRBS; entry++) begin
      if (free.by_name) begin
        free_mask[entry] = allocated[entry] && !zombie[entry] && (entry_seq[entry] == free.seq)
                        && (entry_prb[entry] == free.prb);
      end else begin
        free_mask[entry] = allocated[entry] && (free.entry == CH_ENTRY_W'(entry));
      end
    end
  end

  assign chan_free_i.ready = 1'b1;

  // Record output
  tdm_elastic #(
      .T(tdm_prb_info_t)
  ) u_record (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(record_valid && cmd_valid),
      .in_ready(record_ready),
      .in_data(record),
      .out_valid(prb_o.valid),
      .out_ready(prb_o.ready),
      .out_data(prb_o.data)
  );

  assign write_entry = (cmd_kind == CMD_OPEN) ? pick_entry : open_entry;

  // Register the write, so that a read sees only registered bank state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_valid <= 1'b0;
      inject_pending <= 1'b0;
    end else begin
      write_valid <= write_take;
      if (write_take) begin
        inject_pending <= inject;
      end else if (inject) begin
        inject_pending <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write_take) begin
      write_bank   <= write_entry[0];
      write_addr   <= word_addr(write_entry[CH_ENTRY_W-1:1], CH_ADDR_W'(cmd_beat));
      write_data   <= cmd_data;
      write_parity <= field_parity(cmd_data) ^ CH_FIELDS'(inject_pending);
    end
  end

  // Hold the stream for a cycle when a read has lost its bank to 33 writes in a row
  assign read_blocked = chan_rd.req && write_valid && write_bank == read_bank;
  assign write_hold   = read_blocked && read_wait == READ_WAIT_LAST;

  always_ff @(posedge clk) begin
    if (!rst_n || !read_blocked) begin
      read_wait <= '0;
    end else begin
      read_wait <= read_wait + READ_WAIT_W'(1);
    end
  end

  // Stream writes win the bank, reads wait for a cycle without a write there
  assign read_bank   = chan_rd.entry[0];
  assign read_addr   = word_addr(chan_rd.entry[CH_ENTRY_W-1:1], chan_rd.addr);
  assign chan_rd.gnt = rst_n && chan_rd.req && !(write_valid && write_bank == read_bank);

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    logic bank_en;
    logic bank_we;
    logic [CH_BANK_ADDR_W-1:0] bank_addr;

    assign bank_we   = write_valid && (write_bank == 1'(bank));
    assign bank_en   = bank_we || (chan_rd.gnt && read_bank == 1'(bank));
    assign bank_addr = bank_we ? write_addr : read_addr;

    tdm_ram_sp #(
        .DEPTH(CH_BANK_WORDS),
        .WIDTH(AXIS_IN_DATA_W),
        .MACRO_DEPTH(256),
        .MACRO_WIDTH(64)
    ) u_data (
        .clk(clk),
        .en(bank_en),
        .we(bank_we),
        .addr(bank_addr),
        .wdata(write_data),
        .rdata(bank_rdata[bank])
    );

    tdm_ram_sp #(
        .DEPTH(CH_BANK_WORDS),
        .WIDTH(CH_FIELDS)
    ) u_parity (
        .clk(clk),
        .en(bank_en),
        .we(bank_we),
        .addr(bank_addr),
        .wdata(write_parity),
        .rdata(bank_rparity[bank])
    );
  end

  // Check parity and register the read word
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_q <= 1'b0;
      chan_rd.rvalid <= 1'b0;
      chan_rd.perr <= 1'b0;
    end else begin
      read_q <= chan_rd.gnt;
      chan_rd.rvalid <= read_q;
      if (read_q) begin
        chan_rd.perr <= |(field_parity(bank_rdata[read_bank_q]) ^ bank_rparity[read_bank_q]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (chan_rd.gnt) begin
      read_bank_q <= read_bank;
    end
    if (read_q) begin
      chan_rd.rdata <= bank_rdata[read_bank_q];
    end
  end

  assign busy = (|allocated) || fill_active || prb_o.valid || write_valid || read_q;

endmodule
