// Delay lines of the a priori LLRs, from the rotator to the layer stages and the LLR unit
//
// Nothing stalls behind the rotator, so every consumer sees a vector at a fixed
// offset from the rotator's output. Each line is a RAM written every clock out
// of reset at a free-running slot counter and read its offset earlier, which
// also gives both clocks of a K=16 vector the same priors. A pair's line holds
// its row's I and Q priors and is read in time for the pair's first stage, and
// the Q priors then ride flops through one more stage. The LLR unit's line
// holds every stream in stream order. Only the build's bits per dimension are
// stored.
module ank_prior_line
  import ank_pkg::*;
#(
    parameter int unsigned N_ANT   = 4,
    parameter int unsigned QAM_MAX = 3,
    parameter int unsigned KMAX    = 16
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Rows, streams and bits beyond the build are not stored
    input  prior_row_t [   ANT_MAX-1:0] i_rows,
    input  llr_vec_t                    i_streams,
    /* verilator lint_on UNUSEDSIGNAL */
    output prior_dim_t [LAYERS_MAX-1:0] o_stage,
    output llr_vec_t                    o_llr
);

  localparam int unsigned STAGE_LAT = layer_lat(KMAX);
  localparam int unsigned BITS = QAM_MAX + 1;
  localparam int unsigned DIM_W = BITS * LLR_W;
  localparam int unsigned ROW_W = 2 * DIM_W;
  localparam int unsigned STREAMS_LINE_W = N_ANT * ROW_W;
  localparam int unsigned LLR_OFFSET = 2 * N_ANT * STAGE_LAT;

  // A line is the least power of two at or above its offset, so the write of a
  // clock never meets the read of the entry it replaces
  function automatic int unsigned line_depth(int unsigned offset);
    return 1 << $clog2(offset);
  endfunction

  localparam int unsigned SLOT_COUNT_W = $clog2(line_depth(LLR_OFFSET));

  function automatic logic [DIM_W-1:0] pack_dim(prior_dim_t dim);
    logic [DIM_W-1:0] word;
    for (int b = 0; b < BITS; b++) begin
      word[b*LLR_W+:LLR_W] = dim[b];
    end
    return word;
  endfunction

  function automatic prior_dim_t unpack_dim(logic [DIM_W-1:0] word);
    prior_dim_t dim;
    dim = '0;
    for (int b = 0; b < BITS; b++) begin
      dim[b] = word[b*LLR_W+:LLR_W];
    end
    return dim;
  endfunction

  // Slot counter
  logic [SLOT_COUNT_W-1:0] slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r <= '0;
    end else begin
      slot_r <= slot_r + 1'b1;
    end
  end

  // Pair lines
  prior_dim_t [LAYERS_MAX-1:0]            stage;
  logic       [     N_ANT-1:0][DIM_W-1:0] pair_q;

  assign stage[0]  = unpack_dim(pack_dim(i_rows[0].i));
  assign pair_q[0] = pack_dim(i_rows[0].q);

  for (genvar pair = 1; pair < N_ANT; pair++) begin : g_pair_line
    localparam int unsigned OFFSET = 2 * pair * STAGE_LAT;
    localparam int unsigned DEPTH = line_depth(OFFSET);
    localparam int unsigned ADDR_W = $clog2(DEPTH);

    logic [ADDR_W-1:0] read_addr;
    logic [ ROW_W-1:0] row_out;

    assign read_addr = ADDR_W'(slot_r - SLOT_COUNT_W'(OFFSET - 1));

    ank_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(ROW_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_we   (i_rst_n),
        .i_waddr(slot_r[ADDR_W-1:0]),
        .i_wdata({pack_dim(i_rows[pair].q), pack_dim(i_rows[pair].i)}),
        .i_re   (i_rst_n),
        .i_raddr(read_addr),
        .o_rdata(row_out)
    );

    assign stage[2*pair] = unpack_dim(row_out[DIM_W-1:0]);
    assign pair_q[pair]  = row_out[ROW_W-1:DIM_W];
  end

  // Q priors one stage behind
  // A second RAM per pair would be as deep as the first, and one stage of one
  // dimension in flops costs less at every build size.
  for (genvar pair = 0; pair < N_ANT; pair++) begin : g_q_delay
    logic [STAGE_LAT-1:0][DIM_W-1:0] q_delay_r;

    always_ff @(posedge i_clk) begin
      q_delay_r[0] <= pair_q[pair];
      for (int step = 1; step < STAGE_LAT; step++) begin
        q_delay_r[step] <= q_delay_r[step-1];
      end
    end

    assign stage[2*pair+1] = unpack_dim(q_delay_r[STAGE_LAT-1]);
  end

  for (genvar s = 2 * N_ANT; s < LAYERS_MAX; s++) begin : g_absent
    assign stage[s] = '0;
  end

  assign o_stage = stage;

  // Stream line of the LLR unit
  localparam int unsigned LLR_DEPTH = line_depth(LLR_OFFSET);

  logic [STREAMS_LINE_W-1:0] streams_in;
  logic [STREAMS_LINE_W-1:0] streams_out;

  always_comb begin
    for (int stream = 0; stream < N_ANT; stream++) begin
      streams_in[stream*ROW_W+:ROW_W] = {
        pack_dim(i_streams.llr_q[stream]), pack_dim(i_streams.llr_i[stream])
      };
    end
  end

  ank_ram_1r1w #(
      .DEPTH(LLR_DEPTH),
      .WIDTH(STREAMS_LINE_W)
  ) u_llr_ram (
      .i_clk  (i_clk),
      .i_we   (i_rst_n),
      .i_waddr(slot_r),
      .i_wdata(streams_in),
      .i_re   (i_rst_n),
      .i_raddr(slot_r - SLOT_COUNT_W'(LLR_OFFSET - 1)),
      .o_rdata(streams_out)
  );

  always_comb begin
    o_llr = '0;
    for (int stream = 0; stream < N_ANT; stream++) begin
      o_llr.llr_i[stream] = unpack_dim(streams_out[stream*ROW_W+:DIM_W]);
      o_llr.llr_q[stream] = unpack_dim(streams_out[stream*ROW_W+DIM_W+:DIM_W]);
    end
  end

endmodule
