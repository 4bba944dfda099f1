// Proof harness of ank_sorter with free inputs and a narrow PED
//
// Parent and branch of every candidate follow from its lane and slot, and the
// PED bits above PED_BITS are tied to zero, so the keys are distinct and the
// solver only sees PED_BITS free bits per candidate. Each lane carries at most
// the branches of the specification's table for the vector's K.
module fv_sorter
  import ank_pkg::*;
#(
    parameter int unsigned KMAX     = 16,
    parameter int unsigned PED_BITS = 2,
    parameter int unsigned KMODES   = 3'b111
) (
    input logic                                        i_clk,
    input logic                                        i_rst_n,
    input logic                                        i_valid,
    input logic                                        i_half,
    input kmode_e                                      i_kmode,
    input logic   [LANES-1:0][B_MAX-1:0]               i_present,
    input logic   [LANES-1:0][B_MAX-1:0][PED_BITS-1:0] i_ped
);

  // A task of one K mode holds it in every clock, valid or not
  localparam bit ONE_MODE = $countones(KMODES) == 1;

  kmode_e kmode;
  logic   half;

  assign kmode = ONE_MODE ? kmode_e'($clog2(KMODES)) : i_kmode;
  assign half  = (ONE_MODE && (KMODES != 3'b100)) ? 1'b0 : i_half;

  function automatic int unsigned branch_count(int unsigned lane, kmode_e mode, logic upper);
    case (mode)
      KMODE_4:  return BRANCHES_K4[lane];
      KMODE_8:  return BRANCHES_K8[lane];
      KMODE_16: return upper ? BRANCHES_K16_HI[lane] : BRANCHES_K8[lane];
      default:  return 0;
    endcase
  endfunction

  cand_t [LANES-1:0][B_MAX-1:0] cand;

  always_comb begin
    for (int unsigned l = 0; l < LANES; l++) begin
      for (int unsigned b = 0; b < B_MAX; b++) begin
        cand[l][b] = '{
            valid: i_present[l][b] && (b < branch_count(l, kmode, half)),
            ped: PED_W'(i_ped[l][b]),
            parent: 4'(LANES * half + l),
            branch: 3'(b)
        };
      end
    end
  end

  logic              out_valid;
  logic              out_half;
  cand_t [LANES-1:0] out_cand;
  logic              ok;

  ank_sorter #(
      .KMAX(KMAX)
  ) u_dut (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .i_half (half),
      .i_kmode(kmode),
      .i_cand (cand),
      .o_valid(out_valid),
      .o_half (out_half),
      .o_cand (out_cand)
  );

  sorter_check #(
      .LAT(sorter_lat(KMAX))
  ) u_check (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (i_valid),
      .i_half     (half),
      .i_kmode    (kmode),
      .i_cand     (cand),
      .i_out_valid(out_valid),
      .i_out_half (out_half),
      .i_out_cand (out_cand),
      .o_ok       (ok)
  );

  function automatic logic key_gt(cand_t x, cand_t y);
    return {!x.valid, x.ped, x.parent, x.branch} > {!y.valid, y.ped, y.parent, y.branch};
  endfunction

  function automatic int unsigned slot_count(int unsigned lane);
    return (KMAX <= 4) ? BRANCHES_K4[lane] : BRANCHES_SLOT[lane];
  endfunction

  // Reset in the first clock
  logic start_r = 1'b1;

  always_ff @(posedge i_clk) begin
    start_r <= 1'b0;
  end

  always_comb begin
    if (start_r) begin
      assume (!i_rst_n);
    end
  end

  // K=16 vectors are two consecutive clocks
  logic first_half_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_half_r <= 1'b0;
    end else begin
      first_half_r <= i_valid && !half && (kmode == KMODE_16);
    end
  end

  always_comb begin
    if (i_rst_n) begin
      assume (first_half_r == (i_valid && half));
    end
    if (i_valid) begin
      assume (kmode inside {KMODE_4, KMODE_8, KMODE_16});
      assume (k_value(kmode) <= KMAX);
      assume (KMODES[kmode]);
      if (half) begin
        assume (kmode == KMODE_16);
      end
    end
  end

  // Lane lists sorted, valid first, inside their slots
  always_comb begin
    for (int unsigned l = 0; l < LANES; l++) begin
      for (int unsigned b = 0; b < B_MAX; b++) begin
        if (b >= slot_count(l)) begin
          assume (!cand[l][b].valid);
        end
        if (b > 0 && cand[l][b].valid) begin
          assume (cand[l][b-1].valid);
          assume (!key_gt(cand[l][b-1], cand[l][b]));
        end
      end
    end
  end

endmodule
