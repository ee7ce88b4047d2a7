// Top-level case of tdm_top from files

module tdm_top_gate_tb;
  import tdm_pkg::*;

  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned REPORT_CYCLES = 200;
  localparam int unsigned PAUSE_LENGTH = 64;
  localparam int unsigned POLL_CYCLES = 50;
  localparam int unsigned ACCESS_LIMIT = 64;
  localparam int unsigned DEFAULT_CYCLE_LIMIT = 20000;
  localparam int unsigned DEFAULT_STALL_LIMIT = 5000;

  // Register script operations
  localparam int unsigned OP_WRITE = 0;
  localparam int unsigned OP_READ = 1;
  localparam int unsigned OP_POLL = 2;
  localparam int unsigned OP_STREAMS = 3;
  localparam int unsigned OP_DRAIN = 4;
  localparam int unsigned OP_IDLE = 5;
  localparam int unsigned OP_HOLD = 6;
  localparam int unsigned OP_SETTLE = 7;

  typedef struct packed {
    logic [3:0] op;
    logic [AXIL_ADDR_W-1:0] address;
    logic [AXIL_DATA_W-1:0] data;
    logic [AXIL_DATA_W-1:0] mask;
  } register_op_t;

  typedef struct packed {
    logic [AXIS_IN_DATA_W-1:0] data;
    logic [AXIS_IN_USER_W-1:0] user;
    logic last;
  } in_beat_t;

  typedef struct packed {
    logic [AXIS_OUT_DATA_W-1:0] data;
    logic [AXIS_OUT_KEEP_W-1:0] keep;
    logic [AXIS_OUT_USER_W-1:0] user;
    logic last;
  } out_beat_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic s_axil_awvalid = 1'b0;
  logic s_axil_awready;
  logic [AXIL_ADDR_W-1:0] s_axil_awaddr = '0;
  logic s_axil_wvalid = 1'b0;
  logic s_axil_wready;
  logic [AXIL_DATA_W-1:0] s_axil_wdata = '0;
  logic s_axil_bvalid;
  logic [1:0] s_axil_bresp;
  logic s_axil_arvalid = 1'b0;
  logic s_axil_arready;
  logic [AXIL_ADDR_W-1:0] s_axil_araddr = '0;
  logic s_axil_rvalid;
  logic [AXIL_DATA_W-1:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;

  logic s_axis_ch_tvalid = 1'b0;
  logic s_axis_ch_tready;
  logic [AXIS_IN_DATA_W-1:0] s_axis_ch_tdata = '0;
  logic [AXIS_IN_USER_W-1:0] s_axis_ch_tuser = '0;
  logic s_axis_ch_tlast = 1'b0;
  logic s_axis_re_tvalid = 1'b0;
  logic s_axis_re_tready;
  logic [AXIS_IN_DATA_W-1:0] s_axis_re_tdata = '0;
  logic [AXIS_IN_USER_W-1:0] s_axis_re_tuser = '0;
  logic s_axis_re_tlast = 1'b0;

  logic m_axis_llr_tvalid;
  logic m_axis_llr_tready = 1'b0;
  logic [AXIS_OUT_DATA_W-1:0] m_axis_llr_tdata;
  logic [AXIS_OUT_KEEP_W-1:0] m_axis_llr_tkeep;
  logic [AXIS_OUT_USER_W-1:0] m_axis_llr_tuser;
  logic m_axis_llr_tlast;
  logic irq;
  logic [8:0] control;

  string case_dir;
  int unsigned cycle_limit = DEFAULT_CYCLE_LIMIT;
  int unsigned stall_limit = DEFAULT_STALL_LIMIT;
  register_op_t script[$];
  in_beat_t channel[$];
  in_beat_t received[$];
  out_beat_t expected[$];
  logic [2:0] pauses[$];

  bit running = 1'b0;
  bit hold_output = 1'b0;
  bit failed = 1'b0;
  int unsigned cycle = 0;
  int unsigned last_move = 0;
  int unsigned channel_sent = 0;
  int unsigned received_sent = 0;
  int unsigned channel_allowed = 0;
  int unsigned received_allowed = 0;
  int unsigned checked = 0;
  int unsigned register_ops = 0;

  always #1 clk = !clk;

  assign control = {
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    s_axis_ch_tready,
    s_axis_re_tready,
    m_axis_llr_tvalid,
    irq
  };

  tdm_top dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axil_awvalid   (s_axil_awvalid),
      .s_axil_awready   (s_axil_awready),
      .s_axil_awaddr    (s_axil_awaddr),
      .s_axil_awprot    ('0),
      .s_axil_wvalid    (s_axil_wvalid),
      .s_axil_wready    (s_axil_wready),
      .s_axil_wdata     (s_axil_wdata),
      .s_axil_wstrb     ('1),
      .s_axil_bvalid    (s_axil_bvalid),
      .s_axil_bready    (1'b1),
      .s_axil_bresp     (s_axil_bresp),
      .s_axil_arvalid   (s_axil_arvalid),
      .s_axil_arready   (s_axil_arready),
      .s_axil_araddr    (s_axil_araddr),
      .s_axil_arprot    ('0),
      .s_axil_rvalid    (s_axil_rvalid),
      .s_axil_rready    (1'b1),
      .s_axil_rdata     (s_axil_rdata),
      .s_axil_rresp     (s_axil_rresp),
      .s_axis_ch_tvalid (s_axis_ch_tvalid),
      .s_axis_ch_tready (s_axis_ch_tready),
      .s_axis_ch_tdata  (s_axis_ch_tdata),
      .s_axis_ch_tuser  (s_axis_ch_tuser),
      .s_axis_ch_tlast  (s_axis_ch_tlast),
      .s_axis_re_tvalid (s_axis_re_tvalid),
      .s_axis_re_tready (s_axis_re_tready),
      .s_axis_re_tdata  (s_axis_re_tdata),
      .s_axis_re_tuser  (s_axis_re_tuser),
      .s_axis_re_tlast  (s_axis_re_tlast),
      .m_axis_llr_tvalid(m_axis_llr_tvalid),
      .m_axis_llr_tready(m_axis_llr_tready),
      .m_axis_llr_tdata (m_axis_llr_tdata),
      .m_axis_llr_tkeep (m_axis_llr_tkeep),
      .m_axis_llr_tuser (m_axis_llr_tuser),
      .m_axis_llr_tlast (m_axis_llr_tlast),
      .irq              (irq)
  );

  // End the run with its one result line
  function automatic void fail(input string message);
    failed = 1'b1;
    $error("gate top: %s", message);
    $display("gate top: FAIL at cycle %0d, %0d/%0d LLR beats matched: %s", cycle, checked, expected.size(), message);
    $finish;
  endfunction

  // Open a case file or fail
  function automatic int open_case(input string name);
    int fd;
    fd = $fopen({case_dir, "/", name}, "r");
    if (fd == 0) fail($sformatf("cannot open %s/%s", case_dir, name));
    return fd;
  endfunction

  // Read one line, with its number, and fail on a missing newline at the end
  function automatic bit next_line(input int fd, input string name, inout int number, output string line);
    if ($fgets(line, fd) == 0) return 1'b0;
    number++;
    if (line.len() == 0 || line[line.len()-1] != "\n") begin
      fail($sformatf("%s line %0d is not ended", name, number));
    end
    line = line.substr(0, line.len() - 2);
    return 1'b1;
  endfunction

  // Read the register steps
  task automatic read_script();
    int fd;
    int number;
    int fields;
    bit unknown;
    string line;
    string rest;
    register_op_t op;
    fd = open_case("registers.txt");
    number = 0;
    forever begin
      if (!next_line(fd, "registers.txt", number, line)) break;
      fields  = $sscanf(line, "%h %h %h %h %s", op.op, op.address, op.data, op.mask, rest);
      unknown = $isunknown({op.op, op.address, op.data, op.mask});
      if (fields != 4 || unknown || op.op > OP_SETTLE) begin
        fail($sformatf("registers.txt line %0d unparsed: '%s'", number, line));
      end
      script.push_back(op);
    end
    $fclose(fd);
  endtask

  // Read the beats of one input stream
  task automatic read_stream(input string name, inout in_beat_t beats[$]);
    int fd;
    int number;
    int fields;
    bit unknown;
    string line;
    string rest;
    in_beat_t beat;
    fd = open_case(name);
    number = 0;
    forever begin
      if (!next_line(fd, name, number, line)) break;
      fields  = $sscanf(line, "%h %h %b %s", beat.data, beat.user, beat.last, rest);
      unknown = $isunknown({beat.data, beat.user, beat.last});
      if (fields != 3 || unknown) fail($sformatf("%s line %0d unparsed: '%s'", name, number, line));
      beats.push_back(beat);
    end
    $fclose(fd);
  endtask

  // Read the expected LLR beats
  task automatic read_expected();
    int fd;
    int number;
    int fields;
    bit unknown;
    string line;
    string rest;
    out_beat_t beat;
    fd = open_case("llr.txt");
    number = 0;
    forever begin
      if (!next_line(fd, "llr.txt", number, line)) break;
      fields  = $sscanf(line, "%h %h %h %b %s", beat.data, beat.keep, beat.user, beat.last, rest);
      unknown = $isunknown({beat.data, beat.keep, beat.user, beat.last});
      if (fields != 4 || unknown) fail($sformatf("llr.txt line %0d unparsed: '%s'", number, line));
      expected.push_back(beat);
    end
    $fclose(fd);
  endtask

  // Read the pause patterns of the inputs and the output
  task automatic read_pauses();
    int fd;
    int number;
    int fields;
    bit unknown;
    string line;
    string rest;
    logic channel_pause;
    logic received_pause;
    logic output_pause;
    fd = open_case("pauses.txt");
    number = 0;
    forever begin
      if (!next_line(fd, "pauses.txt", number, line)) break;
      fields  = $sscanf(line, "%b %b %b %s", channel_pause, received_pause, output_pause, rest);
      unknown = $isunknown({channel_pause, received_pause, output_pause});
      if (fields != 3 || unknown) fail($sformatf("pauses.txt line %0d unparsed: '%s'", number, line));
      pauses.push_back({output_pause, received_pause, channel_pause});
    end
    $fclose(fd);
    if (pauses.size() != PAUSE_LENGTH) begin
      fail($sformatf("pauses.txt holds %0d lines, expected %0d", pauses.size(), PAUSE_LENGTH));
    end
  endtask

  // Check the control outputs and count the cycles
  always @(negedge clk) begin
    if (running) begin
      if ($isunknown(control)) fail($sformatf("unknown control output %b (aw w b ar r ch re llr irq)", control));
      if (cycle >= cycle_limit) begin
        fail($sformatf("watchdog: still running after %0d cycles", cycle_limit));
      end
      if (checked < expected.size() && cycle - last_move >= stall_limit) begin
        fail($sformatf("watchdog: no stream transfer for %0d cycles", stall_limit));
      end
      if (cycle % REPORT_CYCLES == 0) begin
        $display("gate top: cycle %0d, channel beats %0d/%0d, RE beats %0d/%0d, LLR beats %0d/%0d, step %0d/%0d",
                 cycle, channel_sent, channel.size(), received_sent, received.size(), checked, expected.size(),
                 register_ops, script.size());
      end
    end
  end

  // Count the cycles after reset
  always @(posedge clk) begin
    if (running) cycle <= cycle + 1;
  end

  // Drive one input stream beat by beat, with the pauses of the case
  task automatic drive_stream(input bit is_channel);
    bit fire;
    int unsigned index;
    in_beat_t beat;
    index = 0;
    forever begin
      @(negedge clk);
      fire = is_channel ? (s_axis_ch_tvalid && s_axis_ch_tready) : (s_axis_re_tvalid && s_axis_re_tready);
      @(posedge clk);
      #0.5;
      if (fire) begin
        index++;
        last_move = cycle;
        if (is_channel) channel_sent = index;
        else received_sent = index;
      end

      // Start a beat only after a transfer or from idle, so a pause never drops valid
      if (fire || !(is_channel ? s_axis_ch_tvalid : s_axis_re_tvalid)) begin
        if (index < (is_channel ? channel_allowed : received_allowed)
            && !pauses[cycle % PAUSE_LENGTH][is_channel ? 0 : 1]) begin
          beat = is_channel ? channel[index] : received[index];
          if (is_channel) begin
            s_axis_ch_tvalid = 1'b1;
            s_axis_ch_tdata  = beat.data;
            s_axis_ch_tuser  = beat.user;
            s_axis_ch_tlast  = beat.last;
          end else begin
            s_axis_re_tvalid = 1'b1;
            s_axis_re_tdata  = beat.data;
            s_axis_re_tuser  = beat.user;
            s_axis_re_tlast  = beat.last;
          end
        end else if (is_channel) begin
          s_axis_ch_tvalid = 1'b0;
        end else begin
          s_axis_re_tvalid = 1'b0;
        end
      end
    end
  endtask

  // Compare every LLR beat as it leaves, under the backpressure of the case
  task automatic check_output();
    out_beat_t want;
    out_beat_t seen;
    forever begin
      @(negedge clk);
      if (m_axis_llr_tvalid && m_axis_llr_tready) begin
        if (checked >= expected.size()) begin
          fail($sformatf("LLR beat past the %0d expected, tuser %h", expected.size(), m_axis_llr_tuser));
        end
        want = expected[checked];
        seen = '{m_axis_llr_tdata, m_axis_llr_tkeep, m_axis_llr_tuser, m_axis_llr_tlast};
        if (seen !== want) begin
          $display("gate top: expected tdata %h tkeep %h tuser %h tlast %b", want.data, want.keep, want.user,
                   want.last);
          $display("gate top: seen     tdata %h tkeep %h tuser %h tlast %b", seen.data, seen.keep, seen.user,
                   seen.last);
          fail($sformatf("LLR beat %0d differs", checked));
        end
        checked++;
        last_move = cycle;
      end
      @(posedge clk);
      #0.5 m_axis_llr_tready = !hold_output && !pauses[cycle%PAUSE_LENGTH][2];
    end
  endtask

  // Write one register and check the response
  task automatic write_register(input logic [AXIL_ADDR_W-1:0] address, input logic [AXIL_DATA_W-1:0] data);
    int unsigned cycles;
    bit address_done;
    bit data_done;
    s_axil_awaddr = address;
    s_axil_wdata = data;
    s_axil_awvalid = 1'b1;
    s_axil_wvalid = 1'b1;
    address_done = 1'b0;
    data_done = 1'b0;
    cycles = 0;
    while (!(address_done && data_done)) begin
      @(negedge clk);
      if (s_axil_awvalid && s_axil_awready) address_done = 1'b1;
      if (s_axil_wvalid && s_axil_wready) data_done = 1'b1;
      @(posedge clk);
      #0.5;
      if (address_done) s_axil_awvalid = 1'b0;
      if (data_done) s_axil_wvalid = 1'b0;
      if (++cycles > ACCESS_LIMIT) fail($sformatf("write to %h not taken within %0d cycles", address, ACCESS_LIMIT));
    end
    forever begin
      @(negedge clk);
      if (s_axil_bvalid) break;
      if (++cycles > ACCESS_LIMIT)
        fail($sformatf("no write response from %h within %0d cycles", address, ACCESS_LIMIT));
    end
    if (s_axil_bresp !== 2'b00) fail($sformatf("write to %h answered %b", address, s_axil_bresp));
    @(posedge clk);
    #0.5;
  endtask

  // Read one register and return its value
  task automatic read_register(input logic [AXIL_ADDR_W-1:0] address, output logic [AXIL_DATA_W-1:0] data);
    int unsigned cycles;
    bit address_done;
    s_axil_araddr = address;
    s_axil_arvalid = 1'b1;
    address_done = 1'b0;
    cycles = 0;
    while (!address_done) begin
      @(negedge clk);
      address_done = s_axil_arready;
      @(posedge clk);
      #0.5;
      if (address_done) s_axil_arvalid = 1'b0;
      if (++cycles > ACCESS_LIMIT) fail($sformatf("read of %h not taken within %0d cycles", address, ACCESS_LIMIT));
    end
    forever begin
      @(negedge clk);
      if (s_axil_rvalid) break;
      if (++cycles > ACCESS_LIMIT) fail($sformatf("no read response from %h within %0d cycles", address, ACCESS_LIMIT));
    end
    if (s_axil_rresp !== 2'b00) fail($sformatf("read of %h answered %b", address, s_axil_rresp));
    data = s_axil_rdata;
    @(posedge clk);
    #0.5;
  endtask

  // Run the register script in order
  task automatic run_script();
    logic [AXIL_DATA_W-1:0] data;
    foreach (script[index]) begin
      register_op_t op;
      op = script[index];
      case (op.op)
        OP_WRITE: write_register(op.address, op.data);
        OP_READ: begin
          read_register(op.address, data);
          if ((data & op.mask) !== (op.data & op.mask)) begin
            fail($sformatf("register %h reads %h, expected %h under mask %h", op.address, data, op.data, op.mask));
          end
          $display("gate top: register %h reads %h at cycle %0d", op.address, data, cycle);
        end
        OP_POLL: begin
          forever begin
            read_register(op.address, data);
            if ((data & op.mask) === (op.data & op.mask)) break;
            repeat (POLL_CYCLES) @(posedge clk);
            #0.5;
          end
          $display("gate top: register %h reads %h at cycle %0d", op.address, data, cycle);
        end
        OP_STREAMS: begin
          channel_allowed  = op.data;
          received_allowed = op.mask;
          if (channel_allowed > channel.size() || received_allowed > received.size()) begin
            fail("streams released past the beats in the files");
          end
          $display("gate top: %0d channel and %0d RE beats released at cycle %0d", channel_allowed, received_allowed,
                   cycle);
        end
        OP_DRAIN: begin
          if (op.data > expected.size()) begin
            fail($sformatf("drain to LLR beat %0d past the %0d in the files", op.data, expected.size()));
          end
          while (checked < op.data) begin
            @(posedge clk);
            #0.5;
          end
          $display("gate top: %0d LLR beats have left at cycle %0d", checked, cycle);
        end
        OP_HOLD: begin
          hold_output = op.data[0];
          $display("gate top: output %s at cycle %0d", hold_output ? "held" : "released", cycle);
        end
        OP_SETTLE: begin
          while (channel_sent < channel_allowed || received_sent < received_allowed
                 || (op.data[0] && !m_axis_llr_tvalid)) begin
            @(posedge clk);
            #0.5;
          end
          $display("gate top: every released beat taken at cycle %0d, LLR valid %b", cycle, m_axis_llr_tvalid);
        end
        default: begin
          repeat (op.data) @(posedge clk);
          #0.5;
        end
      endcase
      register_ops++;
    end
  endtask

  initial begin
    if (!$value$plusargs("case_dir=%s", case_dir)) case_dir = "case";
    void'($value$plusargs("cycle_limit=%d", cycle_limit));
    void'($value$plusargs("stall_limit=%d", stall_limit));

    // Read the case
    read_script();
    read_stream("channel.txt", channel);
    read_stream("re.txt", received);
    read_expected();
    read_pauses();
    if (script.size() == 0 || channel.size() == 0 || received.size() == 0 || expected.size() == 0) begin
      fail($sformatf("empty case in %s", case_dir));
    end
    $display("gate top: case %s, %0d register steps, %0d channel, %0d RE and %0d LLR beats", case_dir, script.size(),
             channel.size(), received.size(), expected.size());

    // Hold reset, then start the streams and the checks
    repeat (RESET_CYCLES) @(posedge clk);
    #0.5 rst_n = 1'b1;
    running = 1'b1;
    fork
      drive_stream(1'b1);
      drive_stream(1'b0);
      check_output();
    join_none

    run_script();
    if (checked != expected.size()) begin
      fail($sformatf("the script ended with %0d of %0d LLR beats checked", checked, expected.size()));
    end
    if (channel_sent != channel.size() || received_sent != received.size()) begin
      fail($sformatf(
           "%0d channel and %0d RE beats never taken", channel.size() - channel_sent, received.size() - received_sent));
    end
    if (failed) $finish;
    $display("gate top: PASS after %0d cycles, %0d of %0d LLR beats matched, %0d register steps", cycle, checked,
             expected.size(), register_ops);
    $finish;
  end

endmodule
