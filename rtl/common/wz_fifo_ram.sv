// =============================================================================
// wz_fifo_ram.sv : First-word fall-through FIFO in RAM
// =============================================================================

// Words go through a two-entry output buffer. A push that finds the RAM empty
// skips it, even beside a RAM word still in flight, so a word is visible the
// cycle after it is pushed whenever the RAM holds nothing older. The output is
// then never empty while the FIFO holds a word for more than one cycle.
// Ready means not full, as in wz_fifo.
module wz_fifo_ram #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 64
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

  localparam int unsigned AddrW = $clog2(DEPTH);
  localparam int unsigned CountW = $clog2(DEPTH + 1);

  if (DEPTH < 2) begin : g_depth_error
    $error("wz_fifo_ram: DEPTH must be at least 2");
  end

  logic [ AddrW-1:0]            ram_write_ptr_q;
  logic [ AddrW-1:0]            ram_read_ptr_q;
  logic [CountW-1:0]            ram_count_q;
  logic                         ram_read_pending_q;
  logic                         ram_write;
  logic                         ram_read;
  logic [ WIDTH-1:0]            ram_rdata;
  logic [       1:0][WIDTH-1:0] buffer_q;
  logic                         buffer_head_q;
  logic [       1:0]            buffer_count_q;
  logic                         buffer_fill_slot;
  logic                         buffer_bypass_slot;
  logic [       2:0]            buffer_claimed;
  logic [CountW-1:0]            count_q;
  logic [CountW-1:0]            count_next;
  logic                         ready_q;
  logic                         push;
  logic                         pop;
  logic                         bypass;

  assign push = fifo_in_valid && ready_q;
  assign pop  = fifo_out_ready && (buffer_count_q != '0);

  // Buffer slots held after this cycle's pop, counting a read in flight
  assign buffer_claimed = 3'(buffer_count_q) + 3'(ram_read_pending_q) - 3'(pop);

  // Route the push and schedule the prefetch
  assign bypass    = push && (ram_count_q == '0) && (buffer_claimed < 3'd2);
  assign ram_write = push && !bypass;
  assign ram_read  = (ram_count_q != '0) && (buffer_claimed < 3'd2);

  wz_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk      (clk),
      .ram_write(ram_write),
      .ram_waddr(ram_write_ptr_q),
      .ram_wdata(fifo_in_data),
      .ram_read (ram_read),
      .ram_raddr(ram_read_ptr_q),
      .ram_rdata(ram_rdata)
  );

  // RAM pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_write_ptr_q    <= '0;
      ram_read_ptr_q     <= '0;
      ram_count_q        <= '0;
      ram_read_pending_q <= 1'b0;
    end else begin
      if (ram_write) begin
        ram_write_ptr_q <= (ram_write_ptr_q == AddrW'(DEPTH - 1)) ? '0 : ram_write_ptr_q + 1'b1;
      end
      if (ram_read) begin
        ram_read_ptr_q <= (ram_read_ptr_q == AddrW'(DEPTH - 1)) ? '0 : ram_read_ptr_q + 1'b1;
      end
      if (ram_write && !ram_read) begin
        ram_count_q <= ram_count_q + 1'b1;
      end else if (ram_read && !ram_write) begin
        ram_count_q <= ram_count_q - 1'b1;
      end
      ram_read_pending_q <= ram_read;
    end
  end

  // Output buffer, the RAM word ahead of a bypassed word in the same cycle
  assign buffer_fill_slot   = buffer_head_q ^ buffer_count_q[0];
  assign buffer_bypass_slot = buffer_fill_slot ^ ram_read_pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_head_q  <= 1'b0;
      buffer_count_q <= '0;
    end else begin
      buffer_head_q  <= buffer_head_q ^ pop;
      buffer_count_q <= buffer_count_q + 2'(ram_read_pending_q) + 2'(bypass) - 2'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (ram_read_pending_q) begin
      buffer_q[buffer_fill_slot] <= ram_rdata;
    end
    if (bypass) begin
      buffer_q[buffer_bypass_slot] <= fifo_in_data;
    end
  end

  // Occupancy and ready
  always_comb begin
    count_next = count_q;
    if (push && !pop) begin
      count_next = count_q + 1'b1;
    end else if (pop && !push) begin
      count_next = count_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      ready_q <= 1'b0;
    end else begin
      count_q <= count_next;
      ready_q <= (count_next < CountW'(DEPTH));
    end
  end

  assign fifo_in_ready  = ready_q;
  assign fifo_out_valid = (buffer_count_q != '0);
  assign fifo_out_data  = buffer_q[buffer_head_q];
  assign fifo_count     = count_q;

`ifndef SYNTHESIS

  // Testbench access by hierarchical call, on the word at the head. Words further back
  // are reached through the RAM's own hook.
  function automatic void inject_error(input logic [WIDTH-1:0] flip_mask);
    buffer_q[buffer_head_q] = buffer_q[buffer_head_q] ^ flip_mask;
  endfunction

`endif

endmodule
