// Proof harness of ank_rstore bank ownership with free bank events and requests
/* verilator lint_off PROCASSINIT */
// The harness starts from its declared values, the design under proof does not
/* verilator lint_off UNUSEDSIGNAL */
// Outputs outside the properties are left open
module fv_rstore
  import ank_pkg::*;
#(
    parameter int unsigned N_ANT = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic     i_claim,
    input logic     i_claim_bank,
    input ctx_der_t i_claim_ctx,
    input logic     i_done,
    input logic     i_done_bank,
    input logic     i_take,
    input logic     i_take_bank,
    input logic     i_release,
    input logic     i_release_bank,

    input store_wr_t [ANT_MAX-1:0]              i_qh_wr,
    input cplx16_t   [ANT_MAX-1:0][ANT_MAX-1:0] i_qh_wdata,
    input store_wr_t [ANT_MAX-1:0]              i_r_wr,
    input r_slice_t  [ANT_MAX-1:0]              i_r_wdata,
    input store_wr_t                            i_meta_wr,
    input meta_t                                i_meta_wdata,
    input store_rd_t                            i_qh_rd,
    input store_rd_t [ANT_MAX-1:0]              i_r_rd,
    input store_wr_t                            i_code_wr,
    input logic      [KCODE_W-1:0]              i_code_wdata,
    input logic      [ KSEL_W-1:0]              i_done_cut,
    input store_rd_t                            i_code_rd,

    input logic              i_watch_bank,
    input logic [TONE_W-1:0] i_watch_tone,
    input logic [TONE_W-1:0] i_watch_code_tone
);

  localparam int unsigned BANKS = 2;
  localparam int unsigned TONES = 2;
  // Codes go four to a word, so two code words hold eight tones
  localparam int unsigned CODE_TONES = 8;
  localparam int unsigned CPLX_W = $bits(cplx16_t);

  cplx16_t     [ANT_MAX-1:0][ANT_MAX-1:0] qh_rdata;
  meta_t                                  meta_rdata;
  r_slice_t    [ANT_MAX-1:0]              r_rdata;
  logic        [KCODE_W-1:0]              code_rdata;
  bank_state_e [  BANKS-1:0]              state;
  ctx_der_t    [  BANKS-1:0]              bank_ctx;

  ank_rstore #(
      .N_ANT(N_ANT)
  ) u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_claim       (i_claim),
      .i_claim_bank  (i_claim_bank),
      .i_claim_ctx   (i_claim_ctx),
      .i_done        (i_done),
      .i_done_bank   (i_done_bank),
      .i_take        (i_take),
      .i_take_bank   (i_take_bank),
      .i_release     (i_release),
      .i_release_bank(i_release_bank),
      .i_qh_wr       (i_qh_wr),
      .i_qh_wdata    (i_qh_wdata),
      .i_r_wr        (i_r_wr),
      .i_r_wdata     (i_r_wdata),
      .i_meta_wr     (i_meta_wr),
      .i_meta_wdata  (i_meta_wdata),
      .i_qh_rd       (i_qh_rd),
      .o_qh_rdata    (qh_rdata),
      .o_meta_rdata  (meta_rdata),
      .i_r_rd        (i_r_rd),
      .o_r_rdata     (r_rdata),
      .i_code_wr     (i_code_wr),
      .i_code_wdata  (i_code_wdata),
      .i_done_cut    (i_done_cut),
      .i_code_rd     (i_code_rd),
      .o_code_rdata  (code_rdata),
      .o_bank_state  (state),
      .o_bank_ctx    (bank_ctx)
  );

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

  // Reader rules of the store ownership section
  always_comb begin
    for (int unsigned p = 0; p < ANT_MAX; p++) begin
      // A layer reads its R slice only from the bank its packet holds ACTIVE
      if (i_r_rd[p].re) begin
        assume (state[i_r_rd[p].bank] == BANK_ACTIVE);
      end
    end

    // The rotator reads Q^H and meta of an ACTIVE bank, or of a READY bank in
    // the clock its first vector takes it
    if (i_qh_rd.re) begin
      assume ((state[i_qh_rd.bank] == BANK_ACTIVE) ||
              ((state[i_qh_rd.bank] == BANK_READY) && i_take && (i_take_bank == i_qh_rd.bank)));
    end

    // The code look-ahead reads a READY or ACTIVE bank
    if (i_code_rd.re) begin
      assume ((state[i_code_rd.bank] == BANK_READY) || (state[i_code_rd.bank] == BANK_ACTIVE));
    end
  end

  // Reduced store: two tones per bank, as the stand-in RAMs hold
  always_comb begin
    for (int unsigned i = 0; i < ANT_MAX; i++) begin
      assume (32'(i_qh_wr[i].tone) < TONES);
      assume (32'(i_r_wr[i].tone) < TONES);
      assume (32'(i_r_rd[i].tone) < TONES);
    end
    assume (32'(i_meta_wr.tone) < TONES);
    assume (32'(i_qh_rd.tone) < TONES);
    assume (32'(i_code_wr.tone) < CODE_TONES);
    assume (32'(i_code_rd.tone) < CODE_TONES);
    assume (32'(i_watch_tone) < TONES);
    assume (32'(i_watch_code_tone) < CODE_TONES);
  end

  // The QRD writes the codes of a FILLING bank in tone order from tone 0
  logic [1:0][TONE_W-1:0] code_next_r;

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < BANKS; b++) begin
      if (!i_rst_n || (i_claim && (i_claim_bank == 1'(b)))) begin
        code_next_r[b] <= '0;
      end else if (i_code_wr.we && (i_code_wr.bank == 1'(b)) && (state[b] == BANK_FILLING)) begin
        code_next_r[b] <= code_next_r[b] + 1'b1;
      end
    end
  end

  always_comb begin
    if (i_rst_n && i_code_wr.we && (state[i_code_wr.bank] == BANK_FILLING)) begin
      assume (i_code_wr.tone == code_next_r[i_code_wr.bank]);
    end
  end

  // One bank and tone, chosen freely in the first clock, is watched
  logic              watch_bank_r;
  logic [TONE_W-1:0] watch_tone_r;
  logic [TONE_W-1:0] watch_code_tone_r;

  always_ff @(posedge i_clk) begin
    if (!started_r) begin
      watch_bank_r      <= i_watch_bank;
      watch_tone_r      <= i_watch_tone;
      watch_code_tone_r <= i_watch_code_tone;
    end
  end

  // State moves only FREE, FILLING, READY, ACTIVE and back to FREE
  function automatic bank_state_e successor(bank_state_e current);
    case (current)
      BANK_FREE:    return BANK_FILLING;
      BANK_FILLING: return BANK_READY;
      BANK_READY:   return BANK_ACTIVE;
      default:      return BANK_FREE;
    endcase
  endfunction

  bank_state_e [BANKS-1:0] state_prev_r;
  logic                    rst_n_prev_r;
  logic                    checking_r = 1'b0;

  always_ff @(posedge i_clk) begin
    state_prev_r <= state;
    rst_n_prev_r <= i_rst_n;
    checking_r   <= started_r;
  end

  always_comb begin
    if (checking_r) begin
      for (int unsigned b = 0; b < BANKS; b++) begin
        if (rst_n_prev_r) begin
          assert ((state[b] == state_prev_r[b]) || (state[b] == successor(state_prev_r[b])));
        end else begin
          assert (state[b] == BANK_FREE);
        end
      end
    end
  end

  // A RAM write lands only in a FILLING bank, never in one being read, and
  // never in the clock the RAM is asked for a read
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic in_reader_hands;
    logic qh_read;

    assign in_reader_hands = (state[b] == BANK_ACTIVE) ||
                             ((state[b] == BANK_READY) && i_take && (i_take_bank == 1'(b)));
    assign qh_read = i_qh_rd.re && (i_qh_rd.bank == 1'(b));

    for (genvar i = 0; i < N_ANT; i++) begin : g_slot
      logic qh_write;
      logic r_write;
      logic r_read;

      assign qh_write = u_dut.g_bank[b].g_qh[i].u_ram.i_en && u_dut.g_bank[b].g_qh[i].u_ram.i_we;
      assign r_write  = u_dut.g_bank[b].g_r[i].u_ram.i_en && u_dut.g_bank[b].g_r[i].u_ram.i_we;
      assign r_read   = i_r_rd[i].re && (i_r_rd[i].bank == 1'(b));

      always_comb begin
        if (started_r) begin
          if (qh_write) begin
            assert (state[b] == BANK_FILLING);
            assert (!in_reader_hands);
            assert (!qh_read);
          end
          if (r_write) begin
            assert (state[b] == BANK_FILLING);
            assert (!in_reader_hands);
            assert (!r_read);
          end
        end
      end
    end

    logic code_write;
    logic code_read;

    assign code_write = u_dut.g_code[b].u_ram.i_en && u_dut.g_code[b].u_ram.i_we;
    assign code_read  = i_code_rd.re && (i_code_rd.bank == 1'(b));

    always_comb begin
      if (started_r && code_write) begin
        assert (state[b] == BANK_FILLING);
        assert (!code_read);
      end
    end

    logic meta_write;

    assign meta_write = u_dut.g_bank[b].u_meta_ram.i_en && u_dut.g_bank[b].u_meta_ram.i_we;

    always_comb begin
      if (started_r && meta_write) begin
        assert (state[b] == BANK_FILLING);
        assert (!in_reader_hands);
        assert (!qh_read);
      end
    end
  end

  // Watched word: a read returns the last write accepted while the bank was FILLING
  //
  // Reads issued in a reset clock are not checked. The read bank register is
  // reset with the state, and the pipeline that asked drops the data anyway.
  logic watch_filling;

  assign watch_filling = i_rst_n && (state[watch_bank_r] == BANK_FILLING);

  function automatic logic watched(logic bank, logic [TONE_W-1:0] tone);
    return (bank == watch_bank_r) && (tone == watch_tone_r);
  endfunction

  // The meta word keeps ant_w(N_ANT) perm entries of meta_perm_bits(N_ANT) bits
  function automatic meta_t meta_kept(meta_t meta);
    meta_t kept;
    kept          = '0;
    kept.e_t      = meta.e_t;
    kept.rank_def = meta.rank_def;
    for (int unsigned m = 0; m < ant_w(N_ANT); m++) begin
      kept.perm[m] = meta.perm[m] & ANT_IDX_W'((1 << meta_perm_bits(N_ANT)) - 1);
    end
    return kept;
  endfunction

  meta_t meta_shadow_r;
  logic  meta_known_r = 1'b0;
  meta_t meta_expect_r;
  logic  meta_check_r = 1'b0;

  always_ff @(posedge i_clk) begin
    if (i_meta_wr.we && watched(i_meta_wr.bank, i_meta_wr.tone) && watch_filling) begin
      meta_shadow_r <= meta_kept(i_meta_wdata);
      meta_known_r  <= 1'b1;
    end
    meta_check_r <= started_r && i_rst_n && i_qh_rd.re && watched(
        i_qh_rd.bank, i_qh_rd.tone
    ) && meta_known_r;
    meta_expect_r <= meta_shadow_r;
  end

  always_comb begin
    if (meta_check_r) begin
      assert (meta_rdata == meta_expect_r);
    end
  end

  for (genvar i = 0; i < N_ANT; i++) begin : g_watch
    localparam int unsigned SLICE_W = IQ_W + i * CPLX_W;

    cplx16_t  [ANT_MAX-1:0] qh_shadow_r;
    logic                   qh_known_r = 1'b0;
    cplx16_t  [ANT_MAX-1:0] qh_expect_r;
    logic                   qh_check_r = 1'b0;
    r_slice_t               r_shadow_r;
    logic                   r_known_r = 1'b0;
    r_slice_t               r_expect_r;
    logic                   r_check_r = 1'b0;

    always_ff @(posedge i_clk) begin
      if (i_qh_wr[i].we && watched(i_qh_wr[i].bank, i_qh_wr[i].tone) && watch_filling) begin
        qh_shadow_r <= '0;
        for (int r = 0; r < N_ANT; r++) begin
          qh_shadow_r[r] <= i_qh_wdata[i][r];
        end
        qh_known_r <= 1'b1;
      end
      if (i_r_wr[i].we && watched(i_r_wr[i].bank, i_r_wr[i].tone) && watch_filling) begin
        r_shadow_r <= R_SLICE_W'(SLICE_W'(i_r_wdata[i]));
        r_known_r  <= 1'b1;
      end
      qh_check_r <= started_r && i_rst_n && i_qh_rd.re && watched(
          i_qh_rd.bank, i_qh_rd.tone
      ) && qh_known_r;
      qh_expect_r <= qh_shadow_r;
      r_check_r <= started_r && i_rst_n && i_r_rd[i].re && watched(
          i_r_rd[i].bank, i_r_rd[i].tone
      ) && r_known_r;
      r_expect_r <= r_shadow_r;
    end

    always_comb begin
      if (qh_check_r) begin
        assert (qh_rdata[i] == qh_expect_r);
      end
      if (r_check_r) begin
        assert (r_rdata[i] == r_expect_r);
      end
    end
  end

  // Watched code: a read returns the last code written for the tone in the
  // bank's present fill. The QRD sends no code of a bank in its done clock.
  always_comb begin
    if (i_done && i_code_wr.we) begin
      assume (i_code_wr.bank != i_done_bank);
    end
  end

  function automatic logic code_watched(logic bank, logic [TONE_W-1:0] tone);
    return (bank == watch_bank_r) && (tone == watch_code_tone_r);
  endfunction

  logic [KCODE_W-1:0] code_shadow_r;
  logic               code_known_r = 1'b0;
  logic [KCODE_W-1:0] code_expect_r;
  logic               code_check_r = 1'b0;

  always_ff @(posedge i_clk) begin
    if (i_claim && (i_claim_bank == watch_bank_r)) begin
      code_known_r <= 1'b0;
    end else if (i_code_wr.we && code_watched(i_code_wr.bank, i_code_wr.tone) && watch_filling) begin
      code_shadow_r <= i_code_wdata;
      code_known_r  <= 1'b1;
    end
    code_check_r <= started_r && i_rst_n && i_code_rd.re && code_watched(
        i_code_rd.bank, i_code_rd.tone
    ) && code_known_r;
    code_expect_r <= code_shadow_r;
  end

  always_comb begin
    if (code_check_r) begin
      assert (code_rdata == code_expect_r);
    end
  end

  // The bank context's cut is the claimed one until done, and from done on the
  // cut that came with it
  logic [BANKS-1:0][KSEL_W-1:0] cut_shadow_r;

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < BANKS; b++) begin
      if (!i_rst_n) begin
        cut_shadow_r[b] <= '0;
      end else if (i_claim && (i_claim_bank == 1'(b)) && (state[b] == BANK_FREE)) begin
        cut_shadow_r[b] <= i_claim_ctx.cut;
      end else if (i_done && (i_done_bank == 1'(b)) && (state[b] == BANK_FILLING)) begin
        cut_shadow_r[b] <= i_done_cut;
      end
    end
  end

  always_comb begin
    if (checking_r) begin
      for (int b = 0; b < BANKS; b++) begin
        assert (bank_ctx[b].cut == cut_shadow_r[b]);
      end
    end
  end

  // Reachability of the cases above
  always_comb begin
    if (started_r && i_rst_n) begin
      cover (meta_check_r);
      cover (code_check_r);
      cover (code_check_r && (watch_code_tone_r == TONE_W'(5)));
      cover (code_check_r && (watch_code_tone_r == TONE_W'(3)));
      cover (g_watch[0].qh_check_r && g_watch[1].r_check_r);
      cover (i_qh_wr[0].we && (state[i_qh_wr[0].bank] == BANK_ACTIVE));
      cover (checking_r && rst_n_prev_r && (state_prev_r[0] == BANK_ACTIVE) &&
             (state[0] == BANK_FREE));
    end
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on PROCASSINIT */
