// Packet records, register map and random source of the top-level testbench
package tb_pkg;

  import ank_pkg::*;

  typedef struct {
    logic [31:0] mode;
    logic [31:0] qam;
    logic [31:0] n0;
    logic [31:0] size;
    logic [31:0] rank_thresh;
    logic [31:0] ksel;
    int          tones;
    int          symbols;
    int          h_first;
    int          h_count;
    int          y_first;
    int          y_count;
    int          prior_first;
    int          prior_count;
    int          out_first;
    int          out_count;
  } packet_t;

  // One segment of a random run: packets first to last, then a drain or a reset
  typedef struct {
    int    first;
    int    last;
    string finish;
    string at;
    int    trigger_packet;
    int    trigger_beat;
    int    h_gap;
    int    y_gap;
    int    ready;
    int    poll;
    int    stall_at;
    int    stall_len;
    int    stall_every;
    int    release_len;
  } segment_t;

  // Model notes per expected LLR beat
  localparam int NOTE_PED_TIE = 0;
  localparam int NOTE_PED_SAT_STAGE = 1;
  localparam int NOTE_SINGULAR = 2;
  localparam int NOTE_NEAR_SINGULAR = 3;
  localparam int NOTE_U_BOUNDARY = 4;

  // Register map
  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_BUILD = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_INT_STATUS = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_INT_ENABLE = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_CFG_MODE = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_CFG_QAM = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_CFG_N0 = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_CFG_SIZE = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] REG_CFG_RANK_THRESH = 12'h030;
  localparam logic [APB_ADDR_W-1:0] REG_COMMIT = 12'h034;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_VECTORS = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_PACKETS = 12'h044;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_RANK_DEF = 12'h048;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_PED_SAT = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_LLR_CLIP = 12'h050;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_ZSAT = 12'h054;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_PROTO_ERR = 12'h058;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_REFUSED = 12'h05C;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_STALL = 12'h060;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_K4 = 12'h068;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_K16 = 12'h06C;
  localparam logic [APB_ADDR_W-1:0] REG_CFG_KSEL = 12'h070;
  localparam logic [APB_ADDR_W-1:0] REG_PILOT_PHASE0 = 12'h0C0;

  // Reset values
  localparam logic [31:0] ID_VALUE = 32'h414E_4B01;
  localparam logic [31:0] CFG_MODE_RESET = 32'h007F_0014;
  localparam logic [31:0] CFG_QAM_RESET = 32'h0000_2222;
  localparam logic [31:0] CFG_SIZE_RESET = 32'h0007_03FF;
  localparam logic [31:0] STATUS_RESET = 32'h0000_0040;
  localparam logic [31:0] CFG_KSEL_RESET = 32'h0010_1240;
  // CFG_KSEL with T16, T4 and SHARE16 at 127, which makes an AUTO commit illegal
  localparam logic [31:0] CFG_KSEL_ILLEGAL = 32'h007F_7F7F;
  // BUILD bit 17: per-tone K, in every build
  localparam logic [31:0] BUILD_KAUTO_BIT = 32'h0002_0000;

  // Writable bits of CFG_KSEL and the K code of AUTO
  localparam logic [31:0] CFG_KSEL_MASK = 32'h007F_7F7F;
  localparam int K_CODE_AUTO = 3;

  // STATUS fields
  localparam int STATUS_QUEUE_LSB = 4;
  localparam int STATUS_IDLE_BIT = 6;
  localparam int STATUS_SOFT_RESET_BIT = 7;
  localparam int STATUS_RESULT_LSB = 8;

  // Bank states in STATUS, bank b at bits 2b+1:2b
  localparam int STATUS_BANK_W = 2;
  localparam logic [1:0] STATUS_BANK_FREE = 2'd0;
  localparam logic [1:0] STATUS_BANK_FILLING = 2'd1;
  localparam logic [1:0] STATUS_BANK_READY = 2'd2;
  localparam logic [1:0] STATUS_BANK_ACTIVE = 2'd3;

  localparam int RESULT_TAKEN = 0;
  localparam int RESULT_ILLEGAL = 1;
  localparam int RESULT_FULL = 2;
  localparam int RESULT_SOFT_RESET = 3;

  // Interrupt bits
  localparam int INT_PACKET_DONE = 0;
  localparam int INT_CTX_TAKEN = 1;
  localparam int INT_COMMIT_REFUSED = 2;
  localparam int INT_PROTO_ERR = 3;

  // Output tuser fields
  localparam int TUSER_RANK = 22;
  localparam int TUSER_ZSAT = 23;
  localparam int TUSER_PEDSAT = 24;
  localparam int TUSER_CLIP = 25;
  localparam int TUSER_PERR = 26;
  localparam int TUSER_EXTR = 27;
  localparam int TUSER_PILOT = 28;
  localparam int TUSER_K = 29;

  // y tuser fields of pilot tracking
  localparam int Y_INDEX_W = 22;
  localparam int Y_PILOT_BIT = 22;
  localparam int Y_CODE_LSB = 32;

  // CFG_MODE bit of a packet with a priori input, and the pilot tracking fields
  localparam int MODE_APRIORI_BIT = 9;
  localparam int MODE_PILOT_BIT = 10;
  localparam logic [31:0] MODE_PILOT_FIELDS = 32'h0000_3C00;

  // Xorshift source, so that every stream draws from its own seeded state
  class tb_random;
    int unsigned state;

    function new(int unsigned seed, int unsigned stream);
      state = seed * 32'h9E37_79B9 + stream * 32'h85EB_CA6B + 32'h1234_5677;
      if (state == 0) state = 1;
      void'(next());
      void'(next());
    endfunction

    function int unsigned next();
      state = state ^ (state << 13);
      state = state ^ (state >> 17);
      state = state ^ (state << 5);
      return state;
    endfunction

    function bit chance(int unsigned percent);
      return (next() % 100) < percent;
    endfunction

    function int unsigned below(int unsigned limit);
      return (limit == 0) ? 0 : next() % limit;
    endfunction
  endclass

endpackage
