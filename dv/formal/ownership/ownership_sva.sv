// Bank ownership properties of ank_rstore for simulation, bound into the store
module ownership_sva
  import ank_pkg::*;
#(
    parameter int unsigned N_ANT = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    input bank_state_e [1:0] i_state,
    input logic              i_take,
    input logic              i_take_bank,

    input logic [1:0][ANT_MAX-1:0] i_qh_wr_hit,
    input logic [1:0][ANT_MAX-1:0] i_r_wr_hit,
    input logic [1:0]              i_meta_wr_hit,
    input logic [1:0]              i_qh_rd_hit,
    input logic [1:0][ANT_MAX-1:0] i_r_rd_hit,

    input store_wr_t [ANT_MAX-1:0]              i_qh_wr,
    input cplx16_t   [ANT_MAX-1:0][ANT_MAX-1:0] i_qh_wdata,
    input store_wr_t [ANT_MAX-1:0]              i_r_wr,
    input r_slice_t  [ANT_MAX-1:0]              i_r_wdata,
    input store_wr_t                            i_meta_wr,
    input meta_t                                i_meta_wdata,
    input store_rd_t                            i_qh_rd,
    input store_rd_t [ANT_MAX-1:0]              i_r_rd,
    input cplx16_t   [ANT_MAX-1:0][ANT_MAX-1:0] i_qh_rdata,
    input meta_t                                i_meta_rdata,
    input r_slice_t  [ANT_MAX-1:0]              i_r_rdata,

    // Per-tone K codes and the cut
    input logic      [1:0]         i_code_ram_wr,
    input logic      [1:0]         i_code_rd_hit,
    input store_wr_t               i_code_wr,
    input logic      [KCODE_W-1:0] i_code_wdata,
    input store_rd_t               i_code_rd,
    input logic      [KCODE_W-1:0] i_code_rdata,
    input logic                    i_claim,
    input logic                    i_claim_bank,
    input logic      [ KSEL_W-1:0] i_claim_cut,
    input logic                    i_done,
    input logic                    i_done_bank,
    input logic      [ KSEL_W-1:0] i_done_cut,
    input ctx_der_t  [1:0]         i_bank_ctx
);

  localparam int unsigned BANKS = 2;
  localparam int unsigned CPLX_W = $bits(cplx16_t);

  function automatic bank_state_e successor(bank_state_e current);
    case (current)
      BANK_FREE:    return BANK_FILLING;
      BANK_FILLING: return BANK_READY;
      BANK_READY:   return BANK_ACTIVE;
      default:      return BANK_FREE;
    endcase
  endfunction

  // State order and write landing
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic in_reader_hands;

    assign in_reader_hands = (i_state[b] == BANK_ACTIVE) ||
                             ((i_state[b] == BANK_READY) && i_take && (i_take_bank == 1'(b)));

    a_state_order :
    assert property (@(posedge i_clk) i_rst_n |=> (i_state[b] == $past(
        i_state[b]
    )) || (i_state[b] == successor(
        $past(i_state[b])
    )))
    else $error("ownership: bank %0d moved from %0d to %0d", b, $past(i_state[b]), i_state[b]);

    a_state_reset :
    assert property (@(posedge i_clk) !i_rst_n |=> (i_state[b] == BANK_FREE))
    else $error("ownership: bank %0d not FREE after reset", b);

    for (genvar i = 0; i < N_ANT; i++) begin : g_slot
      a_qh_lands_filling :
      assert property (@(posedge i_clk)
        i_qh_wr_hit[b][i] |-> (i_state[b] == BANK_FILLING) && !in_reader_hands && !i_qh_rd_hit[b])
      else $error("ownership: Q^H row %0d written into bank %0d in state %0d", i, b, i_state[b]);

      a_r_lands_filling :
      assert property (@(posedge i_clk)
        i_r_wr_hit[b][i] |-> (i_state[b] == BANK_FILLING) && !in_reader_hands && !i_r_rd_hit[b][i])
      else
        $error("ownership: R slice %0d written into bank %0d in state %0d", i + 1, b, i_state[b]);
    end

    // A code word lands only in a FILLING bank, never in a clock that reads it
    a_code_lands_filling :
    assert property (@(posedge i_clk)
      i_code_ram_wr[b] |-> (i_state[b] == BANK_FILLING) && !i_code_rd_hit[b])
    else $error("ownership: code word written into bank %0d in state %0d", b, i_state[b]);

    // The cut is the claimed one until done, and from done on the one given then
    logic [KSEL_W-1:0] cut_expect_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        cut_expect_r <= '0;
      end else if (i_claim && (i_claim_bank == 1'(b)) && (i_state[b] == BANK_FREE)) begin
        cut_expect_r <= i_claim_cut;
      end else if (i_done && (i_done_bank == 1'(b)) && (i_state[b] == BANK_FILLING)) begin
        cut_expect_r <= i_done_cut;
      end
    end

    a_cut_at_done :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bank_ctx[b].cut == cut_expect_r)
    else $error("ownership: bank %0d holds cut %0d, expected %0d", b, i_bank_ctx[b].cut, cut_expect_r);

    a_meta_lands_filling :
    assert property (@(posedge i_clk)
      i_meta_wr_hit[b] |-> (i_state[b] == BANK_FILLING) && !in_reader_hands && !i_qh_rd_hit[b])
    else $error("ownership: meta written into bank %0d in state %0d", b, i_state[b]);
  end

  // Reads return the last write accepted while the bank was FILLING
  logic [BANKS-1:0] filling;

  for (genvar b = 0; b < BANKS; b++) begin : g_filling
    assign filling[b] = i_rst_n && (i_state[b] == BANK_FILLING);
  end

  // Shadows are keyed by bank and tone, and a missing key means never written.
  // An associative array takes no nonblocking write, so the shadows are
  // written with blocking ones and read only through registered copies.
  /* verilator lint_off BLKSEQ */
  function automatic int unsigned key(logic bank, logic [TONE_W-1:0] tone);
    return 32'({bank, tone});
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

  meta_t meta_shadow   [int unsigned];
  meta_t meta_expect_r;
  logic  meta_check_r;

  always_ff @(posedge i_clk) begin
    if (i_meta_wr.we && filling[i_meta_wr.bank]) begin
      meta_shadow[key(i_meta_wr.bank, i_meta_wr.tone)] = meta_kept(i_meta_wdata);
    end
    meta_check_r <= i_rst_n && i_qh_rd.re && meta_shadow.exists(key(i_qh_rd.bank, i_qh_rd.tone));
    if (i_qh_rd.re && meta_shadow.exists(key(i_qh_rd.bank, i_qh_rd.tone))) begin
      meta_expect_r <= meta_shadow[key(i_qh_rd.bank, i_qh_rd.tone)];
    end
  end

  a_meta_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) meta_check_r |-> (i_meta_rdata == meta_expect_r))
  else $error("ownership: meta read %h, last accepted write %h", i_meta_rdata, meta_expect_r);

  for (genvar i = 0; i < N_ANT; i++) begin : g_data
    localparam int unsigned SLICE_W = IQ_W + i * CPLX_W;

    cplx16_t     [ANT_MAX-1:0] qh_shadow   [int unsigned];
    cplx16_t     [ANT_MAX-1:0] qh_row;
    cplx16_t     [ANT_MAX-1:0] qh_expect_r;
    logic                      qh_check_r;
    r_slice_t                  r_shadow    [int unsigned];
    r_slice_t                  r_expect_r;
    logic                      r_check_r;
    int unsigned               qh_key;
    int unsigned               r_key;

    assign qh_key = key(i_qh_rd.bank, i_qh_rd.tone);
    assign r_key  = key(i_r_rd[i].bank, i_r_rd[i].tone);

    always_comb begin
      qh_row = '0;
      for (int r = 0; r < N_ANT; r++) begin
        qh_row[r] = i_qh_wdata[i][r];
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_qh_wr[i].we && filling[i_qh_wr[i].bank]) begin
        qh_shadow[key(i_qh_wr[i].bank, i_qh_wr[i].tone)] = qh_row;
      end
      if (i_r_wr[i].we && filling[i_r_wr[i].bank]) begin
        r_shadow[key(i_r_wr[i].bank, i_r_wr[i].tone)] = R_SLICE_W'(SLICE_W'(i_r_wdata[i]));
      end
      qh_check_r <= i_rst_n && i_qh_rd.re && qh_shadow.exists(qh_key);
      r_check_r  <= i_rst_n && i_r_rd[i].re && r_shadow.exists(r_key);
      if (i_qh_rd.re && qh_shadow.exists(qh_key)) begin
        qh_expect_r <= qh_shadow[qh_key];
      end
      if (i_r_rd[i].re && r_shadow.exists(r_key)) begin
        r_expect_r <= r_shadow[r_key];
      end
    end

    a_qh_read :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) qh_check_r |-> (i_qh_rdata[i] == qh_expect_r))
    else
      $error(
          "ownership: Q^H row %0d read %h, last accepted write %h", i, i_qh_rdata[i], qh_expect_r
      );

    a_r_read :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) r_check_r |-> (i_r_rdata[i] == r_expect_r))
    else
      $error(
          "ownership: R slice %0d read %h, last accepted write %h", i + 1, i_r_rdata[i], r_expect_r
      );
  end

  // A code read returns the last code written for its tone in the bank's
  // present fill. A claim forgets the bank's codes.
  logic [KCODE_W-1:0] code_shadow [int unsigned];
  logic [KCODE_W-1:0] code_expect_r;
  logic               code_check_r;
  int unsigned        code_key;

  assign code_key = key(i_code_rd.bank, i_code_rd.tone);

  always_ff @(posedge i_clk) begin
    if (i_claim && (i_state[i_claim_bank] == BANK_FREE)) begin
      for (int unsigned t = 0; t < TONES_MAX; t++) begin
        code_shadow.delete(key(i_claim_bank, TONE_W'(t)));
      end
    end
    if (i_code_wr.we && filling[i_code_wr.bank]) begin
      code_shadow[key(i_code_wr.bank, i_code_wr.tone)] = i_code_wdata;
    end
    code_check_r <= i_rst_n && i_code_rd.re && code_shadow.exists(code_key);
    if (i_code_rd.re && code_shadow.exists(code_key)) begin
      code_expect_r <= code_shadow[code_key];
    end
  end

  a_code_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) code_check_r |-> (i_code_rdata == code_expect_r))
  else $error("ownership: code read %0d, last accepted write %0d", i_code_rdata, code_expect_r);

  /* verilator lint_on BLKSEQ */

endmodule
