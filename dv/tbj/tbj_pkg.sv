// Ring registers, job records and status fields of the build J testbench
package tbj_pkg;

  import ank_pkg::*;

  typedef logic [AXI_ADDR_W-1:0] tb_addr_t;
  typedef logic [AXI_DATA_W-1:0] tb_beat_t;

  // Ring registers
  localparam logic [APB_ADDR_W-1:0] REG_RING_BASE_LO = 12'h080;
  localparam logic [APB_ADDR_W-1:0] REG_RING_BASE_HI = 12'h084;
  localparam logic [APB_ADDR_W-1:0] REG_RING_SIZE = 12'h088;
  localparam logic [APB_ADDR_W-1:0] REG_RING_HEAD = 12'h08C;
  localparam logic [APB_ADDR_W-1:0] REG_RING_TAIL = 12'h090;
  localparam logic [APB_ADDR_W-1:0] REG_RING_CTRL = 12'h094;
  localparam logic [APB_ADDR_W-1:0] REG_RING_FETCH = 12'h098;
  localparam logic [APB_ADDR_W-1:0] REG_JOB_STATUS = 12'h09C;

  localparam int JOB_STATUS_BUSY_BIT = 8;
  localparam logic [31:0] BUILD_J_BIT = 32'h0001_0000;

  // Interrupt bits of the build J events
  localparam int INT_JOB_DONE = 4;
  localparam int INT_RING_EMPTY = 5;
  localparam int INT_BUS_ERR = 6;

  // Job status word
  localparam int STATUS_DONE_BIT = 0;
  localparam int STATUS_ILLEGAL_BIT = 1;
  localparam int STATUS_DESC_ERR_BIT = 2;
  localparam int STATUS_H_ERR_BIT = 3;
  localparam int STATUS_Y_ERR_BIT = 4;
  localparam int STATUS_LLR_ERR_BIT = 5;
  localparam int STATUS_PRIOR_ERR_BIT = 6;
  localparam int STATUS_LIST_ERR_BIT = 7;
  localparam int STATUS_EXTR_BIT = 13;
  localparam int STATUS_PILOT_BIT = 14;
  localparam int STATUS_PILOT_ERR_BIT = 15;

  // Pilot list reads and the descriptor's entry count
  localparam logic [AXI_ID_W-1:0] LIST_READ_ID = 4'd4;
  localparam int PILOT_COUNT_BYTE = 44;

  // Job kinds written by the generator
  localparam int KIND_DATA = 1;
  localparam int KIND_DESC_ERR = 2;
  localparam int KIND_STATUS_ERR = 4;

  // Strobes of a status write and of the last beat of an odd LLR buffer
  localparam logic [AXI_STRB_W-1:0] STATUS_STRB = 64'h00FF_0000_0000_0000;
  localparam logic [AXI_STRB_W-1:0] HALF_STRB = 64'h0000_0000_FFFF_FFFF;

  typedef enum int {
    JOB_WAITING,
    JOB_POSTED,
    JOB_RETIRED,
    JOB_CANCELLED
  } job_state_e;

  typedef struct {
    tb_beat_t    desc;
    logic [63:0] status;
    int          kind;
    int          records;
    tb_addr_t    h_addr;
    int          h_beats;
    tb_addr_t    y_addr;
    int          y_beats;
    tb_addr_t    llr_addr;
    tb_addr_t    prior_addr;
    int          prior_beats;
    tb_addr_t    list_addr;
    int          list_beats;
    int          first_record;
    int          tones;
    int          symbols;
    int          rank_def_tones;
    int          zsat;
    int          ped_sat;
    int          llr_clip;
    int          k4;
    int          k16;
    bit          legal;
    job_state_e  state;
    int          slot;

    // Seen on the bus
    bit     fetched;
    longint fetch_cycle;
    int     h_read;
    int     y_read;
    int     prior_read;
    int     list_read;
    int     llr_sent;
    int     llr_bursts;
    int     llr_bursts_done;
    int     llr_bursts_expected;
    bit     status_issued;
    longint status_b_cycle;
    int     records_seen;
  } tb_job_t;

  typedef struct {
    int           job;
    tb_addr_t     addr;
    logic [255:0] data;
    bit           written;
  } tb_record_t;

  // Bursts of a buffer by the interface's length rule: 16 beats, shorter at
  // the end of the buffer or at a 4 KB boundary
  function automatic int burst_beats(tb_addr_t addr, int beats_left);
    int to_page;
    to_page = int'((PAGE_BYTES - (addr % PAGE_BYTES)) / BEAT_BYTES);
    return (beats_left < to_page) ? ((beats_left < 16) ? beats_left : 16) :
        ((to_page < 16) ? to_page : 16);
  endfunction

endpackage
