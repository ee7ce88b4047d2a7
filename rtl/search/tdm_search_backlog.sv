// Backlog watermark

module tdm_search_backlog
  import tdm_pkg::*;
#(
  localparam int unsigned COUNT_W = 16
) (
  input  logic                   clk,
  input  logic                   rst_n,
  input  logic                   start,
  input  logic                   start_first_of_job,
  input  logic                   start_first_of_prb,
  input  logic [INTERVAL_W-1:0]  re_interval,
  input  logic [WATERMARK_W-1:0] watermark,
  output logic                   tight,
  output logic                   tight_new
);

  localparam int unsigned ONE_CYCLE = 1 << INTERVAL_FRAC;

  logic [COUNT_W-1:0] released;
  logic [INTERVAL_W:0] phase;
  logic [COUNT_W-1:0] accepted;
  logic [COUNT_W-1:0] started;
  logic prb_tight;
  logic [INTERVAL_W-1:0] interval;
  logic [INTERVAL_W:0] phase_step;
  logic step;
  logic first_step;
  logic [COUNT_W-1:0] released_now;
  logic [COUNT_W-1:0] accepted_now;
  logic [COUNT_W-1:0] started_now;
  logic [COUNT_W-1:0] available;
  logic over;

  // An interval below one cycle counts as one cycle
  assign interval = (re_interval < INTERVAL_W'(ONE_CYCLE)) ? INTERVAL_W'(ONE_CYCLE) : re_interval;
  assign phase_step = phase + (INTERVAL_W + 1)'(ONE_CYCLE);
  assign step = phase_step >= (INTERVAL_W + 1)'(interval);
  assign first_step = (interval == INTERVAL_W'(ONE_CYCLE));

  // Counts seen by an RE that starts in this cycle. The first RE of a job restarts them.
  assign released_now = start_first_of_job ? COUNT_W'(1) : released;
  assign started_now = start_first_of_job ? '0 : started;
  assign accepted_now = (start_first_of_job ? '0 : accepted)
                      + (start_first_of_prb ? COUNT_W'(RE_PER_PRB) : '0);
  assign available = (released_now < accepted_now) ? released_now : accepted_now;
  assign over = ({1'b0, available} > {1'b0, started_now} + (COUNT_W + 1)'(watermark));

  assign tight = start && ((prb_tight && !start_first_of_prb && !start_first_of_job) || over);
  assign tight_new = start && over && !(prb_tight && !start_first_of_prb && !start_first_of_job);

  // Schedule, accepted and started counts of the running job
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      released <= '0;
      phase <= '0;
      accepted <= '0;
      started <= '0;
      prb_tight <= 1'b0;
    end else begin
      if (start && start_first_of_job) begin
        phase <= first_step ? (INTERVAL_W + 1)'(ONE_CYCLE) - (INTERVAL_W + 1)'(interval)
                            : (INTERVAL_W + 1)'(ONE_CYCLE);
        released <= COUNT_W'(1) + COUNT_W'(first_step);
      end else begin
        phase <= step ? phase_step - (INTERVAL_W + 1)'(interval) : phase_step;
        if (step && (released != '1)) begin
          released <= released + 1'b1;
        end
      end
      if (start) begin
        accepted <= accepted_now;
        started <= started_now + 1'b1;
        prb_tight <= tight;
      end
    end
  end

endmodule
