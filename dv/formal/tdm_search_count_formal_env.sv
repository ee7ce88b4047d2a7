// Child count abstraction for the search proofs

module tdm_search_count_formal_env #(
  parameter int unsigned M_MAX = 2,
  parameter int unsigned ROWS = 8
) (
  input logic [M_MAX-1:0][ROWS-1:1]  above,
  input logic [2:0][tdm_pkg::M_W-1:0] children
);

  // The threshold compare is cut, so keep its result inside the children of the parent
  always_comb begin
    for (int unsigned index = 0; index < M_MAX; index++) begin
      for (int unsigned k = 1; k < ROWS; k++) begin
        if (above[index][k]) begin
          assume (k < 32'(children[2]));
        end
      end
    end
  end

endmodule

bind tdm_search_count tdm_search_count_formal_env #(
  .M_MAX(M_MAX),
  .ROWS(ROWS)
) u_formal_env (
  .above(above),
  .children(children)
);
