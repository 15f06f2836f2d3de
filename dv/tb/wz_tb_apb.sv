// =============================================================================
// wz_tb_apb.sv : APB4 master with checked reads and writes
// =============================================================================

module wz_tb_apb
  import wz_pkg::*;
  import wz_tb_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    output logic                    psel,
    output logic                    penable,
    output logic                    pwrite,
    output logic [  APB_ADDR_W-1:0] paddr,
    output logic [  APB_DATA_W-1:0] pwdata,
    output logic [APB_DATA_W/8-1:0] pstrb,
    output logic [             2:0] pprot,
    input  logic [  APB_DATA_W-1:0] prdata,
    input  logic                    pready,
    input  logic                    pslverr
);

  localparam int unsigned WAIT_LIMIT = 64;

  typedef enum logic [1:0] {
    PHASE_IDLE,
    PHASE_SETUP,
    PHASE_ACCESS
  } phase_e;

  typedef struct {
    bit                    write;
    logic [APB_ADDR_W-1:0] addr;
    logic [31:0]           data;
    logic [3:0]            strb;
  } request_t;

  request_t               requests    [$];
  request_t               current;
  phase_e                 phase;
  int unsigned            waits;
  longint unsigned        submitted;
  longint unsigned        completed;
  logic            [31:0] last_rdata;
  bit                     last_slverr;
  int unsigned            accesses;

  initial begin
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
    pstrb   = '0;
    pprot   = '0;
    phase   = PHASE_IDLE;
  end

  function automatic void start(input request_t request);
    current = request;
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= request.write;
    paddr   <= request.addr;
    pwdata  <= request.write ? request.data : 32'h0;
    pstrb   <= request.write ? request.strb : 4'h0;
    phase = PHASE_SETUP;
  endfunction

  // Back-to-back transfers keep PSEL high between them
  always @(posedge clk) begin
    case (phase)
      PHASE_IDLE: begin
        if (requests.size() != 0) start(requests.pop_front());
      end
      PHASE_SETUP: begin
        penable <= 1'b1;
        waits = 0;
        phase = PHASE_ACCESS;
      end
      default: begin
        waits++;
        if (pready) begin
          last_rdata  = prdata;
          last_slverr = pslverr;
          if ($isunknown(pslverr) || (!current.write && $isunknown(prdata))) begin
            tb_error("apb", $sformatf("unknown PRDATA or PSLVERR at %03x", current.addr));
          end
          if (waits != 1)
            tb_error("apb", $sformatf("access to %03x took %0d wait states", current.addr, waits - 1));
          accesses++;
          completed++;
          if (requests.size() != 0) begin
            start(requests.pop_front());
          end else begin
            psel    <= 1'b0;
            penable <= 1'b0;
            phase = PHASE_IDLE;
          end
        end else if (waits > WAIT_LIMIT) begin
          tb_error("apb", $sformatf("no PREADY within %0d cycles at %03x", WAIT_LIMIT, current.addr));
          completed++;
          psel    <= 1'b0;
          penable <= 1'b0;
          phase = PHASE_IDLE;
        end
      end
    endcase
  end

  // Queue one transfer without waiting for it
  function automatic longint unsigned post(input bit write, input logic [APB_ADDR_W-1:0] addr,
                                           input logic [31:0] wdata, input logic [3:0] strb);
    requests.push_back('{write: write, addr: addr, data: wdata, strb: strb});
    submitted++;
    return submitted;
  endfunction

  task automatic transfer(input bit write, input logic [APB_ADDR_W-1:0] addr, input logic [31:0] wdata,
                          input logic [3:0] strb, output logic [31:0] rdata, output bit slverr);
    longint unsigned ticket;
    ticket = post(write, addr, wdata, strb);
    while (completed < ticket) @(posedge clk);
    rdata  = last_rdata;
    slverr = last_slverr;
  endtask

  task automatic write(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] data, input bit expect_error = 0,
                       input logic [3:0] strb = 4'hF);
    logic [31:0] unused;
    bit          slverr;
    transfer(1'b1, addr, data, strb, unused, slverr);
    if (slverr != expect_error) begin
      tb_error("apb", $sformatf(
               "write %03x = %08x: PSLVERR %0d, expected %0d", addr, data, slverr, expect_error));
    end
  endtask

  task automatic read(input logic [APB_ADDR_W-1:0] addr, output logic [31:0] data,
                      input bit expect_error = 0);
    bit slverr;
    transfer(1'b0, addr, 32'h0, 4'h0, data, slverr);
    if (slverr != expect_error) begin
      tb_error("apb", $sformatf("read %03x: PSLVERR %0d, expected %0d", addr, slverr, expect_error));
    end
  endtask

  task automatic check(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] expect_value,
                       input logic [31:0] mask, input bit expect_error = 0);
    logic [31:0] data;
    read(addr, data, expect_error);
    if ((data & mask) != (expect_value & mask)) begin
      tb_error("apb", $sformatf(
               "read %03x: expected %08x (mask %08x), seen %08x", addr, expect_value, mask, data));
    end
  endtask

  a_ready_in_reset :
  assert property (@(posedge clk) reset_checks_on && !rst_n |-> !pready)
  else $error("apb: PREADY asserted in reset");

endmodule
