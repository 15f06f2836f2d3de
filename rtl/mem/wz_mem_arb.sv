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
    output wz_mem_req_t               arb_out_req,
    output wz_mem_req_t               arb_out_copy,
    output logic                      arb_corrected
);

  // ===========================================================================
  // Request registers, one per client
  // ===========================================================================

  // The request is registered before arbitration, so the client ready comes
  // from a flop and not from the ID lookup and the grant.
  localparam int unsigned ReqW = $bits(wz_mem_req_t);
  localparam int unsigned ReqChkW = secded_check_w(ReqW);

  logic        [CLIENTS-1:0]              held_valid_q;
  wz_mem_req_t [CLIENTS-1:0]              held_req_q;
  logic        [CLIENTS-1:0]              held_load;
  logic        [CLIENTS-1:0]              held_take;
  wz_mem_req_t [CLIENTS-1:0]              held_copy_q;
  logic        [CLIENTS-1:0][ReqChkW-1:0] held_check_q;
  logic        [CLIENTS-1:0][ReqChkW-1:0] copy_check_q;
  wz_mem_req_t [CLIENTS-1:0]              held_fixed;
  wz_mem_req_t [CLIENTS-1:0]              copy_fixed;
  logic        [CLIENTS-1:0]              held_single;
  logic        [CLIENTS-1:0]              held_double;
  logic        [CLIENTS-1:0]              copy_single;
  logic        [CLIENTS-1:0]              copy_double;
  logic        [CLIENTS-1:0]              held_clean;
  logic        [CLIENTS-1:0]              held_scrub;
  wz_mem_req_t [CLIENTS-1:0]              store_req;
  logic        [CLIENTS-1:0][ReqChkW-1:0] store_check;
  logic        [CLIENTS-1:0][ReqChkW-1:0] store_copy_check;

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

  // The second copy is held complemented, so that synthesis cannot merge the two
  // copies into one set of flops.
  //
  // The request is held twice, each copy under its own SECDED code. Only the
  // zero-syndrome test lies in the grant path. A held request that fails it is
  // not eligible for one cycle while both copies are rewritten from the copy
  // that decodes, and the correction is counted.
  for (genvar c = 0; c < CLIENTS; c++) begin : g_code
    wz_secded_enc #(
        .DATA_W(ReqW)
    ) u_encode (
        .enc_data (store_req[c]),
        .enc_check(store_check[c])
    );

    wz_secded_enc #(
        .DATA_W(ReqW)
    ) u_copy_encode (
        .enc_data (~store_req[c]),
        .enc_check(store_copy_check[c])
    );

    wz_secded_dec #(
        .DATA_W(ReqW)
    ) u_held_decode (
        .dec_data      (held_req_q[c]),
        .dec_check     (held_check_q[c]),
        .dec_data_fixed(held_fixed[c]),
        .dec_single    (held_single[c]),
        .dec_double    (held_double[c])
    );

    wz_secded_dec #(
        .DATA_W(ReqW)
    ) u_copy_decode (
        .dec_data      (held_copy_q[c]),
        .dec_check     (copy_check_q[c]),
        .dec_data_fixed(copy_fixed[c]),
        .dec_single    (copy_single[c]),
        .dec_double    (copy_double[c])
    );

    assign held_clean[c] = !held_single[c] && !held_double[c] && !copy_single[c] && !copy_double[c];
    assign store_req[c]  = held_load[c] ? client_arb_req[c] : (held_double[c] ? ~copy_fixed[c] : held_fixed[c]);
  end

  // One request is rewritten per cycle, so that each correction is counted
  always_comb begin
    held_scrub = '0;
    for (int c = CLIENTS - 1; c >= 0; c--) begin
      if (held_valid_q[c] && !held_clean[c]) begin
        held_scrub    = '0;
        held_scrub[c] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < CLIENTS; c++) begin
      if (held_load[c] || held_scrub[c]) begin
        held_req_q[c]   <= store_req[c];
        held_copy_q[c]  <= ~store_req[c];
        held_check_q[c] <= store_check[c];
        copy_check_q[c] <= store_copy_check[c];
      end
    end
  end

  // Both copies failing lies outside the fault model and is not counted
  logic corrected_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corrected_q <= 1'b0;
    end else begin
      corrected_q <= |(held_scrub & ~(held_double & copy_double));
    end
  end

  assign arb_corrected  = corrected_q;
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

  assign eligible = held_valid_q & held_clean & held_arb_eligible;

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
  assign arb_out_copy  = ~held_copy_q[grant];

`ifndef SYNTHESIS

  // Testbench access by hierarchical call: copy 0 is the request the grant reads
  function automatic void inject_error(input int unsigned client, input int unsigned copy,
                                       input logic [ReqW-1:0] flip_mask);
    if (copy == 0) held_req_q[client] = held_req_q[client] ^ flip_mask;
    else held_copy_q[client] = held_copy_q[client] ^ flip_mask;
  endfunction

`endif

endmodule
