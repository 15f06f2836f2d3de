// =============================================================================
// wz_sync_reset.sv : Reset synchronizer, asynchronous assert
// =============================================================================

module wz_sync_reset (
    input  logic clk,
    input  logic rst_n_async,
    output logic rst_n_sync,
    output logic reset_done
);

  logic sync_stage1_q;
  logic sync_stage2_q;
  logic release_q;
  logic reset_done_q;

  // The first stage can go metastable when rst_n_async rises inside the recovery window, so
  // only the second stage feeds the two release flops, which then always agree
  always_ff @(posedge clk or negedge rst_n_async) begin
    if (!rst_n_async) begin
      sync_stage1_q <= 1'b0;
      sync_stage2_q <= 1'b0;
      release_q     <= 1'b0;
      reset_done_q  <= 1'b0;
    end else begin
      sync_stage1_q <= 1'b1;
      sync_stage2_q <= sync_stage1_q;
      release_q     <= sync_stage2_q;
      reset_done_q  <= sync_stage2_q;
    end
  end

  // The flag is a twin of the release flop, so ports that refuse transfers in reset open in the
  // first cycle out of reset without using the reset net as logic
  assign rst_n_sync = release_q;
  assign reset_done = reset_done_q;

endmodule
