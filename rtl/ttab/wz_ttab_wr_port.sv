// =============================================================================
// wz_ttab_wr_port.sv : Tile-table memory write port arbiter
// =============================================================================

module wz_ttab_wr_port
  import wz_pkg::*;
#(
    parameter int unsigned OWNER_DEPTH = 16
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      wb_mem_wr_valid,
    output logic                                      wb_mem_wr_ready,
    input  wz_mem_req_t                               wb_mem_wr_req,
    input  logic                                      wb_mem_wdata_valid,
    output logic                                      wb_mem_wdata_ready,
    input  wz_mem_wdata_t                             wb_mem_wdata,
    input  logic                                      raw_mem_wr_valid,
    output logic                                      raw_mem_wr_ready,
    input  wz_mem_req_t                               raw_mem_wr_req,
    input  logic                                      raw_mem_wdata_valid,
    output logic                                      raw_mem_wdata_ready,
    input  wz_mem_wdata_t                             raw_mem_wdata,
    output logic                                      ttab_mem_wr_valid,
    input  logic                                      mem_ttab_wr_ready,
    output wz_mem_req_t                               ttab_mem_wr_req,
    output logic                                      ttab_mem_wdata_valid,
    input  logic                                      mem_ttab_wdata_ready,
    output wz_mem_wdata_t                             ttab_mem_wdata,
    output logic          [$clog2(OWNER_DEPTH+1)-1:0] owner_count
);

  // Data follows the order of the requests taken, so the owner of each request is queued.
  // A raw request that was offered and not taken keeps the port until it is taken.
  logic take_raw;
  logic owner_valid;
  logic owner_raw;
  logic raw_locked_q;
  logic owner_room;
  logic owner_in_ready;

  assign take_raw = raw_mem_wr_valid && (!wb_mem_wr_valid || raw_locked_q);
  assign owner_room = (owner_count < ($clog2(OWNER_DEPTH + 1))'(OWNER_DEPTH));

  assign ttab_mem_wr_valid = (wb_mem_wr_valid || raw_mem_wr_valid) && owner_room;
  assign ttab_mem_wr_req = take_raw ? raw_mem_wr_req : wb_mem_wr_req;
  assign wb_mem_wr_ready = mem_ttab_wr_ready && owner_room && !take_raw;
  assign raw_mem_wr_ready = mem_ttab_wr_ready && owner_room && take_raw;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      raw_locked_q <= 1'b0;
    end else begin
      raw_locked_q <= take_raw && ttab_mem_wr_valid && !mem_ttab_wr_ready;
    end
  end

  wz_fifo #(
      .WIDTH(1),
      .DEPTH(OWNER_DEPTH)
  ) u_owner_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (ttab_mem_wr_valid && mem_ttab_wr_ready),
      .fifo_in_ready (owner_in_ready),
      .fifo_in_data  (take_raw),
      .fifo_out_valid(owner_valid),
      .fifo_out_ready(ttab_mem_wdata_valid && mem_ttab_wdata_ready && ttab_mem_wdata.last),
      .fifo_out_data (owner_raw),
      .fifo_count    (owner_count)
  );

  assign ttab_mem_wdata_valid = owner_valid && (owner_raw ? raw_mem_wdata_valid : wb_mem_wdata_valid);
  assign ttab_mem_wdata = owner_raw ? raw_mem_wdata : wb_mem_wdata;
  assign wb_mem_wdata_ready = owner_valid && !owner_raw && mem_ttab_wdata_ready;
  assign raw_mem_wdata_ready = owner_valid && owner_raw && mem_ttab_wdata_ready;

  /* verilator lint_off UNUSEDSIGNAL */  // room is checked before each push
  logic unused_ready;
  assign unused_ready = owner_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
