// =============================================================================
// wz_codec_dec_chk.sv : Decoder slot and pass-through assertions
// =============================================================================

module wz_codec_dec_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       buf_read,
    input logic       read_ok,
    input logic       read_last,
    input logic       read_slot_q,
    input logic [1:0] slot_busy_q,
    input logic [1:0] slot_full_q,
    input logic       pass_take,
    input logic [1:0] setup_done_q,
    input logic [1:0] tab_done    [2]
);

  // Sampling the reset in properties is intended, not a second reset domain
  /* verilator lint_off SYNCASYNCNET */

  a_full_is_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (slot_full_q & ~slot_busy_q) == '0)
  else $error("%m: a slot is full but not busy");

  a_read_ready_slot :
  assert property (@(posedge clk) disable iff (!rst_n) buf_read |->
                   read_ok && setup_done_q[read_slot_q] && &tab_done[read_slot_q])
  else $error("%m: block read before its rows and tables are ready");

  a_last_read_full :
  assert property (@(posedge clk) disable iff (!rst_n) buf_read && read_last |-> slot_full_q[read_slot_q])
  else $error("%m: last transfer read before the whole block was in");

  // A raw fill passes only with no earlier block held, which keeps tiles in order
  a_pass_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) pass_take |-> slot_busy_q == '0)
  else $error("%m: raw fill passed a held block");

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind wz_codec_dec wz_codec_dec_chk u_dec_chk (.*);
