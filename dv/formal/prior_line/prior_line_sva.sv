// Delay properties of ank_prior_line for simulation, bound into it
/* verilator lint_off PROCASSINIT */
// The checker's history pointer and reset count start from their declared values
module prior_line_sva
  import ank_pkg::*;
#(
    parameter int unsigned N_ANT   = 4,
    parameter int unsigned QAM_MAX = 3,
    parameter int unsigned KMAX    = 16
) (
    input logic                        i_clk,
    input logic                        i_rst_n,
    input prior_row_t [   ANT_MAX-1:0] i_rows,
    input llr_vec_t                    i_streams,
    input prior_dim_t [LAYERS_MAX-1:0] i_stage,
    input llr_vec_t                    i_llr
);

  localparam int unsigned STAGE_LAT = layer_lat(KMAX);
  localparam int unsigned LLR_OFFSET = 2 * N_ANT * STAGE_LAT;
  localparam int unsigned HISTORY = 1 << $clog2(LLR_OFFSET + 1);
  localparam int unsigned POINTER_W = $clog2(HISTORY);

  typedef struct packed {
    prior_dim_t [LAYERS_MAX-1:0] stage;
    llr_vec_t                    llr;
  } entry_t;

  function automatic prior_dim_t cut(prior_dim_t dim);
    prior_dim_t kept;
    kept = '0;
    for (int b = 0; b <= int'(QAM_MAX); b++) begin
      kept[b] = dim[b];
    end
    return kept;
  endfunction

  // What each output must show once its offset has passed. In a top-level
  // bench the rotator's prior registers hold unknown values until its first
  // vector, and those clocks are not checked.
  entry_t arriving;

  always_comb begin
    arriving = '0;
    for (int pair = 0; pair < N_ANT; pair++) begin
      arriving.stage[2*pair]   = cut(i_rows[pair].i);
      arriving.stage[2*pair+1] = cut(i_rows[pair].q);
      arriving.llr.llr_i[pair] = cut(i_streams.llr_i[pair]);
      arriving.llr.llr_q[pair] = cut(i_streams.llr_q[pair]);
    end
  end

  // History by clock, and the clocks since the last reset clock. A clock in
  // reset restarts the slot counter, so an entry counts only when every clock
  // from its write up to its read ran out of reset.
  entry_t                      history        [HISTORY];
  logic        [POINTER_W-1:0] pointer_r = '0;
  int unsigned                 clean_r = 0;

  always_ff @(posedge i_clk) begin
    history[pointer_r] <= arriving;
    pointer_r          <= pointer_r + 1'b1;
    if (!i_rst_n) begin
      clean_r <= 0;
    end else if (clean_r < HISTORY) begin
      clean_r <= clean_r + 1;
    end
  end

  // Entries due at the outputs in this clock
  prior_dim_t [LAYERS_MAX-1:0] due_stage;
  llr_vec_t                    due_llr;

  always_comb begin
    entry_t entry;
    for (int s = 0; s < LAYERS_MAX; s++) begin
      entry        = history[POINTER_W'(pointer_r-POINTER_W'(s*STAGE_LAT))];
      due_stage[s] = entry.stage[s];
    end
    entry   = history[POINTER_W'(pointer_r-POINTER_W'(LLR_OFFSET))];
    due_llr = entry.llr;
  end

  for (genvar s = 0; s < LAYERS_MAX; s++) begin : g_stage
    localparam int unsigned OFFSET = s * STAGE_LAT;

    if (s == 0) begin : g_direct
      a_stage_direct :
      assert property (@(posedge i_clk) $isunknown(arriving.stage[0]) || i_stage[0] == arriving.stage[0])
      else $error("prior_line: stage 1 priors differ from the rotator's");
    end else if (s < 2 * N_ANT) begin : g_delayed
      a_stage_delayed :
      assert property (@(posedge i_clk)
        (clean_r >= OFFSET) && !$isunknown(due_stage[s]) |-> (i_stage[s] == due_stage[s]))
      else
        $error("prior_line: stage %0d priors differ from those %0d clocks before", s + 1, OFFSET);
    end else begin : g_absent
      a_stage_absent :
      assert property (@(posedge i_clk) i_stage[s] == '0)
      else $error("prior_line: stage %0d beyond the build has priors", s + 1);
    end
  end

  a_llr_delayed :
  assert property (@(posedge i_clk)
    (clean_r >= LLR_OFFSET) && !$isunknown(due_llr) |-> (i_llr == due_llr))
  else $error("prior_line: LLR unit priors differ from those %0d clocks before", LLR_OFFSET);

endmodule
/* verilator lint_on PROCASSINIT */
