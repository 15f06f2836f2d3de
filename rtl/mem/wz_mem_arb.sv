// =============================================================================
// wz_mem_arb.sv : Client request registers and round-robin grant
// =============================================================================

module wz_mem_arb
  import wz_pkg::*;
#(
    parameter  int unsigned CLIENTS = 3,
    localparam int unsigned ClientW = $clog2(CLIENTS)
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      arb_active,
    input  logic        [CLIENTS-1:0] client_arb_valid,
    output logic        [CLIENTS-1:0] arb_client_ready,
    input  wz_mem_req_t [CLIENTS-1:0] client_arb_req,
    input  logic        [CLIENTS-1:0] client_arb_block,
    output logic        [CLIENTS-1:0] arb_held_valid,
    output wz_mem_req_t [CLIENTS-1:0] arb_held_req,
    input  logic        [CLIENTS-1:0] held_arb_eligible,
    output logic                      arb_out_valid,
    input  logic                      arb_out_ready,
    output wz_mem_req_t               arb_out_req
);

  // ===========================================================================
  // Request registers, one per client
  // ===========================================================================

  // The request is registered before arbitration, so the client ready comes
  // from a flop and not from the ID lookup and the grant.
  logic        [CLIENTS-1:0] held_valid_q;
  wz_mem_req_t [CLIENTS-1:0] held_req_q;
  logic        [CLIENTS-1:0] held_load;
  logic        [CLIENTS-1:0] held_take;

  always_comb begin
    for (int c = 0; c < CLIENTS; c++) begin
      arb_client_ready[c] = arb_active && !held_valid_q[c] && !client_arb_block[c];
      held_load[c]        = client_arb_valid[c] && arb_client_ready[c];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid_q <= '0;
    end else begin
      for (int c = 0; c < CLIENTS; c++) begin
        if (held_load[c]) begin
          held_valid_q[c] <= 1'b1;
        end else if (held_take[c]) begin
          held_valid_q[c] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < CLIENTS; c++) begin
      if (held_load[c]) begin
        held_req_q[c] <= client_arb_req[c];
      end
    end
  end

  assign arb_held_valid = held_valid_q;
  assign arb_held_req   = held_req_q;

  // ===========================================================================
  // Round-robin grant
  // ===========================================================================

  logic [ClientW-1:0] next_q;
  logic [CLIENTS-1:0] eligible;
  logic               grant_valid;
  logic [ClientW-1:0] grant;
  logic               grant_take;

  assign eligible = held_valid_q & held_arb_eligible;

  always_comb begin
    grant_valid = 1'b0;
    grant       = '0;
    for (int step = CLIENTS - 1; step >= 0; step--) begin
      logic [ClientW:0] candidate;
      candidate = {1'b0, next_q} + (ClientW + 1)'(step);
      if (candidate >= (ClientW + 1)'(CLIENTS)) begin
        candidate = candidate - (ClientW + 1)'(CLIENTS);
      end
      if (eligible[candidate[ClientW-1:0]]) begin
        grant_valid = 1'b1;
        grant       = candidate[ClientW-1:0];
      end
    end
  end

  assign grant_take = arb_active && grant_valid && arb_out_ready;

  always_comb begin
    held_take = '0;
    held_take[grant] = grant_take;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_q <= '0;
    end else if (grant_take) begin
      next_q <= (grant == ClientW'(CLIENTS - 1)) ? '0 : grant + 1'b1;
    end
  end

  assign arb_out_valid = arb_active && grant_valid;
  assign arb_out_req   = held_req_q[grant];

endmodule
