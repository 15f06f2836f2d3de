// =============================================================================
// wz_ttab_lines.sv : Tile-table line tags and status
// =============================================================================

module wz_ttab_lines
  import wz_pkg::*;
  import wz_ttab_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Fills and write responses
    input logic                                     miss_fill_taken,
    input logic                                     miss_fill_error,
    input logic                                     miss_fill_refill,
    input logic [TTAB_LINE_W-1:0]                   miss_fill_line,
    input logic                                     wb_done_valid,
    input logic [TTAB_LINE_W-1:0]                   wb_done_line,
    input logic                                     wb_done_evict,
    input logic                                     wb_done_error,
    input logic                                     wb_done_force,
    input logic [TTAB_MISSES-1:0]                   miss_evicting,
    input logic [TTAB_MISSES-1:0][ TTAB_LINE_W-1:0] miss_line,
    input logic [TTAB_MISSES-1:0][  SURF_IDX_W-1:0] miss_surface,
    input logic [TTAB_MISSES-1:0][TTAB_BLOCK_W-1:0] miss_block,
    input logic [TTAB_MISSES-1:0][             5:0] miss_tile,

    // Request stage
    input logic                    start_fill,
    input logic                    start_refill,
    input logic [ TTAB_LINE_W-1:0] miss_alloc_line,
    input logic                    start_evict,
    input logic [ TTAB_LINE_W-1:0] victim_line,
    input logic                    clear_claim,
    input logic                    hit,
    input logic [ TTAB_LINE_W-1:0] hit_line,
    input logic [  SURF_IDX_W-1:0] s2_surface,
    input logic [TTAB_BLOCK_W-1:0] s2_block_q,
    input logic [             5:0] s2_tile_q,

    // Tile stage
    input logic                            s3_valid_q,
    input ttab_op_e                        s3_op_q,
    /* verilator lint_off UNUSEDSIGNAL */  // only the mask, update flag and state are read
    input ttab_request_t                   s3_request_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic          [TTAB_LINE_W-1:0] s3_line_q,
    input logic          [            5:0] s3_tile_q,
    input logic                            s3_ram_write,
    input logic                            ecc_fault,

    // Walk
    input logic                   walk_job,
    input logic                   walk_drop,
    input logic [TTAB_LINE_W-1:0] walk_line_q,
    input logic                   partner_job,
    input logic [TTAB_LINE_W-1:0] partner_line_q,

    // Line state
    output ttab_line_state_e [TTAB_LINES-1:0]                   line_state_q,
    output logic             [TTAB_LINES-1:0][  SURF_IDX_W-1:0] line_surface_q,
    output logic             [TTAB_LINES-1:0][TTAB_BLOCK_W-1:0] line_block_q,
    output logic             [TTAB_LINES-1:0]                   line_dirty_q,
    output logic             [TTAB_LINES-1:0]                   line_pinned_q,
    output logic             [TTAB_LINES-1:0]                   line_poison_q,
    output logic             [TTAB_LINES-1:0][             5:0] line_poison_tile_q,
    output wz_tile_state_e   [TTAB_LINES-1:0]                   line_poison_state_q,

    // Identity checks
    output logic        tag_corrected,
    output logic        tag_fault_valid,
    input  logic        tag_fault_ready,
    output ttab_fault_t tag_fault,

    // Surfaces whose tile states were lost
    input  logic                  clear_whole_done,
    input  logic [SURF_IDX_W-1:0] clear_whole_surface,
    output logic [  SURFACES-1:0] surface_lost_q,
    output logic [  SURFACES-1:0] tag_lost_mark,
    output logic [TTAB_LINES-1:0] line_key_lost
);

  localparam int unsigned Misses = TTAB_MISSES;
  localparam int unsigned MissW = TTAB_MISS_W;
  localparam int unsigned KeyW = SURF_IDX_W + TTAB_BLOCK_W;
  localparam int unsigned KeyChkW = secded_check_w(KeyW);

  // ===========================================================================
  // Line identity
  // ===========================================================================

  // The identity is held twice, the second copy complemented so that synthesis keeps both, each
  // copy under its own SECDED code. Readers see the first copy unless it is uncorrectable. A
  // line whose copies both fail, or decode and disagree, has no identity to write back under,
  // so it is shown invalid at once, dropped in the next cycle and logged.
  ttab_line_state_e [TTAB_LINES-1:0]              line_held_state_q;
  logic             [TTAB_LINES-1:0][   KeyW-1:0] line_key_q;
  logic             [TTAB_LINES-1:0][KeyChkW-1:0] line_key_check_q;
  logic             [TTAB_LINES-1:0][   KeyW-1:0] line_key_copy_q;
  logic             [TTAB_LINES-1:0][KeyChkW-1:0] line_key_copy_check_q;
  logic             [TTAB_LINES-1:0][   KeyW-1:0] line_name;
  logic             [TTAB_LINES-1:0]              line_key_fix;
  logic             [TTAB_LINES-1:0]              line_key_bad;
  logic             [TTAB_LINES-1:0]              line_drop;
  logic                                           tag_fault_q;

  for (genvar l = 0; l < TTAB_LINES; l++) begin : g_identity
    logic [KeyW-1:0] key_fixed;
    logic [KeyW-1:0] copy_fixed;
    logic            key_single;
    logic            key_double;
    logic            copy_single;
    logic            copy_double;
    logic            in_use;
    logic            settled;

    wz_secded_dec #(
        .DATA_W(KeyW)
    ) u_key_decode (
        .dec_data      (line_key_q[l]),
        .dec_check     (line_key_check_q[l]),
        .dec_data_fixed(key_fixed),
        .dec_single    (key_single),
        .dec_double    (key_double)
    );

    wz_secded_dec #(
        .DATA_W(KeyW)
    ) u_copy_decode (
        .dec_data      (line_key_copy_q[l]),
        .dec_check     (line_key_copy_check_q[l]),
        .dec_data_fixed(copy_fixed),
        .dec_single    (copy_single),
        .dec_double    (copy_double)
    );

    assign in_use = line_held_state_q[l] != LINE_INVALID;
    assign settled = (line_held_state_q[l] == LINE_VALID) || (line_held_state_q[l] == LINE_PARTIAL);
    assign line_key_bad[l] = (key_double && copy_double) || (!key_double && !copy_double && key_fixed != ~copy_fixed);
    assign line_key_fix[l] = in_use && !line_key_bad[l] && (key_single || key_double || copy_single || copy_double);
    assign line_drop[l] = settled && line_key_bad[l];

    assign line_name[l] = key_double ? ~copy_fixed : key_fixed;
    assign line_surface_q[l] = line_name[l][KeyW-1-:SURF_IDX_W];
    assign line_block_q[l] = line_name[l][TTAB_BLOCK_W-1:0];
    assign line_state_q[l] = line_drop[l] ? LINE_INVALID : line_held_state_q[l];
  end

  // One line is repaired per cycle, both copies from the name that decodes, and counted
  logic                   fix_valid;
  logic [TTAB_LINE_W-1:0] fix_line;

  always_comb begin
    fix_valid = 1'b0;
    fix_line  = '0;
    for (int l = TTAB_LINES - 1; l >= 0; l--) begin
      if (line_key_fix[l]) begin
        fix_valid = 1'b1;
        fix_line  = TTAB_LINE_W'(l);
      end
    end
  end

  assign tag_corrected = fix_valid;
  assign line_key_lost = line_key_bad;

  // Dropped lines, logged without identity. The tile states of a dirty line since its last
  // write-back are lost, and the line may have held any surface, so every surface answers
  // RAW and poisons each tile it is asked for until a fast clear covers the whole surface.
  // A line dropped after its last failed write marks only its own surface.
  logic                lost_dirty;
  logic                wb_drop;
  logic [SURFACES-1:0] lost_mark;
  logic [SURFACES-1:0] lost_clear;

  assign lost_dirty = (line_drop & line_dirty_q) != '0;
  assign lost_mark  = lost_dirty ? '1 : wb_drop ? (SURFACES'(1) << line_surface_q[wb_done_line]) : '0;
  assign lost_clear = clear_whole_done ? (SURFACES'(1) << clear_whole_surface) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_fault_q    <= 1'b0;
      surface_lost_q <= '0;
      tag_lost_mark  <= '0;
    end else begin
      tag_lost_mark <= lost_mark;
      if (line_drop != '0) begin
        tag_fault_q <= 1'b1;
      end else if (tag_fault_ready) begin
        tag_fault_q <= 1'b0;
      end
      surface_lost_q <= (surface_lost_q & ~lost_clear) | lost_mark;
    end
  end

  always_comb begin
    tag_fault           = '0;
    tag_fault.rec.cause = FAULT_ECC_TAG;
    tag_fault.log       = 1'b1;
  end

  assign tag_fault_valid = tag_fault_q;

  // Codes of the identities written
  logic               evict_take;
  logic [  MissW-1:0] evict_miss;
  logic [   KeyW-1:0] s2_key;
  logic [   KeyW-1:0] evict_key;
  logic [KeyChkW-1:0] s2_key_check;
  logic [KeyChkW-1:0] s2_key_copy_check;
  logic [KeyChkW-1:0] evict_key_check;
  logic [KeyChkW-1:0] evict_key_copy_check;
  logic [KeyChkW-1:0] fix_key_check;
  logic [KeyChkW-1:0] fix_key_copy_check;

  assign s2_key = {s2_surface, s2_block_q};
  assign evict_key = {miss_surface[evict_miss], miss_block[evict_miss]};

  wz_secded_enc #(
      .DATA_W(KeyW)
  ) u_s2_encode (
      .enc_data (s2_key),
      .enc_check(s2_key_check)
  );

  wz_secded_enc #(
      .DATA_W(KeyW)
  ) u_s2_copy_encode (
      .enc_data (~s2_key),
      .enc_check(s2_key_copy_check)
  );

  wz_secded_enc #(
      .DATA_W(KeyW)
  ) u_evict_encode (
      .enc_data (evict_key),
      .enc_check(evict_key_check)
  );

  wz_secded_enc #(
      .DATA_W(KeyW)
  ) u_evict_copy_encode (
      .enc_data (~evict_key),
      .enc_check(evict_key_copy_check)
  );

  wz_secded_enc #(
      .DATA_W(KeyW)
  ) u_fix_encode (
      .enc_data (line_name[fix_line]),
      .enc_check(fix_key_check)
  );

  wz_secded_enc #(
      .DATA_W(KeyW)
  ) u_fix_copy_encode (
      .enc_data (~line_name[fix_line]),
      .enc_check(fix_key_copy_check)
  );

  // A write-back that frees the victim of a miss hands the line straight to its fill. An
  // error response keeps the line, also during an invalidate, because its memory copy is
  // older than the line.
  logic                                     claim_line_valid;
  logic [TTAB_LINE_W-1:0]                   claim_line;
  logic                                     s3_clears_poison;

  // Failed writes of each line in a row. The last one drops the line, except in a surface
  // invalidate, whose walk drops its own lines.
  logic [ TTAB_LINES-1:0][TTAB_TRIES_W-1:0] line_fails_q;
  logic                                     wb_fail_last;

  assign wb_fail_last = line_fails_q[wb_done_line] == TTAB_TRIES_W'(TTAB_INVAL_TRIES - 1);
  assign wb_drop = wb_done_valid && wb_done_error && !wb_done_force && wb_fail_last;

  always_comb begin
    evict_take = 1'b0;
    evict_miss = '0;
    for (int m = Misses - 1; m >= 0; m--) begin
      if (wb_done_valid && wb_done_evict && !wb_done_error && miss_evicting[m] && miss_line[m] == wb_done_line) begin
        evict_take = 1'b1;
        evict_miss = MissW'(m);
      end
    end
  end

  assign claim_line_valid = clear_claim;
  assign claim_line = hit ? hit_line : victim_line;
  assign s3_clears_poison = s3_valid_q && (s3_op_q == OP_CLEAR) &&
      s3_request_q.clear_mask[line_poison_tile_q[s3_line_q]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int l = 0; l < TTAB_LINES; l++) begin
        line_held_state_q[l] <= LINE_INVALID;
      end
      line_dirty_q  <= '0;
      line_pinned_q <= '0;
      line_poison_q <= '0;
      line_fails_q  <= '0;
    end else begin
      for (int l = 0; l < TTAB_LINES; l++) begin
        if (line_drop[l]) begin
          line_held_state_q[l] <= LINE_INVALID;
        end
      end

      // Fill finished. A failed first read stays filling for its refill.
      if (miss_fill_taken) begin
        if (!miss_fill_error) begin
          line_held_state_q[miss_fill_line] <= LINE_VALID;
          line_dirty_q[miss_fill_line] <= miss_fill_refill;
        end else if (!miss_fill_refill) begin
          line_poison_q[miss_fill_line] <= 1'b1;
        end else begin
          line_held_state_q[miss_fill_line] <= LINE_PARTIAL;
        end
      end

      // Write-back answered
      if (wb_done_valid) begin
        if (!wb_done_error || wb_drop) begin
          line_fails_q[wb_done_line] <= '0;
        end else if (!wb_fail_last) begin
          line_fails_q[wb_done_line] <= line_fails_q[wb_done_line] + 1'b1;
        end
        if (wb_drop) begin
          line_held_state_q[wb_done_line] <= LINE_INVALID;
          line_dirty_q[wb_done_line] <= 1'b0;
          line_pinned_q[wb_done_line] <= 1'b0;
          line_poison_q[wb_done_line] <= 1'b0;
        end else if (wb_done_error) begin
          line_held_state_q[wb_done_line] <= LINE_VALID;
          line_dirty_q[wb_done_line] <= 1'b1;
          line_pinned_q[wb_done_line] <= 1'b1;
        end else if (evict_take) begin
          line_held_state_q[wb_done_line] <= LINE_FILLING;
          line_dirty_q[wb_done_line] <= 1'b0;
          line_pinned_q[wb_done_line] <= 1'b0;
          line_poison_q[wb_done_line] <= 1'b0;
        end else if (wb_done_evict) begin
          line_held_state_q[wb_done_line] <= LINE_INVALID;
        end else begin
          line_held_state_q[wb_done_line] <= LINE_VALID;
          line_dirty_q[wb_done_line] <= 1'b0;
          line_pinned_q[wb_done_line] <= 1'b0;
        end
      end

      // Request stage allocates, evicts or claims a line
      if (start_fill) begin
        line_held_state_q[miss_alloc_line] <= LINE_FILLING;
        if (!start_refill) begin
          line_dirty_q[miss_alloc_line]  <= 1'b0;
          line_pinned_q[miss_alloc_line] <= 1'b0;
          line_poison_q[miss_alloc_line] <= 1'b0;
        end
      end
      if (start_evict) begin
        line_held_state_q[victim_line] <= LINE_WRITEBACK;
      end
      if (claim_line_valid) begin
        line_held_state_q[claim_line] <= LINE_VALID;
        line_dirty_q[claim_line] <= 1'b1;
        line_pinned_q[claim_line] <= 1'b0;
        line_poison_q[claim_line] <= 1'b0;
      end

      // Request writes and lost states
      if (s3_ram_write) begin
        line_dirty_q[s3_line_q] <= 1'b1;
      end
      if (s3_valid_q && s3_op_q == OP_POISON_SLOT && s3_request_q.is_update) begin
        line_dirty_q[s3_line_q] <= 1'b1;
      end
      if (s3_clears_poison) begin
        line_poison_q[s3_line_q] <= 1'b0;
      end
      if (ecc_fault && !line_poison_q[s3_line_q]) begin
        line_poison_q[s3_line_q] <= 1'b1;
      end

      // Walk
      if (walk_job) begin
        line_held_state_q[walk_line_q] <= LINE_WRITEBACK;
      end
      if (partner_job) begin
        line_held_state_q[partner_line_q] <= LINE_WRITEBACK;
      end
      if (walk_drop) begin
        line_held_state_q[walk_line_q] <= LINE_INVALID;
      end
    end
  end

  (* keep *)
  always_ff @(posedge clk) begin
    if (fix_valid) begin
      line_key_q[fix_line]            <= line_name[fix_line];
      line_key_check_q[fix_line]      <= fix_key_check;
      line_key_copy_q[fix_line]       <= ~line_name[fix_line];
      line_key_copy_check_q[fix_line] <= fix_key_copy_check;
    end

    if (start_fill && !start_refill) begin
      line_key_q[miss_alloc_line]            <= s2_key;
      line_key_check_q[miss_alloc_line]      <= s2_key_check;
      line_key_copy_q[miss_alloc_line]       <= ~s2_key;
      line_key_copy_check_q[miss_alloc_line] <= s2_key_copy_check;
      line_poison_tile_q[miss_alloc_line]    <= s2_tile_q;
      line_poison_state_q[miss_alloc_line]   <= TSTATE_RAW;
    end
    if (evict_take) begin
      line_key_q[wb_done_line]            <= evict_key;
      line_key_check_q[wb_done_line]      <= evict_key_check;
      line_key_copy_q[wb_done_line]       <= ~evict_key;
      line_key_copy_check_q[wb_done_line] <= evict_key_copy_check;
      line_poison_tile_q[wb_done_line]    <= miss_tile[evict_miss];
      line_poison_state_q[wb_done_line]   <= TSTATE_RAW;
    end
    if (clear_claim && !hit) begin
      line_key_q[victim_line]            <= s2_key;
      line_key_check_q[victim_line]      <= s2_key_check;
      line_key_copy_q[victim_line]       <= ~s2_key;
      line_key_copy_check_q[victim_line] <= s2_key_copy_check;
    end
    if (s3_valid_q && s3_op_q == OP_POISON_SLOT && s3_request_q.is_update) begin
      line_poison_state_q[s3_line_q] <= s3_request_q.state;
    end
    if (ecc_fault && !line_poison_q[s3_line_q]) begin
      line_poison_tile_q[s3_line_q] <= s3_tile_q;
    end
  end

`ifndef SYNTHESIS

  // Testbench access by hierarchical call. Copy 1 is stored inverted.
  function automatic void inject_key_error(input int unsigned copy, input int unsigned line,
                                           input logic [KeyW-1:0] flip_mask);
    if (line >= TTAB_LINES) begin
      $error("%m: inject_key_error line %0d outside %0d lines", line, TTAB_LINES);
    end else if (copy == 0) begin
      line_key_q[line] = line_key_q[line] ^ flip_mask;
    end else begin
      line_key_copy_q[line] = line_key_copy_q[line] ^ flip_mask;
    end
  endfunction

`endif

endmodule
