// AXI4 slave memory for the build J benches, with master rule checks
//
// The memory is sparse and held in beats. Backdoor calls go through the
// instance (u_mem.poke_u64(...), u_mem.peek_beat(...)). Knobs are variables of
// the instance and may be changed between clocks. See dv/tb/README.rst.
module tb_axi_mem #(
    parameter int unsigned ID_W         = 4,
    parameter int unsigned ADDR_W       = 40,
    parameter int unsigned DATA_W       = 512,
    parameter int unsigned LEN_W        = 8,
    parameter int unsigned BASE_LATENCY = 200,
    parameter int unsigned MAX_READS    = 16,
    parameter int unsigned MAX_WRITES   = 16,
    parameter int unsigned MAX_LEN      = 15,
    parameter int unsigned SEED         = 1,
    parameter string       NAME         = "axi_mem"
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic              i_axi_arvalid,
    output logic              o_axi_arready,
    input  logic [  ID_W-1:0] i_axi_arid,
    input  logic [ADDR_W-1:0] i_axi_araddr,
    input  logic [ LEN_W-1:0] i_axi_arlen,
    input  logic [       2:0] i_axi_arsize,
    input  logic [       1:0] i_axi_arburst,

    output logic              o_axi_rvalid,
    input  logic              i_axi_rready,
    output logic [  ID_W-1:0] o_axi_rid,
    output logic [DATA_W-1:0] o_axi_rdata,
    output logic [       1:0] o_axi_rresp,
    output logic              o_axi_rlast,

    input  logic              i_axi_awvalid,
    output logic              o_axi_awready,
    input  logic [  ID_W-1:0] i_axi_awid,
    input  logic [ADDR_W-1:0] i_axi_awaddr,
    input  logic [ LEN_W-1:0] i_axi_awlen,
    input  logic [       2:0] i_axi_awsize,
    input  logic [       1:0] i_axi_awburst,

    input  logic                  i_axi_wvalid,
    output logic                  o_axi_wready,
    input  logic [    DATA_W-1:0] i_axi_wdata,
    input  logic [(DATA_W/8)-1:0] i_axi_wstrb,
    input  logic                  i_axi_wlast,

    output logic            o_axi_bvalid,
    input  logic            i_axi_bready,
    output logic [ID_W-1:0] o_axi_bid,
    output logic [     1:0] o_axi_bresp
);

  localparam int unsigned BYTES = DATA_W / 8;
  localparam int unsigned SIZE_LOG2 = $clog2(BYTES);
  localparam int unsigned PAGE_LOG2 = 12;
  localparam int unsigned IDS = 1 << ID_W;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] BURST_INCR = 2'b01;

  // Channels that error rules name
  localparam int CH_READ = 0;
  localparam int CH_WRITE = 1;

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [DATA_W-1:0] beat_t;

  typedef struct {
    logic [ID_W-1:0] id;
    addr_t           addr;
    int unsigned     beats;
    int unsigned     sent;
    longint unsigned due;
    logic [1:0]      forced;
    longint unsigned serial;
  } read_burst_t;

  typedef struct {
    logic [ID_W-1:0] id;
    addr_t           addr;
    int unsigned     beats;
    int unsigned     taken;
    logic [1:0]      resp;
    longint unsigned aw_cycle;
  } write_burst_t;

  typedef struct {
    beat_t            data;
    logic [BYTES-1:0] strb;
    logic             last;
  } write_beat_t;

  typedef struct {
    logic [ID_W-1:0] id;
    logic [1:0]      resp;
    longint unsigned due;
    addr_t           addr;
    int unsigned     beats;
    longint unsigned aw_cycle;
  } write_resp_t;

  typedef struct {
    addr_t           addr;
    int unsigned     beats;
    logic [1:0]      resp;
    longint unsigned aw_cycle;
    longint unsigned b_cycle;
  } write_log_t;

  typedef struct {
    int         channel;
    addr_t      lo;
    addr_t      hi;
    logic [1:0] resp;
  } range_rule_t;

  typedef struct {
    int          channel;
    int          id;
    int unsigned skip;
    logic [1:0]  resp;
  } count_rule_t;

  typedef struct {
    addr_t lo;
    addr_t hi;
  } region_t;

  // Knobs, percent of clocks: ready on AR, AW and W, valid offered on R and B
  int unsigned                pct_ar = 100;
  int unsigned                pct_r = 100;
  int unsigned                pct_aw = 100;
  int unsigned                pct_w = 100;
  int unsigned                pct_b = 100;
  int unsigned                base_latency = BASE_LATENCY;
  int unsigned                extra_latency = 0;
  bit                         extra_fixed = 1'b0;
  bit                         reorder = 1'b1;
  bit                         interleave = 1'b1;
  bit                         turns = 1'b0;
  bit                         write_check = 1'b1;
  bit                         w_after_aw = 1'b0;
  bit                         check_reset_outputs = 1'b1;

  // Counters
  longint unsigned            cycle = 0;
  int unsigned                errors = 0;
  int unsigned                reads_outstanding = 0;
  int unsigned                reads_outstanding_max = 0;
  int unsigned                writes_outstanding = 0;
  int unsigned                writes_outstanding_max = 0;
  int unsigned                ar_count = 0;
  int unsigned                aw_count = 0;
  int unsigned                r_beats = 0;
  int unsigned                w_beats = 0;
  int unsigned                b_count = 0;
  int unsigned                error_responses = 0;
  write_log_t                 write_log                   [$];

  // State
  beat_t                      mem                         [longint unsigned];
  read_burst_t                reads                       [$];
  write_burst_t               aw_queue                    [$];
  write_beat_t                w_queue                     [$];
  write_resp_t                b_queue                     [$];
  range_rule_t                range_rules                 [$];
  count_rule_t                count_rules                 [$];
  region_t                    regions                     [$];
  longint unsigned            serial_next = 0;
  longint unsigned            r_serial;
  int unsigned                turn_id = IDS - 1;
  int unsigned                seed_pending = SEED;

  logic                       arready_r;
  logic                       awready_r;
  logic                       wready_r;
  logic                       rvalid_r;
  logic            [ID_W-1:0] rid_r;
  beat_t                      rdata_r;
  logic            [     1:0] rresp_r;
  logic                       rlast_r;
  logic                       bvalid_r;
  logic            [ID_W-1:0] bid_r;
  logic            [     1:0] bresp_r;

  // Nothing leaves the model while its reset is low
  assign o_axi_arready = arready_r && i_rst_n;
  assign o_axi_awready = awready_r && i_rst_n;
  assign o_axi_wready  = wready_r && i_rst_n;
  assign o_axi_rvalid  = rvalid_r && i_rst_n;
  assign o_axi_rid     = rid_r;
  assign o_axi_rdata   = rdata_r;
  assign o_axi_rresp   = rresp_r;
  assign o_axi_rlast   = rlast_r;
  assign o_axi_bvalid  = bvalid_r && i_rst_n;
  assign o_axi_bid     = bid_r;
  assign o_axi_bresp   = bresp_r;

  initial begin
    arready_r = 1'b0;
    awready_r = 1'b0;
    wready_r  = 1'b0;
    rvalid_r  = 1'b0;
    rid_r     = '0;
    rdata_r   = '0;
    rresp_r   = '0;
    rlast_r   = 1'b0;
    bvalid_r  = 1'b0;
    bid_r     = '0;
    bresp_r   = '0;
  end

  function automatic void fail(input string what);
    errors++;
    $error("%s: %0d: %s", NAME, cycle, what);
  endfunction

  // Backdoor
  function automatic longint unsigned beat_index(input addr_t addr);
    return longint'(addr) >> SIZE_LOG2;
  endfunction

  // Never-written beats read as a pattern of their address, so a wrong
  // address shows up as wrong data instead of zeros.
  function automatic beat_t unwritten_beat(input longint unsigned index);
    beat_t data;
    for (int w = 0; w < DATA_W / 32; w++) begin
      data[32*w+:32] = 32'((index << SIZE_LOG2) + 4 * w) * 32'h9E37_79B1 ^ 32'h5A5A_A5A5;
    end
    return data;
  endfunction

  function automatic beat_t peek_beat(input addr_t addr);
    longint unsigned index = beat_index(addr);
    return mem.exists(index) ? mem[index] : unwritten_beat(index);
  endfunction

  function automatic void poke_beat(input addr_t addr, input beat_t data);
    mem[beat_index(addr)] = data;
  endfunction

  function automatic void poke_masked(input addr_t addr, input beat_t data,
                                      input logic [BYTES-1:0] strb);
    beat_t old = peek_beat(addr);
    for (int b = 0; b < BYTES; b++) begin
      if (strb[b]) begin
        old[8*b+:8] = data[8*b+:8];
      end
    end
    mem[beat_index(addr)] = old;
  endfunction

  function automatic int unsigned byte_lane(input addr_t addr);
    return int'(addr[SIZE_LOG2-1:0]);
  endfunction

  function automatic logic [7:0] peek_byte(input addr_t addr);
    beat_t data = peek_beat(addr);
    return data[8*byte_lane(addr)+:8];
  endfunction

  function automatic void poke_byte(input addr_t addr, input logic [7:0] value);
    beat_t             data = '0;
    logic  [BYTES-1:0] strb = '0;
    data[8*byte_lane(addr)+:8] = value;
    strb[byte_lane(addr)] = 1'b1;
    poke_masked(addr, data, strb);
  endfunction

  function automatic void poke_u32(input addr_t addr, input logic [31:0] value);
    for (int b = 0; b < 4; b++) poke_byte(addr + addr_t'(b), value[8*b+:8]);
  endfunction

  function automatic void poke_u64(input addr_t addr, input logic [63:0] value);
    for (int b = 0; b < 8; b++) poke_byte(addr + addr_t'(b), value[8*b+:8]);
  endfunction

  function automatic logic [31:0] peek_u32(input addr_t addr);
    logic [31:0] value;
    for (int b = 0; b < 4; b++) value[8*b+:8] = peek_byte(addr + addr_t'(b));
    return value;
  endfunction

  function automatic logic [63:0] peek_u64(input addr_t addr);
    logic [63:0] value;
    for (int b = 0; b < 8; b++) value[8*b+:8] = peek_byte(addr + addr_t'(b));
    return value;
  endfunction

  function automatic void clear_memory();
    mem.delete();
  endfunction

  // Write regions, byte ranges [lo, hi)
  function automatic void allow_writes(input addr_t lo, input addr_t hi);
    region_t region;
    region.lo = lo;
    region.hi = hi;
    regions.push_back(region);
  endfunction

  function automatic void clear_write_regions();
    regions.delete();
  endfunction

  function automatic bit write_allowed(input addr_t addr);
    foreach (regions[i]) begin
      if (addr >= regions[i].lo && addr < regions[i].hi) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Error rules. A range rule hits every read beat, or every write burst
  // with a beat, whose address lies in [lo, hi). A count rule hits the
  // burst that comes skip bursts from now on its channel (and ID, or any
  // ID for -1), and is used up.
  function automatic void error_range(input int channel, input addr_t lo, input addr_t hi,
                                      input logic [1:0] resp);
    range_rule_t rule;
    rule.channel = channel;
    rule.lo = lo;
    rule.hi = hi;
    rule.resp = resp;
    range_rules.push_back(rule);
  endfunction

  function automatic void error_count(input int channel, input int id, input int unsigned skip,
                                      input logic [1:0] resp);
    count_rule_t rule;
    rule.channel = channel;
    rule.id = id;
    rule.skip = skip;
    rule.resp = resp;
    count_rules.push_back(rule);
  endfunction

  function automatic void remove_error_range(input int channel, input addr_t lo, input addr_t hi);
    for (int i = range_rules.size() - 1; i >= 0; i--) begin
      if (range_rules[i].channel == channel && range_rules[i].lo == lo && range_rules[i].hi == hi) begin
        range_rules.delete(i);
      end
    end
  endfunction

  function automatic void clear_errors();
    range_rules.delete();
    count_rules.delete();
  endfunction

  function automatic logic [1:0] range_resp(input int channel, input addr_t addr);
    foreach (range_rules[i]) begin
      if (range_rules[i].channel == channel && addr >= range_rules[i].lo &&
          addr < range_rules[i].hi) begin
        return range_rules[i].resp;
      end
    end
    return RESP_OKAY;
  endfunction

  function automatic logic [1:0] count_resp(input int channel, input logic [ID_W-1:0] id);
    logic [1:0] resp = RESP_OKAY;
    for (int i = 0; i < count_rules.size(); i++) begin
      if (count_rules[i].channel == channel &&
          (count_rules[i].id < 0 || count_rules[i].id == int'(id))) begin
        if (count_rules[i].skip == 0) begin
          if (resp == RESP_OKAY) resp = count_rules[i].resp;
          count_rules.delete(i);
          i--;
        end else begin
          count_rules[i].skip--;
        end
      end
    end
    return resp;
  endfunction

  function automatic bit idle();
    return reads.size() == 0 && aw_queue.size() == 0 && w_queue.size() == 0 &&
        b_queue.size() == 0 && !rvalid_r && !bvalid_r;
  endfunction

  function automatic int unsigned reads_outstanding_id(input logic [ID_W-1:0] id);
    int unsigned count = 0;
    foreach (reads[i]) if (reads[i].id == id) count++;
    return count;
  endfunction

  // Random choices, all from this process
  function automatic bit chance(input int unsigned pct);
    return ($urandom % 100) < pct;
  endfunction

  function automatic longint unsigned latency();
    int unsigned extra;
    extra = extra_fixed ? extra_latency : (extra_latency == 0 ? 0 : $urandom % (extra_latency + 1));
    return longint'(base_latency) + longint'(extra);
  endfunction

  function automatic beat_t garbage();
    beat_t data;
    for (int w = 0; w < DATA_W / 32; w++) data[32*w+:32] = $urandom;
    return data;
  endfunction

  // Address checks shared by AR and AW
  function automatic void check_address(input string channel, input logic [ID_W-1:0] id,
                                        input addr_t addr, input logic [LEN_W-1:0] len,
                                        input logic [2:0] size, input logic [1:0] burst);
    longint unsigned first_page;
    longint unsigned last_page;
    if ($isunknown({id, addr, len, size, burst})) begin
      fail($sformatf("%s payload has X", channel));
      return;
    end
    if (size != 3'(SIZE_LOG2))
      fail($sformatf("%s size %0d, expected %0d", channel, size, SIZE_LOG2));
    if (burst != BURST_INCR) fail($sformatf("%s burst type %0d, expected INCR", channel, burst));
    if (int'(len) > MAX_LEN) fail($sformatf("%s len %0d above %0d", channel, len, MAX_LEN));
    if (byte_lane(addr) != 0) fail($sformatf("%s address 0x%0h not beat aligned", channel, addr));
    first_page = longint'(addr) >> PAGE_LOG2;
    last_page  = (longint'(addr) + (longint'(len) + 1) * BYTES - 1) >> PAGE_LOG2;
    if (first_page != last_page) begin
      fail($sformatf("%s burst at 0x%0h of %0d beats crosses 4 KB", channel, addr, len + 1));
    end
  endfunction

  // Valid held and payload stable until ready
  logic                           prev_ar_wait = 1'b0;
  logic                           prev_aw_wait = 1'b0;
  logic                           prev_w_wait = 1'b0;
  logic [ID_W+ADDR_W+LEN_W+5-1:0] prev_ar;
  logic [ID_W+ADDR_W+LEN_W+5-1:0] prev_aw;
  logic [         DATA_W+BYTES:0] prev_w;

  function automatic void check_held();
    logic [ID_W+ADDR_W+LEN_W+5-1:0] ar;
    logic [ID_W+ADDR_W+LEN_W+5-1:0] aw;
    logic [DATA_W+BYTES:0] w;
    ar = {i_axi_arid, i_axi_araddr, i_axi_arlen, i_axi_arsize, i_axi_arburst};
    aw = {i_axi_awid, i_axi_awaddr, i_axi_awlen, i_axi_awsize, i_axi_awburst};
    w  = {i_axi_wdata, i_axi_wstrb, i_axi_wlast};
    if ($isunknown({i_axi_arvalid, i_axi_awvalid, i_axi_wvalid})) fail("AR, AW or W valid is X");
    if (prev_ar_wait && !(i_axi_arvalid === 1'b1)) fail("ARVALID dropped before ARREADY");
    if (prev_ar_wait && i_axi_arvalid === 1'b1 && ar !== prev_ar)
      fail("AR payload changed while waiting");
    if (prev_aw_wait && !(i_axi_awvalid === 1'b1)) fail("AWVALID dropped before AWREADY");
    if (prev_aw_wait && i_axi_awvalid === 1'b1 && aw !== prev_aw)
      fail("AW payload changed while waiting");
    if (prev_w_wait && !(i_axi_wvalid === 1'b1)) fail("WVALID dropped before WREADY");
    if (prev_w_wait && i_axi_wvalid === 1'b1 && w !== prev_w)
      fail("W payload changed while waiting");
    prev_ar_wait = i_axi_arvalid === 1'b1 && !o_axi_arready;
    prev_aw_wait = i_axi_awvalid === 1'b1 && !o_axi_awready;
    prev_w_wait  = i_axi_wvalid === 1'b1 && !o_axi_wready;
    prev_ar      = ar;
    prev_aw      = aw;
    prev_w       = w;
  endfunction

  function automatic void drop_all();
    reads.delete();
    aw_queue.delete();
    w_queue.delete();
    b_queue.delete();
    reads_outstanding  = 0;
    writes_outstanding = 0;
    prev_ar_wait       = 1'b0;
    prev_aw_wait       = 1'b0;
    prev_w_wait        = 1'b0;
  endfunction

  // Read channel
  function automatic void accept_ar();
    read_burst_t burst;
    check_address("AR", i_axi_arid, i_axi_araddr, i_axi_arlen, i_axi_arsize, i_axi_arburst);
    burst.id     = i_axi_arid;
    burst.addr   = i_axi_araddr;
    burst.beats  = int'(i_axi_arlen) + 1;
    burst.sent   = 0;
    burst.due    = cycle + latency();
    burst.forced = count_resp(CH_READ, i_axi_arid);
    burst.serial = serial_next++;
    reads.push_back(burst);
    ar_count++;
    reads_outstanding++;
    if (reads_outstanding > reads_outstanding_max) reads_outstanding_max = reads_outstanding;
    if (reads_outstanding > MAX_READS) begin
      fail($sformatf(
           "%0d read bursts outstanding, at most %0d allowed", reads_outstanding, MAX_READS));
    end
  endfunction

  function automatic int find_read(input longint unsigned serial);
    foreach (reads[i]) if (reads[i].serial == serial) return i;
    return -1;
  endfunction

  // Picks the next read beat: the oldest burst of each ID may go once due,
  // across IDs in any order when reordering, or the due IDs in turn, and a
  // started burst keeps the channel unless interleaving is on.
  function automatic int pick_read();
    logic [IDS-1:0] seen = '0;
    int             eligible  [$];
    foreach (reads[i]) begin
      if (!seen[reads[i].id]) begin
        seen[reads[i].id] = 1'b1;
        if (!interleave && reads[i].sent != 0) return i;
        if (reads[i].due <= cycle) eligible.push_back(i);
      end
    end
    if (eligible.size() == 0) return -1;
    if (turns) return next_turn(eligible);
    if (!reorder) return (eligible[0] == 0) ? 0 : -1;
    return eligible[$urandom%eligible.size()];
  endfunction

  // Due IDs in turn: the first ID after the one that started the last burst
  function automatic int next_turn(input int eligible[$]);
    int          best = -1;
    int unsigned best_distance = IDS;
    int unsigned distance;
    foreach (eligible[e]) begin
      distance = (reads[eligible[e]].id + IDS - turn_id - 1) % IDS;
      if (distance < best_distance) begin
        best_distance = distance;
        best = eligible[e];
      end
    end
    return best;
  endfunction

  function automatic void present_read(input int index);
    addr_t       addr;
    logic  [1:0] resp;
    addr = reads[index].addr + addr_t'(reads[index].sent * BYTES);
    resp = reads[index].forced;
    if (resp == RESP_OKAY) resp = range_resp(CH_READ, addr);
    r_serial = reads[index].serial;
    if (reads[index].sent == 0) turn_id = reads[index].id;
    rvalid_r <= 1'b1;
    rid_r    <= reads[index].id;
    rresp_r  <= resp;
    rlast_r  <= (reads[index].sent + 1 == reads[index].beats);
    rdata_r  <= (resp == RESP_OKAY) ? peek_beat(addr) : garbage();
  endfunction

  function automatic void read_beat_taken();
    int index = find_read(r_serial);
    r_beats++;
    if (rresp_r != RESP_OKAY) error_responses++;
    reads[index].sent++;
    if (reads[index].sent == reads[index].beats) begin
      reads.delete(index);
      reads_outstanding--;
    end
  endfunction

  // Write channels
  function automatic void accept_aw();
    write_burst_t burst;
    logic [1:0] resp;
    check_address("AW", i_axi_awid, i_axi_awaddr, i_axi_awlen, i_axi_awsize, i_axi_awburst);
    burst.id       = i_axi_awid;
    burst.addr     = i_axi_awaddr;
    burst.beats    = int'(i_axi_awlen) + 1;
    burst.taken    = 0;
    burst.aw_cycle = cycle;
    resp           = count_resp(CH_WRITE, i_axi_awid);
    for (int b = 0; b < burst.beats && resp == RESP_OKAY; b++) begin
      resp = range_resp(CH_WRITE, burst.addr + addr_t'(b * BYTES));
    end
    burst.resp = resp;
    aw_queue.push_back(burst);
    aw_count++;
    writes_outstanding++;
    if (writes_outstanding > writes_outstanding_max) writes_outstanding_max = writes_outstanding;
    if (writes_outstanding > MAX_WRITES) begin
      fail($sformatf(
           "%0d write bursts outstanding, at most %0d allowed", writes_outstanding, MAX_WRITES));
    end
  endfunction

  function automatic void accept_w();
    write_beat_t beat;
    int unsigned owed = 0;
    foreach (aw_queue[i]) owed += aw_queue[i].beats - aw_queue[i].taken;
    if (i_axi_awvalid === 1'b1 && !awready_r) owed += int'(i_axi_awlen) + 1;
    if (w_after_aw && owed <= w_queue.size()) fail("W beat before its burst's address");
    if ($isunknown({i_axi_wstrb, i_axi_wlast})) fail("W strobes or WLAST have X");
    for (int b = 0; b < BYTES; b++) begin
      if (i_axi_wstrb[b] === 1'b1 && $isunknown(i_axi_wdata[8*b+:8])) begin
        fail($sformatf("W byte %0d has X under its strobe", b));
        break;
      end
    end
    beat.data = i_axi_wdata;
    beat.strb = i_axi_wstrb;
    beat.last = i_axi_wlast;
    w_queue.push_back(beat);
    w_beats++;
  endfunction

  // Beats meet their addresses in order, since AXI4 has no write interleaving
  function automatic void merge_writes();
    write_beat_t beat;
    write_resp_t resp;
    addr_t       addr;
    while (aw_queue.size() != 0 && w_queue.size() != 0) begin
      beat = w_queue.pop_front();
      addr = aw_queue[0].addr + addr_t'(aw_queue[0].taken * BYTES);
      if (beat.last !== (aw_queue[0].taken + 1 == aw_queue[0].beats)) begin
        fail($sformatf(
             "WLAST %0b on beat %0d of a %0d-beat burst at 0x%0h",
             beat.last,
             aw_queue[0].taken,
             aw_queue[0].beats,
             aw_queue[0].addr
             ));
      end
      if (write_check) begin
        for (int b = 0; b < BYTES; b++) begin
          if (beat.strb[b] && !write_allowed(addr + addr_t'(b))) begin
            fail($sformatf(
                 "write strobe on byte 0x%0h outside the allowed regions", addr + addr_t'(b)));
            break;
          end
        end
      end
      if (aw_queue[0].resp == RESP_OKAY) poke_masked(addr, beat.data, beat.strb);
      aw_queue[0].taken++;
      if (aw_queue[0].taken == aw_queue[0].beats) begin
        resp.id       = aw_queue[0].id;
        resp.resp     = aw_queue[0].resp;
        resp.due      = cycle + latency();
        resp.addr     = aw_queue[0].addr;
        resp.beats    = aw_queue[0].beats;
        resp.aw_cycle = aw_queue[0].aw_cycle;
        b_queue.push_back(resp);
        void'(aw_queue.pop_front());
      end
    end
  endfunction

  // Responses of one ID leave in order, different IDs in any order
  function automatic int pick_response();
    logic [IDS-1:0] seen = '0;
    int             eligible  [$];
    foreach (b_queue[i]) begin
      if (!seen[b_queue[i].id]) begin
        seen[b_queue[i].id] = 1'b1;
        if (b_queue[i].due <= cycle) eligible.push_back(i);
      end
    end
    if (eligible.size() == 0) return -1;
    if (!reorder) return (eligible[0] == 0) ? 0 : -1;
    return eligible[$urandom%eligible.size()];
  endfunction

  int b_index = -1;

  function automatic void response_taken();
    write_log_t entry;
    entry.addr     = b_queue[b_index].addr;
    entry.beats    = b_queue[b_index].beats;
    entry.resp     = b_queue[b_index].resp;
    entry.aw_cycle = b_queue[b_index].aw_cycle;
    entry.b_cycle  = cycle;
    write_log.push_back(entry);
    if (entry.resp != RESP_OKAY) error_responses++;
    b_queue.delete(b_index);
    b_index = -1;
    b_count++;
    writes_outstanding--;
  endfunction

  // One clock of the model
  always @(posedge i_clk) begin
    int index;
    if (seed_pending != 0) begin
      void'($urandom(seed_pending));
      seed_pending = 0;
    end

    if (!i_rst_n) begin
      if (check_reset_outputs && (i_axi_arvalid !== 1'b0 || i_axi_awvalid !== 1'b0 ||
                                  i_axi_wvalid !== 1'b0 || i_axi_rready !== 1'b0 ||
                                  i_axi_bready !== 1'b0)) begin
        fail("master valid or ready output not low during reset");
      end
      drop_all();
      b_index = -1;
      arready_r <= 1'b0;
      awready_r <= 1'b0;
      wready_r  <= 1'b0;
      rvalid_r  <= 1'b0;
      bvalid_r  <= 1'b0;
    end else begin
      check_held();

      // Handshakes of this clock
      if (rvalid_r && i_axi_rready === 1'b1) read_beat_taken();
      if (bvalid_r && i_axi_bready === 1'b1) response_taken();
      if (i_axi_arvalid === 1'b1 && arready_r) accept_ar();
      if (i_axi_awvalid === 1'b1 && awready_r) accept_aw();
      if (i_axi_wvalid === 1'b1 && wready_r) accept_w();
      merge_writes();

      // Next read beat, held until taken
      if (!rvalid_r || i_axi_rready === 1'b1) begin
        rvalid_r <= 1'b0;
        if (chance(pct_r)) begin
          index = pick_read();
          if (index >= 0) present_read(index);
        end
      end

      // Next write response
      if (!bvalid_r || i_axi_bready === 1'b1) begin
        bvalid_r <= 1'b0;
        if (chance(pct_b)) begin
          b_index = pick_response();
          if (b_index >= 0) begin
            bvalid_r <= 1'b1;
            bid_r    <= b_queue[b_index].id;
            bresp_r  <= b_queue[b_index].resp;
          end
        end
      end

      arready_r <= chance(pct_ar);
      awready_r <= chance(pct_aw);
      wready_r  <= chance(pct_w);
    end
    cycle++;
  end

endmodule
