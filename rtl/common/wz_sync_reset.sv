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
  logic done_q;

  always_ff @(posedge clk or negedge rst_n_async) begin
    if (!rst_n_async) begin
      sync_stage1_q <= 1'b0;
      sync_stage2_q <= 1'b0;
    end else begin
      sync_stage1_q <= 1'b1;
      sync_stage2_q <= sync_stage1_q;
    end
  end

  assign rst_n_sync = sync_stage2_q;

  // Ports that must refuse transfers in reset are enabled by this flag, one edge after the
  // internal reset ends. It is cleared by the input reset rather than the synchronized one,
  // so that it is low as soon as the input reset falls, even when the synchronizer output
  // was already low and has no edge of its own.
  always_ff @(posedge clk or negedge rst_n_async) begin
    if (!rst_n_async) begin
      done_q <= 1'b0;
    end else begin
      done_q <= sync_stage2_q;
    end
  end

  assign reset_done = done_q;

endmodule
