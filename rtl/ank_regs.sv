// Register file of the detector on APB.
//
// Every access takes two clocks. We decode the address in the setup clock and
// register the read data, PSLVERR and PREADY for the access clock, so a counter
// is read and cleared at the end of the setup clock. Writes land at the end of
// the access clock, and COMMIT and CTRL.SOFT_RESET act in that clock from
// selects registered in the setup clock. In build J the ring registers answer
// from the DMA, the settings come from descriptors, and a soft reset waits for
// the DMA to drain before the data path is reset.
module ank_regs
  import ank_pkg::*;
#(
    parameter int unsigned N_ANT   = 4,
    parameter int unsigned QAM_MAX = 3,
    parameter int unsigned KMAX    = 16,
    parameter bit          BUILD_J = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    // Build J writes no settings, so it reads only the low bits
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [APB_DATA_W-1:0] i_pwdata,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic                  o_pready,
    output logic                  o_pslverr,

    output logic       o_ctx_push,
    output ctx_t       o_ctx,
    input  logic [1:0] i_ctx_level,

    output logic              o_soft_rst,
    input  bank_state_e [1:0] i_bank_state,
    input  logic              i_idle,
    input  events_t           i_events,
    output logic              o_irq,

    // Build J hooks: read only in build J, where the DMA drives them
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [APB_DATA_W-1:0] i_ext_rdata,
    input  logic                  i_ext_err,
    input  logic [           2:0] i_job_events,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  i_dma_drained,
    output logic                  o_soft_req,

    // PILOT_PHASE writes from ank_pilot
    input pilot_phase_wr_t i_phase_wr
);

  // Register map
  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_BUILD = 12'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] ADDR_INT_STATUS = 12'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_INT_ENABLE = 12'h014;
  localparam logic [APB_ADDR_W-1:0] ADDR_CFG_MODE = 12'h020;
  localparam logic [APB_ADDR_W-1:0] ADDR_CFG_QAM = 12'h024;
  localparam logic [APB_ADDR_W-1:0] ADDR_CFG_N0 = 12'h028;
  localparam logic [APB_ADDR_W-1:0] ADDR_CFG_SIZE = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] ADDR_CFG_RANK_THRESH = 12'h030;
  localparam logic [APB_ADDR_W-1:0] ADDR_COMMIT = 12'h034;
  localparam logic [APB_ADDR_W-1:0] ADDR_CNT_BASE = 12'h040;
  localparam logic [APB_ADDR_W-1:0] ADDR_CNT_GAP = 12'h064;
  localparam logic [APB_ADDR_W-1:0] ADDR_CNT_K4 = 12'h068;
  localparam logic [APB_ADDR_W-1:0] ADDR_CNT_K16 = 12'h06C;
  localparam logic [APB_ADDR_W-1:0] ADDR_CFG_KSEL = 12'h070;
  localparam logic [APB_ADDR_W-1:0] ADDR_RING_BASE = 12'h080;
  localparam logic [APB_ADDR_W-1:0] ADDR_PHASE_BASE = 12'h0C0;

  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h414E_4B01;
  localparam int unsigned NUM_COUNTERS = 11;
  localparam int unsigned CNT_W = 32;
  localparam int unsigned CNT_INC_W = PROTO_ERR_W;
  localparam int unsigned INT_BITS = BUILD_J ? 7 : 4;
  localparam int unsigned SOFT_CNT_W = $clog2(SOFT_RESET_CYCLES + 1);

  // Counter slots in address order
  localparam int unsigned CNT_VECTORS = 0;
  localparam int unsigned CNT_PACKETS = 1;
  localparam int unsigned CNT_RANK_DEF = 2;
  localparam int unsigned CNT_PED_SAT = 3;
  localparam int unsigned CNT_LLR_CLIP = 4;
  localparam int unsigned CNT_ZSAT = 5;
  localparam int unsigned CNT_PROTO_ERR = 6;
  localparam int unsigned CNT_REFUSED = 7;
  localparam int unsigned CNT_STALL = 8;
  localparam int unsigned CNT_K4 = 9;
  localparam int unsigned CNT_K16 = 10;
  localparam int unsigned CNT_SLOT_W = $clog2(NUM_COUNTERS);

  // Interrupt bits
  localparam int unsigned INT_PACKET_DONE = 0;
  localparam int unsigned INT_CTX_TAKEN = 1;
  localparam int unsigned INT_COMMIT_REFUSED = 2;
  localparam int unsigned INT_PROTO_ERR = 3;
  localparam int unsigned INT_JOB_DONE = 4;

  // Fields the build keeps. Streams 4 to 7 and the top bit of the stream count
  // exist only above four antennas, and read as zero in smaller builds.
  localparam int unsigned QAM_FIELDS = ant_w(N_ANT);
  localparam int unsigned NSTREAMS_BITS = (N_ANT > 4) ? STREAMS_W : STREAMS_W - 1;

  // Codes the build supports
  localparam logic [3:0] QAM_OK = 4'((32'd1 << (QAM_MAX + 1)) - 1);
  localparam logic [3:0] KCODE_OK = {1'b1, KMAX >= 16, KMAX >= 8, KMAX >= 4};

  // BUILD: every build has per-tone K
  localparam logic BUILD_KAUTO = 1'b1;

  typedef enum logic [1:0] {
    COMMIT_TAKEN      = 2'd0,
    COMMIT_ILLEGAL    = 2'd1,
    COMMIT_QUEUE_FULL = 2'd2,
    COMMIT_SOFT_RESET = 2'd3
  } commit_result_e;

  // Settings shadow fields
  typedef struct packed {
    logic [NSTREAMS_BITS-1:0] nstreams;
    logic [1:0]               kcode;
    logic                     llr_std;
    logic                     apriori;
    logic                     pilot;
    logic                     pilot_amp;
    logic [PILOT_GAIN_W-1:0]  pilot_gain;
    logic [CLIP_W-1:0]        clip;
  } cfg_mode_t;

  localparam cfg_mode_t MODE_RESET = '{
      nstreams: NSTREAMS_BITS'(4),
      kcode: 2'd1,
      llr_std: 1'b0,
      apriori: 1'b0,
      pilot: 1'b0,
      pilot_amp: 1'b0,
      pilot_gain: 2'd0,
      clip: 7'h7F
  };
  localparam logic [QAM_FIELDS-1:0][1:0] QAM_RESET = {QAM_FIELDS{2'd2}};
  localparam logic [TONE_W-1:0] TONES_M1_RESET = 10'd1023;
  localparam logic [SYMBOL_W-1:0] SYMBOLS_M1_RESET = 12'd7;

  // Per-tone K settings of CFG_KSEL
  typedef struct packed {
    logic [KSEL_W-1:0] share16;
    logic [KSEL_W-1:0] t4;
    logic [KSEL_W-1:0] t16;
  } cfg_ksel_t;

  localparam cfg_ksel_t KSEL_RESET = '{
      share16: KSEL_SHARE16_RESET,
      t4: KSEL_T4_RESET,
      t16: KSEL_T16_RESET
  };

  // APB phases
  logic setup;
  logic access;
  logic write_access;

  assign setup = i_psel && !i_penable;
  assign access = i_psel && i_penable;
  assign write_access = access && i_pwrite;

  // State
  logic           [  APB_DATA_W-1:0]            prdata_r;
  logic                                         pready_r;
  logic                                         pslverr_r;
  logic                                         commit_sel_r;
  logic                                         soft_start_r;
  logic                                         soft_pending_r;
  logic                                         soft_pending_nxt;
  logic           [  SOFT_CNT_W-1:0]            soft_cnt_r;
  logic           [  SOFT_CNT_W-1:0]            soft_cnt_nxt;
  commit_result_e                               commit_result_r;
  logic           [    INT_BITS-1:0]            int_status_r;
  logic           [    INT_BITS-1:0]            int_status_nxt;
  logic           [    INT_BITS-1:0]            int_enable_r;
  cfg_mode_t                                    mode_r;
  logic           [  QAM_FIELDS-1:0][      1:0] qam_r;
  logic           [        N0_W-1:0]            n0_r;
  logic           [      TONE_W-1:0]            tones_m1_r;
  logic           [    SYMBOL_W-1:0]            symbols_m1_r;
  logic           [            15:0]            rank_thresh_r;
  cfg_ksel_t                                    ksel_r;
  logic           [NUM_COUNTERS-1:0][CNT_W-1:0] cnt_r;
  logic           [NUM_COUNTERS-1:0][CNT_W-1:0] cnt_nxt;
  logic           [       N_ANT-1:0][ANG_W-1:0] phase_r;

  // Address decode
  logic                                         mapped;
  logic                                         is_counter;
  logic                                         is_ring;
  logic                                         is_phase;
  logic           [             3:0]            counter_sel;
  logic                                         counter_slot_ok;
  logic           [  CNT_SLOT_W-1:0]            counter_slot;
  logic           [  APB_DATA_W-1:0]            read_value;

  // Counter slots: 0x040 to 0x060, then CNT_K4 and CNT_K16 past the gap at 0x064
  assign counter_sel = i_paddr[5:2];

  always_comb begin
    counter_slot_ok = 1'b1;
    counter_slot = CNT_SLOT_W'(counter_sel);
    if (counter_sel == ADDR_CNT_K4[5:2]) begin
      counter_slot = CNT_SLOT_W'(CNT_K4);
    end else if (counter_sel == ADDR_CNT_K16[5:2]) begin
      counter_slot = CNT_SLOT_W'(CNT_K16);
    end else if (32'(counter_sel) > CNT_STALL) begin
      counter_slot_ok = 1'b0;
    end
  end

  assign is_counter = (i_paddr[APB_ADDR_W-1:6] == ADDR_CNT_BASE[APB_ADDR_W-1:6]) &&
                      (i_paddr[1:0] == 2'b00) && counter_slot_ok;
  assign is_ring = BUILD_J && (i_paddr[APB_ADDR_W-1:6] == ADDR_RING_BASE[APB_ADDR_W-1:6]);
  assign is_phase = (i_paddr[APB_ADDR_W-1:5] == ADDR_PHASE_BASE[APB_ADDR_W-1:5]) &&
                    (i_paddr[1:0] == 2'b00);

  // The settings and COMMIT exist in build S only
  always_comb begin
    mapped = 1'b1;
    unique case (i_paddr)
      ADDR_ID, ADDR_BUILD, ADDR_CTRL, ADDR_STATUS, ADDR_INT_STATUS, ADDR_INT_ENABLE: mapped = 1'b1;
      ADDR_CFG_MODE, ADDR_CFG_QAM, ADDR_CFG_N0, ADDR_CFG_SIZE, ADDR_CFG_RANK_THRESH, ADDR_COMMIT,
          ADDR_CFG_KSEL:
      mapped = !BUILD_J;
      default: mapped = is_counter || is_phase;
    endcase
  end

  // Soft reset
  //
  // In build S the data path reset starts in the write's access clock, as
  // i_dma_drained is tied high. In build J the request waits in soft_pending_r,
  // because the DMA sees o_soft_req only from the next clock and must drain
  // first. A write during the count restarts it in both builds.
  logic soft_busy;
  logic soft_active;
  logic soft_restart;
  logic soft_go;

  assign soft_busy = (soft_cnt_r != '0);
  assign soft_active = soft_pending_r || soft_busy;
  assign soft_restart = soft_start_r && soft_busy;
  assign soft_go = ((soft_pending_r || (!BUILD_J && soft_start_r)) && i_dma_drained) ||
                   soft_restart;
  assign soft_pending_nxt = (soft_pending_r || (soft_start_r && !soft_busy)) && !soft_go;
  assign o_soft_rst = soft_go || (soft_cnt_r > SOFT_CNT_W'(1));
  assign o_soft_req = soft_active;

  always_comb begin
    soft_cnt_nxt = soft_cnt_r;
    if (soft_go) begin
      soft_cnt_nxt = SOFT_CNT_W'(SOFT_RESET_CYCLES);
    end else if (soft_busy) begin
      soft_cnt_nxt = soft_cnt_r - SOFT_CNT_W'(1);
    end
  end

  // Read data
  logic [APB_DATA_W-1:0] build_value;
  logic [APB_DATA_W-1:0] status_value;

  assign build_value = {
    14'd0, BUILD_KAUTO, BUILD_J, 3'd0, 5'(KMAX), 2'd0, 2'(QAM_MAX), 4'(N_ANT)
  };
  assign status_value = {
    22'd0, commit_result_r, soft_active, i_idle, i_ctx_level, i_bank_state[1], i_bank_state[0]
  };

  always_comb begin
    read_value = '0;
    unique case (i_paddr)
      ADDR_ID: read_value = ID_VALUE;
      ADDR_BUILD: read_value = build_value;
      ADDR_CTRL: read_value = {31'd0, soft_active};
      ADDR_STATUS: read_value = status_value;
      ADDR_INT_STATUS: read_value = 32'(int_status_r);
      ADDR_INT_ENABLE: read_value = 32'(int_enable_r);
      ADDR_CFG_MODE: begin
        read_value[NSTREAMS_BITS-1:0] = mode_r.nstreams;
        read_value[5:4] = mode_r.kcode;
        read_value[8] = mode_r.llr_std;
        read_value[9] = mode_r.apriori;
        read_value[10] = mode_r.pilot;
        read_value[11] = mode_r.pilot_amp;
        read_value[13:12] = mode_r.pilot_gain;
        read_value[22:16] = mode_r.clip;
      end
      ADDR_CFG_QAM: begin
        for (int j = 0; j < QAM_FIELDS; j++) begin
          read_value[4*j+:2] = qam_r[j];
        end
      end
      ADDR_CFG_N0: read_value = n0_r;
      ADDR_CFG_SIZE: read_value = {4'd0, symbols_m1_r, 6'd0, tones_m1_r};
      ADDR_CFG_RANK_THRESH: read_value = {16'd0, rank_thresh_r};
      ADDR_CFG_KSEL: begin
        read_value[6:0]   = ksel_r.t16;
        read_value[14:8]  = ksel_r.t4;
        read_value[22:16] = ksel_r.share16;
      end
      default: begin
        for (int i = 0; i < NUM_COUNTERS; i++) begin
          if (is_counter && (32'(counter_slot) == i)) begin
            read_value = cnt_r[i];
          end
        end
        for (int k = 0; k < N_ANT; k++) begin
          if (is_phase && (32'(i_paddr[4:2]) == k)) begin
            read_value = 32'(phase_r[k]);
          end
        end
      end
    endcase
    if (is_ring) begin
      read_value = i_ext_rdata;
    end else if (!mapped) begin
      read_value = '0;
    end
  end

  // APB response
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prdata_r <= '0;
      pready_r <= 1'b0;
      pslverr_r <= 1'b0;
      commit_sel_r <= 1'b0;
      soft_start_r <= 1'b0;
    end else begin
      pready_r <= setup;
      pslverr_r <= setup && (is_ring ? i_ext_err : !mapped);
      prdata_r <= (setup && !i_pwrite) ? read_value : '0;
      commit_sel_r <= !BUILD_J && setup && i_pwrite && (i_paddr == ADDR_COMMIT);
      soft_start_r <= setup && i_pwrite && (i_paddr == ADDR_CTRL) && i_pwdata[0];
    end
  end

  assign o_prdata  = prdata_r;
  assign o_pready  = pready_r && i_rst_n;
  assign o_pslverr = pslverr_r;

  // Commit check
  logic           illegal;
  logic           ksel_over;
  logic           commit_refused;
  commit_result_e commit_code;

  // CFG_KSEL is checked in AUTO packets only
  assign ksel_over = (32'(ksel_r.t16) > KSEL_MAX) || (32'(ksel_r.t4) > KSEL_MAX) ||
                     (32'(ksel_r.share16) > KSEL_MAX);

  always_comb begin
    illegal = (mode_r.nstreams == '0) || (32'(mode_r.nstreams) > N_ANT);
    illegal |= !KCODE_OK[mode_r.kcode];
    illegal |= (mode_r.kcode == KMODE_AUTO) && ksel_over;
    illegal |= (mode_r.clip == '0);
    for (int j = 0; j < QAM_FIELDS; j++) begin
      if ((j < 32'(mode_r.nstreams)) && !QAM_OK[qam_r[j]]) begin
        illegal = 1'b1;
      end
    end
  end

  always_comb begin
    if (soft_active) begin
      commit_code = COMMIT_SOFT_RESET;
    end else if (illegal) begin
      commit_code = COMMIT_ILLEGAL;
    end else if (i_ctx_level >= 2'(CTX_QUEUE_DEPTH)) begin
      commit_code = COMMIT_QUEUE_FULL;
    end else begin
      commit_code = COMMIT_TAKEN;
    end
  end

  assign commit_refused = commit_sel_r && (commit_code != COMMIT_TAKEN);
  assign o_ctx_push = commit_sel_r && (commit_code == COMMIT_TAKEN);

  always_comb begin
    o_ctx = '0;
    o_ctx.nstreams = STREAMS_W'(mode_r.nstreams);
    for (int j = 0; j < QAM_FIELDS; j++) begin
      o_ctx.qam[j] = qam_e'(qam_r[j]);
    end
    o_ctx.kmode = kmode_e'(mode_r.kcode);
    o_ctx.n0 = n0_r;
    o_ctx.tones_m1 = tones_m1_r;
    o_ctx.symbols_m1 = symbols_m1_r;
    o_ctx.llr_std = llr_std_e'(mode_r.llr_std);
    o_ctx.apriori = mode_r.apriori;
    o_ctx.clip = mode_r.clip;
    o_ctx.rank_thresh = rank_thresh_r;
    o_ctx.pilot = mode_r.pilot;
    o_ctx.pilot_amp = mode_r.pilot_amp;
    o_ctx.pilot_gain = mode_r.pilot_gain;
    o_ctx.t16 = ksel_r.t16;
    o_ctx.t4 = ksel_r.t4;
    o_ctx.share16 = ksel_r.share16;
  end

  // Control writes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      soft_pending_r <= 1'b0;
      soft_cnt_r <= '0;
      commit_result_r <= COMMIT_TAKEN;
      int_enable_r <= '0;
    end else begin
      soft_pending_r <= soft_pending_nxt;
      soft_cnt_r <= soft_cnt_nxt;
      if (commit_sel_r) begin
        commit_result_r <= commit_code;
      end
      if (write_access && (i_paddr == ADDR_INT_ENABLE)) begin
        int_enable_r <= i_pwdata[INT_BITS-1:0];
      end
    end
  end

  // Settings shadow, held at its reset values in build J
  if (BUILD_J) begin : g_fixed_settings
    assign mode_r = MODE_RESET;
    assign qam_r = QAM_RESET;
    assign n0_r = '0;
    assign tones_m1_r = TONES_M1_RESET;
    assign symbols_m1_r = SYMBOLS_M1_RESET;
    assign rank_thresh_r = '0;
    assign ksel_r = KSEL_RESET;
  end else begin : g_settings
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        mode_r <= MODE_RESET;
        qam_r <= QAM_RESET;
        n0_r <= '0;
        tones_m1_r <= TONES_M1_RESET;
        symbols_m1_r <= SYMBOLS_M1_RESET;
        rank_thresh_r <= '0;
        ksel_r <= KSEL_RESET;
      end else if (write_access) begin
        unique case (i_paddr)
          ADDR_CFG_MODE: begin
            mode_r.nstreams <= i_pwdata[NSTREAMS_BITS-1:0];
            mode_r.kcode <= i_pwdata[5:4];
            mode_r.llr_std <= i_pwdata[8];
            mode_r.apriori <= i_pwdata[9];
            mode_r.pilot <= i_pwdata[10];
            mode_r.pilot_amp <= i_pwdata[11];
            mode_r.pilot_gain <= i_pwdata[13:12];
            mode_r.clip <= i_pwdata[22:16];
          end
          ADDR_CFG_QAM: begin
            for (int j = 0; j < QAM_FIELDS; j++) begin
              qam_r[j] <= i_pwdata[4*j+:2];
            end
          end
          ADDR_CFG_N0: n0_r <= i_pwdata;
          ADDR_CFG_SIZE: begin
            tones_m1_r   <= i_pwdata[9:0];
            symbols_m1_r <= i_pwdata[27:16];
          end
          ADDR_CFG_RANK_THRESH: rank_thresh_r <= i_pwdata[15:0];
          ADDR_CFG_KSEL: begin
            ksel_r.t16     <= i_pwdata[6:0];
            ksel_r.t4      <= i_pwdata[14:8];
            ksel_r.share16 <= i_pwdata[22:16];
          end
          default: ;
        endcase
      end
    end
  end

  // Phase estimates, kept over a soft reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= '0;
    end else if (i_phase_wr.we) begin
      for (int k = 0; k < N_ANT; k++) begin
        if (32'(i_phase_wr.stream) == k) begin
          phase_r[k] <= i_phase_wr.theta;
        end
      end
    end
  end

  // Interrupt status
  logic [INT_BITS-1:0] int_events;
  logic [INT_BITS-1:0] int_clear;

  assign int_events[INT_PACKET_DONE] = i_events.packet_done;
  assign int_events[INT_CTX_TAKEN] = i_events.ctx_taken;
  assign int_events[INT_COMMIT_REFUSED] = commit_refused;
  assign int_events[INT_PROTO_ERR] = (i_events.proto_err != '0);

  if (BUILD_J) begin : g_job_events
    assign int_events[INT_BITS-1:INT_JOB_DONE] = i_job_events;
  end

  assign int_clear = (write_access && (i_paddr == ADDR_INT_STATUS)) ? i_pwdata[INT_BITS-1:0] : '0;
  assign int_status_nxt = (int_status_r & ~int_clear) | int_events;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      int_status_r <= '0;
    end else begin
      int_status_r <= int_status_nxt;
    end
  end

  assign o_irq = |(int_status_r & int_enable_r);

  // Statistics counters
  //
  // Each counter adds the events of its clock, up to three protocol errors, and
  // stops at its largest value.
  logic [NUM_COUNTERS-1:0][CNT_INC_W-1:0] cnt_inc;
  logic [NUM_COUNTERS-1:0][      CNT_W:0] cnt_sum;

  assign cnt_inc[CNT_VECTORS] = CNT_INC_W'(i_events.vector_out);
  assign cnt_inc[CNT_PACKETS] = CNT_INC_W'(i_events.packet_done);
  assign cnt_inc[CNT_RANK_DEF] = CNT_INC_W'(i_events.rank_def_tone);
  assign cnt_inc[CNT_PED_SAT] = CNT_INC_W'(i_events.ped_sat);
  assign cnt_inc[CNT_LLR_CLIP] = CNT_INC_W'(i_events.llr_clip);
  assign cnt_inc[CNT_ZSAT] = CNT_INC_W'(i_events.zsat);
  assign cnt_inc[CNT_PROTO_ERR] = CNT_INC_W'(i_events.proto_err);
  assign cnt_inc[CNT_REFUSED] = CNT_INC_W'(commit_refused);
  assign cnt_inc[CNT_STALL] = CNT_INC_W'(i_events.stall_cycle);
  assign cnt_inc[CNT_K4] = CNT_INC_W'(i_events.auto_k4);
  assign cnt_inc[CNT_K16] = CNT_INC_W'(i_events.auto_k16);

  always_comb begin
    for (int i = 0; i < NUM_COUNTERS; i++) begin
      cnt_sum[i] = (CNT_W + 1)'(cnt_r[i]) + (CNT_W + 1)'(cnt_inc[i]);
      if (setup && !i_pwrite && is_counter && (32'(counter_slot) == i)) begin
        cnt_nxt[i] = CNT_W'(cnt_inc[i]);
      end else if (cnt_sum[i][CNT_W]) begin
        cnt_nxt[i] = '1;
      end else begin
        cnt_nxt[i] = cnt_sum[i][CNT_W-1:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cnt_r <= '0;
    end else begin
      cnt_r <= cnt_nxt;
    end
  end

`ifndef SYNTHESIS
  // APB protocol and commit invariants
  a_setup_then_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) setup |=> access);

  a_ready_in_access_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pready |-> access);

  a_push_only_when_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_ctx_push |-> (i_ctx_level < 2'(CTX_QUEUE_DEPTH)) && !soft_active);

  a_phase_of_build :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_phase_wr.we |-> (32'(i_phase_wr.stream) < N_ANT));

  a_no_push_in_soft_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_soft_rst |-> !o_ctx_push);

  // Soft reset: a request either waits for the drain or counts, never both
  a_pending_or_counting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(soft_pending_r && soft_busy));

  // Per-tone K: only AUTO contexts with every CFG_KSEL field up to 64 leave, and
  // the gap at 0x064 stays unmapped
  a_auto_ksel_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_ctx_push && (o_ctx.kmode == KMODE_AUTO) |->
                   (32'(o_ctx.t16) <= KSEL_MAX) && (32'(o_ctx.t4) <= KSEL_MAX) &&
                   (32'(o_ctx.share16) <= KSEL_MAX));

  a_counter_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (i_paddr == ADDR_CNT_GAP) |-> !is_counter);

  if (BUILD_J) begin : g_checks_j
    a_request_covers_reset :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_soft_rst |-> o_soft_req);

    a_no_commit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_ctx_push && !commit_sel_r);
  end else begin : g_checks_s
    a_never_pending :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !soft_pending_r);
  end
`endif

endmodule
