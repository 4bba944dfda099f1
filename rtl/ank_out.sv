// LLR stream formatting, output FIFO and AXI4-Stream port
//
// Each vector from the LLR unit is placed into its bytes by the packet's
// standard, given tkeep, tuser and tlast, and written into the output FIFO in
// the clock it arrives. The pipeline behind us never stalls, so the FIFO must
// take every vector, which the rotator's credits guarantee. A credit goes back
// for every beat that leaves, and the bank is released when the packet's last
// vector has been written. The FIFO entry keeps the tuser K code in two bits,
// with the spare code 3 for an AUTO beat at K=4, which CNT_K4 counts.
module ank_out
  import ank_pkg::*;
#(
    parameter  int unsigned N_ANT      = 4,
    parameter  int unsigned QAM_MAX    = 3,
    parameter  int unsigned FIFO_DEPTH = out_fifo_depth(N_ANT),
    localparam int unsigned TDATA_W    = o_tdata_w(N_ANT),
    localparam int unsigned TKEEP_W    = o_tkeep_w(N_ANT)
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_valid,
    input  llr_vec_t                 i_llr,
    input  llr_sb_t                  i_sb,
    output logic                     o_llr_tvalid,
    input  logic                     i_llr_tready,
    output logic     [  TDATA_W-1:0] o_llr_tdata,
    output logic     [  TKEEP_W-1:0] o_llr_tkeep,
    output logic     [O_TUSER_W-1:0] o_llr_tuser,
    output logic                     o_llr_tlast,
    output logic                     o_credit_return,
    output logic                     o_release,
    output logic                     o_release_bank,
    output logic                     o_ev_vector_out,
    output logic                     o_ev_packet_done,
    output logic                     o_ev_ped_sat,
    output logic                     o_ev_llr_clip,
    output logic                     o_ev_stall,
    output logic                     o_ev_auto_k4,
    output logic                     o_ev_auto_k16,
    output logic                     o_empty
);

  localparam int unsigned STREAM_BYTES = TDATA_W / 8 / ant_w(N_ANT);
  // Bytes of a stream that the build can fill, the only ones the FIFO holds
  localparam int unsigned USED_BYTES = llr_bytes(QAM_MAX);
  localparam int unsigned KEPT_BYTES = N_ANT * USED_BYTES;
  localparam int unsigned FLAGS_W = $bits(vec_flags_t);
  localparam int unsigned TUSER_USED_W = SYMBOL_W + TONE_W + FLAGS_W + 2;
  localparam int unsigned LEVEL_W = $clog2(FIFO_DEPTH + 3);

  // K field of an entry: the tuser K code, or 3 for an AUTO beat at K=4
  localparam logic [1:0] KENTRY_AUTO_K4 = 2'd3;

  typedef struct packed {
    logic [TDATA_W-1:0]      tdata;
    logic [TKEEP_W-1:0]      tkeep;
    logic [1:0]              kentry;
    logic [TUSER_USED_W-1:0] tuser;
    logic                    tlast;
  } beat_t;

  typedef struct packed {
    logic [8*KEPT_BYTES-1:0] tdata;
    logic [KEPT_BYTES-1:0]   tkeep;
    logic [1:0]              kentry;
    logic [TUSER_USED_W-1:0] tuser;
    logic                    tlast;
  } fifo_word_t;

  localparam int unsigned WORD_W = $bits(fifo_word_t);

  function automatic fifo_word_t pack_beat(beat_t beat);
    fifo_word_t word;
    for (int stream = 0; stream < N_ANT; stream++) begin
      for (int n = 0; n < USED_BYTES; n++) begin
        word.tdata[(stream*USED_BYTES+n)*8+:8] = beat.tdata[(stream*STREAM_BYTES+n)*8+:8];
        word.tkeep[stream*USED_BYTES+n]        = beat.tkeep[stream*STREAM_BYTES+n];
      end
    end
    word.kentry = beat.kentry;
    word.tuser = beat.tuser;
    word.tlast = beat.tlast;
    return word;
  endfunction

  // Port bytes that the build cannot fill stay zero
  function automatic beat_t unpack_word(fifo_word_t word);
    beat_t beat;
    beat = '0;
    for (int stream = 0; stream < N_ANT; stream++) begin
      for (int n = 0; n < USED_BYTES; n++) begin
        beat.tdata[(stream*STREAM_BYTES+n)*8+:8] = word.tdata[(stream*USED_BYTES+n)*8+:8];
        beat.tkeep[stream*STREAM_BYTES+n]        = word.tkeep[stream*USED_BYTES+n];
      end
    end
    beat.kentry = word.kentry;
    beat.tuser = word.tuser;
    beat.tlast = word.tlast;
    return beat;
  endfunction

  if (TUSER_USED_W != O_TUSER_PILOT + 1 || O_TUSER_PILOT != O_TUSER_EXTR + 1 ||
      O_TUSER_K != O_TUSER_PILOT + 1) begin : g_bad_tuser
    $error("ank_out: the pilot flag lands on tuser bit %0d", TUSER_USED_W - 1);
  end

  // Byte order
  beat_t beat_in;

  always_comb begin
    beat_in = '0;
    for (int stream = 0; stream < N_ANT; stream++) begin
      int unsigned q;
      logic        active;
      q      = bits_per_dim(qam_limit(i_sb.qam[stream], QAM_MAX));
      active = stream < int'(i_sb.nstreams);
      for (int n = 0; n < USED_BYTES; n++) begin
        logic [LLR_W-1:0] value;
        if (i_sb.llr_std == LLR_STD_80211) begin
          value = (n < q) ? i_llr.llr_i[stream][n%BITS_PER_DIM_MAX] :
                            i_llr.llr_q[stream][(n-q)%BITS_PER_DIM_MAX];
        end else begin
          value = (n % 2 == 0) ? i_llr.llr_i[stream][n/2] : i_llr.llr_q[stream][n/2];
        end
        if (active && (n < 2 * q)) begin
          beat_in.tdata[(stream*STREAM_BYTES+n)*8+:8] = value;
          beat_in.tkeep[stream*STREAM_BYTES+n]        = 1'b1;
        end
      end
    end
    beat_in.tuser = {
      i_sb.pilot,
      i_sb.extr,
      i_sb.flags.perr,
      i_sb.flags.llr_clip,
      i_sb.flags.ped_sat,
      i_sb.flags.zsat,
      i_sb.flags.rank_def,
      i_sb.symbol,
      i_sb.tone
    };
    beat_in.kentry = (i_sb.kauto && (i_sb.kfield == 2'(KMODE_4))) ? KENTRY_AUTO_K4 : i_sb.kfield;
    beat_in.tlast = i_sb.last;
  end

  // FIFO
  beat_t               beat_out;
  logic  [ WORD_W-1:0] fifo_data;
  logic  [LEVEL_W-1:0] level;
  logic                pop;

  ank_out_fifo #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH(WORD_W)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_valid),
      .i_data (pack_beat(beat_in)),
      .o_valid(o_llr_tvalid),
      .i_ready(i_llr_tready),
      .o_data (fifo_data),
      .o_level(level)
  );

  logic [1:0] tuser_k;

  assign beat_out    = unpack_word(fifo_data);
  assign tuser_k     = (beat_out.kentry == KENTRY_AUTO_K4) ? 2'(KMODE_4) : beat_out.kentry;
  assign o_llr_tdata = beat_out.tdata;
  assign o_llr_tkeep = beat_out.tkeep;
  assign o_llr_tuser = O_TUSER_W'({tuser_k, beat_out.tuser});
  assign o_llr_tlast = beat_out.tlast;
  assign pop         = o_llr_tvalid && i_llr_tready;
  assign o_empty     = (level == '0);

  // Credits, release and events
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_credit_return  <= 1'b0;
      o_release        <= 1'b0;
      o_release_bank   <= 1'b0;
      o_ev_vector_out  <= 1'b0;
      o_ev_packet_done <= 1'b0;
      o_ev_ped_sat     <= 1'b0;
      o_ev_llr_clip    <= 1'b0;
      o_ev_stall       <= 1'b0;
      o_ev_auto_k4     <= 1'b0;
      o_ev_auto_k16    <= 1'b0;
    end else begin
      o_credit_return  <= pop;
      o_release        <= i_valid && i_sb.last;
      o_release_bank   <= i_sb.bank;
      o_ev_vector_out  <= pop;
      o_ev_packet_done <= pop && beat_out.tlast;
      o_ev_ped_sat     <= i_valid && i_sb.flags.ped_sat;
      o_ev_llr_clip    <= i_valid && i_sb.flags.llr_clip;
      o_ev_stall       <= o_llr_tvalid && !i_llr_tready;
      o_ev_auto_k4     <= pop && (beat_out.kentry == KENTRY_AUTO_K4);
      o_ev_auto_k16    <= pop && (beat_out.kentry == 2'(KMODE_16));
    end
  end

`ifndef SYNTHESIS
  a_tvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_llr_tvalid && !i_llr_tready |=> o_llr_tvalid)
  else $error("ank_out: tvalid dropped before the beat was accepted");

  a_tdata_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_llr_tvalid && !i_llr_tready |=>
        $stable(
      o_llr_tdata
  ) && $stable(
      o_llr_tkeep
  ) && $stable(
      o_llr_tuser
  ) && $stable(
      o_llr_tlast
  ))
  else $error("ank_out: beat changed before it was accepted");

  // Never more vectors inside than the rotator holds credits for
  a_credit_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) level <= LEVEL_W'(FIFO_DEPTH))
  else $error("ank_out: more vectors held than credits exist");

  a_write_has_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> level < LEVEL_W'(FIFO_DEPTH))
  else $error("ank_out: vector arrived with the FIFO full");

  // Per-tone K: a K code only in AUTO beats, and the K counts follow the beats
  a_kfield_auto_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> (i_sb.kfield != 2'd3) && (i_sb.kauto || (i_sb.kfield == 2'(KMODE_4))))
  else $error("ank_out: K code %0d on a beat with AUTO %0b", i_sb.kfield, i_sb.kauto);

  a_tuser_k_code :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_llr_tvalid |-> (o_llr_tuser[O_TUSER_K+:2] != 2'd3) && (o_llr_tuser[O_TUSER_W-1] == 1'b0))
  else $error("ank_out: tuser K code 3 or bit 31 set");

  a_k_events_with_vector :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_ev_auto_k4 || o_ev_auto_k16) |-> o_ev_vector_out && !(o_ev_auto_k4 && o_ev_auto_k16))
  else $error("ank_out: K count event without its beat");

  a_k16_event_of_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ev_auto_k16 == $past(pop && (o_llr_tuser[O_TUSER_K+:2] == 2'(KMODE_16))))
  else $error("ank_out: CNT_K16 event against the K code of the beat that left");

  a_credit_per_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_credit_return == $past(pop))
  else $error("ank_out: credit return does not match the beats that left");
`endif

endmodule
