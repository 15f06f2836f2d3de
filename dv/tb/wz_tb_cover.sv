// =============================================================================
// wz_tb_cover.sv : Cycle count of one internal cover point
// =============================================================================

module wz_tb_cover #(
    parameter string NAME = "cover"
) (
    input logic clk,
    input logic rst_n,
    input logic hit
);

  longint unsigned count = 0;

  always @(posedge clk) begin
    if (rst_n && hit) count++;
  end

  final $display("COVER %s %0d", NAME, count);

endmodule
