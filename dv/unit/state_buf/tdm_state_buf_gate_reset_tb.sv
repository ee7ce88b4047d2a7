// Reset of the tdm_state_buf netlist from unknown values

module tdm_state_buf_gate_reset_tb;
  import tdm_pkg::*;

  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned CHECK_CYCLES = 16;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic wr_ready;
  logic rd_avail;
  logic rd_rvalid;
  logic [SWORD_W-1:0] rd_rdata;
  logic rd_perr;
  logic rd_repaired;
  logic busy;

  always #1 clk = !clk;

  tdm_state_buf_tb_top dut (
    .clk           (clk),
    .rst_n         (rst_n),
    .wr_valid      (1'b0),
    .wr_addr       ('0),
    .wr_data       ('0),
    .wr_commit     (1'b0),
    .wr_redo       (1'b0),
    .wr_drop       (1'b0),
    .wr_ready      (wr_ready),
    .rd_avail      (rd_avail),
    .rd_en         (1'b0),
    .rd_addr       ('0),
    .rd_rvalid     (rd_rvalid),
    .rd_rdata      (rd_rdata),
    .rd_perr       (rd_perr),
    .rd_repaired   (rd_repaired),
    .rd_pop        (1'b0),
    .rd_invalidate (1'b0),
    .inject        (1'b0),
    .abort         (1'b0),
    .busy          (busy)
  );

  initial begin
    int unsigned unknown;
    unknown = 0;

    // Hold reset from the unknown start
    $display("gate reset: tdm_state_buf held in reset for %0d cycles", RESET_CYCLES);
    repeat (RESET_CYCLES) @(posedge clk);
    #0.5 rst_n = 1'b1;

    // Check the control outputs on every cycle after reset
    repeat (CHECK_CYCLES) begin
      @(negedge clk);
      if ($isunknown({wr_ready, rd_avail, rd_rvalid, rd_perr, rd_repaired, busy})) begin
        $error("gate reset: unknown control output at %0t: wr_ready %b avail %b rvalid %b perr %b repaired %b busy %b",
               $time, wr_ready, rd_avail, rd_rvalid, rd_perr, rd_repaired, busy);
        unknown++;
      end
    end
    $display("gate reset: tdm_state_buf checked for %0d cycles, %0d with an unknown control output",
             CHECK_CYCLES, unknown);
    $finish;
  end

endmodule
