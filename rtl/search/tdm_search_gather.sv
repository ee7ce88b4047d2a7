// Survivor gather and stage output

module tdm_search_gather #(
  parameter int unsigned LEVEL = 0,
  parameter int unsigned M_MAX = tdm_pkg::MAX_M,
  parameter int unsigned RES_DEPTH = 8,
  localparam int unsigned INDEX_W = (M_MAX > 1) ? $clog2(M_MAX) : 1,
  localparam int unsigned RANK_W = tdm_search_pkg::RANK_W,
  localparam int unsigned POS_W = $clog2(M_MAX * tdm_pkg::MAX_CHILDREN),
  localparam int unsigned CAND_W = $clog2(M_MAX * tdm_pkg::MAX_CHILDREN + 1),
  localparam int unsigned ELEM_W = 1 + tdm_pkg::MET_W + POS_W + INDEX_W + RANK_W,
  localparam int unsigned X0_W = tdm_search_pkg::X0_W,
  localparam int unsigned COUNT_W = $clog2(RES_DEPTH + 1)
) (
  input  logic                               clk,
  input  logic                               rst_n,
  input  logic                               list_valid,
  output logic                               list_ready,
  input  logic [M_MAX-1:0][ELEM_W-1:0]       list_elems,
  input  logic                               parents_valid,
  output logic                               parents_ready,
  input  logic signed [M_MAX-1:0][X0_W-1:0]  parents_x0,
  input  logic [M_MAX-1:0]                   parents_dir,
  input  logic [CAND_W-1:0]                  parents_evaluated,
  input  logic                               parents_cut,
  input  logic [tdm_pkg::M_W-1:0]            parents_m,
  input  logic                               ctx_valid,
  output logic                               ctx_ready,
  input  logic                               ctx_work,
  input  logic                               ctx_holds_bank,
  input  logic                               ctx_root,
  input  tdm_search_pkg::stage_tok_t         ctx_tok,
  output logic                               out_valid,
  input  logic                               out_ready,
  output tdm_search_pkg::stage_tok_t         out_tok,
  output logic                               out_holds_bank,
  output logic                               head_load,
  output logic [COUNT_W-1:0]                 result_count,
  output logic [COUNT_W-1:0]                 parents_count
);

  import tdm_pkg::*;
  import tdm_search_pkg::*;

  typedef logic [M_MAX-1:0][ELEM_W-1:0] list_t;

  typedef struct packed {
    logic signed [M_MAX-1:0][X0_W-1:0] x0;
    logic [M_MAX-1:0] dir;
    logic [CAND_W-1:0] evaluated;
    logic cut;
    logic [M_W-1:0] m;
  } gather_t;

  // Final lists and the parent data of each RE, in RE order
  logic result_valid;
  list_t result;
  logic gather_valid;
  gather_t gather_in;
  gather_t gather_info;

  tdm_fifo #(
    .T(list_t),
    .DEPTH(RES_DEPTH)
  ) u_result (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(list_valid),
    .in_ready(list_ready),
    .in_data(list_elems),
    .out_valid(result_valid),
    .out_ready(head_load),
    .out_data(result),
    .count(result_count)
  );

  assign gather_in.x0 = parents_x0;
  assign gather_in.dir = parents_dir;
  assign gather_in.evaluated = parents_evaluated;
  assign gather_in.cut = parents_cut;
  assign gather_in.m = parents_m;

  tdm_fifo #(
    .T(gather_t),
    .DEPTH(RES_DEPTH)
  ) u_gather (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(parents_valid),
    .in_ready(parents_ready),
    .in_data(gather_in),
    .out_valid(gather_valid),
    .out_ready(head_load),
    .out_data(gather_info),
    .count(parents_count)
  );

  // Head register of both queues. The queue heads are read through wide selects, so the
  // parent select behind them starts from this register to keep the output path short.
  logic head_valid;
  logic head_take;
  list_t head_list;
  gather_t head_info;

  assign head_load = result_valid && gather_valid && (!head_valid || head_take);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_valid <= 1'b0;
    end else if (head_load) begin
      head_valid <= 1'b1;
    end else if (head_take) begin
      head_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (head_load) begin
      head_list <= result;
      head_info <= gather_info;
    end
  end

  // Gather the survivors from the parent list
  logic gather_go;
  logic out_free;
  logic [M_W-1:0] kept;
  stage_tok_t gathered;

  assign out_free = !out_valid || out_ready;
  assign gather_go = ctx_valid && out_free && (!ctx_work || head_valid);
  assign head_take = gather_go && ctx_work;
  assign ctx_ready = gather_go;
  assign kept = (CAND_W'(head_info.m) > head_info.evaluated) ? M_W'(head_info.evaluated)
                                                             : head_info.m;

  always_comb begin
    logic [INDEX_W-1:0] parent;
    logic [RANK_W-1:0] rank;
    rank = '0;
    parent = '0;
    gathered = ctx_tok;
    if (ctx_work) begin
      gathered.count = kept;
      gathered.flags.watchdog = ctx_tok.flags.watchdog || head_info.cut;
      for (int unsigned entry = 0; entry < MAX_M; entry++) begin
        gathered.metric[entry] = '0;
        gathered.sym[entry] = '0;
        rank = '0;
        parent = '0;
        if (entry < M_MAX && M_W'(entry) < kept) begin
          rank = head_list[entry][RANK_W-1:0];
          parent = head_list[entry][RANK_W+:INDEX_W];
          gathered.metric[entry] = head_list[entry][RANK_W+INDEX_W+POS_W+:MET_W];
          for (int unsigned level = LEVEL + 1; level < NUM_LEVELS; level++) begin
            gathered.sym[entry][level] = ctx_root ? '0 : ctx_tok.sym[parent][level];
          end
          gathered.sym[entry][LEVEL] = child_symbol($signed(head_info.x0[parent]), rank,
                                                    head_info.dir[parent]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (out_free) begin
      out_valid <= gather_go;
    end
  end

  always_ff @(posedge clk) begin
    if (gather_go) begin
      out_tok <= gathered;
      out_holds_bank <= ctx_holds_bank;
    end
  end

endmodule
