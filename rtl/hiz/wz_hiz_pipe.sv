// =============================================================================
// wz_hiz_pipe.sv : HiZ record pipeline, SECDED arrays and forwarding
// =============================================================================

module wz_hiz_pipe
  import wz_pkg::*;
  import wz_hiz_pkg::*;
#(
    parameter int unsigned LINES = 512,
    parameter int unsigned SEQ_W = HIZ_SEQ_W
) (
    input logic                             clk,
    input logic                             rst_n,
    input wz_draw_state_t [DRAW_STATES-1:0] front_all_draw_state,
    input wz_surface_t    [   SURFACES-1:0] front_all_surface,
    input logic           [   SURFACES-1:0] pipe_unreliable,
    input logic           [   SURFACES-1:0] pipe_pend_drop,
    input logic                             ctrl_all_abort_discard,

    // Issue
    input logic    pipe_in_valid,
    input hiz_op_t pipe_in_op,

    // Poison marks of descriptors in flight
    input logic         mark_valid,
    input wz_tile_ref_t mark_tile,

    // Range of the descriptor at the test stage
    input  wz_desc_range_t pipe_range,
    output logic           pipe_range_pop,

    // Line state at the merge stage
    output logic [HIZ_LINE_MAX_W-1:0] pipe_meta_line,
    input  logic [HIZ_LINE_TILES-1:0] meta_pipe_tile_valid,

    // Fill data for an install
    output logic [    HIZ_FILL_W-1:0]      pipe_fill_slot,
    input  logic [    AXI_DATA_W-1:0]      fill_pipe_data,
    input  logic [HIZ_LINE_TILES-1:0][1:0] fill_pipe_states,
    input  logic                           fill_pipe_error,
    input  logic [HIZ_LINE_TILES-1:0]      fill_pipe_poison,
    input  logic [    HIZ_SLOT_W-1:0]      fill_pipe_req_slot,

    // Results of the last stage
    output logic                              out_valid,
    output hiz_op_t                           out_op,
    output logic                              out_culled,
    output logic                              out_dropped,
    output logic         [HIZ_LINE_TILES-1:0] out_write_mask,
    output logic         [HIZ_LINE_TILES-1:0] out_poison_mask,
    output logic                              out_dirty,
    output logic         [HIZ_LINE_TILES-1:0] out_installed,
    output logic         [    AXI_DATA_W-1:0] out_wb_data,
    output logic         [    AXI_STRB_W-1:0] out_wb_strb,
    output logic                              out_fault,
    output logic         [    HIZ_SLOT_W-1:0] out_fault_slot,
    output logic         [HIZ_LINE_TILES-1:0] out_fault_mask,
    output logic                              out_corrected,
    output logic                              out_queue_fault,
    output logic                              out_install_error,
    output logic                              out_busy,
    output logic                              out_peek_valid,
    output wz_tile_ref_t                      out_peek,
    output logic         [     HIZ_SEQ_W-1:0] out_writer_count
);

  localparam int unsigned LineW = $clog2(LINES);
  localparam int unsigned RecW = HIZ_RECORD_W;
  localparam int unsigned RecChkW = HIZ_RECORD_CHK_W;
  localparam int unsigned SeqFieldW = HIZ_SEQ_FIELD_W;
  localparam int unsigned SeqChkW = HIZ_SEQ_CHK_W;
  localparam int unsigned WordW = HIZ_WORD_W;
  localparam int unsigned Tiles = HIZ_LINE_TILES;
  localparam int unsigned Forwards = 3;

  // ===========================================================================
  // S1: array read and draw-state codes
  // ===========================================================================

  logic                                  s1_valid_q;
  hiz_op_t                               s1_op_q;
  logic                                  s1_read;
  wz_format_e                            s1_format;
  /* verilator lint_off UNUSEDSIGNAL */  // only the bounds, viewport, format and clear value are coded here
  wz_draw_state_t                        s1_draw;
  wz_surface_t                           s1_surface;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [Tiles-1:0][WordW-1:0] s2_rdata;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= pipe_in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_in_valid) begin
      s1_op_q <= pipe_in_op;
    end
  end

  assign s1_read = s1_valid_q && (s1_op_q.kind == OP_DESC || s1_op_q.kind == OP_REPORT ||
                                  s1_op_q.kind == OP_POISON || s1_op_q.kind == OP_WB);
  assign s1_draw = front_all_draw_state[s1_op_q.desc.draw_idx];
  assign s1_surface = front_all_surface[s1_op_q.tile.surface];
  assign s1_format = (s1_op_q.kind == OP_DESC) ? s1_op_q.desc.format : s1_surface.format;

  // ===========================================================================
  // S2: SECDED decode
  // ===========================================================================

  logic                        s2_valid_q;
  hiz_op_t                     s2_op_q;
  logic                        s2_read_q;
  hiz_range_t                  s2_viewport_q;
  logic       [HIZ_CODE_W-1:0] s2_viewport_min_ceil_q;
  logic       [HIZ_CODE_W-1:0] s2_viewport_max_floor_q;
  logic       [HIZ_CODE_W-1:0] s2_bounds_min_ceil_q;
  logic       [HIZ_CODE_W-1:0] s2_bounds_max_code_q;
  logic       [HIZ_CODE_W-1:0] s2_bounds_max_floor_q;
  hiz_range_t                  s2_clear_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  // A descriptor's poisoned bit is its mark. A marked descriptor is tested as a poisoned tile.
  logic s1_mark;
  logic s2_mark;

  assign s1_mark = op_marked(s1_op_q, mark_valid, mark_tile);
  assign s2_mark = op_marked(s2_op_q, mark_valid, mark_tile);

  always_ff @(posedge clk) begin
    if (s1_valid_q) begin
      s2_op_q <= s1_op_q;
      s2_op_q.desc.poisoned <= s1_op_q.desc.poisoned || s1_mark;
      s2_read_q <= s1_read;
      s2_viewport_q.lo <= hiz_floor_code(
          depth_value_key(s1_format, viewport_value(s1_draw.viewport_min, s1_format, 1'b0))
      );
      s2_viewport_q.hi <= hiz_ceil_code(
          depth_value_key(s1_format, viewport_value(s1_draw.viewport_max, s1_format, 1'b1))
      );
      s2_viewport_min_ceil_q <= hiz_ceil_code(
          depth_value_key(s1_format, viewport_value(s1_draw.viewport_min, s1_format, 1'b1))
      );
      s2_viewport_max_floor_q <= hiz_floor_code(
          depth_value_key(s1_format, viewport_value(s1_draw.viewport_max, s1_format, 1'b0))
      );
      s2_bounds_min_ceil_q <= hiz_ceil_code(depth_value_key(s1_format, s1_draw.bounds_min));
      s2_bounds_max_code_q <= hiz_key_code(depth_value_key(s1_format, s1_draw.bounds_max));
      s2_bounds_max_floor_q <= hiz_floor_code(depth_value_key(s1_format, s1_draw.bounds_max));
      s2_clear_q.lo <= hiz_floor_code(depth_value_key(s1_format, s1_surface.clear_depth));
      s2_clear_q.hi <= hiz_ceil_code(depth_value_key(s1_format, s1_surface.clear_depth));
    end
  end

  hiz_entry_t [Tiles-1:0] s2_entry;
  logic       [Tiles-1:0] s2_rec_single;
  logic       [Tiles-1:0] s2_rec_double;
  logic       [Tiles-1:0] s2_seq_single;
  logic       [Tiles-1:0] s2_seq_double;

  for (genvar t = 0; t < Tiles; t++) begin : g_decode
    logic [     RecW-1:0] rec_fixed;
    logic [SeqFieldW-1:0] seq_fixed;

    wz_secded_dec #(
        .DATA_W(RecW)
    ) u_rec_dec (
        .dec_data      (s2_rdata[t][RecW-1:0]),
        .dec_check     (s2_rdata[t][RecW+:RecChkW]),
        .dec_data_fixed(rec_fixed),
        .dec_single    (s2_rec_single[t]),
        .dec_double    (s2_rec_double[t])
    );

    wz_secded_dec #(
        .DATA_W(SeqFieldW)
    ) u_seq_dec (
        .dec_data      (s2_rdata[t][RecW+RecChkW+:SeqFieldW]),
        .dec_check     (s2_rdata[t][RecW+RecChkW+SeqFieldW+:SeqChkW]),
        .dec_data_fixed(seq_fixed),
        .dec_single    (s2_seq_single[t]),
        .dec_double    (s2_seq_double[t])
    );

    assign s2_entry[t].range     = rec_fixed;
    assign s2_entry[t].seq_valid = seq_fixed[SeqFieldW-1] && !s2_seq_double[t];
    assign s2_entry[t].seq       = seq_fixed[HIZ_SEQ_W-1:0];
  end

  // ===========================================================================
  // S3: forwarding, rules and line rewrite
  // ===========================================================================

  logic                        s3_valid_q;
  hiz_op_t                     s3_op_q;
  hiz_range_t                  s3_viewport_q;
  logic       [HIZ_CODE_W-1:0] s3_viewport_min_ceil_q;
  logic       [HIZ_CODE_W-1:0] s3_viewport_max_floor_q;
  logic       [HIZ_CODE_W-1:0] s3_bounds_min_ceil_q;
  logic       [HIZ_CODE_W-1:0] s3_bounds_max_code_q;
  logic       [HIZ_CODE_W-1:0] s3_bounds_max_floor_q;
  hiz_range_t                  s3_clear_q;
  hiz_entry_t [     Tiles-1:0] s3_entry_q;
  logic       [     Tiles-1:0] s3_rec_single_q;
  logic       [     Tiles-1:0] s3_rec_double_q;
  logic       [     Tiles-1:0] s3_seq_single_q;
  logic       [     Tiles-1:0] s3_seq_double_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid_q) begin
      s3_op_q                 <= s2_op_q;
      s3_op_q.desc.poisoned   <= s2_op_q.desc.poisoned || s2_mark;
      s3_viewport_q           <= s2_viewport_q;
      s3_viewport_min_ceil_q  <= s2_viewport_min_ceil_q;
      s3_viewport_max_floor_q <= s2_viewport_max_floor_q;
      s3_bounds_min_ceil_q    <= s2_bounds_min_ceil_q;
      s3_bounds_max_code_q    <= s2_bounds_max_code_q;
      s3_bounds_max_floor_q   <= s2_bounds_max_floor_q;
      s3_clear_q              <= s2_clear_q;
      s3_entry_q              <= s2_entry;
      s3_rec_single_q         <= s2_rec_single & {Tiles{s2_read_q}};
      s3_rec_double_q         <= s2_rec_double & {Tiles{s2_read_q}};
      s3_seq_single_q         <= s2_seq_single & {Tiles{s2_read_q}};
      s3_seq_double_q         <= s2_seq_double & {Tiles{s2_read_q}};
    end
  end

  logic s3_mark;

  assign s3_mark = op_marked(s3_op_q, mark_valid, mark_tile);

  assign pipe_meta_line = s3_op_q.line;
  assign pipe_fill_slot = s3_op_q.fill;

  // Writes of the last three cycles, newest first, cover the read-to-merge window
  logic       [Forwards-1:0]                     fwd_valid;
  logic       [Forwards-1:0][HIZ_LINE_MAX_W-1:0] fwd_line;
  logic       [Forwards-1:0][         Tiles-1:0] fwd_mask;
  hiz_entry_t [Forwards-1:0][         Tiles-1:0] fwd_entry;

  hiz_entry_t [   Tiles-1:0]                     merged;
  logic       [   Tiles-1:0]                     forwarded;

  always_comb begin
    for (int t = 0; t < Tiles; t++) begin
      merged[t]    = s3_entry_q[t];
      forwarded[t] = 1'b0;
      for (int f = Forwards - 1; f >= 0; f--) begin
        if (fwd_valid[f] && fwd_line[f] == s3_op_q.line && fwd_mask[f][t]) begin
          merged[t]    = fwd_entry[f][t];
          forwarded[t] = 1'b1;
        end
      end
    end
  end

  // Errors count only on resident tiles that were not overwritten since the read
  logic [Tiles-1:0] live;
  logic [Tiles-1:0] rec_double;
  logic [Tiles-1:0] rec_single;
  logic [Tiles-1:0] seq_single;
  logic [Tiles-1:0] seq_double;
  logic [Tiles-1:0] own_slot;

  // An operation whose queue word failed poisons its own tile as an uncorrectable record would
  logic queue_poison;

  assign queue_poison = s3_op_q.queue_bad &&
      (s3_op_q.kind == OP_DESC || s3_op_q.kind == OP_REPORT || s3_op_q.kind == OP_POISON);
  assign live = meta_pipe_tile_valid & ~forwarded;
  assign rec_double = (s3_rec_double_q & live) | (own_slot & {Tiles{queue_poison}});
  assign rec_single = s3_rec_single_q & live & ~s3_rec_double_q;
  assign seq_double = s3_seq_double_q & live;
  assign seq_single = s3_seq_single_q & live & ~s3_seq_double_q;
  assign own_slot = Tiles'(1) << s3_op_q.slot;

  // Uncorrectable records become the poison code
  hiz_entry_t [Tiles-1:0] checked;

  always_comb begin
    for (int t = 0; t < Tiles; t++) begin
      checked[t] = merged[t];
      if (rec_double[t]) begin
        checked[t].range.lo  = HIZ_POISON_LO;
        checked[t].range.hi  = HIZ_POISON_HI;
        checked[t].seq_valid = 1'b0;
      end
    end
  end

  // Tile rules for a descriptor
  logic           [SEQ_W-1:0] writer_seq_q;
  logic                       rules_culled;
  logic                       rules_accepted;
  logic                       rules_poisoned;
  logic                       rules_writer;
  hiz_entry_t                 rules_entry_next;
  logic                       rules_direct;
  hiz_range_t                 rules_direct_range;
  wz_draw_state_t             s3_draw;

  assign s3_draw = front_all_draw_state[s3_op_q.desc.draw_idx];

  // The range arrives from the tile front in order, one per descriptor or marker
  wz_desc_t s3_desc;

  assign pipe_range_pop = s3_valid_q && (s3_op_q.kind == OP_DESC || s3_op_q.kind == OP_MARKER);

  always_comb begin
    s3_desc = s3_op_q.desc;
    if (s3_op_q.kind == OP_DESC) begin
      s3_desc.range_lo     = pipe_range.range_lo;
      s3_desc.range_hi     = pipe_range.range_hi;
      s3_desc.sample_count = pipe_range.sample_count;
    end
  end

  // Provisional range of the tile
  logic                   pend_hit;
  hiz_range_t             pend_range;
  logic       [SEQ_W-1:0] pend_seq;
  logic                   rules_pend_culled;
  hiz_range_t             rules_writable;
  logic                   pend_set;
  logic                   pend_widen;
  logic                   pend_drop;
  logic       [Tiles-1:0] s4_pend_drop_mask;

  wz_hiz_rules #(
      .SEQ_W(SEQ_W)
  ) u_rules (
      .rules_desc              (s3_desc),
      .rules_draw              (s3_draw),
      .rules_entry             (checked[s3_op_q.slot]),
      .rules_unreliable        (pipe_unreliable[s3_op_q.tile.surface]),
      .rules_abort_discard     (ctrl_all_abort_discard),
      .rules_writer_seq        (writer_seq_q),
      .rules_viewport          (s3_viewport_q),
      .rules_viewport_min_ceil (s3_viewport_min_ceil_q),
      .rules_viewport_max_floor(s3_viewport_max_floor_q),
      .rules_bounds_min_ceil   (s3_bounds_min_ceil_q),
      .rules_bounds_max_code   (s3_bounds_max_code_q),
      .rules_bounds_max_floor  (s3_bounds_max_floor_q),
      .rules_pend_valid        (pend_hit),
      .rules_pend_range        (pend_range),
      .rules_culled            (rules_culled),
      .rules_pend_culled       (rules_pend_culled),
      .rules_accepted          (rules_accepted),
      .rules_poisoned          (rules_poisoned),
      .rules_writer            (rules_writer),
      .rules_writable          (rules_writable),
      .rules_entry_next        (rules_entry_next),
      .rules_direct            (rules_direct),
      .rules_direct_range      (rules_direct_range)
  );

  logic is_desc;

  assign is_desc = s3_valid_q && (s3_op_q.kind == OP_DESC);

  // A descriptor carries its record's writer number, so that a report including it matches the
  // record until the next writer passes. A record without a number, or a marked descriptor, gives
  // one half the space behind the writer count, which the depth cache never takes.
  localparam logic [SEQ_W-1:0] SeqHalf = SEQ_W'(1) << (SEQ_W - 1);

  logic [SEQ_W-1:0] desc_seq;

  assign desc_seq = (rules_entry_next.seq_valid && !s3_op_q.desc.poisoned) ? SEQ_W'(rules_entry_next.seq) :
      writer_seq_q - SeqHalf;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writer_seq_q <= '0;
    end else if (is_desc && rules_writer) begin
      writer_seq_q <= writer_seq_q + 1'b1;
    end
  end

  // Report with a matching writer number. The record and the report both bound the tile, so
  // the record is narrowed to their overlap and a report never widens it.
  hiz_entry_t own_entry;
  hiz_range_t report_overlap;
  logic       report_applies;

  assign own_entry = checked[s3_op_q.slot];
  assign report_overlap.lo = (s3_op_q.report_range.lo > own_entry.range.lo) ? s3_op_q.report_range.lo :
      own_entry.range.lo;
  assign report_overlap.hi = (s3_op_q.report_range.hi < own_entry.range.hi) ? s3_op_q.report_range.hi :
      own_entry.range.hi;
  assign report_applies = !is_poison(
      own_entry.range
  ) && !is_poison(
      report_overlap
  ) && own_entry.seq_valid && (SEQ_W'(own_entry.seq) == SEQ_W'(s3_op_q.report_seq));

  // Provisional range updates. A writer that sets a range has a direct range, and the range is
  // given up once the record applies that writer's report or the descriptor is marked.
  assign pend_set = is_desc && rules_direct && !s3_mark;
  assign pend_widen = is_desc && rules_writer;
  assign pend_drop = (is_desc && (s3_mark || rules_poisoned)) ||
      (s3_valid_q && (s3_op_q.kind == OP_REPORT) && report_applies &&
       (pend_seq == SEQ_W'(s3_op_q.report_seq)));

  // Install: a cleared tile takes the union with the clear value, and a poison code there is void
  hiz_entry_t [Tiles-1:0] install_entry;
  logic       [Tiles-1:0] install_mask;
  logic       [Tiles-1:0] install_changed;

  always_comb begin
    for (int t = 0; t < Tiles; t++) begin
      hiz_range_t memory_range;
      memory_range               = fill_pipe_data[32*t+:32];
      install_entry[t].seq_valid = 1'b0;
      install_entry[t].seq       = '0;
      install_entry[t].range     = memory_range;
      if (fill_pipe_error || fill_pipe_poison[t]) begin
        install_entry[t].range.lo = HIZ_POISON_LO;
        install_entry[t].range.hi = HIZ_POISON_HI;
      end else if (wz_tile_state_e'(fill_pipe_states[t]) == TSTATE_CLEARED) begin
        install_entry[t].range = is_poison(memory_range) ? s3_clear_q :
            range_union(memory_range, s3_clear_q);
      end
      install_changed[t] = install_entry[t].range != memory_range;
    end
    install_mask = fill_pipe_error ? ((Tiles'(1) << fill_pipe_req_slot) & ~meta_pipe_tile_valid) :
        ~meta_pipe_tile_valid;
  end

  // Line rewrite per operation
  hiz_entry_t [     Tiles-1:0] next_entry;
  logic       [     Tiles-1:0] write_mask;
  logic                        dirty;
  logic                        fault;
  logic       [HIZ_SLOT_W-1:0] fault_slot;
  logic                        corrected;
  logic       [     Tiles-1:0] scrub;

  assign scrub = rec_single | seq_single | seq_double;

  always_comb begin
    next_entry = checked;
    write_mask = '0;
    dirty      = 1'b0;
    fault      = 1'b0;
    fault_slot = s3_op_q.slot;
    corrected  = 1'b0;
    case (s3_op_q.kind)
      OP_DESC: begin
        next_entry[s3_op_q.slot] = rules_entry_next;
        write_mask = own_slot & ({Tiles{rules_writer}} | scrub | rec_double);
        dirty = (rules_entry_next.range != merged[s3_op_q.slot].range) || rec_double[s3_op_q.slot];
        fault = rec_double[s3_op_q.slot];
        corrected = (scrub & own_slot) != '0;
      end
      OP_REPORT: begin
        if (report_applies) begin
          next_entry[s3_op_q.slot].range = report_overlap;
        end
        write_mask = own_slot & ({Tiles{report_applies}} | scrub | rec_double);
        dirty = (report_applies && (report_overlap != merged[s3_op_q.slot].range)) ||
            rec_double[s3_op_q.slot];
        fault = rec_double[s3_op_q.slot];
        corrected = (scrub & own_slot) != '0;
      end
      OP_POISON: begin
        next_entry[s3_op_q.slot].range.lo = HIZ_POISON_LO;
        next_entry[s3_op_q.slot].range.hi = HIZ_POISON_HI;
        next_entry[s3_op_q.slot].seq_valid = 1'b0;
        write_mask = own_slot;
        dirty = 1'b1;
        fault = rec_double[s3_op_q.slot];
        corrected = (scrub & own_slot) != '0;
      end
      OP_INSTALL: begin
        for (int t = 0; t < Tiles; t++) begin
          if (install_mask[t]) begin
            next_entry[t] = install_entry[t];
          end
        end
        write_mask = install_mask;
        dirty = fill_pipe_error || ((install_changed & install_mask) != '0);
      end
      OP_WB: begin
        write_mask = scrub | rec_double;
        dirty = 1'b0;
        fault = rec_double != '0;
        for (int t = Tiles - 1; t >= 0; t--) begin
          if (rec_double[t]) begin
            fault_slot = HIZ_SLOT_W'(t);
          end
        end
        corrected = scrub != '0;
      end
      OP_CLEAR: begin
        for (int t = 0; t < Tiles; t++) begin
          if (s3_op_q.clear_mask[t]) begin
            next_entry[t].range     = s3_op_q.clear_range;
            next_entry[t].seq_valid = 1'b0;
          end
        end
        write_mask = s3_op_q.clear_mask & meta_pipe_tile_valid;
        dirty = write_mask != '0;
      end
      default: begin
      end
    endcase
    corrected = corrected || s3_op_q.queue_fixed;
  end

  // ===========================================================================
  // S4: encode, write and results
  // ===========================================================================

  logic                        s4_valid_q;
  hiz_op_t                     s4_op_q;
  hiz_entry_t [     Tiles-1:0] s4_entry_q;
  logic       [     Tiles-1:0] s4_write_q;
  logic       [     Tiles-1:0] s4_valid_tiles_q;
  logic       [     Tiles-1:0] s4_installed_q;
  logic                        s4_dirty_q;
  logic                        s4_fault_q;
  logic       [HIZ_SLOT_W-1:0] s4_fault_slot_q;
  logic       [     Tiles-1:0] s4_fault_mask_q;
  logic                        s4_corrected_q;
  logic                        s4_queue_fault_q;
  logic                        s4_install_error_q;
  logic                        s4_culled_q;
  logic                        s4_pend_culled_q;
  logic                        s4_dropped_q;
  logic                        s4_accepted_q;
  logic                        s4_poisoned_q;
  logic       [     SEQ_W-1:0] s4_seq_q;
  logic                        s4_direct_q;
  hiz_range_t                  s4_direct_range_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_valid_q <= 1'b0;
    end else begin
      s4_valid_q <= s3_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s3_valid_q) begin
      s4_op_q      <= s3_op_q;
      s4_op_q.desc <= s3_desc;
      if (s3_op_q.kind == OP_INSTALL) begin
        s4_op_q.slot <= fill_pipe_req_slot;
      end
      s4_install_error_q <= (s3_op_q.kind == OP_INSTALL) && fill_pipe_error;
      s4_entry_q <= next_entry;
      s4_write_q <= write_mask;
      s4_valid_tiles_q <= meta_pipe_tile_valid;
      s4_installed_q <= (s3_op_q.kind == OP_INSTALL) ? install_mask : '0;
      s4_dirty_q <= dirty;
      s4_fault_q <= fault;
      s4_fault_slot_q <= fault_slot;
      s4_fault_mask_q <= (s3_op_q.kind == OP_WB) ? rec_double : (Tiles'(fault) << fault_slot);
      s4_corrected_q <= corrected;
      s4_queue_fault_q <= queue_poison;
      s4_culled_q <= rules_culled;
      s4_pend_culled_q <= is_desc && rules_pend_culled;
      s4_dropped_q <= ctrl_all_abort_discard;
      s4_accepted_q <= rules_accepted;
      s4_poisoned_q <= rules_poisoned || rec_double[s3_op_q.slot] || s3_mark;
      s4_seq_q <= desc_seq;
      s4_direct_q <= is_desc && rules_direct && !s3_mark;
      s4_direct_range_q <= rules_direct_range;
    end
  end

  // Provisional ranges, read at S2 beside the record read and updated from S3 and S4
  wz_hiz_pend #(
      .SEQ_W(SEQ_W)
  ) u_pend (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .pend_lookup_valid_s2     (s2_valid_q),
      .pend_lookup_surface_s2   (s2_op_q.tile.surface),
      .pend_lookup_line_index_s2(s2_op_q.line_index),
      .pend_lookup_slot_s2      (s2_op_q.slot),
      .pend_hit_s3              (pend_hit),
      .pend_range_s3            (pend_range),
      .pend_seq_s3              (pend_seq),
      .pend_set_s3              (pend_set),
      .pend_set_range_s3        (rules_direct_range),
      .pend_set_seq_s3          (writer_seq_q),
      .pend_widen_s3            (pend_widen),
      .pend_widen_range_s3      (rules_writable),
      .pend_drop_s3             (pend_drop),
      .pend_drop_valid_s4       (s4_valid_q),
      .pend_drop_surface_s4     (s4_op_q.tile.surface),
      .pend_drop_line_index_s4  (s4_op_q.line_index),
      .pend_drop_mask_s4        (s4_pend_drop_mask),
      .pend_drop_surfaces       (pipe_pend_drop)
  );

  // History of written lines
  logic                            h5_valid_q;
  logic       [HIZ_LINE_MAX_W-1:0] h5_line_q;
  logic       [         Tiles-1:0] h5_mask_q;
  hiz_entry_t [         Tiles-1:0] h5_entry_q;
  logic                            h6_valid_q;
  logic       [HIZ_LINE_MAX_W-1:0] h6_line_q;
  logic       [         Tiles-1:0] h6_mask_q;
  hiz_entry_t [         Tiles-1:0] h6_entry_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h5_valid_q <= 1'b0;
      h6_valid_q <= 1'b0;
    end else begin
      h5_valid_q <= s4_valid_q && (s4_write_q != '0);
      h6_valid_q <= h5_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    h5_line_q  <= s4_op_q.line;
    h5_mask_q  <= s4_write_q;
    h5_entry_q <= s4_entry_q;
    h6_line_q  <= h5_line_q;
    h6_mask_q  <= h5_mask_q;
    h6_entry_q <= h5_entry_q;
  end

  assign fwd_valid[0] = s4_valid_q && (s4_write_q != '0);
  assign fwd_line[0]  = s4_op_q.line;
  assign fwd_mask[0]  = s4_write_q;
  assign fwd_entry[0] = s4_entry_q;
  assign fwd_valid[1] = h5_valid_q;
  assign fwd_line[1]  = h5_line_q;
  assign fwd_mask[1]  = h5_mask_q;
  assign fwd_entry[1] = h5_entry_q;
  assign fwd_valid[2] = h6_valid_q;
  assign fwd_line[2]  = h6_line_q;
  assign fwd_mask[2]  = h6_mask_q;
  assign fwd_entry[2] = h6_entry_q;

  // One array per tile position, so a line is read whole and written per tile
  for (genvar t = 0; t < Tiles; t++) begin : g_array
    logic [  RecChkW-1:0] rec_check;
    logic [  SeqChkW-1:0] seq_check;
    logic [SeqFieldW-1:0] seq_field;

    assign seq_field = {s4_entry_q[t].seq_valid, s4_entry_q[t].seq};

    wz_secded_enc #(
        .DATA_W(RecW)
    ) u_rec_enc (
        .enc_data (s4_entry_q[t].range),
        .enc_check(rec_check)
    );

    wz_secded_enc #(
        .DATA_W(SeqFieldW)
    ) u_seq_enc (
        .enc_data (seq_field),
        .enc_check(seq_check)
    );

    wz_ram_1r1w #(
        .DEPTH(LINES),
        .WIDTH(WordW)
    ) u_records (
        .clk      (clk),
        .ram_write(s4_valid_q && s4_write_q[t]),
        .ram_waddr(s4_op_q.line[LineW-1:0]),
        .ram_wdata({seq_check, seq_field, rec_check, s4_entry_q[t].range}),
        .ram_read (s1_read),
        .ram_raddr(s1_op_q.line[LineW-1:0]),
        .ram_rdata(s2_rdata[t])
    );
  end

  // ===========================================================================
  // Results
  // ===========================================================================

  // Markers pass unchanged
  always_comb begin
    out_op = s4_op_q;
    if (s4_op_q.kind == OP_DESC) begin
      out_op.desc.hiz_accept = s4_accepted_q && !s4_poisoned_q;
      out_op.desc.cull_pending = s4_pend_culled_q && !s4_poisoned_q;
      out_op.desc.poisoned   = s4_poisoned_q;
      out_op.desc.hiz_seq    = HIZ_SEQ_W'(s4_seq_q);
      out_op.desc.direct_update = s4_direct_q;
      out_op.desc.direct_lo  = s4_direct_q ? s4_direct_range_q.lo : '0;
      out_op.desc.direct_hi  = s4_direct_q ? s4_direct_range_q.hi : '0;
    end
  end

  assign out_peek_valid    = s3_valid_q && (s3_op_q.kind == OP_DESC);
  assign out_peek.surface  = s3_op_q.desc.surface;
  assign out_peek.tile_x   = s3_op_q.desc.tile_x;
  assign out_peek.tile_y   = s3_op_q.desc.tile_y;

  assign out_valid         = s4_valid_q;
  assign out_culled        = s4_culled_q && (s4_op_q.kind == OP_DESC);
  assign out_dropped       = s4_dropped_q && !s4_culled_q && (s4_op_q.kind == OP_DESC);
  assign out_write_mask    = s4_write_q;
  assign out_dirty         = s4_dirty_q;
  assign out_installed     = s4_installed_q;
  assign out_fault         = s4_fault_q;
  assign out_fault_slot    = s4_fault_slot_q;
  assign out_fault_mask    = s4_fault_mask_q;
  assign out_corrected     = s4_corrected_q;
  assign out_queue_fault   = s4_queue_fault_q;
  assign out_install_error = s4_install_error_q;

  for (genvar t = 0; t < Tiles; t++) begin : g_poison_written
    assign out_poison_mask[t] = s4_write_q[t] && is_poison(s4_entry_q[t].range);
  end

  // Records that take the poison code or a clear value give up their provisional ranges
  assign s4_pend_drop_mask = out_poison_mask | ((s4_op_q.kind == OP_CLEAR) ? s4_op_q.clear_mask : '0);

  // Tiles that are not resident keep their memory copy through the strobes
  for (genvar t = 0; t < Tiles; t++) begin : g_beat
    assign out_wb_data[32*t+:32] = s4_valid_tiles_q[t] ? s4_entry_q[t].range : 32'd0;
    assign out_wb_strb[4*t+:4]   = {4{s4_valid_tiles_q[t]}};
  end

  assign out_busy = s1_valid_q || s2_valid_q || s3_valid_q || s4_valid_q;

  assign out_writer_count = HIZ_SEQ_W'(writer_seq_q);

endmodule
