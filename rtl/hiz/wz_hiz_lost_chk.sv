// =============================================================================
// wz_hiz_lost_chk.sv : Assertions on kept HiZ poison codes
// =============================================================================

module wz_hiz_lost_chk
  import wz_pkg::*;
  import wz_hiz_pkg::*;
#(
    parameter int unsigned DEPTH = 4
) (
    input logic                                                   clk,
    input logic                                                   rst_n,
    input logic                                                   drop_push,
    input logic          [    SURF_IDX_W-1:0]                     drop_surface,
    input logic          [  LINE_INDEX_W-1:0]                     drop_line_index,
    input logic          [HIZ_LINE_TILES-1:0]                     drop_poison,
    input logic                                                   clear_done,
    input logic                                                   clear_whole_q,
    /* verilator lint_off UNUSEDSIGNAL */  // only the surface is compared
    input wz_clear_cmd_t                                          clear_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic          [         DEPTH-1:0]                     entry_valid_q,
    input logic          [         DEPTH-1:0][    SURF_IDX_W-1:0] entry_surface_q,
    input logic          [         DEPTH-1:0][  LINE_INDEX_W-1:0] entry_line_index_q,
    input logic          [         DEPTH-1:0][HIZ_LINE_TILES-1:0] entry_poison_q,
    input logic          [      SURFACES-1:0]                     lost_all_q
);

  // Poison codes of a drop, one cycle later
  logic                      drop_q;
  logic [    SURF_IDX_W-1:0] drop_surface_q;
  logic [  LINE_INDEX_W-1:0] drop_line_index_q;
  logic [HIZ_LINE_TILES-1:0] drop_poison_q;
  logic                      drop_kept;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_q <= 1'b0;
    end else begin
      drop_q <= drop_push;
    end
  end

  always_ff @(posedge clk) begin
    if (drop_push) begin
      drop_surface_q    <= drop_surface;
      drop_line_index_q <= drop_line_index;
      drop_poison_q     <= drop_poison;
    end
  end

  always_comb begin
    drop_kept = lost_all_q[drop_surface_q];
    for (int e = 0; e < DEPTH; e++) begin
      if (entry_valid_q[e] && entry_surface_q[e] == drop_surface_q && entry_line_index_q[e] == drop_line_index_q &&
          (drop_poison_q & ~entry_poison_q[e]) == '0) begin
        drop_kept = 1'b1;
      end
    end
  end

  a_drop_kept :
  assert property (@(posedge clk) disable iff (!rst_n) drop_q |-> drop_kept)
  else $error("%m: poison codes of a dropped HiZ line neither kept nor marking their surface");

  // A whole-surface clear leaves nothing of its surface
  logic clear_whole_done_q;
  logic [SURF_IDX_W-1:0] clear_surface_q;
  logic clear_left;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_whole_done_q <= 1'b0;
    end else begin
      clear_whole_done_q <= clear_done && clear_whole_q && !drop_push;
    end
  end

  always_ff @(posedge clk) begin
    if (clear_done) begin
      clear_surface_q <= clear_q.surface;
    end
  end

  always_comb begin
    clear_left = lost_all_q[clear_surface_q];
    for (int e = 0; e < DEPTH; e++) begin
      if (entry_valid_q[e] && entry_surface_q[e] == clear_surface_q) begin
        clear_left = 1'b1;
      end
    end
  end

  a_clear_ends :
  assert property (@(posedge clk) disable iff (!rst_n) clear_whole_done_q |-> !clear_left)
  else $error("%m: kept poison codes survive a clear of the whole surface");

endmodule

bind wz_hiz_lost wz_hiz_lost_chk #(
    .DEPTH(DEPTH)
) u_hiz_lost_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .drop_push         (drop_push),
    .drop_surface      (drop_surface),
    .drop_line_index   (drop_line_index),
    .drop_poison       (drop_poison),
    .clear_done        (clear_done),
    .clear_whole_q     (clear_whole_q),
    .clear_q           (clear_q),
    .entry_valid_q     (entry_valid_q),
    .entry_surface_q   (entry_surface_q),
    .entry_line_index_q(entry_line_index_q),
    .entry_poison_q    (entry_poison_q),
    .lost_all_q        (lost_all_q)
);
