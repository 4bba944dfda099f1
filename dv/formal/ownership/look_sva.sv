// Code look-ahead of the rotator against the bank states, for simulation, bound into the rotator
module look_sva
  import ank_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input bank_state_e [1:0] i_bank_state,
    input logic              i_hold,
    input logic              i_bank,
    input store_rd_t         i_code_rd,
    input logic [SYMBOL_W-1:0] i_code_rd_symbol,
    input logic              i_admit,
    input logic              i_kauto,
    input logic [TONE_W-1:0] i_tone,
    input logic [SYMBOL_W-1:0] i_symbol
);

  // A code read finds a READY bank, or the ACTIVE bank whose packet we admit
  a_look_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_code_rd.re |-> (i_bank_state[i_code_rd.bank] == BANK_READY) ||
                     ((i_bank_state[i_code_rd.bank] == BANK_ACTIVE) && i_hold &&
                      (i_bank == i_code_rd.bank)))
  else $error("look: code read of bank %0d in state %0d", i_code_rd.bank,
              i_bank_state[i_code_rd.bank]);

  // Reads follow the AUTO vectors in order: each is admitted with the code
  // read for its own bank, tone and symbol
  typedef struct packed {
    logic                bank;
    logic [TONE_W-1:0]   tone;
    logic [SYMBOL_W-1:0] symbol;
  } place_t;

  place_t reads[$];
  place_t admitted;
  logic   order_ok;

  assign admitted = '{bank: i_bank, tone: i_tone, symbol: i_symbol};

  always_comb begin
    order_ok = 1'b0;
    if (reads.size() > 0) begin
      order_ok = reads[0] == admitted;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reads.delete();
    end else begin
      if (i_admit && i_kauto && (reads.size() > 0)) begin
        void'(reads.pop_front());
      end
      if (i_code_rd.re) begin
        reads.push_back('{bank: i_code_rd.bank, tone: i_code_rd.tone, symbol: i_code_rd_symbol});
      end
    end
  end

  a_look_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_admit && i_kauto |-> order_ok)
  else $error("look: AUTO vector of bank %0d tone %0d symbol %0d unlike its code read",
              i_bank, i_tone, i_symbol);

endmodule
