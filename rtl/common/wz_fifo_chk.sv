// =============================================================================
// wz_fifo_chk.sv : FIFO handshake and occupancy assertions
// =============================================================================

module wz_fifo_chk #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       fifo_in_valid,
    input logic                       fifo_in_ready,
    input logic                       fifo_out_valid,
    input logic                       fifo_out_ready,
    input logic [          WIDTH-1:0] fifo_out_data,
    input logic [$clog2(DEPTH+1)-1:0] fifo_count
);

  localparam int unsigned CountW = $clog2(DEPTH + 1);

  logic push;
  logic pop;

  assign push = fifo_in_valid && fifo_in_ready;
  assign pop  = fifo_out_valid && fifo_out_ready;

  // Sampling the reset in properties is intended, not a second reset domain
  /* verilator lint_off SYNCASYNCNET */

  // Reset behavior, once the reset has been seen at a clock edge
  a_reset_idle :
  assert property (@(posedge clk) (!rst_n ##1 !rst_n) |-> !fifo_in_ready && !fifo_out_valid && fifo_count == '0)
  else $error("%m: FIFO not idle in reset");

  // Occupancy
  if ((2 ** CountW) - 1 > DEPTH) begin : g_count_bound
    a_count_bound :
    assert property (@(posedge clk) disable iff (!rst_n) fifo_count <= CountW'(DEPTH))
    else $error("%m: FIFO count above depth");
  end

  a_no_push_full :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_in_ready |-> fifo_count < CountW'(DEPTH))
  else $error("%m: FIFO ready while full");

  a_no_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_out_valid |-> fifo_count != '0)
  else $error("%m: FIFO valid while empty");

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> fifo_count == $past(
      fifo_count
  ) + CountW'($past(
      push
  )) - CountW'($past(
      pop
  )))
  else $error("%m: FIFO count does not follow push and pop");

  // A word held for a second cycle is offered
  a_out_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fifo_count != '0) && $past(fifo_count != '0) |-> fifo_out_valid)
  else $error("%m: FIFO holds a word and offers none");

  // Output held until taken
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      fifo_out_valid && !fifo_out_ready |=> fifo_out_valid && $stable(
      fifo_out_data
  ))
  else $error("%m: FIFO output changed before it was taken");

  // Ready drops only on a push
  a_ready_hold :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_in_ready && !fifo_in_valid |=> fifo_in_ready)
  else $error("%m: FIFO ready dropped without a push");

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind wz_fifo wz_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .fifo_in_valid (fifo_in_valid),
    .fifo_in_ready (fifo_in_ready),
    .fifo_out_valid(fifo_out_valid),
    .fifo_out_ready(fifo_out_ready),
    .fifo_out_data (fifo_out_data),
    .fifo_count    (fifo_count)
);

bind wz_fifo_ram wz_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .fifo_in_valid (fifo_in_valid),
    .fifo_in_ready (fifo_in_ready),
    .fifo_out_valid(fifo_out_valid),
    .fifo_out_ready(fifo_out_ready),
    .fifo_out_data (fifo_out_data),
    .fifo_count    (fifo_count)
);
