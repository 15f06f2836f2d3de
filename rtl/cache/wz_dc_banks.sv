// =============================================================================
// wz_dc_banks.sv : Depth cache data banks with SECDED
// =============================================================================

// A corrected line read without a lock is written back by the scrub requester. The
// scrub is dropped when a write or a locked read of that line was granted after the
// read, because the newer data must not be overwritten. A read of a line that waits in
// the write queue is answered from the queue and never starts a scrub.
module wz_dc_banks
  import wz_pkg::*;
  import wz_dc_pkg::*;
#(
    parameter int unsigned DCACHE_KB = DCACHE_KB_DEFAULT,
    parameter int unsigned MSAA_MAX = MSAA_MAX_DEFAULT,
    parameter int unsigned MAP_W = (max_depth_units(
        MSAA_MAX
    ) + 1) * ($clog2(
        dc_units(DCACHE_KB)
    ) + 1) + 1
) (
    input logic clk,
    input logic rst_n,

    input logic         [  DC_BANKS-1:0]            arb_banks_rd_valid,
    input dc_bank_cmd_t [  DC_BANKS-1:0]            arb_banks_rd,
    input logic         [  DC_BANKS-1:0]            arb_banks_wr_valid,
    input dc_bank_cmd_t [  DC_BANKS-1:0]            arb_banks_wr,
    input logic         [REQUESTERS-1:0][MAP_W-1:0] units_banks_map_word,

    // Write queue occupancy
    output logic [DC_BANKS-1:0][WQ_COUNT_W-1:0] banks_arb_queue_count,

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
    output logic            [DC_BANKS-1:0]                    banks_tags_wpoison_valid,
    output logic            [DC_BANKS-1:0][CACHE_ENTRY_W-1:0] banks_tags_wpoison_entry,
    output logic                                              cache_ctrl_ecc_corrected,

    // Bank use for the occupancy probe
    output logic [DC_BANKS-1:0] banks_chk_ram_read,
    output logic [DC_BANKS-1:0] banks_chk_ram_write,

    output logic banks_idle
);

  localparam int unsigned Units = dc_units(DCACHE_KB);
  localparam int unsigned UnitW = $clog2(Units);
  localparam int unsigned DepthSlots = max_depth_units(MSAA_MAX);
  localparam int unsigned Slots = DepthSlots + 1;
  localparam int unsigned SlotW = (DepthSlots > 1) ? $clog2(DepthSlots) : 1;
  localparam int unsigned QueueW = $clog2(DC_WRITE_QUEUE);

  typedef struct packed {
    logic [REQ_W-1:0] requester;
    logic             lock;
    logic             map_bad;
    logic             cancel;
    logic             forward;
    wz_line_addr_t    addr;
  } stage_info_t;

  logic          [DC_BANKS-1:0]             valid_c_q;
  stage_info_t   [DC_BANKS-1:0]             info_c_q;
  logic          [DC_BANKS-1:0][LINE_W-1:0] forward_c_q;
  logic          [DC_BANKS-1:0]             valid_d_q;
  stage_info_t   [DC_BANKS-1:0]             info_d_q;
  logic          [DC_BANKS-1:0][LINE_W-1:0] data_d_q;
  logic          [DC_BANKS-1:0]             single_d_q;
  logic          [DC_BANKS-1:0]             double_d_q;
  logic          [DC_BANKS-1:0]             wbad_c_q;
  logic          [DC_BANKS-1:0]             wbad_d_q;
  wz_line_addr_t [DC_BANKS-1:0]             wbad_addr_c_q;
  wz_line_addr_t [DC_BANKS-1:0]             wbad_addr_d_q;

  logic                                     scrub_valid_q;
  dc_bank_req_t                             scrub_q;
  logic          [DC_BANKS-1:0]             scrub_cancel;
  logic          [DC_BANKS-1:0]             d_cut;
  logic          [DC_BANKS-1:0]             queue_empty;

  // Unit and map check of one line address
  /* verilator lint_off UNUSEDSIGNAL */  // the entry field was used to read the map word
  function automatic logic [UnitW:0] map_unit(input logic [MAP_W-1:0] map_word,
                                              input wz_line_addr_t addr);
    logic [UnitW-1:0] unit;
    logic             bad;
    logic [SlotW-1:0] slot;
    slot = SlotW'(addr.line[4:3]);
    if (addr.stencil_plane) begin
      unit = map_word[DepthSlots*UnitW+:UnitW];
      bad  = !map_word[Slots*UnitW+DepthSlots];
    end else begin
      unit = map_word[int'(slot)*UnitW+:UnitW];
      bad  = !map_word[Slots*UnitW+int'(slot)] || (int'(addr.line[4:3]) >= DepthSlots);
    end
    bad = bad || (^map_word != 1'b0);
    return {bad, unit};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar b = 0; b < DC_BANKS; b++) begin : g_bank

    // =========================================================================
    // Stage B: unit map, write queue and RAM access
    // =========================================================================

    /* verilator lint_off UNUSEDSIGNAL */  // a read carries no data and a write no lock
    dc_bank_cmd_t             rd;
    dc_bank_cmd_t             wr;
    /* verilator lint_on UNUSEDSIGNAL */
    logic                     rd_map_bad;
    logic                     wr_map_bad;
    logic         [UnitW-1:0] rd_unit;
    logic         [UnitW-1:0] wr_unit;
    logic                     rd_go;
    logic                     wr_go;

    assign rd = arb_banks_rd[b];
    assign wr = arb_banks_wr[b];
    assign {rd_map_bad, rd_unit} = map_unit(units_banks_map_word[rd.requester], rd.addr);
    assign {wr_map_bad, wr_unit} = map_unit(units_banks_map_word[wr.requester], wr.addr);
    assign rd_go = arb_banks_rd_valid[b] && !rd_map_bad;
    assign wr_go = arb_banks_wr_valid[b] && !wr_map_bad;

    // Queue entries are keyed by RAM word, so a unit that changes owner keeps one copy
    logic [DC_WRITE_QUEUE-1:0]             queue_valid_q;
    logic [DC_WRITE_QUEUE-1:0][ UnitW-1:0] queue_unit_q;
    logic [DC_WRITE_QUEUE-1:0][LINE_W-1:0] queue_data_q;
    logic [DC_WRITE_QUEUE-1:0]             queue_valid_next;
    logic [DC_WRITE_QUEUE-1:0]             merge_hit;
    logic                                  merge;
    logic [        QueueW-1:0]             merge_index;
    logic                                  drain;
    logic [        QueueW-1:0]             drain_index;
    logic                                  direct;
    logic                                  enqueue;
    logic [        QueueW-1:0]             free_index;
    logic                                  forward;
    logic [        LINE_W-1:0]             forward_data;

    always_comb begin
      merge        = 1'b0;
      merge_index  = '0;
      drain        = 1'b0;
      drain_index  = '0;
      free_index   = '0;
      forward      = 1'b0;
      forward_data = '0;
      for (int k = DC_WRITE_QUEUE - 1; k >= 0; k--) begin
        merge_hit[k] = queue_valid_q[k] && (queue_unit_q[k] == wr_unit);
        if (merge_hit[k]) begin
          merge       = wr_go;
          merge_index = QueueW'(k);
        end
        if (queue_valid_q[k]) begin
          drain_index = QueueW'(k);
        end else begin
          free_index = QueueW'(k);
        end
        if (queue_valid_q[k] && (queue_unit_q[k] == rd_unit)) begin
          forward      = 1'b1;
          forward_data = queue_data_q[k];
        end
      end

      // A full queue takes a write only when it drains, and the write takes the drained slot
      if (&queue_valid_q) begin
        free_index = drain_index;
      end

      // The write arriving in this cycle is newer than anything queued
      if (wr_go && (wr_unit == rd_unit)) begin
        forward      = 1'b1;
        forward_data = wr.data;
      end
      forward = forward && rd_go;

      // A read owns the RAM, otherwise the queue drains, otherwise a lone write goes straight in
      drain = !rd_go && (|queue_valid_q);
      direct = !rd_go && !(|queue_valid_q) && wr_go;
      enqueue = wr_go && !direct && !merge;

      queue_valid_next = queue_valid_q;
      if (drain && !(merge && merge_index == drain_index)) begin
        queue_valid_next[drain_index] = 1'b0;
      end
      if (enqueue) begin
        queue_valid_next[free_index] = 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        queue_valid_q <= '0;
        banks_arb_queue_count[b] <= '0;
      end else begin
        queue_valid_q <= queue_valid_next;
        banks_arb_queue_count[b] <= WQ_COUNT_W'($countones(queue_valid_next));
      end
    end

    always_ff @(posedge clk) begin
      if (merge) begin
        queue_data_q[merge_index] <= wr.data;
      end
      if (enqueue) begin
        queue_unit_q[free_index] <= wr_unit;
        queue_data_q[free_index] <= wr.data;
      end
    end

    assign queue_empty[b] = !(|queue_valid_q);

    // RAM port
    logic [      LINE_W-1:0] ram_line;
    logic [LINE_CHECK_W-1:0] check;
    logic [ BANK_WORD_W-1:0] ram_rdata;
    logic                    ram_en;
    logic                    ram_write;
    logic [       UnitW-1:0] ram_addr;

    assign ram_line  = drain ? queue_data_q[drain_index] : wr.data;
    assign ram_en    = rd_go || drain || direct;
    assign ram_write = !rd_go;
    assign ram_addr  = rd_go ? rd_unit : (drain ? queue_unit_q[drain_index] : wr_unit);

    assign banks_chk_ram_read[b]  = rd_go;
    assign banks_chk_ram_write[b] = drain || direct;

    wz_secded_words_enc #(
        .WORDS (LINE_WORDS),
        .WORD_W(64)
    ) u_enc (
        .enc_data (ram_line),
        .enc_check(check)
    );

    wz_ram_sp #(
        .DEPTH(Units),
        .WIDTH(BANK_WORD_W)
    ) u_ram (
        .clk      (clk),
        .ram_en   (ram_en),
        .ram_write(ram_write),
        .ram_addr (ram_addr),
        .ram_wdata({check, ram_line}),
        .ram_rdata(ram_rdata)
    );

    // A write or a locked read of a line cancels older scrubs of that line
    logic wr_cuts;
    logic rd_cuts;

    assign wr_cuts = arb_banks_wr_valid[b];
    assign rd_cuts = arb_banks_rd_valid[b] && rd.lock;
    assign scrub_cancel[b] = (wr_cuts && (wr.addr == scrub_q.addr)) || (rd_cuts && (rd.addr == scrub_q.addr));
    assign d_cut[b]        = (wr_cuts && (wr.addr == info_d_q[b].addr)) || (rd_cuts && (rd.addr == info_d_q[b].addr));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_c_q[b] <= 1'b0;
        wbad_c_q[b]  <= 1'b0;
      end else begin
        valid_c_q[b] <= arb_banks_rd_valid[b];
        wbad_c_q[b]  <= arb_banks_wr_valid[b] && wr_map_bad;
      end
    end

    always_ff @(posedge clk) begin
      if (arb_banks_rd_valid[b]) begin
        info_c_q[b].requester <= rd.requester;
        info_c_q[b].lock      <= rd.lock;
        info_c_q[b].map_bad   <= rd_map_bad;
        info_c_q[b].cancel    <= 1'b0;
        info_c_q[b].forward   <= forward;
        info_c_q[b].addr      <= rd.addr;
        forward_c_q[b]        <= forward_data;
      end
      if (valid_c_q[b] && ((wr_cuts && info_c_q[b].addr == wr.addr) || (rd_cuts && info_c_q[b].addr == rd.addr))) begin
        info_c_q[b].cancel <= 1'b1;
      end
      wbad_addr_c_q[b] <= wr.addr;
    end

    // =========================================================================
    // Stage C: decode
    // =========================================================================

    logic [    LINE_W-1:0] fixed;
    logic [LINE_WORDS-1:0] single;
    logic [LINE_WORDS-1:0] double;

    wz_secded_words_dec #(
        .WORDS (LINE_WORDS),
        .WORD_W(64)
    ) u_dec (
        .dec_data      (ram_rdata[LINE_W-1:0]),
        .dec_check     (ram_rdata[LINE_W+:LINE_CHECK_W]),
        .dec_data_fixed(fixed),
        .dec_single    (single),
        .dec_double    (double)
    );

    logic ram_word;

    assign ram_word = !info_c_q[b].map_bad && !info_c_q[b].forward;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_d_q[b] <= 1'b0;
        wbad_d_q[b]  <= 1'b0;
      end else begin
        valid_d_q[b] <= valid_c_q[b];
        wbad_d_q[b]  <= wbad_c_q[b];
      end
    end

    always_ff @(posedge clk) begin
      if (valid_c_q[b]) begin
        info_d_q[b]   <= info_c_q[b];
        data_d_q[b]   <= info_c_q[b].forward ? forward_c_q[b] : fixed;
        single_d_q[b] <= ram_word && (|single);
        double_d_q[b] <= ram_word && (|double);
        if ((wr_cuts && info_c_q[b].addr == wr.addr) || (rd_cuts && info_c_q[b].addr == rd.addr)) begin
          info_d_q[b].cancel <= 1'b1;
        end
      end
      wbad_addr_d_q[b] <= wbad_addr_c_q[b];
    end

    // =========================================================================
    // Stage D: events
    // =========================================================================

    assign banks_tags_poison_valid[b]  = valid_d_q[b] && (info_d_q[b].map_bad || double_d_q[b]);
    assign banks_tags_poison_entry[b]  = info_d_q[b].addr.cache_entry;
    assign banks_tags_poison_cause[b]  = info_d_q[b].map_bad ? FAULT_ECC_TAG : FAULT_ECC_DCACHE;
    assign banks_tags_wpoison_valid[b] = wbad_d_q[b];
    assign banks_tags_wpoison_entry[b] = wbad_addr_d_q[b].cache_entry;
  end

  // ===========================================================================
  // Responses
  // ===========================================================================

  // Compare each bank's requester code instead of indexing by it. Before the first reset
  // edge a stage can hold a code past the last requester, which must write nothing.
  always_comb begin
    banks_req_rsp_valid = '0;
    banks_req_rsp       = '0;
    for (int unsigned r = 0; r < REQUESTERS; r++) begin
      for (int unsigned b = 0; b < DC_BANKS; b++) begin
        if (valid_d_q[b] && info_d_q[b].requester == REQ_W'(r)) begin
          banks_req_rsp_valid[r]    = 1'b1;
          banks_req_rsp[r].data     = data_d_q[b];
          banks_req_rsp[r].poisoned = info_d_q[b].map_bad || double_d_q[b];
        end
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
          !info_d_q[b].cancel && !d_cut[b] && (info_d_q[b].requester != REQ_W'(REQ_EVICT)) &&
          (info_d_q[b].requester != REQ_W'(REQ_EVICT1));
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

  assign banks_idle = !(|valid_c_q) && !(|valid_d_q) && !(|wbad_c_q) && !(|wbad_d_q) && (&queue_empty) &&
      !scrub_valid_q && (corrected_q == '0);

endmodule
