// Sorting networks of every size as the metric unit drives them, branch b of a path at rank b
module sortnet_ranked
  import ank_pkg::*;
(
    input  logic                   i_clk,
    input  cand_t [4:0][B_MAX-1:0] i_cand,
    output cand_t [4:0][B_MAX-1:0] o_cand
);

  localparam int unsigned COUNTS[5] = '{1, 2, 3, 4, 6};

  for (genvar k = 0; k < 5; k++) begin : g_size
    localparam int unsigned C = COUNTS[k];

    cand_t [C-1:0] ranked;

    always_comb begin
      for (int b = 0; b < C; b++) begin
        ranked[b]        = i_cand[k][b];
        ranked[b].branch = 3'(b);
      end
    end

    ank_sortnet #(
        .COUNT(C),
        .LAT  (SORTNET_LAT)
    ) u_net (
        .i_clk (i_clk),
        .i_cand(ranked),
        .o_cand(o_cand[k][C-1:0])
    );

    if (C < B_MAX) begin : g_unused
      assign o_cand[k][B_MAX-1:C] = '0;
    end
  end

endmodule
