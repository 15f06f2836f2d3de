// =============================================================================
// wz_dc_port_merge.sv : Two request sources on one held port
// =============================================================================

module wz_dc_port_merge #(
    parameter int unsigned WIDTH = 8
) (
    input logic clk,
    input logic rst_n,

    // Source that wins a tie
    input  logic             first_merge_valid,
    output logic             merge_first_ready,
    input  logic [WIDTH-1:0] first_merge_data,

    // Source that wins only once it holds the port
    input  logic             second_merge_valid,
    output logic             merge_second_ready,
    input  logic [WIDTH-1:0] second_merge_data,

    // Merged port
    output logic             merge_port_valid,
    input  logic             port_merge_ready,
    output logic [WIDTH-1:0] merge_port_data
);

  // The source offered first keeps the port until its request is taken
  logic second_owns_q;
  logic second_owns;

  assign second_owns = first_merge_valid ? (second_owns_q && second_merge_valid) : second_merge_valid;

  assign merge_port_valid   = first_merge_valid || second_merge_valid;
  assign merge_port_data    = second_owns ? second_merge_data : first_merge_data;
  assign merge_first_ready  = port_merge_ready && !second_owns;
  assign merge_second_ready = port_merge_ready && second_owns;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_owns_q <= 1'b0;
    end else begin
      second_owns_q <= second_owns && !port_merge_ready;
    end
  end

endmodule
