// Survivor paths of one detection stage
//
// Every winner of the sorter names its parent rank and branch rank. We look the
// parent up in the stage's parent list, copy its history and pending u, and
// write the branch's PAM index into history slot STAGE-1. At K=16 a winner's
// parent can be in either half, so the parent list arrives one clock ahead of
// the winners and both halves are held here until the second half has left.
module ank_paths
  import ank_pkg::*;
#(
    parameter int unsigned STAGE   = 1,
    parameter int unsigned N_ANT   = 4,
    parameter int unsigned QAM_MAX = 3,
    parameter int unsigned KMAX    = 16
) (
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    input  logic                                        i_parent_valid,
    input  logic                                        i_parent_half,
    input  list_t                                       i_parent_list,
    input  logic  [LANES-1:0][B_MAX-1:0][PAM_IDX_W-1:0] i_parent_sym,
    input  logic                                        i_valid,
    input  logic                                        i_half,
    input  cand_t [LANES-1:0]                           i_win,
    output logic                                        o_valid,
    output logic                                        o_half,
    output list_t                                       o_list
);

  typedef logic [LANES-1:0][B_MAX-1:0][PAM_IDX_W-1:0] sym_table_t;

  if (STAGE < 1 || STAGE > 2 * N_ANT) begin : g_bad_config
    $error("ank_paths: STAGE beyond the build's layers");
  end

  // Parent table, ranks 0..7 and 8..15
  list_t      lower_list_r;
  sym_table_t lower_sym_r;
  list_t      upper_list;
  sym_table_t upper_sym;

  always_ff @(posedge i_clk) begin
    if (i_parent_valid && !i_parent_half) begin
      lower_list_r <= i_parent_list;
      lower_sym_r  <= i_parent_sym;
    end
  end

  if (KMAX > LANES) begin : g_upper
    list_t      upper_list_r;
    sym_table_t upper_sym_r;

    always_ff @(posedge i_clk) begin
      if (i_parent_valid && i_parent_half) begin
        upper_list_r <= i_parent_list;
        upper_sym_r  <= i_parent_sym;
      end
    end

    // The first half's winners see the second parent half as it arrives
    assign upper_list = i_half ? upper_list_r : i_parent_list;
    assign upper_sym  = i_half ? upper_sym_r : i_parent_sym;
  end else begin : g_no_upper
    assign upper_list = lower_list_r;
    assign upper_sym  = lower_sym_r;
  end

  // New list
  list_t list_nxt;

  always_comb begin
    for (int unsigned l = 0; l < LANES; l++) begin
      logic        [           2:0]                lane;
      logic        [           2:0]                branch;
      logic        [LAYERS_MAX-1:0][PAM_IDX_W-1:0] hist;
      logic signed [       U_W-1:0]                u_pend;
      logic        [ PAM_IDX_W-1:0]                sym;
      lane   = i_win[l].parent[2:0] & 3'(list_lanes(KMAX) - 1);
      branch = i_win[l].branch;
      if (KMAX > LANES && i_win[l].parent[3]) begin
        hist   = upper_list[lane].hist;
        u_pend = upper_list[lane].u_pend;
        sym    = (branch < 3'(B_MAX)) ? upper_sym[lane][branch] : '0;
      end else begin
        hist   = lower_list_r[lane].hist;
        u_pend = lower_list_r[lane].u_pend;
        sym    = (branch < 3'(B_MAX)) ? lower_sym_r[lane][branch] : '0;
      end
      hist[STAGE-1] = sym;

      list_nxt[l]   = '0;
      if (i_win[l].valid) begin
        list_nxt[l].valid  = 1'b1;
        list_nxt[l].ped    = i_win[l].ped;
        list_nxt[l].hist   = hist;
        list_nxt[l].u_pend = u_pend;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
      o_half  <= 1'b0;
    end else begin
      o_valid <= i_valid;
      o_half  <= i_half;
    end
  end

  always_ff @(posedge i_clk) begin
    o_list <= list_limit(list_nxt, N_ANT, QAM_MAX, KMAX);
  end

`ifndef SYNTHESIS
  function automatic logic winners_legal(cand_t [LANES-1:0] win);
    for (int unsigned l = 0; l < LANES; l++) begin
      if (win[l].valid && (win[l].branch >= 3'(B_MAX) || (KMAX <= LANES && win[l].parent[3]))) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  logic parent_lead_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      parent_lead_r <= 1'b0;
    end else begin
      parent_lead_r <= i_parent_valid && !i_parent_half;
    end
  end

  // Each winner beat follows its parent beat by one clock
  a_parent_lead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && !i_half |-> parent_lead_r);

  a_winners_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> winners_legal(i_win));
`endif

endmodule
