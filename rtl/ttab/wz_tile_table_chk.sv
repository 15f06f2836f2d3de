// =============================================================================
// wz_tile_table_chk.sv : Tile table handshake and ordering assertions
// =============================================================================

module wz_tile_table_chk
  import wz_pkg::*;
  import wz_ttab_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 cache_ttab_lookup_valid,
    input logic                 ttab_cache_lookup_ready,
    input logic                 ttab_cache_state_valid,
    input logic                 cache_ttab_update_valid,
    input logic                 ttab_cache_update_ready,
    input logic                 hiz_ttab_lookup_valid,
    input logic                 ttab_hiz_lookup_ready,
    input logic                 ttab_hiz_state_valid,
    input logic                 hiz_ttab_update_valid,
    input logic                 ttab_hiz_update_ready,
    input logic                 ttab_mem_rd_valid,
    input logic                 mem_ttab_rd_ready,
    input wz_mem_req_t          ttab_mem_rd_req,
    input logic                 ttab_mem_wr_valid,
    input logic                 mem_ttab_wr_ready,
    input wz_mem_req_t          ttab_mem_wr_req,
    input logic                 ttab_mem_wdata_valid,
    input logic                 mem_ttab_wdata_ready,
    input wz_mem_wdata_t        ttab_mem_wdata,
    input logic                 ttab_ctrl_fault_valid,
    input logic                 ctrl_ttab_fault_ready,
    input wz_fault_rec_t        ttab_ctrl_fault,
    input logic                 ttab_ctrl_flush_done,
    input logic                 ttab_front_surf_inval_done,
    input logic                 front_ttab_clear_valid,
    input logic                 ttab_front_clear_ready,
    input wz_clear_cmd_t        front_ttab_clear,
    input logic                 ttab_front_clear_done,
    input logic                 ttab_hiz_poison_valid,
    input logic                 hiz_ttab_poison_ready,
    input logic [ TTAB_LINES-1:0] line_key_lost,
    input logic                   start_evict,
    input logic [TTAB_LINE_W-1:0] victim_line,
    input logic                   walk_job,
    input logic [TTAB_LINE_W-1:0] walk_line_q,
    input logic                   partner_job,
    input logic [TTAB_LINE_W-1:0] partner_line_q,
    input wz_hiz_poison_t       ttab_hiz_poison,
    input logic                 owner_valid,
    input logic                 owner_raw,
    input logic                 park_push,
    input logic                 park_room,
    input logic           [3:0] miss_active,
    input logic                 s3_valid_q,
    input ttab_op_e             s3_op_q,
    /* verilator lint_off UNUSEDSIGNAL */  // only the clear fields and the tile are checked
    input ttab_request_t        s3_request_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic           [5:0] s3_tile_q,
    input logic           [2:0] corrected_pending_q
);

  localparam int unsigned MaxLookups = 16;

  // Lookups taken and not yet answered
  logic [4:0] lookups_open_q;
  logic [4:0] hiz_lookups_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookups_open_q     <= '0;
      hiz_lookups_open_q <= '0;
    end else begin
      lookups_open_q <= lookups_open_q + 5'(cache_ttab_lookup_valid && ttab_cache_lookup_ready) -
          5'(ttab_cache_state_valid);
      hiz_lookups_open_q <= hiz_lookups_open_q + 5'(hiz_ttab_lookup_valid && ttab_hiz_lookup_ready) -
          5'(ttab_hiz_state_valid);
    end
  end

  // Sampling the reset in properties is intended, not a second reset domain
  /* verilator lint_off SYNCASYNCNET */

  a_reset_quiet :
  assert property (@(posedge clk) (!rst_n ##1 !rst_n) |-> !ttab_cache_lookup_ready && !ttab_cache_update_ready &&
                   !ttab_cache_state_valid && !ttab_hiz_lookup_ready && !ttab_hiz_update_ready &&
                   !ttab_hiz_state_valid && !ttab_mem_rd_valid && !ttab_mem_wr_valid && !ttab_mem_wdata_valid &&
                   !ttab_ctrl_fault_valid && !ttab_hiz_poison_valid)
  else $error("%m: tile table active in reset");

  // Arrival order: an update offered beside a lookup goes first
  a_update_first :
  assert property (@(posedge clk) disable iff (!rst_n) ttab_cache_lookup_ready |-> !cache_ttab_update_valid)
  else $error("%m: lookup taken beside an update");

  a_hiz_update_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      ttab_hiz_lookup_ready |-> !cache_ttab_update_valid && !hiz_ttab_update_valid)
  else $error("%m: HiZ lookup taken beside an update");

  a_one_taken :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {
        ttab_cache_lookup_ready,
        ttab_hiz_lookup_ready,
        ttab_cache_update_ready,
        ttab_hiz_update_ready
      }
  ))
  else $error("%m: two requests taken in one cycle");

  a_hiz_answer_owned :
  assert property (@(posedge clk) disable iff (!rst_n) ttab_hiz_state_valid |-> hiz_lookups_open_q != '0)
  else $error("%m: HiZ lookup answer without a lookup");

  a_one_answer :
  assert property (@(posedge clk) disable iff (!rst_n) !(ttab_cache_state_valid && ttab_hiz_state_valid))
  else $error("%m: two answers in one cycle");

  // Every answer belongs to a lookup, answers never run ahead
  a_answer_owned :
  assert property (@(posedge clk) disable iff (!rst_n) ttab_cache_state_valid |-> lookups_open_q != '0)
  else $error("%m: lookup answer without a lookup");

  a_lookups_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) lookups_open_q <= 5'(MaxLookups))
  else $error("%m: more lookups open than the pipeline holds");

  // Line fills carry the ID of their miss entry
  a_fill_shape :
  assert property (@(posedge clk) disable iff (!rst_n) ttab_mem_rd_valid |-> miss_active != '0 &&
                   ttab_mem_rd_req.id >= 6'd32 && ttab_mem_rd_req.id < 6'd36 && ttab_mem_rd_req.obj == OBJ_TSTATE &&
                   ttab_mem_rd_req.beats == 7'd1)
  else $error("%m: line fill request malformed");

  a_park_room :
  assert property (@(posedge clk) disable iff (!rst_n) park_push |-> park_room)
  else $error("%m: request parked into a full queue");

  // Fast clear: one command at a time, done only while one runs
  logic clear_running_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_running_q <= 1'b0;
    end else if (front_ttab_clear_valid && ttab_front_clear_ready) begin
      clear_running_q <= 1'b1;
    end else if (ttab_front_clear_done) begin
      clear_running_q <= 1'b0;
    end
  end

  a_clear_done_owned :
  assert property (@(posedge clk) disable iff (!rst_n) ttab_front_clear_done |-> clear_running_q)
  else $error("%m: fast-clear done without a command");

  a_clear_one :
  assert property (@(posedge clk) disable iff (!rst_n) clear_running_q |-> !ttab_front_clear_ready)
  else $error("%m: second fast clear taken while one runs");

  a_clear_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ttab_front_clear_done |=> !ttab_front_clear_done)
  else $error("%m: fast-clear done longer than a cycle");

  // Unreadable line of a fast clear: the record names a tile of the rectangle, one that the
  // request clears, or one that it leaves when it writes raw tiles. A raw-tile request whose
  // line holds no tile of the rectangle names the line's first tile and is not checked.
  /* verilator lint_off UNUSEDSIGNAL */  // the clear value is not checked here
  wz_clear_cmd_t clear_cmd_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          clear_lost;
  logic          lost_checked;
  logic          lost_in_rect;

  always_ff @(posedge clk) begin
    if (front_ttab_clear_valid && ttab_front_clear_ready) begin
      clear_cmd_q <= front_ttab_clear;
    end
  end

  assign clear_lost = s3_valid_q && (s3_op_q == OP_FILL_FAILED) && s3_request_q.is_clear;
  assign lost_checked = !s3_request_q.materialize || (!s3_request_q.clear_single && (s3_request_q.clear_mask != '1));
  assign lost_in_rect = (s3_request_q.tile.surface == clear_cmd_q.surface) &&
      (s3_request_q.tile.tile_x >= clear_cmd_q.x0) && (s3_request_q.tile.tile_x <= clear_cmd_q.x1) &&
      (s3_request_q.tile.tile_y >= clear_cmd_q.y0) && (s3_request_q.tile.tile_y <= clear_cmd_q.y1) &&
      (s3_request_q.clear_mask[s3_tile_q] == !s3_request_q.materialize);

  a_clear_lost_tile :
  assert property (@(posedge clk) disable iff (!rst_n) clear_lost && lost_checked |-> clear_running_q && lost_in_rect)
  else $error("%m: unreadable fast-clear line reported for a tile outside the rectangle");

  // Line writes use IDs 32 to 43, raw tiles of a fast clear 44 to 47
  a_write_shape :
  assert property (@(posedge clk) disable iff (!rst_n) ttab_mem_wr_valid |->
                   ttab_mem_wr_req.id[5:4] == 2'b10 &&
                   ((ttab_mem_wr_req.id < 6'd44 && ttab_mem_wr_req.obj == OBJ_TSTATE && ttab_mem_wr_req.beats == 7'd1) ||
                    (ttab_mem_wr_req.id >= 6'd44 && ttab_mem_wr_req.obj != OBJ_TSTATE)))
  else $error("%m: write request malformed");

  a_wdata_shape :
  assert property (@(posedge clk) disable iff (!rst_n) ttab_mem_wdata_valid && !owner_raw |->
                   ttab_mem_wdata.strb == 32'h0000_FFFF && ttab_mem_wdata.last)
  else $error("%m: line write data malformed");

  a_wdata_owned :
  assert property (@(posedge clk) disable iff (!rst_n) ttab_mem_wdata_valid |-> owner_valid)
  else $error("%m: write data without a request");

  a_poison_hold :
  assert property (@(posedge clk) disable iff (!rst_n) ttab_hiz_poison_valid && !hiz_ttab_poison_ready |=>
                   ttab_hiz_poison_valid && $stable(
      ttab_hiz_poison
  ))
  else $error("%m: poison request changed before it was taken");

  // Requests held until taken
  a_rd_hold :
  assert property (@(posedge clk) disable iff (!rst_n) ttab_mem_rd_valid && !mem_ttab_rd_ready |=>
                   ttab_mem_rd_valid && $stable(
      ttab_mem_rd_req
  ))
  else $error("%m: fill request changed before it was taken");

  a_wr_hold :
  assert property (@(posedge clk) disable iff (!rst_n) ttab_mem_wr_valid && !mem_ttab_wr_ready |=>
                   ttab_mem_wr_valid && $stable(
      ttab_mem_wr_req
  ))
  else $error("%m: write request changed before it was taken");

  a_wdata_hold :
  assert property (@(posedge clk) disable iff (!rst_n) ttab_mem_wdata_valid && !mem_ttab_wdata_ready |=>
                   ttab_mem_wdata_valid && $stable(
      ttab_mem_wdata
  ))
  else $error("%m: write data changed before it was taken");

  a_fault_hold :
  assert property (@(posedge clk) disable iff (!rst_n) ttab_ctrl_fault_valid && !ctrl_ttab_fault_ready |=>
                   ttab_ctrl_fault_valid && $stable(
      ttab_ctrl_fault
  ))
  else $error("%m: fault record changed before it was taken");

  // Done pulses last one cycle
  a_flush_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ttab_ctrl_flush_done |=> !ttab_ctrl_flush_done)
  else $error("%m: flush done longer than a cycle");

  a_inval_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ttab_front_surf_inval_done |=> !ttab_front_surf_inval_done)
  else $error("%m: invalidate done longer than a cycle");

  // Up to three corrections arrive per cycle and one leaves, so a full count would wrap
  a_corrected_room :
  assert property (@(posedge clk) disable iff (!rst_n) corrected_pending_q <= 3'd4)
  else $error("%m: corrected-error count about to wrap");

  // A write-back job takes its address from a line identity that decodes, never from a lost one
  a_wb_key_checked :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (start_evict |-> !line_key_lost[victim_line]) and
                   (walk_job |-> !line_key_lost[walk_line_q]) and
                   (partner_job |-> !line_key_lost[partner_line_q]))
  else $error("%m: line written back under an identity whose copies both failed");

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind wz_tile_table wz_tile_table_chk u_tile_table_chk (
    .line_key_lost             (line_key_lost),
    .start_evict               (start_evict),
    .victim_line               (victim_line),
    .walk_job                  (walk_job),
    .walk_line_q               (walk_line_q),
    .partner_job               (partner_job),
    .partner_line_q            (partner_line_q),
    .clk                       (clk),
    .rst_n                     (rst_n),
    .cache_ttab_lookup_valid   (cache_ttab_lookup_valid),
    .ttab_cache_lookup_ready   (ttab_cache_lookup_ready),
    .ttab_cache_state_valid    (ttab_cache_state_valid),
    .cache_ttab_update_valid   (cache_ttab_update_valid),
    .ttab_cache_update_ready   (ttab_cache_update_ready),
    .hiz_ttab_lookup_valid     (hiz_ttab_lookup_valid),
    .ttab_hiz_lookup_ready     (ttab_hiz_lookup_ready),
    .ttab_hiz_state_valid      (ttab_hiz_state_valid),
    .hiz_ttab_update_valid     (hiz_ttab_update_valid),
    .ttab_hiz_update_ready     (ttab_hiz_update_ready),
    .ttab_mem_rd_valid         (ttab_mem_rd_valid),
    .mem_ttab_rd_ready         (mem_ttab_rd_ready),
    .ttab_mem_rd_req           (ttab_mem_rd_req),
    .ttab_mem_wr_valid         (ttab_mem_wr_valid),
    .mem_ttab_wr_ready         (mem_ttab_wr_ready),
    .ttab_mem_wr_req           (ttab_mem_wr_req),
    .ttab_mem_wdata_valid      (ttab_mem_wdata_valid),
    .mem_ttab_wdata_ready      (mem_ttab_wdata_ready),
    .ttab_mem_wdata            (ttab_mem_wdata),
    .ttab_ctrl_fault_valid     (ttab_ctrl_fault_valid),
    .ctrl_ttab_fault_ready     (ctrl_ttab_fault_ready),
    .ttab_ctrl_fault           (ttab_ctrl_fault),
    .ttab_ctrl_flush_done      (ttab_ctrl_flush_done),
    .ttab_front_surf_inval_done(ttab_front_surf_inval_done),
    .front_ttab_clear_valid    (front_ttab_clear_valid),
    .ttab_front_clear_ready    (ttab_front_clear_ready),
    .front_ttab_clear          (front_ttab_clear),
    .ttab_front_clear_done     (ttab_front_clear_done),
    .ttab_hiz_poison_valid     (ttab_hiz_poison_valid),
    .hiz_ttab_poison_ready     (hiz_ttab_poison_ready),
    .ttab_hiz_poison           (ttab_hiz_poison),
    .owner_valid               (u_write.u_wr_port.owner_valid),
    .owner_raw                 (u_write.u_wr_port.owner_raw),
    .park_push                 (park_push),
    .park_room                 (park_room),
    .miss_active               (miss_active),
    .s3_valid_q                (s3_valid_q),
    .s3_op_q                   (s3_op_q),
    .s3_request_q              (s3_request_q),
    .s3_tile_q                 (s3_tile_q),
    .corrected_pending_q       (corrected_pending_q)
);
