// PRB state buffer

module tdm_state_buf
  import tdm_pkg::*;
(
  input  logic           clk,
  input  logic           rst_n,
  tdm_state_wr_if.buffer state_wr,
  tdm_state_rd_if.buffer state_rd,
  tdm_ctl_if.unit        ctl
);

  localparam int unsigned ENTRY_W = $clog2(STATE_ENTRIES);
  localparam int unsigned COUNT_W = $clog2(STATE_ENTRIES + 1);
  localparam int unsigned RAM_DEPTH = STATE_ENTRIES << SADDR_W;
  localparam int unsigned RAM_WIDTH = SWORD_W + 1;
  localparam int unsigned RAM_ADDR_W = ENTRY_W + SADDR_W;
  localparam int unsigned MACRO_DEPTH = 2048;
  localparam int unsigned MACRO_WIDTH = 39;
  localparam int unsigned HDR_USED = ($bits(tdm_state_hdr_t) + SWORD_W - 1) / SWORD_W;
  localparam int unsigned HDR_INDEX_W = $clog2(HDR_USED);

  logic [ENTRY_W-1:0] head;
  logic [ENTRY_W-1:0] tail;
  logic [COUNT_W-1:0] count;
  logic [STATE_ENTRIES-1:0] complete;
  logic writing;
  logic orphan;
  logic flip_pending;
  logic flip;
  logic space;
  logic write_fire;
  logic commit_fire;
  logic drop_fire;
  logic commit_new;
  logic commit_redo;
  logic [ENTRY_W-1:0] write_entry;
  logic ram_en;
  logic ram_we;
  logic [RAM_ADDR_W-1:0] ram_addr;
  logic [RAM_WIDTH-1:0] ram_wdata;
  logic [RAM_WIDTH-1:0] ram_rdata;
  logic read_pending;
  logic read_valid;
  logic [SWORD_W-1:0] read_data;
  logic read_error;
  logic read_repaired;

  logic [STATE_ENTRIES-1:0][HDR_USED-1:0][RAM_WIDTH-1:0] header_copy;
  logic write_header;
  logic read_header;
  logic header_pending;
  logic [RAM_WIDTH-1:0] copy_select;
  logic [RAM_WIDTH-1:0] copy_word;
  logic ram_error;
  logic copy_good;
  logic copy_differs;

  // The reader owns the port in any cycle it reads, because its latency is fixed
  assign space = (count != COUNT_W'(STATE_ENTRIES));
  assign state_wr.ready = rst_n && !state_rd.rd_en && (state_wr.redo || space);
  assign state_wr.free = COUNT_W'(STATE_ENTRIES) - count;
  assign write_fire = state_wr.valid && state_wr.ready;
  assign commit_fire = state_wr.commit && state_wr.ready;
  assign drop_fire = state_wr.drop;
  assign commit_new = commit_fire && !state_wr.redo && !orphan;
  assign commit_redo = commit_fire && state_wr.redo && (count != '0) && !orphan;
  assign tail = head + ENTRY_W'(count);
  assign write_entry = state_wr.redo ? head : tail;

  // Entry bookkeeping, every entry freed by an abort
  always_ff @(posedge clk) begin
    if (!rst_n || ctl.abort) begin
      head <= '0;
      count <= '0;
      complete <= '0;
      writing <= 1'b0;
    end else begin
      if (state_rd.pop) begin
        head <= head + 1'b1;
      end
      count <= count + COUNT_W'(commit_new) - COUNT_W'(state_rd.pop);

      if (state_rd.pop || state_rd.invalidate) begin
        complete[head] <= 1'b0;
      end
      if (commit_new) begin
        complete[tail] <= 1'b1;
      end
      if (commit_redo) begin
        complete[head] <= 1'b1;
      end

      if (commit_fire || drop_fire) begin
        writing <= 1'b0;
      end else if (write_fire) begin
        writing <= 1'b1;
      end
    end
  end

  // Refuse the commit of an entry whose writes began before an abort. Its job has ended, and
  // no entry of an ended job may reach the reader, because a header that cannot be read is
  // named from the order of the live PRBs.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      orphan <= 1'b0;
    end else if (ctl.abort) begin
      orphan <= (writing || write_fire) && !commit_fire && !drop_fire;
    end else if (commit_fire || drop_fire) begin
      orphan <= 1'b0;
    end
  end

  // Parity flip requested for the next word
  assign flip = flip_pending || ctl.inject[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flip_pending <= 1'b0;
    end else begin
      flip_pending <= flip && !write_fire;
    end
  end

  // RAM port
  assign ram_en = state_rd.rd_en || write_fire;
  assign ram_we = !state_rd.rd_en;
  assign ram_addr = state_rd.rd_en ? {head, state_rd.rd_addr} : {write_entry, state_wr.addr};
  assign ram_wdata = {^state_wr.data ^ flip, state_wr.data};

  tdm_ram_sp #(
    .DEPTH(RAM_DEPTH),
    .WIDTH(RAM_WIDTH),
    .MACRO_DEPTH(MACRO_DEPTH),
    .MACRO_WIDTH(MACRO_WIDTH)
  ) u_ram (
    .clk(clk),
    .en(ram_en),
    .we(ram_we),
    .addr(ram_addr),
    .wdata(ram_wdata),
    .rdata(ram_rdata)
  );

  // Keep a copy of every header word in flops, with its own parity. It is written with the
  // true parity, so an injected flip reaches the RAM word only.
  assign write_header = write_fire && (state_wr.addr < SADDR_W'(SA_HDR + HDR_USED));

  always_ff @(posedge clk) begin
    if (write_header) begin
      header_copy[write_entry][HDR_INDEX_W'(state_wr.addr - SADDR_W'(SA_HDR))] <=
        {^state_wr.data, state_wr.data};
    end
  end

  // Check parity of the word read
  assign read_header = state_rd.rd_en && (state_rd.rd_addr < SADDR_W'(SA_HDR + HDR_USED));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_pending <= 1'b0;
      read_valid <= 1'b0;
      header_pending <= 1'b0;
    end else begin
      read_pending <= state_rd.rd_en;
      read_valid <= read_pending;
      header_pending <= read_header;
    end
  end

  // Select the copy of the word read, never past the last header word
  always_comb begin
    copy_select = '0;
    for (int unsigned index = 0; index < HDR_USED; index++) begin
      copy_select = copy_select
                  | ({RAM_WIDTH{state_rd.rd_addr == SADDR_W'(SA_HDR + index)}} & header_copy[head][index]);
    end
  end

  always_ff @(posedge clk) begin
    if (read_header) begin
      copy_word <= copy_select;
    end
  end

  // Replace a failing header word by its copy when the copy passes its own check. A header
  // word is clean only when both pass and are equal. A RAM word that passes while its copy
  // fails, or differs from a good copy, may hold an even number of flips, so it is reported
  // as an error that the copy cannot repair.
  assign ram_error = ^ram_rdata;
  assign copy_good = !(^copy_word);
  assign copy_differs = ram_rdata[SWORD_W-1:0] != copy_word[SWORD_W-1:0];

  always_ff @(posedge clk) begin
    if (read_pending) begin
      read_error <= ram_error || (header_pending && (!copy_good || copy_differs));
      read_repaired <= ram_error && header_pending && copy_good;
      if (ram_error && header_pending && copy_good) begin
        read_data <= copy_word[SWORD_W-1:0];
      end else begin
        read_data <= ram_rdata[SWORD_W-1:0];
      end
    end
  end

  assign state_rd.avail = (count != '0) && complete[head];
  assign state_rd.rvalid = read_valid;
  assign state_rd.rdata = read_data;
  assign state_rd.perr = read_valid && read_error;
  assign state_rd.repaired = read_valid && read_repaired;

  // Control sideband
  assign ctl.event_hit = '0;
  assign ctl.event_info = '0;
  assign ctl.busy = (count != '0) || writing;
  assign ctl.prb_done = 1'b0;

endmodule
