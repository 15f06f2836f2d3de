// =============================================================================
// wz_clock_gate.sv : Latch-based clock gate
// =============================================================================

module wz_clock_gate (
    input  logic clk,
    input  logic gate_enable,
    input  logic gate_test_enable,
    output logic clk_gated
);

`ifdef WZ_ASAP7_MACROS

  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk),
      .ENA (gate_enable),
      .SE  (gate_test_enable),
      .GCLK(clk_gated)
  );

`else

  logic enable_latch;

  // Transparent while the clock is low
  always_latch begin
    if (!clk) begin
      enable_latch = gate_enable | gate_test_enable;
    end
  end

  assign clk_gated = clk & enable_latch;

`endif

endmodule
