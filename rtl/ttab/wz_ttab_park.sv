// =============================================================================
// wz_ttab_park.sv : Parked tile-table requests and their replay order
// =============================================================================

// A request that waits on a line miss, or behind an older depth-cache request when answers
// must stay in order, is parked here and replayed from the head in arrival order. The head
// can be sent back to wait on another miss without leaving the queue.
module wz_ttab_park
  import wz_pkg::*;
  import wz_ttab_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  ttab_request_t                       s2_request_q,
    input  logic          [   TTAB_BLOCK_W-1:0] s2_block_q,
    input  logic          [                5:0] s2_tile_q,
    input  logic                                s2_replay_q,
    input  logic                                s2_park,
    input  logic                                s2_advance,
    input  logic                                s2_leave,
    input  logic                                s2_load_replay,
    input  logic                                park_target_valid,
    input  logic          [    TTAB_MISS_W-1:0] park_target,
    input  logic          [    TTAB_MISSES-1:0] miss_done,
    output logic                                park_push,
    output logic                                park_pop,
    output logic                                park_room,
    output logic                                park_head_valid,
    output ttab_park_t                          park_head,
    output logic                                park_ready,
    output logic                                park_has_miss,
    output logic          [    TTAB_MISS_W-1:0] park_miss,
    output logic          [TTAB_PARK_CNT_W-1:0] park_count,
    output logic                                parked_line_match,
    output logic          [TTAB_PARK_CNT_W-1:0] cache_parked_q
);

  localparam int unsigned Depth = TTAB_PARK_DEPTH;
  localparam int unsigned CountW = TTAB_PARK_CNT_W;
  localparam int unsigned PtrW = TTAB_PARK_W;

  ttab_park_t                   park_in;
  logic                         retarget_q;
  logic                         retarget_has_miss_q;
  logic       [TTAB_MISS_W-1:0] retarget_miss_q;
  logic                         head_in_s2_q;

  // A new request enters the queue, a replayed one stays at its head
  assign park_push = s2_park && !s2_replay_q;
  assign park_pop  = s2_advance && s2_replay_q;

  always_comb begin
    park_in          = '0;
    park_in.request  = s2_request_q;
    park_in.block    = s2_block_q;
    park_in.tile     = s2_tile_q;
    park_in.has_miss = park_target_valid;
    park_in.miss     = park_target;
  end

  wz_fifo #(
      .WIDTH($bits(ttab_park_t)),
      .DEPTH(Depth)
  ) u_park_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (park_push),
      .fifo_in_ready (park_room),
      .fifo_in_data  (park_in),
      .fifo_out_valid(park_head_valid),
      .fifo_out_ready(park_pop),
      .fifo_out_data (park_head),
      .fifo_count    (park_count)
  );

  // ===========================================================================
  // Lines of the parked requests
  // ===========================================================================

  // Kept beside the queue in the same order, so that a new request to a line with a request
  // parked never passes it
  logic [Depth-1:0]                   parked_line_valid_q;
  logic [Depth-1:0][  SURF_IDX_W-1:0] parked_line_surface_q;
  logic [Depth-1:0][TTAB_BLOCK_W-1:0] parked_line_block_q;
  logic [ PtrW-1:0]                   parked_write_q;
  logic [ PtrW-1:0]                   parked_read_q;

  always_comb begin
    parked_line_match = 1'b0;
    for (int i = 0; i < Depth; i++) begin
      if (parked_line_valid_q[i] && parked_line_surface_q[i] == s2_request_q.tile.surface &&
          parked_line_block_q[i] == s2_block_q) begin
        parked_line_match = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parked_line_valid_q <= '0;
      parked_write_q      <= '0;
      parked_read_q       <= '0;
    end else begin
      if (park_push) begin
        parked_line_valid_q[parked_write_q] <= 1'b1;
        parked_write_q                      <= parked_write_q + 1'b1;
      end
      if (park_pop) begin
        parked_line_valid_q[parked_read_q] <= 1'b0;
        parked_read_q                      <= parked_read_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (park_push) begin
      parked_line_surface_q[parked_write_q] <= s2_request_q.tile.surface;
      parked_line_block_q[parked_write_q]   <= s2_block_q;
    end
  end

  // ===========================================================================
  // Replay of the head
  // ===========================================================================

  assign park_has_miss = retarget_q ? retarget_has_miss_q : park_head.has_miss;
  assign park_miss = retarget_q ? retarget_miss_q : park_head.miss;
  assign park_ready = park_head_valid && !head_in_s2_q && (!park_has_miss || miss_done[park_miss]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retarget_q          <= 1'b0;
      retarget_has_miss_q <= 1'b0;
      retarget_miss_q     <= '0;
      head_in_s2_q        <= 1'b0;
      cache_parked_q      <= '0;
    end else begin
      if (park_pop) begin
        retarget_q <= 1'b0;
      end else if (s2_park && s2_replay_q) begin
        retarget_q          <= 1'b1;
        retarget_has_miss_q <= park_target_valid;
        retarget_miss_q     <= park_target;
      end
      if (s2_load_replay) begin
        head_in_s2_q <= 1'b1;
      end else if (s2_leave && s2_replay_q) begin
        head_in_s2_q <= 1'b0;
      end
      cache_parked_q <= cache_parked_q + CountW'(park_push && !s2_request_q.from_hiz &&
          !s2_request_q.is_clear) - CountW'(park_pop && !s2_request_q.from_hiz && !s2_request_q.is_clear);
    end
  end

endmodule
