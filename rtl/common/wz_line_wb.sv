// =============================================================================
// wz_line_wb.sv : Cache line write-backs with pending-write records
// =============================================================================

// Serves the HiZ and tile-table caches. A write takes a pending-write record when its line is
// read, its data joins the queue when it is ready, and the record answers the response. The
// line itself stays resident until then, so an error response can keep it.
module wz_line_wb
  import wz_pkg::*;
#(
    parameter int unsigned IDS         = 12,
    parameter int unsigned ID_BASE     = 52,
    parameter int unsigned LINE_NUM_W  = 9,
    parameter int unsigned KIND_W      = 2,
    parameter int unsigned INDEX_W     = 21,
    parameter int unsigned QUEUE_DEPTH = 4,
    parameter wz_mem_obj_e OBJ         = OBJ_HIZ
) (
    input logic clk,
    input logic rst_n,

    // Pending-write records
    output logic                           wb_alloc_ready,
    output logic         [$clog2(IDS)-1:0] wb_alloc_id,
    input  logic                           wb_alloc_take,
    input  logic         [ LINE_NUM_W-1:0] wb_alloc_line,
    input  logic         [     KIND_W-1:0] wb_alloc_kind,
    input  wz_tile_ref_t                   wb_alloc_tile,
    input  logic         [    INDEX_W-1:0] wb_alloc_line_index,

    // Line data
    input  logic                             wb_push_valid,
    output logic                             wb_push_ready,
    input  logic [          $clog2(IDS)-1:0] wb_push_id,
    input  logic [           AXI_DATA_W-1:0] wb_push_data,
    input  logic [           AXI_STRB_W-1:0] wb_push_strb,
    output logic [$clog2(QUEUE_DEPTH+1)-1:0] wb_queue_count,

    // Memory interface
    output logic          line_mem_wr_valid,
    input  logic          mem_line_wr_ready,
    output wz_mem_req_t   line_mem_wr_req,
    output logic          line_mem_wdata_valid,
    input  logic          mem_line_wdata_ready,
    output wz_mem_wdata_t line_mem_wdata,
    input  logic          mem_line_wresp_valid,
    input  wz_mem_wresp_t mem_line_wresp,

    // Responses and records in use
    output logic                                  wb_done_valid,
    output logic [LINE_NUM_W-1:0]                 wb_done_line,
    output logic [    KIND_W-1:0]                 wb_done_kind,
    output logic                                  wb_done_error,
    output logic [       IDS-1:0]                 wb_busy,
    output logic [       IDS-1:0][SURF_IDX_W-1:0] wb_surface,
    output logic [       IDS-1:0][   INDEX_W-1:0] wb_line_index,
    output logic                                  wb_idle
);

  localparam int unsigned IdW = $clog2(IDS);

  // ===========================================================================
  // Pending-write records
  // ===========================================================================

  typedef struct packed {
    logic [LINE_NUM_W-1:0] line;
    logic [KIND_W-1:0]     kind;
    wz_tile_ref_t          tile;
    logic [INDEX_W-1:0]    line_index;
  } record_t;

  record_t           alloc_record;
  record_t [IDS-1:0] record;
  logic    [IDS-1:0] busy;
  logic    [IdW-1:0] resp_id;

  assign alloc_record.line       = wb_alloc_line;
  assign alloc_record.kind       = wb_alloc_kind;
  assign alloc_record.tile       = wb_alloc_tile;
  assign alloc_record.line_index = wb_alloc_line_index;
  assign resp_id                 = IdW'(mem_line_wresp.id - AXI_ID_W'(ID_BASE));

  wz_id_pool #(
      .IDS  (IDS),
      .REC_W($bits(record_t))
  ) u_ids (
      .clk             (clk),
      .rst_n           (rst_n),
      .pool_free_valid (wb_alloc_ready),
      .pool_free_id    (wb_alloc_id),
      .pool_take       (wb_alloc_take),
      .pool_take_id    (wb_alloc_id),
      .pool_take_record(alloc_record),
      .pool_release    (mem_line_wresp_valid),
      .pool_release_id (resp_id),
      .pool_busy       (busy),
      .pool_record     (record)
  );

  assign wb_done_valid = mem_line_wresp_valid;
  assign wb_done_line  = record[resp_id].line;
  assign wb_done_kind  = record[resp_id].kind;
  assign wb_done_error = mem_line_wresp.error;
  assign wb_busy       = busy;

  for (genvar i = 0; i < IDS; i++) begin : g_record
    assign wb_surface[i]    = record[i].tile.surface;
    assign wb_line_index[i] = record[i].line_index;
  end

  // ===========================================================================
  // Request and data queues
  // ===========================================================================

  // The data waits in its own queue, so the next line's request can follow at once and two
  // tile-state lines of one beat can merge. Data is offered only behind its request.
  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
  } beat_t;

  localparam int unsigned CountW = $clog2(QUEUE_DEPTH + 1);

  beat_t              push_beat;
  beat_t              data_head;
  logic               data_valid;
  logic               data_in_ready;
  logic               data_pop;
  logic  [   IdW-1:0] request_id;
  logic               request_valid;
  logic               request_in_ready;
  logic               request_pop;
  logic  [CountW-1:0] request_count;
  logic  [CountW-1:0] ahead_q;

  assign push_beat.data = wb_push_data;
  assign push_beat.strb = wb_push_strb;
  assign wb_push_ready  = data_in_ready && request_in_ready;

  wz_fifo #(
      .WIDTH(IdW),
      .DEPTH(QUEUE_DEPTH)
  ) u_request_queue (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (wb_push_valid && wb_push_ready),
      .fifo_in_ready (request_in_ready),
      .fifo_in_data  (wb_push_id),
      .fifo_out_valid(request_valid),
      .fifo_out_ready(request_pop),
      .fifo_out_data (request_id),
      .fifo_count    (request_count)
  );

  wz_fifo #(
      .WIDTH($bits(beat_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_data_queue (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (wb_push_valid && wb_push_ready),
      .fifo_in_ready (data_in_ready),
      .fifo_in_data  (push_beat),
      .fifo_out_valid(data_valid),
      .fifo_out_ready(data_pop),
      .fifo_out_data (data_head),
      .fifo_count    (wb_queue_count)
  );

  assign line_mem_wr_valid          = request_valid;
  assign request_pop                = line_mem_wr_valid && mem_line_wr_ready;
  assign line_mem_wr_req.id         = AXI_ID_W'(ID_BASE) + AXI_ID_W'(request_id);
  assign line_mem_wr_req.obj        = OBJ;
  assign line_mem_wr_req.surface    = record[request_id].tile.surface;
  assign line_mem_wr_req.tile_x     = record[request_id].tile.tile_x;
  assign line_mem_wr_req.tile_y     = record[request_id].tile.tile_y;
  assign line_mem_wr_req.first_beat = '0;
  assign line_mem_wr_req.beats      = 7'd1;

  assign line_mem_wdata_valid       = data_valid && (ahead_q != '0);
  assign line_mem_wdata.data        = data_head.data;
  assign line_mem_wdata.strb        = data_head.strb;
  assign line_mem_wdata.last        = 1'b1;
  assign data_pop                   = line_mem_wdata_valid && mem_line_wdata_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead_q <= '0;
    end else begin
      ahead_q <= ahead_q + CountW'(request_pop) - CountW'(data_pop);
    end
  end

  assign wb_idle = (busy == '0) && !data_valid;

  /* verilator lint_off UNUSEDSIGNAL */  // the data queue is never shorter than the request queue
  logic unused_count;
  assign unused_count = (request_count != '0);
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
