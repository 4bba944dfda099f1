// APB master of the testbenches, one access at a time
module tb_apb_master #(
    parameter int unsigned ADDR_W = 12,
    parameter int unsigned DATA_W = 32
) (
    input  logic              i_clk,
    output logic              o_psel,
    output logic              o_penable,
    output logic              o_pwrite,
    output logic [ADDR_W-1:0] o_paddr,
    output logic [DATA_W-1:0] o_pwdata,
    input  logic [DATA_W-1:0] i_prdata,
    input  logic              i_pready,
    input  logic              i_pslverr
);

  typedef enum int {
    APB_IDLE,
    APB_SETUP,
    APB_ACCESS,
    APB_DONE
  } apb_state_e;

  longint unsigned              cycle = 0;
  apb_state_e                   state = APB_IDLE;
  bit                           request = 1'b0;
  bit                           done = 1'b0;
  bit                           busy = 1'b0;
  bit                           request_write;
  logic            [ADDR_W-1:0] request_addr;
  logic            [DATA_W-1:0] request_data;
  logic            [DATA_W-1:0] response_data;
  logic                         response_error;

  // Clock of the last access's setup and access phases
  longint unsigned              setup_cycle = 0;
  longint unsigned              access_cycle = 0;
  int unsigned                  accesses = 0;

  initial begin
    o_psel    = 1'b0;
    o_penable = 1'b0;
    o_pwrite  = 1'b0;
    o_paddr   = '0;
    o_pwdata  = '0;
  end

  always @(posedge i_clk) cycle <= cycle + 1;

  // One process drives on falling edges and another samples on rising edges,
  // so that no APB signal has two writers in one time step
  always @(negedge i_clk) begin : driver
    case (state)
      APB_SETUP: begin
        o_penable = 1'b1;
        state     = APB_ACCESS;
      end
      APB_ACCESS: ;
      default: begin
        if (request) begin
          o_psel    = 1'b1;
          o_penable = 1'b0;
          o_pwrite  = request_write;
          o_paddr   = request_addr;
          o_pwdata  = request_data;
          request   = 1'b0;
          state     = APB_SETUP;
        end else begin
          o_psel    = 1'b0;
          o_penable = 1'b0;
          state     = APB_IDLE;
        end
      end
    endcase
  end

  always @(posedge i_clk) begin : monitor
    if (state == APB_SETUP) setup_cycle = cycle;
    if (state == APB_ACCESS && i_pready === 1'b1) begin
      response_data  = i_prdata;
      response_error = i_pslverr;
      access_cycle   = cycle;
      accesses++;
      done  = 1'b1;
      state = APB_DONE;
    end
  end

  // Callers from several processes queue here. The test of busy and the
  // claim run in one time step, so two callers cannot both pass.
  task automatic access (input bit write, input logic [ADDR_W-1:0] addr,
                         input logic [DATA_W-1:0] wdata, output logic [DATA_W-1:0] rdata,
                         output logic err);
    while (busy) @(posedge i_clk);
    busy          = 1'b1;
    request_write = write;
    request_addr  = addr;
    request_data  = wdata;
    done          = 1'b0;
    request       = 1'b1;
    wait (done);
    done  = 1'b0;
    rdata = response_data;
    err   = response_error;
    busy  = 1'b0;
  endtask

endmodule
