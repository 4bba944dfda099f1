// H intake: framing, column scaling and per-tone block-floating-point normalization.
//
// Beats are framed by count and scaled as they arrive, two columns per beat,
// by the stream's COL_SCALE. The last beat of a tone completes the matrix,
// and we take the tone exponent from the OR of all magnitudes with the MMSE
// extension entries, then shift and round every value into 16 bits. The whole
// pipe advances together when the output register is free or taken.
module ank_ingest_h
  import ank_pkg::*;
#(
    parameter int unsigned N_ANT = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic                        i_h_tvalid,
    output logic                        o_h_tready,
    input  logic [h_tdata_w(N_ANT)-1:0] i_h_tdata,
    input  logic [       H_TUSER_W-1:0] i_h_tuser,
    input  logic                        i_h_tlast,

    input  logic     i_ctx_valid,
    input  ctx_der_t i_ctx,
    output logic     o_ctx_take,

    output logic    o_qrd_valid,
    input  logic    i_qrd_ready,
    output qrd_in_t o_qrd,

    output logic o_proto_err,
    output logic o_busy
);

  localparam int unsigned PORT_ANT = ant_w(N_ANT);
  localparam int unsigned BEATS = h_beats(N_ANT);
  localparam int unsigned HOLD_BEATS = BEATS - 1;
  localparam int unsigned SUB_W = (BEATS > 2) ? $clog2(BEATS) : 1;
  localparam int unsigned COLS_PER_BEAT = 2;
  localparam int unsigned PROD_W = 32;
  localparam int unsigned MAG_W = PROD_W + 2;
  localparam int unsigned LEAD_W = $clog2(MAG_W);
  localparam int unsigned SHIFT_W = PROD_W + 16;
  localparam int signed TONE_E_BASE = e_t_base(N_ANT);
  localparam int unsigned A_SHIFT = norm_top(N_ANT) + 3;
  localparam int unsigned X_SHIFT = norm_top(N_ANT) + 1;

  // Two columns a beat, so the port holds an even number of antennas
  if ((N_ANT < 2) || (N_ANT > ANT_MAX) || (BEATS * COLS_PER_BEAT != PORT_ANT)) begin : g_bad_size
    $error("ank_ingest_h: N_ANT %0d has no H beat layout", N_ANT);
  end

  typedef logic signed [PROD_W-1:0] prod_t;
  typedef prod_t [1:0] cprod_t;

  // Extension column scale as constant products
  function automatic logic [PROD_W-1:0] scale_unsigned(input logic [SQRT_N0_W-1:0] value,
                                                       input qam_e qam, input logic active);
    logic [PROD_W-1:0] wide;
    logic [PROD_W-1:0] scaled;
    wide   = PROD_W'(value);
    scaled = '0;
    if (active) begin
      unique case (qam)
        QAM4: scaled = wide * PROD_W'(COL_SCALE[0]);
        QAM16: scaled = wide * PROD_W'(COL_SCALE[1]);
        QAM64: scaled = wide * PROD_W'(COL_SCALE[2]);
        default: scaled = wide * PROD_W'(COL_SCALE[3]);
      endcase
    end
    return scaled;
  endfunction

  function automatic logic [PROD_W-1:0] magnitude(input prod_t value);
    return value[PROD_W-1] ? PROD_W'(-value) : PROD_W'(value);
  endfunction

  function automatic logic [LEAD_W-1:0] leading_one(input logic [MAG_W-1:0] value);
    leading_one = '0;
    for (int i = 0; i < MAG_W; i++) begin
      if (value[i]) begin
        leading_one = LEAD_W'(i);
      end
    end
  endfunction

  // rnd(A_raw, b - norm_top) with A_raw = 4 p, done as a shift to one extra bit and a
  // round. Bits above the low 17 of the shift are sign copies because b bounds the value.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic signed [IQ_W-1:0] normalize_a(input prod_t value,
                                                         input logic [LEAD_W-1:0] lead);
    logic signed [SHIFT_W-1:0] shifted;
    logic signed [     IQ_W:0] half_up;
    shifted = (SHIFT_W'(value) <<< A_SHIFT) >>> lead;
    half_up = (IQ_W + 1)'(shifted) + 17'sd1;
    return IQ_W'(half_up >>> 1);
  endfunction

  function automatic logic [IQ_W-1:0] normalize_x(input logic [PROD_W-1:0] value,
                                                  input logic [LEAD_W-1:0] lead);
    logic [SHIFT_W-1:0] shifted;
    logic [     IQ_W:0] half_up;
    shifted = (SHIFT_W'(value) << X_SHIFT) >> lead;
    half_up = (IQ_W + 1)'(shifted) + 17'd1;
    return IQ_W'(half_up >> 1);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Pipe advance
  logic out_valid_r;
  logic advance;

  assign advance = !out_valid_r || i_qrd_ready;

  // Framing
  logic                beat;
  logic                pad;
  logic [   SUB_W-1:0] sub;
  logic [  TONE_W-1:0] tone;
  logic                first;
  logic                last;
  logic                frame_busy;
  logic                start;
  logic [SYMBOL_W-1:0] unused_symbol;
  logic                unused_index_err;

  ank_frame #(
      .SUB_BEATS(BEATS),
      .SUB_W    (SUB_W),
      .INDEX_W  (H_TUSER_W)
  ) u_frame (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (i_h_tvalid),
      .o_ready     (o_h_tready),
      .i_index     (i_h_tuser),
      .i_last      (i_h_tlast),
      .i_ctx_valid (i_ctx_valid),
      .i_tones_m1  (i_ctx.cfg.tones_m1),
      .i_symbols_m1('0),
      .o_start     (start),
      .i_advance   (advance),
      .o_beat      (beat),
      .o_pad       (pad),
      .o_sub       (sub),
      .o_tone      (tone),
      .o_symbol    (unused_symbol),
      .o_first     (first),
      .o_last      (last),
      .o_index_err (unused_index_err),
      .o_proto_err (o_proto_err),
      .o_busy      (frame_busy)
  );

  assign o_ctx_take = start;

  // Packet context and bank
  ctx_der_t pkt_ctx_r;
  logic     pkt_bank_r;
  logic     next_bank_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pkt_ctx_r   <= '0;
      pkt_bank_r  <= 1'b0;
      next_bank_r <= 1'b0;
    end else if (start) begin
      pkt_ctx_r   <= i_ctx;
      pkt_bank_r  <= next_bank_r;
      next_bank_r <= !next_bank_r;
    end
  end

  // Beat stage
  typedef struct packed {
    logic [SUB_W-1:0]  sub;
    logic [TONE_W-1:0] tone;
    logic              first;
    logic              last;
    logic              bank;
    ctx_der_t          ctx;
  } beat_meta_t;

  localparam logic [SUB_W-1:0] LAST_SUB = SUB_W'(BEATS - 1);

  logic                                              s1_valid_r;
  beat_meta_t                                        s1_meta_r;
  cplx16_t    [        N_ANT-1:0][COLS_PER_BEAT-1:0] s1_data_r;
  cplx16_t    [        N_ANT-1:0][COLS_PER_BEAT-1:0] beat_data;
  logic       [COLS_PER_BEAT-1:0]                    s1_col_active;

  always_comb begin
    for (int r = 0; r < N_ANT; r++) begin
      for (int k = 0; k < COLS_PER_BEAT; k++) begin
        beat_data[r][k] = pad ? '0 : i_h_tdata[32*(k*PORT_ANT+r)+:32];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s1_meta_r  <= '0;
      s1_data_r  <= '0;
    end else if (advance) begin
      s1_valid_r <= beat;
      if (beat) begin
        s1_meta_r.sub <= sub;
        s1_meta_r.tone <= tone;
        s1_meta_r.first <= first;
        s1_meta_r.last <= last;
        s1_meta_r.bank <= start ? next_bank_r : pkt_bank_r;
        s1_meta_r.ctx <= start ? i_ctx : pkt_ctx_r;
        s1_data_r <= beat_data;
      end
    end
  end

  // Column and extension products
  logic                                              s2_valid_r;
  beat_meta_t                                        s2_meta_r;
  cprod_t     [        N_ANT-1:0][COLS_PER_BEAT-1:0] s2_prod_r;
  logic       [        N_ANT-1:0][       PROD_W-1:0] s2_ext_r;
  qam_e       [COLS_PER_BEAT-1:0]                    s1_col_qam;
  cprod_t     [        N_ANT-1:0][COLS_PER_BEAT-1:0] s1_prod;

  // A column at or above N_ANT never holds a stream, so its products are zero
  always_comb begin
    for (int k = 0; k < COLS_PER_BEAT; k++) begin
      int unsigned column;
      column = COLS_PER_BEAT * 32'(s1_meta_r.sub) + 32'(k);
      s1_col_active[k] = (column < 32'(s1_meta_r.ctx.cfg.nstreams)) && (column < N_ANT);
      s1_col_qam[k] = s1_meta_r.ctx.cfg.qam[ANT_IDX_W'(column)];
    end
  end

  // Column scale of every component
  for (genvar r = 0; r < N_ANT; r++) begin : g_scale_row
    for (genvar k = 0; k < COLS_PER_BEAT; k++) begin : g_scale_col
      ank_col_scale u_scale_re (
          .i_value  (s1_data_r[r][k].re),
          .i_qam    (s1_col_qam[k]),
          .o_product(s1_prod[r][k][0])
      );

      ank_col_scale u_scale_im (
          .i_value  (s1_data_r[r][k].im),
          .i_qam    (s1_col_qam[k]),
          .o_product(s1_prod[r][k][1])
      );
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
      s2_meta_r  <= '0;
      s2_prod_r  <= '0;
      s2_ext_r   <= '0;
    end else if (advance) begin
      s2_valid_r <= s1_valid_r;
      if (s1_valid_r) begin
        s2_meta_r <= s1_meta_r;
        for (int k = 0; k < COLS_PER_BEAT; k++) begin
          for (int r = 0; r < N_ANT; r++) begin
            s2_prod_r[r][k] <= s1_col_active[k] ? s1_prod[r][k] : '0;
          end
        end
        for (int j = 0; j < N_ANT; j++) begin
          s2_ext_r[j] <= scale_unsigned(s1_meta_r.ctx.sqrt_n0, s1_meta_r.ctx.cfg.qam[j],
                                        j < 32'(s1_meta_r.ctx.cfg.nstreams));
        end
      end
    end
  end

  // Tone assembly and exponent
  //
  // The beats before the last wait in the hold registers with the OR of their
  // magnitudes, and the last beat completes the matrix in the tone stage.
  logic [PROD_W-1:0] s2_or;
  logic [PROD_W-1:0] ext_or;

  always_comb begin
    s2_or  = '0;
    ext_or = '0;
    for (int r = 0; r < N_ANT; r++) begin
      for (int k = 0; k < COLS_PER_BEAT; k++) begin
        s2_or |= magnitude(s2_prod_r[r][k][0]) | magnitude(s2_prod_r[r][k][1]);
      end
    end
    for (int j = 0; j < N_ANT; j++) begin
      ext_or |= s2_ext_r[j];
    end
  end

  cprod_t     [HOLD_BEATS-1:0][ N_ANT-1:0][COLS_PER_BEAT-1:0] hold_prod_r;
  logic       [    PROD_W-1:0]                                hold_or_r;
  logic                                                       hold_first_r;
  logic                                                       s3_valid_r;
  beat_meta_t                                                 s3_meta_r;
  cprod_t     [     N_ANT-1:0][ N_ANT-1:0]                    s3_prod_r;
  logic       [     N_ANT-1:0][PROD_W-1:0]                    s3_ext_r;
  logic       [    LEAD_W-1:0]                                s3_lead_r;
  logic       [     MAG_W-1:0]                                tone_or;
  logic                                                       s2_last_sub;

  assign s2_last_sub = (s2_meta_r.sub == LAST_SUB);
  assign tone_or = {hold_or_r | s2_or, 2'b00} | MAG_W'(ext_or);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_prod_r <= '0;
      hold_or_r <= '0;
      hold_first_r <= 1'b0;
      s3_valid_r <= 1'b0;
      s3_meta_r <= '0;
      s3_prod_r <= '0;
      s3_ext_r <= '0;
      s3_lead_r <= '0;
    end else if (advance) begin
      s3_valid_r <= s2_valid_r && s2_last_sub;
      if (s2_valid_r && !s2_last_sub) begin
        for (int b = 0; b < HOLD_BEATS; b++) begin
          if (32'(s2_meta_r.sub) == b) begin
            hold_prod_r[b] <= s2_prod_r;
          end
        end
        hold_or_r <= (s2_meta_r.sub == '0) ? s2_or : (hold_or_r | s2_or);
        if (s2_meta_r.sub == '0) begin
          hold_first_r <= s2_meta_r.first;
        end
      end
      if (s2_valid_r && s2_last_sub) begin
        s3_meta_r <= s2_meta_r;
        s3_meta_r.first <= hold_first_r;
        for (int r = 0; r < N_ANT; r++) begin
          for (int c = 0; c < N_ANT; c++) begin
            s3_prod_r[r][c] <= (c < COLS_PER_BEAT * HOLD_BEATS) ?
                hold_prod_r[c/COLS_PER_BEAT][r][c%COLS_PER_BEAT] :
                s2_prod_r[r][c%COLS_PER_BEAT];
          end
        end
        s3_ext_r  <= s2_ext_r;
        s3_lead_r <= leading_one(tone_or);
      end
    end
  end

  // Normalized matrix into the QRD
  cplx16_t     [ N_ANT-1:0][N_ANT-1:0] out_h_r;
  logic        [ N_ANT-1:0][ IQ_W-1:0] out_ext_r;
  logic signed [ EXP_W-1:0]            out_e_t_r;
  logic        [TONE_W-1:0]            out_tone_r;
  logic                                out_first_r;
  logic                                out_last_r;
  logic                                out_bank_r;
  ctx_der_t                            out_ctx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      out_h_r <= '0;
      out_ext_r <= '0;
      out_e_t_r <= '0;
      out_tone_r <= '0;
      out_first_r <= 1'b0;
      out_last_r <= 1'b0;
      out_bank_r <= 1'b0;
      out_ctx_r <= '0;
    end else if (advance) begin
      out_valid_r <= s3_valid_r;
      if (s3_valid_r) begin
        for (int r = 0; r < N_ANT; r++) begin
          for (int c = 0; c < N_ANT; c++) begin
            out_h_r[r][c].re <= normalize_a(s3_prod_r[r][c][0], s3_lead_r);
            out_h_r[r][c].im <= normalize_a(s3_prod_r[r][c][1], s3_lead_r);
          end
        end
        for (int j = 0; j < N_ANT; j++) begin
          out_ext_r[j] <= normalize_x(s3_ext_r[j], s3_lead_r);
        end
        out_e_t_r   <= EXP_W'(TONE_E_BASE - 32'(s3_lead_r));
        out_tone_r  <= s3_meta_r.tone;
        out_first_r <= s3_meta_r.first;
        out_last_r  <= s3_meta_r.last;
        out_bank_r  <= s3_meta_r.bank;
        out_ctx_r   <= s3_meta_r.ctx;
      end
    end
  end

  // Rows and columns of absent antennas read zero
  always_comb begin
    o_qrd       = '0;
    o_qrd.e_t   = out_e_t_r;
    o_qrd.tone  = out_tone_r;
    o_qrd.first = out_first_r;
    o_qrd.last  = out_last_r;
    o_qrd.bank  = out_bank_r;
    o_qrd.ctx   = out_ctx_r;
    for (int r = 0; r < N_ANT; r++) begin
      for (int c = 0; c < N_ANT; c++) begin
        o_qrd.h[r][c] = out_h_r[r][c];
      end
      o_qrd.ext[r] = out_ext_r[r];
    end
  end

  assign o_qrd_valid = out_valid_r;
  assign o_busy = frame_busy || s1_valid_r || s2_valid_r || s3_valid_r || out_valid_r;

`ifndef SYNTHESIS
  a_out_stable_while_stalled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_qrd_valid && !i_qrd_ready |=> o_qrd_valid && $stable(
      o_qrd
  ));

  a_first_is_tone_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_qrd_valid && o_qrd.first |-> o_qrd.tone == '0);

  a_magnitude_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   out_valid_r |-> (int'(o_qrd.e_t) >= E_T_MIN) && (int'(o_qrd.e_t) <= E_T_MAX));

  a_tone_stage_holds_last_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s3_valid_r |-> s3_meta_r.sub == LAST_SUB);

  // Beats of a tone arrive in order, so a tone's hold registers fill from beat 0
  a_beats_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   s1_valid_r && s2_valid_r && !s2_last_sub |->
                   s1_meta_r.sub == s2_meta_r.sub + SUB_W'(1));
`endif

endmodule
