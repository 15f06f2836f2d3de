// =============================================================================
// wz_hiz_chk.sv : HiZ handshake, order and memory-order assertions
// =============================================================================

module wz_hiz_chk
  import wz_pkg::*;
  import wz_hiz_pkg::*;
#(
    parameter int unsigned LINES = 512,
    parameter int unsigned LINE_TAG_W = 20
) (
    input logic                                                       clk,
    input logic                                                       rst_n,
    input wz_surface_t         [      SURFACES-1:0]                   front_all_surface,
    input logic                                                       front_hiz_desc_valid,
    input logic                                                       hiz_front_desc_ready,
    input logic                                                       front_hiz_range_valid,
    input logic                                                       hiz_front_range_pop,
    /* verilator lint_off UNUSEDSIGNAL */  // order is checked on the identity fields only
    input wz_desc_t                                                   front_hiz_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                                       hiz_cache_desc_valid,
    input logic                                                       cache_hiz_desc_ready,
    input wz_desc_t                                                   hiz_cache_desc,
    input logic                                                       hiz_cache_desc_direct,
    input logic                                                       hiz_cache_peek_valid,
    input wz_tile_ref_t                                               hiz_cache_peek,
    input logic                                                       hiz_front_cull_valid,
    input logic                                                       out_valid,
    input logic                                                       desc_push,
    input logic                                                       desc_in_ready,
    input logic                                                       fault_push,
    input logic                                                       fault_in_ready,
    input logic                                                       update_push,
    input logic                                                       update_in_ready,
    /* verilator lint_off UNUSEDSIGNAL */  // order is checked on the identity fields only
    input hiz_op_t                                                    out_op,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                [   STORE_IDX_W-1:0]                   hiz_front_cull_store_idx,
    input logic                                                       hiz_ttab_lookup_valid,
    input logic                                                       ttab_hiz_lookup_ready,
    input wz_hiz_ttab_lookup_t                                        hiz_ttab_lookup,
    input logic                                                       hiz_ttab_update_valid,
    input logic                                                       ttab_hiz_update_ready,
    input wz_ttab_update_t                                            hiz_ttab_update,
    input logic                                                       hiz_ctrl_fault_valid,
    input logic                                                       ctrl_hiz_fault_ready,
    input wz_fault_rec_t                                              hiz_ctrl_fault,
    input logic                                                       hiz_mem_rd_valid,
    input logic                                                       mem_hiz_rd_ready,
    input wz_mem_req_t                                                hiz_mem_rd_req,
    input logic                                                       mem_hiz_rdata_valid,
    input logic                                                       hiz_mem_wr_valid,
    input logic                                                       mem_hiz_wr_ready,
    input wz_mem_req_t                                                hiz_mem_wr_req,
    input logic                                                       hiz_mem_wdata_valid,
    input logic                                                       mem_hiz_wdata_ready,
    input wz_mem_wdata_t                                              hiz_mem_wdata,
    input logic                                                       mem_hiz_wresp_valid,
    input logic                [       HIZ_WBS-1:0]                   wb_busy,
    input logic                [       HIZ_WBS-1:0][  SURF_IDX_W-1:0] wb_surface,
    input logic                [       HIZ_WBS-1:0][LINE_INDEX_W-1:0] wb_line_index,
    input logic                                                       fill_alloc_valid,
    input logic                                                       fill_alloc_ready,
    input logic                                                       out_releases_pin,
    /* verilator lint_off UNUSEDSIGNAL */  // line numbers are carried at the width of the largest build
    input logic                [HIZ_LINE_MAX_W-1:0]                   out_line,
    input logic                [         LINES-1:0][             4:0] meta_pins_q,
    input logic                [         LINES-1:0]                   meta_valid_q,
    input logic                [         LINES-1:0]                   meta_filling_q,
    input logic                [         LINES-1:0]                   meta_held_q,
    input logic                [         LINES-1:0][  LINE_TAG_W-1:0] meta_tag_q,
    input logic                [         LINES-1:0]                   meta_tag_lost,
    input logic                [         LINES-1:0][  LINE_TAG_W-1:0] tag_main_fixed,
    input logic                [         LINES-1:0][  LINE_TAG_W-1:0] tag_copy_fixed,
    input logic                [         LINES-1:0]                   tag_main_double,
    input logic                [         LINES-1:0]                   tag_copy_double,
    input logic                                                       wb_alloc_take,
    input logic                [HIZ_LINE_MAX_W-1:0]                   wb_alloc_line,
    input logic                [    SURF_IDX_W-1:0]                   wb_alloc_surface,
    input logic                [  LINE_INDEX_W-1:0]                   wb_alloc_line_index,
    input logic                                                       front_hiz_surf_inval_valid,
    input logic                [    SURF_IDX_W-1:0]                   front_hiz_surf_inval_idx,
    input logic                                                       l2_alloc,
    input logic                [HIZ_LINE_MAX_W-1:0]                   alloc_line,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                                       hiz_ctrl_flush_done,
    input logic                                                       hiz_front_surf_inval_done,
    input logic                                                       hiz_front_clear_done,
    input logic                                                       cache_hiz_report_valid,
    input logic                                                       hiz_cache_report_ready,
    input logic                                                       cache_hiz_poison_valid,
    input logic                                                       hiz_cache_poison_ready,
    /* verilator lint_off UNUSEDSIGNAL */  // marks follow the tile only
    input wz_hiz_poison_t                                             cache_hiz_poison,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                                       hiz_ttab_poison_ready,
    input logic                                                       lookup_active,
    input logic                                                       ttab_intake_valid,
    input logic                                                       ttab_intake_pop,
    input wz_hiz_poison_t                                             ttab_intake,
    input logic                                                       cache_intake_valid,
    input logic                                                       cache_intake_pop,
    input wz_hiz_poison_t                                             cache_intake
);

  localparam int unsigned LineW = $clog2(LINES);
  localparam int unsigned OrderDepth = 64;

  // ===========================================================================
  // Descriptor order: every descriptor leaves, or is culled, in arrival order
  // ===========================================================================

  typedef struct packed {
    logic                   is_marker;
    logic [31:0]            marker_arg;
    logic [STORE_IDX_W-1:0] store_idx;
  } order_note_t;

  order_note_t       order_q       [OrderDepth];
  logic        [5:0] order_head_q;
  logic        [5:0] order_tail_q;
  logic        [6:0] order_count_q;
  logic              order_in;
  logic              order_out;
  order_note_t       order_head;

  assign order_in   = front_hiz_desc_valid && hiz_front_desc_ready;
  assign order_out  = out_valid && (out_op.kind == OP_DESC || out_op.kind == OP_MARKER);
  assign order_head = order_q[order_head_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_head_q  <= '0;
      order_tail_q  <= '0;
      order_count_q <= '0;
    end else begin
      if (order_in) begin
        order_tail_q <= order_tail_q + 1'b1;
      end
      if (order_out) begin
        order_head_q <= order_head_q + 1'b1;
      end
      order_count_q <= order_count_q + 7'(order_in) - 7'(order_out);
    end
  end

  always_ff @(posedge clk) begin
    if (order_in) begin
      order_q[order_tail_q] <= {
        front_hiz_desc.is_marker, front_hiz_desc.marker_arg, front_hiz_desc.store_idx
      };
    end
  end

  logic cache_poison_take;
  logic desc_leave;

  assign cache_poison_take = cache_hiz_poison_valid && hiz_cache_poison_ready;
  assign desc_leave = hiz_cache_desc_valid && cache_hiz_desc_ready && !hiz_cache_desc.is_marker;

  // Sampling the reset in properties is intended, not a second reset domain
  /* verilator lint_off SYNCASYNCNET */

  a_reset_quiet :
  assert property (@(posedge clk) (!rst_n ##1 !rst_n) |-> !hiz_front_desc_ready && !hiz_cache_desc_valid &&
                   !hiz_front_cull_valid && !hiz_ttab_lookup_valid && !hiz_ttab_update_valid &&
                   !hiz_ctrl_fault_valid && !hiz_mem_rd_valid && !hiz_mem_wr_valid && !hiz_mem_wdata_valid)
  else $error("%m: HiZ active in reset");

  a_range_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) hiz_front_range_pop |-> front_hiz_range_valid)
  else $error("%m: descriptor reached its test before its range");

  a_out_owned :
  assert property (@(posedge clk) disable iff (!rst_n) order_out |-> order_count_q != '0)
  else $error("%m: descriptor or cull without an arriving descriptor");

  a_result_order :
  assert property (@(posedge clk) disable iff (!rst_n) order_out |->
                   (out_op.desc.is_marker == order_head.is_marker) &&
                   (out_op.desc.is_marker ? out_op.desc.marker_arg == order_head.marker_arg :
                    out_op.desc.store_idx == order_head.store_idx))
  else $error("%m: descriptor left the record pipeline out of order");

  a_cull_result :
  assert property (@(posedge clk) disable iff (!rst_n) hiz_front_cull_valid |->
                   order_out && !out_op.desc.is_marker && hiz_front_cull_store_idx == out_op.desc.store_idx)
  else $error("%m: cull pulse without its descriptor");

  a_order_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) order_count_q <= 7'(OrderDepth))
  else $error("%m: more descriptors inside than the checker tracks");

  // ===========================================================================
  // Stream stability
  // ===========================================================================

  // A waiting descriptor changes only by its poison mark
  function automatic wz_desc_t marked(input wz_desc_t desc);
    wz_desc_t result;
    result               = desc;
    result.poisoned      = 1'b1;
    result.hiz_accept    = 1'b0;
    result.cull_pending  = 1'b0;
    result.direct_update = 1'b0;
    result.direct_lo     = '0;
    result.direct_hi     = '0;
    return result;
  endfunction

  a_desc_stable :
  assert property (@(posedge clk) disable iff (!rst_n) (hiz_cache_desc_valid && !cache_hiz_desc_ready) |=>
                   hiz_cache_desc_valid && ($stable(
      hiz_cache_desc
  ) || (hiz_cache_desc == marked(
      $past(hiz_cache_desc)
  ) && $past(
      cache_poison_take
  ) && $past(
      cache_hiz_poison.tile
  ) == {hiz_cache_desc.surface, hiz_cache_desc.tile_x, hiz_cache_desc.tile_y})))
  else $error("%m: descriptor changed while waiting");

  // The depth cache refuses the provisional cull of a poisoned descriptor, so none is offered
  a_pend_unpoisoned :
  assert property (@(posedge clk) disable iff (!rst_n) hiz_cache_desc_valid && hiz_cache_desc.poisoned |->
                   !hiz_cache_desc.cull_pending)
  else $error("%m: poisoned descriptor of store %0d offered cull-pending", hiz_cache_desc.store_idx);

  a_lookup_stable :
  assert property (@(posedge clk) disable iff (!rst_n) (hiz_ttab_lookup_valid && !ttab_hiz_lookup_ready) |=>
                   hiz_ttab_lookup_valid && $stable(
      hiz_ttab_lookup
  ))
  else $error("%m: tile-state query changed while waiting");

  a_update_stable :
  assert property (@(posedge clk) disable iff (!rst_n) (hiz_ttab_update_valid && !ttab_hiz_update_ready) |=>
                   hiz_ttab_update_valid && $stable(
      hiz_ttab_update
  ))
  else $error("%m: tile-state update changed while waiting");

  a_fault_stable :
  assert property (@(posedge clk) disable iff (!rst_n) (hiz_ctrl_fault_valid && !ctrl_hiz_fault_ready) |=>
                   hiz_ctrl_fault_valid && $stable(
      hiz_ctrl_fault
  ))
  else $error("%m: fault record changed while waiting");

  a_read_stable :
  assert property (@(posedge clk) disable iff (!rst_n) (hiz_mem_rd_valid && !mem_hiz_rd_ready) |=>
                   hiz_mem_rd_valid && $stable(
      hiz_mem_rd_req
  ))
  else $error("%m: fill request changed while waiting");

  a_write_stable :
  assert property (@(posedge clk) disable iff (!rst_n) (hiz_mem_wr_valid && !mem_hiz_wr_ready) |=>
                   hiz_mem_wr_valid && $stable(
      hiz_mem_wr_req
  ))
  else $error("%m: write request changed while waiting");

  a_wdata_stable :
  assert property (@(posedge clk) disable iff (!rst_n) (hiz_mem_wdata_valid && !mem_hiz_wdata_ready) |=>
                   hiz_mem_wdata_valid && $stable(
      hiz_mem_wdata
  ))
  else $error("%m: write data changed while waiting");

  // ===========================================================================
  // Memory order and requests in flight
  // ===========================================================================

  logic        [             3:0] fills_open_q;
  logic        [             4:0] writes_open_q;
  logic        [LINE_INDEX_W-1:0] read_line_index;
  logic        [     HIZ_WBS-1:0] read_meets_write;
  /* verilator lint_off UNUSEDSIGNAL */  // only the tile counts of a surface entry are read here
  wz_surface_t                    read_surface;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */  // a fill names the tile that missed, any of its line
  logic        [TILE_INDEX_W-1:0] read_index;
  /* verilator lint_on UNUSEDSIGNAL */

  assign read_surface = front_all_surface[hiz_mem_rd_req.surface];
  assign read_index = tile_index(
      hiz_mem_rd_req.tile_x,
      hiz_mem_rd_req.tile_y,
      read_surface.tiles_x_log2,
      read_surface.tiles_y_log2
  );
  assign read_line_index = read_index[TILE_INDEX_W-1:HIZ_SLOT_W];

  for (genvar w = 0; w < HIZ_WBS; w++) begin : g_meet
    assign read_meets_write[w] = wb_busy[w] && (wb_surface[w] == hiz_mem_rd_req.surface) &&
        (wb_line_index[w] == read_line_index);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fills_open_q  <= '0;
      writes_open_q <= '0;
    end else begin
      fills_open_q  <= fills_open_q + 4'(hiz_mem_rd_valid && mem_hiz_rd_ready) - 4'(mem_hiz_rdata_valid);
      writes_open_q <= writes_open_q + 5'(hiz_mem_wr_valid && mem_hiz_wr_ready) - 5'(mem_hiz_wresp_valid);
    end
  end

  a_no_read_over_write :
  assert property (@(posedge clk) disable iff (!rst_n) hiz_mem_rd_valid |-> read_meets_write == '0)
  else $error("%m: line read while its write-back awaits its response");

  a_line_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) hiz_mem_rd_valid |->
                   hiz_mem_rd_req.beats == 7'd1 && hiz_mem_rd_req.obj == OBJ_HIZ)
  else $error("%m: fill request is not one whole line");

  a_fills_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) fills_open_q <= 4'(HIZ_FILLS))
  else $error("%m: more line fills in flight than fill slots");

  a_fill_data_owned :
  assert property (@(posedge clk) disable iff (!rst_n) mem_hiz_rdata_valid |-> fills_open_q != '0)
  else $error("%m: fill data without a fill");

  a_writes_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) writes_open_q <= 5'(HIZ_WBS))
  else $error("%m: more write-backs in flight than write-back slots");

  a_wresp_owned :
  assert property (@(posedge clk) disable iff (!rst_n) mem_hiz_wresp_valid |-> writes_open_q != '0)
  else $error("%m: write response without a write");

  // ===========================================================================
  // Line state
  // ===========================================================================

  a_queues_have_room :
  assert property (@(posedge clk) disable iff (!rst_n) (!desc_push || desc_in_ready) &&
                   (!fault_push || fault_in_ready) && (!update_push || update_in_ready))
  else $error("%m: result pushed into a full queue");

  a_fill_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) fill_alloc_valid |-> fill_alloc_ready)
  else $error("%m: fill slot taken while none is free");

  a_pin_release :
  assert property (@(posedge clk) disable iff (!rst_n) out_releases_pin |-> meta_pins_q[out_line[LineW-1:0]] != '0)
  else $error("%m: pin released on an unpinned line");

  a_alloc_victim :
  assert property (@(posedge clk) disable iff (!rst_n) l2_alloc |->
                   meta_pins_q[alloc_line[LineW-1:0]] == '0 && !meta_filling_q[alloc_line[LineW-1:0]] &&
                   !meta_held_q[alloc_line[LineW-1:0]])
  else $error("%m: allocation over a pinned, filling or held line");

  a_pinned_valid :
  assert property (@(posedge clk) disable iff (!rst_n) out_releases_pin |-> meta_valid_q[out_line[LineW-1:0]])
  else $error("%m: pinned line left the cache");

  // Surface invalidate leaves no line of the surface, kept or not
  logic [SURF_IDX_W-1:0] inval_surface_q;
  logic                  inval_surface_resident;

  always_ff @(posedge clk) begin
    if (front_hiz_surf_inval_valid) begin
      inval_surface_q <= front_hiz_surf_inval_idx;
    end
  end

  always_comb begin
    inval_surface_resident = 1'b0;
    for (int l = 0; l < LINES; l++) begin
      if (meta_valid_q[l] && !meta_tag_lost[l] && meta_tag_q[l][LINE_TAG_W-1-:SURF_IDX_W] == inval_surface_q) begin
        inval_surface_resident = 1'b1;
      end
    end
  end

  a_inval_leaves_none :
  assert property (@(posedge clk) disable iff (!rst_n) hiz_front_surf_inval_done |-> !inval_surface_resident)
  else $error("%m: line of the invalidated surface resident when the invalidate is done");

  // A write-back address comes from a tag copy that decodes, never from one that failed
  logic [     LineW-1:0] wb_check_line;
  logic [LINE_TAG_W-1:0] wb_check_tag;
  logic                  wb_main_named;
  logic                  wb_copy_named;

  assign wb_check_line = wb_alloc_line[LineW-1:0];
  assign wb_check_tag  = {wb_alloc_surface, wb_alloc_line_index[LINE_INDEX_W-1-:LINE_TAG_W-SURF_IDX_W]};
  assign wb_main_named = !tag_main_double[wb_check_line] && tag_main_fixed[wb_check_line] == wb_check_tag;
  assign wb_copy_named = !tag_copy_double[wb_check_line] && ~tag_copy_fixed[wb_check_line] == wb_check_tag;

  a_wb_tag_checked :
  assert property (@(posedge clk) disable iff (!rst_n) wb_alloc_take |->
                   !meta_tag_lost[wb_check_line] && (wb_main_named || wb_copy_named))
  else $error("%m: line written back to an address from a tag copy that failed its check");

  a_held_valid :
  assert property (@(posedge clk) disable iff (!rst_n) meta_held_q == (meta_held_q & meta_valid_q))
  else $error("%m: line held after it left the cache");

  a_done_pulses :
  assert property (@(posedge clk) disable iff (!rst_n) (hiz_ctrl_flush_done || hiz_front_surf_inval_done ||
                                                         hiz_front_clear_done) |=>
                   !(hiz_ctrl_flush_done || hiz_front_surf_inval_done || hiz_front_clear_done))
  else $error("%m: done held longer than a cycle");

  // The depth cache decides a direct offer on the match of the key shown one cycle earlier
  a_direct_peeked :
  assert property (@(posedge clk) disable iff (!rst_n) hiz_cache_desc_direct |->
                   $past(hiz_cache_peek_valid) && $past(hiz_cache_peek) ==
                   {hiz_cache_desc.surface, hiz_cache_desc.tile_x, hiz_cache_desc.tile_y})
  else $error("%m: direct descriptor without the key shown in the previous cycle");

  a_direct_valid :
  assert property (@(posedge clk) disable iff (!rst_n) hiz_cache_desc_direct |-> hiz_cache_desc_valid &&
                   !hiz_cache_desc.is_marker)
  else $error("%m: direct flag without a tile descriptor");

  // ===========================================================================
  // Poison intake and marks
  // ===========================================================================

  a_intake_ready :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_active |->
                   (hiz_ttab_poison_ready == !ttab_intake_valid) && (hiz_cache_poison_ready == !cache_intake_valid))
  else $error("%m: poison request refused with its intake register empty");

  a_intake_first :
  assert property (@(posedge clk) disable iff (!rst_n) (ttab_intake_valid || cache_intake_valid) |->
                   !(front_hiz_desc_valid && hiz_front_desc_ready) &&
                   !(cache_hiz_report_valid && hiz_cache_report_ready))
  else $error("%m: descriptor or report taken ahead of a held poison request");

  a_intake_ttab_stable :
  assert property (@(posedge clk) disable iff (!rst_n) (ttab_intake_valid && !ttab_intake_pop) |=>
                   ttab_intake_valid && $stable(
      ttab_intake
  ))
  else $error("%m: held tile-table poison request changed");

  a_intake_cache_stable :
  assert property (@(posedge clk) disable iff (!rst_n) (cache_intake_valid && !cache_intake_pop) |=>
                   cache_intake_valid && $stable(
      cache_intake
  ))
  else $error("%m: held depth-cache poison request changed");

  // Packets inside HiZ by store index, and those whose tile's depth-cache poison request was
  // taken while they were inside
  localparam int unsigned Stores = 1 << STORE_IDX_W;

  logic         [Stores-1:0] inside_q;
  logic         [Stores-1:0] marked_q;
  wz_tile_ref_t              inside_tile_q[Stores];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inside_q <= '0;
      marked_q <= '0;
    end else begin
      if (cache_poison_take) begin
        for (int i = 0; i < Stores; i++) begin
          if (inside_q[i] && inside_tile_q[i] == cache_hiz_poison.tile) begin
            marked_q[i] <= 1'b1;
          end
        end
      end
      if (desc_leave) begin
        inside_q[hiz_cache_desc.store_idx] <= 1'b0;
        marked_q[hiz_cache_desc.store_idx] <= 1'b0;
      end
      if (hiz_front_cull_valid) begin
        inside_q[hiz_front_cull_store_idx] <= 1'b0;
        marked_q[hiz_front_cull_store_idx] <= 1'b0;
      end
      if (order_in && !front_hiz_desc.is_marker) begin
        inside_q[front_hiz_desc.store_idx] <= 1'b1;
        marked_q[front_hiz_desc.store_idx] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (order_in && !front_hiz_desc.is_marker) begin
      inside_tile_q[front_hiz_desc.store_idx] <= {
        front_hiz_desc.surface, front_hiz_desc.tile_x, front_hiz_desc.tile_y
      };
    end
  end

  a_marked_poisoned :
  assert property (@(posedge clk) disable iff (!rst_n) (desc_leave && marked_q[hiz_cache_desc.store_idx]) |->
                   hiz_cache_desc.poisoned && !hiz_cache_desc.direct_update && !hiz_cache_desc.hiz_accept)
  else $error("%m: descriptor of a tile poisoned while it was inside left without the poisoned flag");

  a_inside_once :
  assert property (@(posedge clk) disable iff (!rst_n) (order_in && !front_hiz_desc.is_marker) |->
                   !inside_q[front_hiz_desc.store_idx])
  else $error("%m: store index taken twice inside HiZ");

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind wz_hiz wz_hiz_chk #(
    .LINES(Lines),
    .LINE_TAG_W(TagW)
) u_hiz_chk (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .front_all_surface         (front_all_surface),
    .front_hiz_desc_valid      (front_hiz_desc_valid),
    .hiz_front_desc_ready      (hiz_front_desc_ready),
    .front_hiz_desc            (front_hiz_desc),
    .front_hiz_range_valid     (front_hiz_range_valid),
    .hiz_front_range_pop       (hiz_front_range_pop),
    .hiz_cache_desc_valid      (hiz_cache_desc_valid),
    .cache_hiz_desc_ready      (cache_hiz_desc_ready),
    .hiz_cache_desc            (hiz_cache_desc),
    .hiz_cache_desc_direct     (hiz_cache_desc_direct),
    .hiz_cache_peek_valid      (hiz_cache_peek_valid),
    .hiz_cache_peek            (hiz_cache_peek),
    .hiz_front_cull_valid      (hiz_front_cull_valid),
    .out_valid                 (out_valid),
    .desc_push                 (out_desc_push),
    .desc_in_ready             (desc_in_ready),
    .fault_push                (fault_push),
    .fault_in_ready            (fault_in_ready),
    .update_push               (update_push),
    .update_in_ready           (update_in_ready),
    .out_op                    (out_op),
    .hiz_front_cull_store_idx  (hiz_front_cull_store_idx),
    .hiz_ttab_lookup_valid     (hiz_ttab_lookup_valid),
    .ttab_hiz_lookup_ready     (ttab_hiz_lookup_ready),
    .hiz_ttab_lookup           (hiz_ttab_lookup),
    .hiz_ttab_update_valid     (hiz_ttab_update_valid),
    .ttab_hiz_update_ready     (ttab_hiz_update_ready),
    .hiz_ttab_update           (hiz_ttab_update),
    .hiz_ctrl_fault_valid      (hiz_ctrl_fault_valid),
    .ctrl_hiz_fault_ready      (ctrl_hiz_fault_ready),
    .hiz_ctrl_fault            (hiz_ctrl_fault),
    .hiz_mem_rd_valid          (hiz_mem_rd_valid),
    .mem_hiz_rd_ready          (mem_hiz_rd_ready),
    .hiz_mem_rd_req            (hiz_mem_rd_req),
    .mem_hiz_rdata_valid       (mem_hiz_rdata_valid),
    .hiz_mem_wr_valid          (hiz_mem_wr_valid),
    .mem_hiz_wr_ready          (mem_hiz_wr_ready),
    .hiz_mem_wr_req            (hiz_mem_wr_req),
    .hiz_mem_wdata_valid       (hiz_mem_wdata_valid),
    .mem_hiz_wdata_ready       (mem_hiz_wdata_ready),
    .hiz_mem_wdata             (hiz_mem_wdata),
    .mem_hiz_wresp_valid       (mem_hiz_wresp_valid),
    .wb_busy                   (wb_busy),
    .wb_surface                (wb_surface),
    .wb_line_index             (wb_line_index),
    .fill_alloc_valid          (fill_alloc_valid),
    .fill_alloc_ready          (fill_alloc_ready),
    .out_releases_pin          (out_releases_pin),
    .out_line                  (out_op.line),
    .meta_pins_q               (meta_pins_q),
    .meta_valid_q              (meta_valid_q),
    .meta_filling_q            (meta_filling_q),
    .meta_held_q               (meta_held_q),
    .meta_tag_q                (meta_tag_read),
    .meta_tag_lost             (meta_tag_lost),
    .tag_main_fixed            (tag_main_fixed),
    .tag_copy_fixed            (tag_copy_fixed),
    .tag_main_double           (tag_main_double),
    .tag_copy_double           (tag_copy_double),
    .wb_alloc_take             (wb_alloc_take),
    .wb_alloc_line             (wb_alloc_line),
    .wb_alloc_surface          (wb_alloc_surface),
    .wb_alloc_line_index       (wb_alloc_line_index),
    .front_hiz_surf_inval_valid(front_hiz_surf_inval_valid),
    .front_hiz_surf_inval_idx  (front_hiz_surf_inval_idx),
    .l2_alloc                  (l2_alloc),
    .alloc_line                (alloc_line),
    .hiz_ctrl_flush_done       (hiz_ctrl_flush_done),
    .hiz_front_surf_inval_done (hiz_front_surf_inval_done),
    .hiz_front_clear_done      (hiz_front_clear_done),
    .cache_hiz_report_valid    (cache_hiz_report_valid),
    .hiz_cache_report_ready    (hiz_cache_report_ready),
    .cache_hiz_poison_valid    (cache_hiz_poison_valid),
    .hiz_cache_poison_ready    (hiz_cache_poison_ready),
    .cache_hiz_poison          (cache_hiz_poison),
    .hiz_ttab_poison_ready     (hiz_ttab_poison_ready),
    .lookup_active             (u_lookup.active_q),
    .ttab_intake_valid         (ttab_intake_valid_q),
    .ttab_intake_pop           (u_lookup.ttab_intake_pop),
    .ttab_intake               (u_lookup.ttab_intake_q),
    .cache_intake_valid        (cache_intake_valid_q),
    .cache_intake_pop          (u_lookup.cache_intake_pop),
    .cache_intake              (u_lookup.cache_intake_q)
);
