// =============================================================================
// wz_vote_reg.sv : Register held three times with a bitwise vote
// =============================================================================

// For a flop table that every reader uses in the cycle it is needed. The vote is one
// gate level, where a SECDED decode would cost a stage. A copy that disagrees with
// the vote is rewritten from it in the next cycle, and vote_fixed is asserted for
// that cycle. The same bit flipped in two copies is neither corrected nor detected.
module wz_vote_reg #(
    parameter int unsigned WIDTH = 32
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             vote_write,
    input  logic [WIDTH-1:0] vote_wdata,
    output logic [WIDTH-1:0] vote_rdata,
    output logic             vote_fixed
);

  localparam int unsigned Copies = 3;

  logic [Copies-1:0][WIDTH-1:0] copy_q;

  assign vote_rdata = (copy_q[0] & copy_q[1]) | (copy_q[0] & copy_q[2]) | (copy_q[1] & copy_q[2]);
  assign vote_fixed = (copy_q[0] != copy_q[1]) || (copy_q[1] != copy_q[2]);

  // The copies have the same inputs, so synthesis would merge them into one without keep
  for (genvar c = 0; c < Copies; c++) begin : g_copy
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        copy_q[c] <= '0;
      end else if (vote_write) begin
        copy_q[c] <= vote_wdata;
      end else if (vote_fixed) begin
        copy_q[c] <= vote_rdata;
      end
    end
  end

`ifndef SYNTHESIS

  // Testbench access by hierarchical call
  function automatic void inject_error(input int unsigned copy, input logic [WIDTH-1:0] flip_mask);
    if (copy < Copies) begin
      copy_q[copy] = copy_q[copy] ^ flip_mask;
    end else begin
      $error("%m: inject_error copy %0d outside %0d copies", copy, Copies);
    end
  endfunction

`endif

endmodule
