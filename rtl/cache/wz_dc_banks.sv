// =============================================================================
// wz_dc_banks.sv : Depth cache data banks with SECDED
// =============================================================================

// A corrected line read without a lock is written back by the scrub requester. The
// scrub is dropped when a write or a locked read of that line was granted after the
// read, because the newer data must not be overwritten.
module wz_dc_banks
  import wz_pkg::*;
  import wz_dc_pkg::*;
#(
    parameter int unsigned DCACHE_KB = DCACHE_KB_DEFAULT,
    parameter int unsigned MSAA_MAX  = MSAA_MAX_DEFAULT,
    parameter int unsigned MAP_W     = (max_depth_units(MSAA_MAX) + 1) * ($clog2(dc_units(DCACHE_KB)) + 1) + 1
) (
    input logic clk,
    input logic rst_n,

    input logic         [  DC_BANKS-1:0]            arb_banks_cmd_valid,
    input dc_bank_cmd_t [  DC_BANKS-1:0]            arb_banks_cmd,
    input logic         [REQUESTERS-1:0][MAP_W-1:0] units_banks_map_word,

    // Read responses per requester
    output logic            [REQUESTERS-1:0] banks_req_rsp_valid,
    output wz_line_rd_rsp_t [REQUESTERS-1:0] banks_req_rsp,

    // Scrub requester
    output logic         banks_scrub_valid,
    output dc_bank_req_t banks_scrub_req,
    input  logic         arb_scrub_grant,

    // Poison and correction events
    output logic            [DC_BANKS-1:0]                    banks_tags_poison_valid,
    output logic            [DC_BANKS-1:0][CACHE_ENTRY_W-1:0] banks_tags_poison_entry,
    output wz_fault_cause_e [DC_BANKS-1:0]                    banks_tags_poison_cause,
    output logic                                              cache_ctrl_ecc_corrected,

    output logic banks_idle
);

  localparam int unsigned Units = dc_units(DCACHE_KB);
  localparam int unsigned UnitW = $clog2(Units);
  localparam int unsigned DepthSlots = max_depth_units(MSAA_MAX);
  localparam int unsigned Slots = DepthSlots + 1;
  localparam int unsigned SlotW = (DepthSlots > 1) ? $clog2(DepthSlots) : 1;

  typedef struct packed {
    logic [REQ_W-1:0] requester;
    logic             write;
    logic             lock;
    logic             map_bad;
    logic             cancel;
    wz_line_addr_t    addr;
  } stage_info_t;

  logic         [DC_BANKS-1:0]             valid_c_q;
  stage_info_t  [DC_BANKS-1:0]             info_c_q;
  logic         [DC_BANKS-1:0]             valid_d_q;
  stage_info_t  [DC_BANKS-1:0]             info_d_q;
  logic         [DC_BANKS-1:0][LINE_W-1:0] data_d_q;
  logic         [DC_BANKS-1:0]             single_d_q;
  logic         [DC_BANKS-1:0]             double_d_q;

  logic                                    scrub_valid_q;
  dc_bank_req_t                            scrub_q;
  logic         [DC_BANKS-1:0]             scrub_cancel;
  logic         [DC_BANKS-1:0]             d_cut;

  for (genvar b = 0; b < DC_BANKS; b++) begin : g_bank

    // =========================================================================
    // Stage B: unit map and RAM access
    // =========================================================================

    dc_bank_cmd_t                    cmd;
    logic         [       MAP_W-1:0] map_word;
    logic                            map_bad;
    logic         [       SlotW-1:0] slot;
    logic         [       UnitW-1:0] unit;
    logic         [LINE_CHECK_W-1:0] check;
    logic         [ BANK_WORD_W-1:0] ram_rdata;
    logic                            ram_en;
    logic                            cuts_scrub;

    assign cmd      = arb_banks_cmd[b];
    assign map_word = units_banks_map_word[cmd.requester];
    assign slot     = SlotW'(cmd.addr.line[4:3]);

    always_comb begin
      if (cmd.addr.stencil_plane) begin
        unit    = map_word[DepthSlots*UnitW+:UnitW];
        map_bad = !map_word[Slots*UnitW+DepthSlots];
      end else begin
        unit    = map_word[int'(slot)*UnitW+:UnitW];
        map_bad = !map_word[Slots*UnitW+int'(slot)] || (int'(cmd.addr.line[4:3]) >= DepthSlots);
      end
      map_bad = map_bad || (^map_word != 1'b0);
    end

    for (genvar w = 0; w < LINE_WORDS; w++) begin : g_enc
      wz_secded_enc #(
          .DATA_W(64)
      ) u_enc (
          .enc_data (cmd.data[w*64+:64]),
          .enc_check(check[w*8+:8])
      );
    end

    assign ram_en = arb_banks_cmd_valid[b] && !map_bad;

    wz_ram_sp #(
        .DEPTH(Units),
        .WIDTH(BANK_WORD_W)
    ) u_ram (
        .clk      (clk),
        .ram_en   (ram_en),
        .ram_write(cmd.write),
        .ram_addr (unit),
        .ram_wdata({check, cmd.data}),
        .ram_rdata(ram_rdata)
    );

    // A write or a locked read of a line cancels older scrubs of that line
    assign cuts_scrub      = arb_banks_cmd_valid[b] && (cmd.write || cmd.lock);
    assign scrub_cancel[b] = cuts_scrub && (cmd.addr == scrub_q.addr);
    assign d_cut[b]        = cuts_scrub && (cmd.addr == info_d_q[b].addr);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_c_q[b] <= 1'b0;
      end else begin
        valid_c_q[b] <= arb_banks_cmd_valid[b];
      end
    end

    always_ff @(posedge clk) begin
      if (arb_banks_cmd_valid[b]) begin
        info_c_q[b].requester <= cmd.requester;
        info_c_q[b].write     <= cmd.write;
        info_c_q[b].lock      <= cmd.lock;
        info_c_q[b].map_bad   <= map_bad;
        info_c_q[b].cancel    <= 1'b0;
        info_c_q[b].addr      <= cmd.addr;
      end
      if (cuts_scrub && valid_c_q[b] && info_c_q[b].addr == cmd.addr) begin
        info_c_q[b].cancel <= 1'b1;
      end
    end

    // =========================================================================
    // Stage C: decode
    // =========================================================================

    logic [    LINE_W-1:0] fixed;
    logic [LINE_WORDS-1:0] single;
    logic [LINE_WORDS-1:0] double;

    for (genvar w = 0; w < LINE_WORDS; w++) begin : g_dec
      wz_secded_dec #(
          .DATA_W(64)
      ) u_dec (
          .dec_data      (ram_rdata[w*64+:64]),
          .dec_check     (ram_rdata[LINE_W+w*8+:8]),
          .dec_data_fixed(fixed[w*64+:64]),
          .dec_single    (single[w]),
          .dec_double    (double[w])
      );
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_d_q[b] <= 1'b0;
      end else begin
        valid_d_q[b] <= valid_c_q[b];
      end
    end

    always_ff @(posedge clk) begin
      if (valid_c_q[b]) begin
        info_d_q[b]   <= info_c_q[b];
        data_d_q[b]   <= fixed;
        single_d_q[b] <= !info_c_q[b].write && !info_c_q[b].map_bad && (|single);
        double_d_q[b] <= !info_c_q[b].write && !info_c_q[b].map_bad && (|double);
        if (cuts_scrub && info_c_q[b].addr == cmd.addr) begin
          info_d_q[b].cancel <= 1'b1;
        end
      end
    end

    // =========================================================================
    // Stage D: events
    // =========================================================================

    assign banks_tags_poison_valid[b] = valid_d_q[b] && (info_d_q[b].map_bad || double_d_q[b]);
    assign banks_tags_poison_entry[b] = info_d_q[b].addr.cache_entry;
    assign banks_tags_poison_cause[b] = info_d_q[b].map_bad ? FAULT_ECC_TAG : FAULT_ECC_DCACHE;
  end

  // ===========================================================================
  // Responses
  // ===========================================================================

  always_comb begin
    banks_req_rsp_valid = '0;
    banks_req_rsp       = '0;
    for (int unsigned b = 0; b < DC_BANKS; b++) begin
      if (valid_d_q[b] && !info_d_q[b].write) begin
        banks_req_rsp_valid[info_d_q[b].requester]    = 1'b1;
        banks_req_rsp[info_d_q[b].requester].data     = data_d_q[b];
        banks_req_rsp[info_d_q[b].requester].poisoned = info_d_q[b].map_bad || double_d_q[b];
      end
    end
  end

  // ===========================================================================
  // Scrub of corrected lines
  // ===========================================================================

  logic                scrub_take;
  logic [         2:0] scrub_bank;
  logic [DC_BANKS-1:0] scrub_cand;

  always_comb begin
    scrub_take = 1'b0;
    scrub_bank = '0;
    for (int b = DC_BANKS - 1; b >= 0; b--) begin
      scrub_cand[b] = valid_d_q[b] && single_d_q[b] && !double_d_q[b] && !info_d_q[b].lock &&
          !info_d_q[b].cancel && !d_cut[b] && (info_d_q[b].requester != REQ_W'(REQ_EVICT));
      if (scrub_cand[b]) begin
        scrub_take = 1'b1;
        scrub_bank = 3'(b);
      end
    end
    scrub_take = scrub_take && (!scrub_valid_q || arb_scrub_grant);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_valid_q <= 1'b0;
    end else if (scrub_take) begin
      scrub_valid_q <= 1'b1;
    end else if (arb_scrub_grant || (|scrub_cancel)) begin
      scrub_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (scrub_take) begin
      scrub_q.write  <= 1'b1;
      scrub_q.addr   <= info_d_q[scrub_bank].addr;
      scrub_q.lock   <= 1'b0;
      scrub_q.unlock <= 1'b0;
      scrub_q.data   <= data_d_q[scrub_bank];
    end
  end

  assign banks_scrub_valid = scrub_valid_q;
  assign banks_scrub_req   = scrub_q;

  // ===========================================================================
  // Correction count, one pulse per corrected line
  // ===========================================================================

  logic [7:0] corrected_q;
  logic [3:0] corrected_now;

  always_comb begin
    corrected_now = '0;
    for (int unsigned b = 0; b < DC_BANKS; b++) begin
      corrected_now = corrected_now + 4'(valid_d_q[b] && single_d_q[b] && !double_d_q[b]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corrected_q <= '0;
    end else begin
      if (corrected_q > 8'd240) begin
        corrected_q <= corrected_q - 8'(corrected_q != '0);
      end else begin
        corrected_q <= corrected_q + 8'(corrected_now) - 8'(corrected_q != '0);
      end
    end
  end

  assign cache_ctrl_ecc_corrected = (corrected_q != '0);

  assign banks_idle = !(|valid_c_q) && !(|valid_d_q) && !scrub_valid_q && (corrected_q == '0);

endmodule
