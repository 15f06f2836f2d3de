// =============================================================================
// wz_id_pool.sv : Transaction ID pool with one record per ID
// =============================================================================

module wz_id_pool #(
    parameter  int unsigned IDS   = 4,
    parameter  int unsigned REC_W = 1,
    localparam int unsigned IdW   = (IDS > 1) ? $clog2(IDS) : 1
) (
    input logic clk,
    input logic rst_n,

    // Lowest free ID
    output logic           pool_free_valid,
    output logic [IdW-1:0] pool_free_id,

    // Allocation
    input logic             pool_take,
    input logic [  IdW-1:0] pool_take_id,
    input logic [REC_W-1:0] pool_take_record,

    // Release, which wins over an allocation of the same ID
    input logic           pool_release,
    input logic [IdW-1:0] pool_release_id,

    // IDs in use and their records
    output logic [IDS-1:0]            pool_busy,
    output logic [IDS-1:0][REC_W-1:0] pool_record
);

  logic [IDS-1:0]            busy_q;
  logic [IDS-1:0][REC_W-1:0] record_q;

  // ===========================================================================
  // Free ID
  // ===========================================================================

  always_comb begin
    pool_free_valid = 1'b0;
    pool_free_id    = '0;
    for (int i = IDS - 1; i >= 0; i--) begin
      if (!busy_q[i]) begin
        pool_free_valid = 1'b1;
        pool_free_id    = IdW'(i);
      end
    end
  end

  // ===========================================================================
  // Busy bits and records
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= '0;
    end else begin
      if (pool_take) begin
        busy_q[pool_take_id] <= 1'b1;
      end
      if (pool_release) begin
        busy_q[pool_release_id] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pool_take) begin
      record_q[pool_take_id] <= pool_take_record;
    end
  end

  assign pool_busy   = busy_q;
  assign pool_record = record_q;

endmodule
