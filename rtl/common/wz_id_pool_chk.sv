// =============================================================================
// wz_id_pool_chk.sv : ID pool allocation and release assertions
// =============================================================================

module wz_id_pool_chk #(
    parameter  int unsigned IDS = 4,
    localparam int unsigned IdW = (IDS > 1) ? $clog2(IDS) : 1
) (
    input logic           clk,
    input logic           rst_n,
    input logic           pool_free_valid,
    input logic [IdW-1:0] pool_free_id,
    input logic           pool_take,
    input logic [IdW-1:0] pool_take_id,
    input logic           pool_release,
    input logic [IdW-1:0] pool_release_id,
    input logic [IDS-1:0] pool_busy
);

  // Sampling the reset in properties is intended, not a second reset domain
  /* verilator lint_off SYNCASYNCNET */

  a_reset_free :
  assert property (@(posedge clk) (!rst_n ##1 !rst_n) |-> pool_busy == '0)
  else $error("%m: ID busy in reset");

  a_take_free :
  assert property (@(posedge clk) disable iff (!rst_n) pool_take |-> !pool_busy[pool_take_id])
  else $error("%m: ID %0d taken while in use", pool_take_id);

  a_release_busy :
  assert property (@(posedge clk) disable iff (!rst_n) pool_release |-> pool_busy[pool_release_id])
  else $error("%m: ID %0d released while free", pool_release_id);

  a_free_lowest :
  assert property (@(posedge clk) disable iff (!rst_n)
      pool_free_valid |-> !pool_busy[pool_free_id] && ((~pool_busy & ~({IDS{1'b1}} << pool_free_id)) == '0))
  else $error("%m: free ID is not the lowest free one");

  a_free_none :
  assert property (@(posedge clk) disable iff (!rst_n) !pool_free_valid |-> pool_busy == '1)
  else $error("%m: no free ID reported while one is free");

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind wz_id_pool wz_id_pool_chk #(
    .IDS(IDS)
) u_id_pool_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .pool_free_valid(pool_free_valid),
    .pool_free_id   (pool_free_id),
    .pool_take      (pool_take),
    .pool_take_id   (pool_take_id),
    .pool_release   (pool_release),
    .pool_release_id(pool_release_id),
    .pool_busy      (pool_busy)
);
