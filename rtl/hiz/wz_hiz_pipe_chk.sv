// =============================================================================
// wz_hiz_pipe_chk.sv : HiZ record forwarding assertions
// =============================================================================

module wz_hiz_pipe_chk
  import wz_pkg::*;
  import wz_hiz_pkg::*;
#(
    parameter int unsigned LINES = 512,
    parameter int unsigned SEQ_W = HIZ_SEQ_W
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            s3_valid_q,
    /* verilator lint_off UNUSEDSIGNAL */  // only the kind, line and slot are read
    input hiz_op_t                         s3_op_q,
    input hiz_op_t                         s4_op_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input hiz_entry_t [HIZ_LINE_TILES-1:0] merged,
    input logic       [HIZ_LINE_TILES-1:0] meta_pipe_tile_valid,
    input logic       [HIZ_LINE_TILES-1:0] s3_rec_double_q,
    input logic       [HIZ_LINE_TILES-1:0] s3_seq_double_q,
    input logic                            s4_valid_q,
    input logic       [HIZ_LINE_TILES-1:0] s4_write_q,
    input hiz_entry_t [HIZ_LINE_TILES-1:0] s4_entry_q,
    input logic                            rules_writer,
    /* verilator lint_off UNUSEDSIGNAL */  // only the range is compared
    input hiz_entry_t                      rules_entry_next,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                            rules_direct,
    input hiz_range_t                      rules_direct_range,
    input logic       [         SEQ_W-1:0] writer_seq_q,
    input logic       [         SEQ_W-1:0] s4_seq_q,
    input logic                            rules_culled,
    input logic                            rules_accepted,
    input logic                            rules_poisoned,
    input logic                            rules_pend_culled,
    input logic                            pend_hit,
    input logic                            pend_set,
    input logic                            pend_widen,
    input logic                            pend_drop,
    input logic       [      SURFACES-1:0] pipe_unreliable,
    input logic                            out_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // only the kind and the descriptor are read
    input hiz_op_t                         out_op,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                            out_culled,
    input logic                            out_dropped
);

  localparam int unsigned LineW = $clog2(LINES);
  localparam int unsigned Tiles = HIZ_LINE_TILES;

  // The rules see every operation at S3 and give verdicts from whatever descriptor fields it
  // carries, so a verdict is checked only where the pipe reads it, on a descriptor.
  logic s3_desc_valid;

  assign s3_desc_valid = s3_valid_q && (s3_op_q.kind == OP_DESC);

  // ===========================================================================
  // Shadow of every record write
  // ===========================================================================

  hiz_entry_t shadow_q[LINES][Tiles];

  always_ff @(posedge clk) begin
    if (s4_valid_q) begin
      for (int t = 0; t < Tiles; t++) begin
        if (s4_write_q[t]) begin
          shadow_q[s4_op_q.line[LineW-1:0]][t] <= s4_entry_q[t];
        end
      end
    end
  end

  // The write in the test's own cycle has not reached the shadow yet
  hiz_entry_t expected;
  logic       own_write;
  logic       tested;

  assign own_write = s4_valid_q && s4_write_q[s3_op_q.slot] && (s4_op_q.line == s3_op_q.line);
  assign expected  = own_write ? s4_entry_q[s3_op_q.slot] : shadow_q[s3_op_q.line[LineW-1:0]][s3_op_q.slot];
  assign tested    = s3_valid_q && (s3_op_q.kind == OP_DESC || s3_op_q.kind == OP_REPORT ||
                                    s3_op_q.kind == OP_POISON) &&
      meta_pipe_tile_valid[s3_op_q.slot] && !s3_rec_double_q[s3_op_q.slot] && !s3_seq_double_q[s3_op_q.slot];

  // ===========================================================================
  // Every update reaches the test of each later request on its tile
  // ===========================================================================

  a_update_forwarded :
  assert property (@(posedge clk) disable iff (!rst_n) tested |-> merged[s3_op_q.slot] == expected)
  else
    $error(
        "%m: test of line %0d tile %0d used a record older than the last update",
        s3_op_q.line,
        s3_op_q.slot
    );

  // ===========================================================================
  // Record numbers on descriptors
  // ===========================================================================

  // A writer carries its own number and any other packet the number its record holds, or,
  // without one, a number half the space behind the writer count. A descriptor whose queue
  // word failed meets its record as the poison code, which holds no number.
  localparam logic [SEQ_W-1:0] SeqHalf = SEQ_W'(1) << (SEQ_W - 1);

  logic             record_seq_check_q;
  logic [SEQ_W-1:0] record_seq_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_seq_check_q <= 1'b0;
    end else begin
      record_seq_check_q <= tested && s3_desc_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rules_writer) begin
      record_seq_q <= writer_seq_q;
    end else if (expected.seq_valid && !s3_op_q.desc.poisoned && !s3_op_q.queue_bad) begin
      record_seq_q <= SEQ_W'(expected.seq);
    end else begin
      record_seq_q <= writer_seq_q - SeqHalf;
    end
  end

  a_desc_seq_record :
  assert property (@(posedge clk) disable iff (!rst_n) s4_valid_q && record_seq_check_q |-> s4_seq_q == record_seq_q)
  else
    $error(
        "%m: descriptor of line %0d tile %0d carries writer %0d, expected %0d",
        s4_op_q.line,
        s4_op_q.slot,
        s4_seq_q,
        record_seq_q
    );

  // ===========================================================================
  // Direct ranges
  // ===========================================================================

  // The direct range is a writer's, ordered, and inside the widened record, so applying it
  // later under the writer's number can only narrow the record
  a_direct_writer :
  assert property (@(posedge clk) disable iff (!rst_n) s3_desc_valid && rules_direct |->
      rules_writer && !is_poison(
      rules_direct_range
  ) && (rules_direct_range.lo >= rules_entry_next.range.lo) &&
      (rules_direct_range.hi <= rules_entry_next.range.hi))
  else
    $error(
        "%m: direct range [%0h, %0h] of line %0d tile %0d outside the writer's record [%0h, %0h]",
        rules_direct_range.lo,
        rules_direct_range.hi,
        s3_op_q.line,
        s3_op_q.slot,
        rules_entry_next.range.lo,
        rules_entry_next.range.hi
    );

  // ===========================================================================
  // Provisional culls
  // ===========================================================================

  // A provisional cull is a descriptor's only verdict, on a usable record with a provisional range
  a_pend_cull_alone :
  assert property (@(posedge clk) disable iff (!rst_n) s3_desc_valid && rules_pend_culled |->
      pend_hit && !rules_culled && !rules_accepted && !rules_writer &&
      !rules_direct && !rules_poisoned && !pipe_unreliable[s3_op_q.tile.surface])
  else $error("%m: provisional cull of line %0d tile %0d with another verdict", s3_op_q.line, s3_op_q.slot);

  // It leaves for the depth cache as a plain packet, neither accepted nor direct nor culled
  a_pend_cull_out :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && (out_op.kind == OP_DESC) && out_op.desc.cull_pending |->
      !out_op.desc.hiz_accept && !out_op.desc.direct_update && !out_culled)
  else $error("%m: cull-pending descriptor of store %0d accepted, direct or culled", out_op.desc.store_idx);

  a_pend_cull_marker :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && (out_op.kind == OP_MARKER) |-> !out_op.desc.cull_pending)
  else $error("%m: marker leaves cull-pending");

  // ===========================================================================
  // Verdicts of other operations
  // ===========================================================================

  // Reports, poison requests, markers and line operations also reach the rules, with the
  // descriptor fields they carry. Their verdicts must not count a writer, set or widen a
  // provisional range, cull, or alter a marker on its way to the depth cache. A report still
  // gives up the provisional range of the writer whose report the record applies.
  logic                 s3_other;
  logic                 other_s4_q;
  logic                 other_pend_q;
  logic     [SEQ_W-1:0] other_count_q;
  wz_desc_t             other_desc_q;

  assign s3_other = s3_valid_q && !s3_desc_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      other_s4_q <= 1'b0;
    end else begin
      other_s4_q <= s3_other;
    end
  end

  always_ff @(posedge clk) begin
    if (s3_other) begin
      other_pend_q  <= pend_set || pend_widen || (pend_drop && (s3_op_q.kind != OP_REPORT));
      other_count_q <= writer_seq_q;
      other_desc_q  <= s3_op_q.desc;
    end
  end

  a_verdict_desc_only :
  assert property (@(posedge clk) disable iff (!rst_n) other_s4_q |->
      !other_pend_q && (writer_seq_q == other_count_q) && !out_culled && !out_dropped &&
      ((out_op.kind != OP_MARKER) || (out_op.desc == other_desc_q)))
  else
    $error(
        "%m: operation of kind %0d on line %0d tile %0d acted on a verdict",
        s4_op_q.kind,
        s4_op_q.line,
        s4_op_q.slot
    );

endmodule

bind wz_hiz_pipe wz_hiz_pipe_chk #(
    .LINES(LINES),
    .SEQ_W(SEQ_W)
) u_hiz_pipe_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .s3_valid_q          (s3_valid_q),
    .s3_op_q             (s3_op_q),
    .s4_op_q             (s4_op_q),
    .merged              (merged),
    .meta_pipe_tile_valid(meta_pipe_tile_valid),
    .s3_rec_double_q     (s3_rec_double_q),
    .s3_seq_double_q     (s3_seq_double_q),
    .s4_valid_q          (s4_valid_q),
    .s4_write_q          (s4_write_q),
    .s4_entry_q          (s4_entry_q),
    .rules_writer        (rules_writer),
    .rules_entry_next    (rules_entry_next),
    .rules_direct        (rules_direct),
    .rules_direct_range  (rules_direct_range),
    .writer_seq_q        (writer_seq_q),
    .s4_seq_q            (s4_seq_q),
    .rules_culled        (rules_culled),
    .rules_accepted      (rules_accepted),
    .rules_poisoned      (rules_poisoned),
    .rules_pend_culled   (rules_pend_culled),
    .pend_hit            (pend_hit),
    .pend_set            (pend_set),
    .pend_widen          (pend_widen),
    .pend_drop           (pend_drop),
    .pipe_unreliable     (pipe_unreliable),
    .out_valid           (out_valid),
    .out_op              (out_op),
    .out_culled          (out_culled),
    .out_dropped         (out_dropped)
);
