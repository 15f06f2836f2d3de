// =============================================================================
// wz_pix_watchdog.sv : Cycle watchdog for the pixel path testbenches
// =============================================================================

module wz_pix_watchdog #(
    parameter int unsigned LIMIT = 200_000
) (
    input logic clk
);

  int unsigned cycles = 0;

  // Six times the longest passing run, so a hang fails instead of running on
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles == LIMIT) $fatal(1, "watchdog: %0d cycles without finishing", LIMIT);
  end

endmodule
