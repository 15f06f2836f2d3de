// =============================================================================
// wz_hiz_mark_queue.sv : Poison marks beside a HiZ descriptor queue
// =============================================================================

// The queue beside it keeps its words in a RAM or behind a FIFO interface, so the tile and
// mark of each slot are copied here in flops, with pointers that follow the queue's own.
module wz_hiz_mark_queue
  import wz_pkg::*;
#(
    parameter int unsigned DEPTH     = 16,
    parameter bit          HEAD_LIVE = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // Depth-cache poison request taken in this cycle
    input logic         mark_valid,
    input wz_tile_ref_t mark_tile,

    // Queue writes and reads
    input logic         queue_push,
    input logic         queue_push_desc,
    input wz_tile_ref_t queue_push_tile,
    input logic         queue_push_mark,
    input logic         queue_pop,

    // Mark of the queue head, with this cycle's request when HEAD_LIVE is set
    output logic head_mark
);

  localparam int unsigned PtrW = $clog2(DEPTH);

  logic         [ PtrW-1:0] write_ptr_q;
  logic         [ PtrW-1:0] read_ptr_q;
  logic         [DEPTH-1:0] slot_desc_q;
  wz_tile_ref_t [DEPTH-1:0] slot_tile_q;
  logic         [DEPTH-1:0] slot_mark_q;
  logic         [DEPTH-1:0] slot_mark;

  for (genvar q = 0; q < DEPTH; q++) begin : g_slot
    assign slot_mark[q] = mark_valid && slot_desc_q[q] && (slot_tile_q[q] == mark_tile);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_desc_q[q] <= 1'b0;
        slot_mark_q[q] <= 1'b0;
      end else if (queue_push && write_ptr_q == PtrW'(q)) begin
        slot_desc_q[q] <= queue_push_desc;
        slot_mark_q[q] <= queue_push_mark;
      end else if (slot_mark[q]) begin
        slot_mark_q[q] <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (queue_push && write_ptr_q == PtrW'(q)) begin
        slot_tile_q[q] <= queue_push_tile;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
    end else begin
      if (queue_push) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (queue_pop) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
    end
  end

  assign head_mark = slot_mark_q[read_ptr_q] || (HEAD_LIVE && slot_mark[read_ptr_q]);

endmodule
