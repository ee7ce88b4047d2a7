// Search cover points

module tdm_cover_search
  import tdm_pkg::*;
(
  input logic                    clk,
  input logic                    rst_n,
  input logic                    valid,
  input logic                    adaptive,
  input logic                    root,
  input logic [M_W-1:0]          survivors,
  input logic [M_W-1:0]          children,
  input logic [MAX_CHILDREN-1:1] best_above
);

  logic counted;
  logic [M_W-1:0] best_children;

  // Child count of the best survivor of an adaptive expansion
  assign counted = valid && adaptive && !root && survivors != '0;
  assign best_children = children - M_W'($countones(best_above));

  c_adaptive_fewer_children : cover property (@(posedge clk) disable iff (!rst_n)
    counted && best_above != '0);
  c_adaptive_one_child : cover property (@(posedge clk) disable iff (!rst_n)
    counted && children > M_W'(1) && best_children == M_W'(1));

endmodule

bind tdm_search_count tdm_cover_search u_cover_search (
  .clk        (clk),
  .rst_n      (rst_n),
  .valid      (valid[5]),
  .adaptive   (adaptive[2]),
  .root       (root[2]),
  .survivors  (survivors[2]),
  .children   (children[2]),
  .best_above (above[0])
);
