// Proof harness of LIMIT: the QRD's count-and-cut unit at a reduced size with
// free codes, and the rotator's selection rule on every symbol of the packet
/* verilator lint_off PROCASSINIT */
// The harness starts from its declared values, the design under proof does not
module fv_klimit #(
    parameter  int unsigned CODE_W  = 2,
    parameter  int unsigned TONES   = 4,
    localparam int unsigned SEL_W   = CODE_W + 1,
    localparam int unsigned COUNT_W = $clog2(TONES + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic               i_claim,
    input logic               i_claim_bank,
    input logic [COUNT_W-1:0] i_claim_limit,
    input logic [  SEL_W-1:0] i_claim_t16,
    input logic               i_code_valid,
    input logic               i_code_bank,
    input logic [ CODE_W-1:0] i_code,
    input logic               i_code_last,

    // Vectors of a packet whose cut is known, one tone at a time
    input logic i_admit,
    input logic i_admit_bank
);

  localparam int unsigned CODES = 1 << CODE_W;
  localparam int unsigned TONE_IDX_W = $clog2(TONES);

  logic               done;
  logic               done_bank;
  logic [  SEL_W-1:0] done_cut;
  logic               busy;

  ank_qrd_kcut #(
      .CODE_W(CODE_W),
      .TONES (TONES)
  ) u_kcut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_claim      (i_claim),
      .i_claim_bank (i_claim_bank),
      .i_claim_limit(i_claim_limit),
      .i_claim_t16  (i_claim_t16),
      .i_code_valid (i_code_valid),
      .i_code_bank  (i_code_bank),
      .i_code       (i_code),
      .i_code_last  (i_code_last),
      .o_done       (done),
      .o_done_bank  (done_bank),
      .o_done_cut   (done_cut),
      .o_busy       (busy)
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

  // Bank phases as the QRD and the store see them: idle, taking codes,
  // waiting for the cut, and holding the cut until the bank is claimed again
  typedef enum logic [1:0] {
    PH_IDLE,
    PH_CODES,
    PH_CUTTING,
    PH_CUT
  } phase_e;

  phase_e [1:0]                            phase_r;
  logic   [1:0][ TONES-1:0][ CODE_W-1:0]   codes_r;
  logic   [1:0][COUNT_W-1:0]               tones_r;
  logic   [1:0][COUNT_W-1:0]               limit_r;
  logic   [1:0][  SEL_W-1:0]               cut_r;

  // A bank is claimed only once its cut is out, its packet has at most
  // TONES codes and at least one, the last marked, and LIMIT is at most the
  // tone count, as the derivation gives it
  always_comb begin
    if (i_rst_n) begin
      if (i_claim) begin
        assume ((phase_r[i_claim_bank] == PH_IDLE) || (phase_r[i_claim_bank] == PH_CUT));
        assume (32'(i_claim_t16) <= CODES);
      end
      if (i_code_valid) begin
        assume (phase_r[i_code_bank] == PH_CODES);
        assume (!(i_claim && (i_claim_bank == i_code_bank)));
        assume (32'(tones_r[i_code_bank]) < TONES);
      end
      if (i_admit) begin
        assume (phase_r[i_admit_bank] == PH_CUT);
      end
    end
  end

  // LIMIT of the packet, taken from its tone count and a free SHARE16
  logic [COUNT_W-1:0] packet_tones;

  always_comb begin
    if (i_rst_n && i_claim) begin
      assume (i_claim_limit <= COUNT_W'(TONES));
    end
    packet_tones = tones_r[i_code_bank] + 1'b1;
    if (i_rst_n && i_code_valid && i_code_last) begin
      assume (limit_r[i_code_bank] <= packet_tones);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= {PH_IDLE, PH_IDLE};
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (i_claim && (i_claim_bank == 1'(b))) begin
          phase_r[b] <= PH_CODES;
          tones_r[b] <= '0;
          limit_r[b] <= i_claim_limit;
        end
        if (i_code_valid && (i_code_bank == 1'(b))) begin
          codes_r[b][TONE_IDX_W'(tones_r[b])] <= i_code;
          tones_r[b] <= tones_r[b] + 1'b1;
          if (i_code_last) begin
            phase_r[b] <= PH_CUTTING;
          end
        end
        if (done && (done_bank == 1'(b))) begin
          phase_r[b] <= PH_CUT;
          cut_r[b]   <= done_cut;
        end
      end
    end
  end

  // The cut comes only for a bank that waits for it
  always_comb begin
    if (started_r && i_rst_n && done) begin
      assert (phase_r[done_bank] == PH_CUTTING);
    end
  end

  // Every symbol of the packet walks its tones in order, and each vector takes
  // K=16 when its code is below the cut, by the rotator's rule. No symbol
  // carries more K=16 vectors than LIMIT.
  logic [1:0][COUNT_W-1:0] walk_r;
  logic [1:0][COUNT_W-1:0] k16_r;
  logic                    admit_k16;
  logic [COUNT_W-1:0]      k16_now;

  assign admit_k16 = {1'b0, codes_r[i_admit_bank][TONE_IDX_W'(walk_r[i_admit_bank])]} <
                     cut_r[i_admit_bank];
  assign k16_now = k16_r[i_admit_bank] + COUNT_W'(admit_k16);

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < 2; b++) begin
      if (!i_rst_n || (done && (done_bank == 1'(b)))) begin
        walk_r[b] <= '0;
        k16_r[b]  <= '0;
      end else if (i_admit && (i_admit_bank == 1'(b))) begin
        if (walk_r[b] + 1'b1 == tones_r[b]) begin
          walk_r[b] <= '0;
          k16_r[b]  <= '0;
        end else begin
          walk_r[b] <= walk_r[b] + 1'b1;
          k16_r[b]  <= k16_now;
        end
      end
    end
  end

  always_comb begin
    if (started_r && i_rst_n && i_admit) begin
      assert (k16_now <= limit_r[i_admit_bank]);
    end
  end

  // Reachability: a symbol's last vector at K=16 with LIMIT reached, and a
  // cut of one bank while the other takes its codes
  always_comb begin
    if (started_r && i_rst_n) begin
      cover (i_admit && admit_k16 && (k16_now == limit_r[i_admit_bank]) &&
             (k16_now == COUNT_W'(2)) && (walk_r[i_admit_bank] + 1'b1 == tones_r[i_admit_bank]));
      cover (done && (phase_r[!done_bank] == PH_CODES) && (tones_r[!done_bank] != '0));
    end
  end

endmodule
/* verilator lint_on PROCASSINIT */
