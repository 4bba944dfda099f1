// Proof harness of ank_prior_line: every output against its input exactly its offset earlier
/* verilator lint_off PROCASSINIT */
// The harness starts from its declared values, the design under proof does not
//
// Beside the properties, the harness states where the watched priors are at
// each age (the slot counter, the RAM entry until its read, each Q delay flop),
// which makes the proof inductive in a few steps. Those statements name the
// lines' flops and, for a line over 4,096 bits, its one register-file tile.
module fv_prior_line
  import ank_pkg::*;
#(
    parameter int unsigned N_ANT   = 2,
    parameter int unsigned QAM_MAX = 0,
    parameter int unsigned KMAX    = 4
) (
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic                     i_mark,
    input prior_row_t [ANT_MAX-1:0] i_rows,
    input llr_vec_t                 i_streams
);

  localparam int unsigned STAGE_LAT = layer_lat(KMAX);
  localparam int unsigned LLR_OFFSET = 2 * N_ANT * STAGE_LAT;
  localparam int unsigned AGE_W = $clog2(LLR_OFFSET + 1);
  localparam int unsigned SLOT_BITS = $clog2(LLR_OFFSET);
  localparam int unsigned BITS = QAM_MAX + 1;
  localparam int unsigned DIM_W = BITS * LLR_W;
  localparam int unsigned ROW_W = 2 * DIM_W;
  localparam int unsigned STREAMS_LINE_W = N_ANT * ROW_W;

  // Reset in the first clock
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end

  prior_dim_t [LAYERS_MAX-1:0] stage;
  llr_vec_t                    llr;

  ank_prior_line #(
      .N_ANT  (N_ANT),
      .QAM_MAX(QAM_MAX),
      .KMAX   (KMAX)
  ) u_dut (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rows   (i_rows),
      .i_streams(i_streams),
      .o_stage  (stage),
      .o_llr    (llr)
  );

  function automatic prior_dim_t kept(prior_dim_t dim);
    prior_dim_t cut;
    cut = '0;
    for (int b = 0; b < int'(BITS); b++) begin
      cut[b] = dim[b];
    end
    return cut;
  endfunction

  function automatic llr_vec_t kept_streams(llr_vec_t vec);
    llr_vec_t cut;
    cut = '0;
    for (int j = 0; j < N_ANT; j++) begin
      cut.llr_i[j] = kept(vec.llr_i[j]);
      cut.llr_q[j] = kept(vec.llr_q[j]);
    end
    return cut;
  endfunction

  // The bits of one dimension as a line stores them
  function automatic logic [DIM_W-1:0] stored(prior_dim_t dim);
    logic [$bits(prior_dim_t)-1:0] flat;
    flat = dim;
    return flat[DIM_W-1:0];
  endfunction

  // One watched clock, chosen by i_mark: its priors and slot are held and
  // followed to every output. A reset ends the watch, because it restarts the
  // slots.
  logic                       watching_r;
  logic       [    AGE_W-1:0] age_r;
  prior_row_t [    N_ANT-1:0] rows_r;
  llr_vec_t                   streams_r;
  logic       [SLOT_BITS-1:0] mark_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watching_r <= 1'b0;
      age_r      <= '0;
    end else if (!watching_r) begin
      watching_r <= i_mark;
      age_r      <= AGE_W'(1);
    end else if (age_r == AGE_W'(LLR_OFFSET)) begin
      watching_r <= 1'b0;
    end else begin
      age_r <= age_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!watching_r) begin
      rows_r      <= i_rows[N_ANT-1:0];
      streams_r   <= i_streams;
      mark_slot_r <= u_dut.slot_r;
    end
  end

  // The watched priors at each offset
  always_comb begin
    if (started_r && watching_r) begin
      assert ((age_r != '0) && (age_r <= AGE_W'(LLR_OFFSET)));
      for (int s = 1; s < 2 * N_ANT; s++) begin
        if (age_r == AGE_W'(s * STAGE_LAT)) begin
          assert (stage[s] == kept((s % 2 == 0) ? rows_r[s/2].i : rows_r[s/2].q));
        end
      end
      if (age_r == AGE_W'(LLR_OFFSET)) begin
        assert (llr == kept_streams(streams_r));
      end
    end
  end

  // Stage 1 without delay, and nothing beyond the build
  always_comb begin
    if (started_r) begin
      assert (stage[0] == kept(i_rows[0].i));
      for (int s = 2 * N_ANT; s < LAYERS_MAX; s++) begin
        assert (stage[s] == '0);
      end
      for (int s = 0; s < 2 * N_ANT; s++) begin
        assert (stage[s] == kept(stage[s]));
      end
      assert (llr == kept_streams(llr));
    end
  end

  // Where the watched priors are at each age: the slot counter and pair 1's Q delay
  always_comb begin
    if (started_r && watching_r) begin
      assert (u_dut.slot_r == mark_slot_r + SLOT_BITS'(age_r));
      for (int step = 0; step < STAGE_LAT; step++) begin
        if (age_r == AGE_W'(step + 1)) begin
          assert (u_dut.g_q_delay[0].q_delay_r[step] == stored(rows_r[0].q));
        end
      end
    end
  end

  // The entry of each pair line until its read, then its Q delay
  for (genvar pair = 1; pair < N_ANT; pair++) begin : g_pair_watch
    localparam int unsigned OFFSET = 2 * pair * STAGE_LAT;
    localparam int unsigned ADDR_W = $clog2(OFFSET);

    always_comb begin
      if (started_r && watching_r) begin
        if (age_r < AGE_W'(OFFSET)) begin
          assert (u_dut.g_pair_line[pair].u_ram.g_flops.mem[mark_slot_r[ADDR_W-1:0]] ==
                  {stored(rows_r[pair].q), stored(rows_r[pair].i)});
        end
        if (age_r == AGE_W'(OFFSET)) begin
          assert (u_dut.pair_q[pair] == stored(rows_r[pair].q));
        end
        for (int step = 0; step < STAGE_LAT; step++) begin
          if (age_r == AGE_W'(OFFSET + step + 1)) begin
            assert (u_dut.g_q_delay[pair].q_delay_r[step] == stored(rows_r[pair].q));
          end
        end
      end
    end
  end

  // The entry of the LLR unit's line until its read
  logic [STREAMS_LINE_W-1:0] streams_stored;

  always_comb begin
    for (int j = 0; j < N_ANT; j++) begin
      streams_stored[j*ROW_W+:ROW_W] = {stored(streams_r.llr_q[j]), stored(streams_r.llr_i[j])};
    end
  end

  if (STREAMS_LINE_W * (1 << SLOT_BITS) <= 4096) begin : g_llr_flops
    always_comb begin
      if (started_r && watching_r && (age_r < AGE_W'(LLR_OFFSET))) begin
        assert (u_dut.u_llr_ram.g_flops.mem[mark_slot_r] == streams_stored);
      end
    end
  end else begin : g_llr_tile
    always_comb begin
      if (started_r && watching_r && (age_r < AGE_W'(LLR_OFFSET))) begin
        assert (u_dut.u_llr_ram.g_macros.g_row[0].g_col[0].u_macro.g_128x64.u_regfile.mem[
                mark_slot_r][STREAMS_LINE_W-1:0] == streams_stored);
      end
    end
  end

endmodule
/* verilator lint_on PROCASSINIT */
