// =============================================================================
// wz_fifo.sv : First-word fall-through FIFO in flops
// =============================================================================

// Ready means not full, so a full FIFO takes no push even in a cycle that pops.
module wz_fifo #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 4
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       fifo_in_valid,
    output logic                       fifo_in_ready,
    input  logic [          WIDTH-1:0] fifo_in_data,
    output logic                       fifo_out_valid,
    input  logic                       fifo_out_ready,
    output logic [          WIDTH-1:0] fifo_out_data,
    output logic [$clog2(DEPTH+1)-1:0] fifo_count
);

  localparam int unsigned PtrW = $clog2(DEPTH);
  localparam int unsigned CountW = $clog2(DEPTH + 1);

  // Full throughput needs a second entry because a full FIFO is never ready
  if (DEPTH < 2) begin : g_depth_error
    $error("wz_fifo: DEPTH must be at least 2");
  end

  logic [ WIDTH-1:0] storage_q   [DEPTH];
  logic [  PtrW-1:0] write_ptr_q;
  logic [  PtrW-1:0] read_ptr_q;
  logic [CountW-1:0] count_q;
  logic [CountW-1:0] count_next;
  logic              ready_q;
  logic              valid_q;
  logic              push;
  logic              pop;

  assign push = fifo_in_valid && ready_q;
  assign pop  = fifo_out_ready && valid_q;

  always_comb begin
    count_next = count_q;
    if (push && !pop) begin
      count_next = count_q + 1'b1;
    end else if (pop && !push) begin
      count_next = count_q - 1'b1;
    end
  end

  // Pointers and flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
      ready_q     <= 1'b0;
      valid_q     <= 1'b0;
    end else begin
      if (push) begin
        write_ptr_q <= (write_ptr_q == PtrW'(DEPTH - 1)) ? '0 : write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= (read_ptr_q == PtrW'(DEPTH - 1)) ? '0 : read_ptr_q + 1'b1;
      end
      count_q <= count_next;
      ready_q <= (count_next < CountW'(DEPTH));
      valid_q <= (count_next != '0);
    end
  end

  // Storage
  always_ff @(posedge clk) begin
    if (push) begin
      storage_q[write_ptr_q] <= fifo_in_data;
    end
  end

  assign fifo_in_ready  = ready_q;
  assign fifo_out_valid = valid_q;
  assign fifo_out_data  = storage_q[read_ptr_q];
  assign fifo_count     = count_q;

`ifndef SYNTHESIS

  // Testbench access by hierarchical call, on the word at the head
  function automatic void inject_error(input logic [WIDTH-1:0] flip_mask);
    storage_q[read_ptr_q] = storage_q[read_ptr_q] ^ flip_mask;
  endfunction

  // The newest word, which is not yet at the head when two or more are held
  function automatic void inject_error_newest(input logic [WIDTH-1:0] flip_mask);
    logic [PtrW-1:0] newest;
    newest = (write_ptr_q == '0) ? PtrW'(DEPTH - 1) : write_ptr_q - 1'b1;
    storage_q[newest] = storage_q[newest] ^ flip_mask;
  endfunction

`endif

endmodule
