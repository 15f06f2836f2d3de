// =============================================================================
// wz_sync_reset.sv : Reset synchronizer, asynchronous assert
// =============================================================================

module wz_sync_reset (
    input  logic clk,
    input  logic rst_n_async,
    output logic rst_n_sync
);

  logic sync_stage1_q;
  logic sync_stage2_q;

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

endmodule
