// =============================================================================
// wz_mem_rd.sv : Read requests, AR bursts and read data steering
// =============================================================================

module wz_mem_rd
  import wz_pkg::*;
#(
    parameter int unsigned CLIENTS = 3
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  wz_surface_t   [   SURFACES-1:0] front_all_surface,
    input  logic          [    CLIENTS-1:0] client_rd_valid,
    output logic          [    CLIENTS-1:0] client_rd_ready,
    input  wz_mem_req_t   [    CLIENTS-1:0] client_rd_req,
    output logic          [    CLIENTS-1:0] client_rdata_valid,
    output wz_mem_rdata_t                   client_rdata,
    output logic          [   AXI_ID_W-1:0] m_axi_arid,
    output logic          [     ADDR_W-1:0] m_axi_araddr,
    output logic          [  AXI_LEN_W-1:0] m_axi_arlen,
    output logic                            m_axi_arvalid,
    input  logic                            m_axi_arready,
    input  logic          [   AXI_ID_W-1:0] m_axi_rid,
    input  logic          [ AXI_DATA_W-1:0] m_axi_rdata,
    input  logic          [            1:0] m_axi_rresp,
    input  logic                            m_axi_rlast,
    input  logic                            m_axi_rvalid,
    output logic                            m_axi_rready,
    output logic                            rd_fault_valid,
    input  logic                            rd_fault_ready,
    output wz_fault_rec_t                   rd_fault,
    output logic                            rd_beat_done,
    output logic          [CORRECTED_W-1:0] rd_req_corrected,
    output logic                            rd_idle
);

  localparam int unsigned Ids = 1 << AXI_ID_W;
  localparam int unsigned Slots = 2;
  localparam int unsigned ClientW = $clog2(CLIENTS);
  localparam int unsigned BeatW = MEM_BEAT_IDX_W;
  localparam int unsigned MaxBurst = 16;
  localparam int unsigned FaultDepth = 8;
  localparam int unsigned FaultCountW = $clog2(FaultDepth + 1);
  localparam int unsigned FaultHeadroom = 4;
  localparam int unsigned BurstBytesLog2 = 9;
  localparam int unsigned Copies = 3;

  // Address table entry, one per outstanding request
  typedef struct packed {
    logic [ADDR_W-1:0]       addr;
    logic                    half;
    logic [SURF_IDX_W-1:0]   surface;
    logic [TILE_COORD_W-1:0] tile_x;
    logic [TILE_COORD_W-1:0] tile_y;
  } rd_info_t;

  localparam int unsigned InfoW = $bits(rd_info_t);
  localparam int unsigned InfoCheckW = secded_check_w(InfoW);

  // IDs 0-31 depth cache, 32-47 tile table, 48-63 HiZ
  function automatic logic [ClientW-1:0] client_of(input logic [1:0] id_high);
    if (!id_high[1]) return ClientW'(0);
    if (!id_high[0]) return ClientW'(1);
    return ClientW'(2);
  endfunction

  logic active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Per-ID request tracker, two requests deep
  // ===========================================================================

  logic        [       Ids-1:0][Slots-1:0]            slot_valid_q;
  logic        [       Ids-1:0][Slots-1:0][BeatW-1:0] slot_first_q;
  logic        [       Ids-1:0][Slots-1:0][  BeatW:0] slot_beats_q;
  logic        [       Ids-1:0]                       head_q;
  logic        [       Ids-1:0][  BeatW:0]            received_q;
  logic        [       Ids-1:0][      2:0]            bursts_q;
  logic        [       Ids-1:0]                       burst_error_q;

  logic                                               push_valid;
  logic        [  AXI_ID_W-1:0]                       push_id;
  logic                                               push_slot;
  wz_mem_req_t                                        push_req;
  wz_mem_req_t                                        push_copy;

  logic                                               r0_valid_q;
  logic        [  AXI_ID_W-1:0]                       r0_id_q;
  logic        [AXI_DATA_W-1:0]                       r0_data_q;
  logic                                               r0_error_q;
  logic                                               r0_resp_decerr_q;
  logic                                               r0_last_q;

  logic                                               r0_known;
  logic                                               r0_head;
  logic        [     BeatW-1:0]                       r0_beat;
  logic                                               r0_finish;
  logic                                               r0_log_fault;

  assign r0_head      = head_q[r0_id_q];
  assign r0_known     = slot_valid_q[r0_id_q][r0_head];
  assign r0_beat      = slot_first_q[r0_id_q][r0_head] + BeatW'(received_q[r0_id_q]);
  assign r0_finish    = (received_q[r0_id_q] + 1'b1) == slot_beats_q[r0_id_q][r0_head];
  assign r0_log_fault = r0_valid_q && r0_known && r0_error_q && !burst_error_q[r0_id_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q  <= '0;
      head_q        <= '0;
      received_q    <= '0;
      bursts_q      <= '0;
      burst_error_q <= '0;
    end else begin
      // Read data of the head request
      if (r0_valid_q && r0_known) begin
        if (r0_finish) begin
          slot_valid_q[r0_id_q][r0_head] <= 1'b0;
          head_q[r0_id_q]                <= !r0_head;
          received_q[r0_id_q]            <= '0;
          bursts_q[r0_id_q]              <= '0;
          burst_error_q[r0_id_q]         <= 1'b0;
        end else begin
          received_q[r0_id_q] <= received_q[r0_id_q] + 1'b1;
          if (r0_last_q) begin
            bursts_q[r0_id_q]      <= bursts_q[r0_id_q] + 1'b1;
            burst_error_q[r0_id_q] <= 1'b0;
          end else if (r0_error_q) begin
            burst_error_q[r0_id_q] <= 1'b1;
          end
        end
      end

      // New request in the free slot
      if (push_valid) begin
        slot_valid_q[push_id][push_slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push_valid) begin
      slot_first_q[push_id][push_slot] <= push_req.first_beat;
      slot_beats_q[push_id][push_slot] <= push_req.beats;
    end
  end

  // ===========================================================================
  // Client requests and arbitration
  // ===========================================================================

  logic        [CLIENTS-1:0] held_valid;
  wz_mem_req_t [CLIENTS-1:0] held_req;
  logic        [CLIENTS-1:0] eligible;
  logic                      grant_valid;
  logic                      addr_in_ready;
  logic                      arb_corrected;

  always_comb begin
    for (int c = 0; c < CLIENTS; c++) begin
      eligible[c] = !(&slot_valid_q[held_req[c].id]);
    end
  end

  wz_mem_arb #(
      .CLIENTS(CLIENTS)
  ) u_arb (
      .clk              (clk),
      .rst_n            (rst_n),
      .arb_active       (active_q),
      .client_arb_valid (client_rd_valid),
      .arb_client_ready (client_rd_ready),
      .client_arb_req   (client_rd_req),
      .client_arb_block ('0),
      .arb_held_valid   (held_valid),
      .arb_held_req     (held_req),
      .held_arb_eligible(eligible),
      .arb_out_valid    (grant_valid),
      .arb_out_ready    (addr_in_ready),
      .arb_out_req      (push_req),
      .arb_out_copy     (push_copy),
      .arb_corrected    (arb_corrected)
  );

  assign push_valid = grant_valid && addr_in_ready;
  assign push_id    = push_req.id;
  assign push_slot  = slot_valid_q[push_id][head_q[push_id]] ? !head_q[push_id] : head_q[push_id];

  // ===========================================================================
  // Address generation
  // ===========================================================================

  // The address is computed three times from the two copies of the granted request and
  // voted at the AR port, so an upset in the address stage, the splitter or the AR
  // register never sends a burst to a wrong address. Each splitter step starts from the
  // voted copies, and a burst whose copies disagree is counted as corrected.
  wz_mem_req_t [Copies-1:0]             addr_in_copies;
  logic        [Copies-1:0]             addr_in_slots;
  logic                                 addr_out_valid;
  logic                                 addr_out_ready;
  /* verilator lint_off UNUSEDSIGNAL */  // object and first beat are used up by the address stage
  wz_mem_req_t [Copies-1:0]             addr_out_req;
  wz_mem_req_t                          addr_out_vote;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [Copies-1:0]             addr_out_slot;
  logic        [Copies-1:0][ADDR_W-1:0] addr_out_addr;
  logic        [Copies-1:0]             addr_out_half;
  logic                                 addr_out_slot_vote;
  logic        [ADDR_W-1:0]             addr_out_addr_vote;
  logic                                 addr_out_half_vote;
  logic                                 addr_busy;

  assign addr_in_copies = {push_req, push_copy, push_req};
  assign addr_in_slots  = {Copies{push_slot}};

  wz_mem_addr #(
      .TAG_BITS(1),
      .COPIES  (Copies)
  ) u_addr (
      .clk              (clk),
      .rst_n            (rst_n),
      .front_all_surface(front_all_surface),
      .addr_in_valid    (push_valid),
      .addr_in_ready    (addr_in_ready),
      .addr_in_req      (addr_in_copies),
      .addr_in_tag      (addr_in_slots),
      .addr_out_valid   (addr_out_valid),
      .addr_out_ready   (addr_out_ready),
      .addr_out_req     (addr_out_req),
      .addr_out_tag     (addr_out_slot),
      .addr_out_addr    (addr_out_addr),
      .addr_out_half    (addr_out_half),
      .addr_busy        (addr_busy)
  );

  assign addr_out_vote      = (addr_out_req[0] & addr_out_req[1]) | (addr_out_req[0] & addr_out_req[2]) |
      (addr_out_req[1] & addr_out_req[2]);
  assign addr_out_slot_vote = (addr_out_slot[0] & addr_out_slot[1]) | (addr_out_slot[0] & addr_out_slot[2]) |
      (addr_out_slot[1] & addr_out_slot[2]);
  assign addr_out_addr_vote = (addr_out_addr[0] & addr_out_addr[1]) | (addr_out_addr[0] & addr_out_addr[2]) |
      (addr_out_addr[1] & addr_out_addr[2]);
  assign addr_out_half_vote = (addr_out_half[0] & addr_out_half[1]) | (addr_out_half[0] & addr_out_half[2]) |
      (addr_out_half[1] & addr_out_half[2]);

  // ===========================================================================
  // Request address table
  // ===========================================================================

  rd_info_t                  info_wdata;
  logic     [InfoCheckW-1:0] info_wcheck;
  rd_info_t                  info_stored;
  logic     [InfoCheckW-1:0] info_check;
  rd_info_t                  info_rdata;
  logic                      info_single;
  logic                      info_double;
  logic                      info_write;

  assign info_write         = addr_out_valid && addr_out_ready;
  assign info_wdata.addr    = addr_out_addr_vote;
  assign info_wdata.half    = addr_out_half_vote;
  assign info_wdata.surface = addr_out_vote.surface;
  assign info_wdata.tile_x  = addr_out_vote.tile_x;
  assign info_wdata.tile_y  = addr_out_vote.tile_y;

  wz_secded_enc #(
      .DATA_W(InfoW)
  ) u_info_enc (
      .enc_data (info_wdata),
      .enc_check(info_wcheck)
  );

  wz_ram_1r1w #(
      .DEPTH(Ids * Slots),
      .WIDTH(InfoCheckW + InfoW)
  ) u_info_ram (
      .clk      (clk),
      .ram_write(info_write),
      .ram_waddr({addr_out_vote.id, addr_out_slot_vote}),
      .ram_wdata({info_wcheck, info_wdata}),
      .ram_read (r0_valid_q),
      .ram_raddr({r0_id_q, r0_head}),
      .ram_rdata({info_check, info_stored})
  );

  wz_secded_dec #(
      .DATA_W(InfoW)
  ) u_info_dec (
      .dec_data      (info_stored),
      .dec_check     (info_check),
      .dec_data_fixed(info_rdata),
      .dec_single    (info_single),
      .dec_double    (info_double)
  );

  // ===========================================================================
  // Burst splitter
  // ===========================================================================

  logic                              split_valid;
  logic                              split_valid_next;
  logic                              split_valid_fixed;
  logic                              split_fixed_q;
  logic [  Copies-1:0][AXI_ID_W-1:0] split_id_q;
  logic [  Copies-1:0][  ADDR_W-1:0] split_addr_q;
  logic [  Copies-1:0][     BeatW:0] split_left_q;
  logic [AXI_ID_W-1:0]               split_id;
  logic [  ADDR_W-1:0]               split_addr;
  logic [     BeatW:0]               split_left;
  logic [   BeatW+1:0]               split_to_page;
  logic [     BeatW:0]               split_len;
  logic                              split_emit;
  logic                              split_done;
  logic                              ar_in_ready;

  assign split_id = (split_id_q[0] & split_id_q[1]) | (split_id_q[0] & split_id_q[2]) | (split_id_q[1] & split_id_q[2]);
  assign split_addr = (split_addr_q[0] & split_addr_q[1]) | (split_addr_q[0] & split_addr_q[2]) |
      (split_addr_q[1] & split_addr_q[2]);
  assign split_left = (split_left_q[0] & split_left_q[1]) | (split_left_q[0] & split_left_q[2]) |
      (split_left_q[1] & split_left_q[2]);

  // Beats up to the next 4 KB boundary
  assign split_to_page = (BeatW + 2)'(128) - (BeatW + 2)'(split_addr[11:5]);

  always_comb begin
    split_len = split_left;
    if (split_len > (BeatW + 1)'(MaxBurst)) begin
      split_len = (BeatW + 1)'(MaxBurst);
    end
    if ((BeatW + 2)'(split_len) > split_to_page) begin
      split_len = split_to_page[BeatW:0];
    end
  end

  assign split_emit       = split_valid && ar_in_ready;
  assign split_done       = split_emit && (split_len == split_left);
  assign addr_out_ready   = !split_valid || split_done;
  assign split_valid_next = addr_out_ready ? addr_out_valid : split_valid;

  // Splitter valid flag, three copies voted like the addresses
  wz_vote_reg #(
      .WIDTH(1)
  ) u_split_valid (
      .clk       (clk),
      .rst_n     (rst_n),
      .vote_write(1'b1),
      .vote_wdata(split_valid_next),
      .vote_rdata(split_valid),
      .vote_fixed(split_valid_fixed)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      split_fixed_q <= 1'b0;
    end else begin
      split_fixed_q <= split_valid_fixed;
    end
  end

  for (genvar c = 0; c < Copies; c++) begin : g_split
    (* keep *)
    always_ff @(posedge clk) begin
      if (addr_out_ready && addr_out_valid) begin
        split_id_q[c]   <= addr_out_req[c].id;
        split_addr_q[c] <= addr_out_addr[c];
        split_left_q[c] <= addr_out_req[c].beats;
      end else if (split_emit) begin
        split_id_q[c]   <= split_id;
        split_addr_q[c] <= split_addr + ADDR_W'({split_len, 5'b00000});
        split_left_q[c] <= split_left - split_len;
      end
    end
  end

  // AR channel register, three copies voted at the port
  typedef struct packed {
    logic [AXI_ID_W-1:0]  id;
    logic [ADDR_W-1:0]    addr;
    logic [AXI_LEN_W-1:0] len;
  } ar_entry_t;

  ar_entry_t [Copies-1:0] ar_in;
  ar_entry_t [Copies-1:0] ar_out;
  ar_entry_t              ar_vote;
  logic      [       1:0] ar_count;
  logic                   ar_fixed_q;

  for (genvar c = 0; c < Copies; c++) begin : g_ar_in
    assign ar_in[c].id   = split_id_q[c];
    assign ar_in[c].addr = split_addr_q[c];
    assign ar_in[c].len  = AXI_LEN_W'(split_len - 1'b1);
  end

  wz_fifo #(
      .WIDTH(Copies * $bits(ar_entry_t)),
      .DEPTH(2)
  ) u_ar_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (split_valid),
      .fifo_in_ready (ar_in_ready),
      .fifo_in_data  (ar_in),
      .fifo_out_valid(m_axi_arvalid),
      .fifo_out_ready(m_axi_arready),
      .fifo_out_data (ar_out),
      .fifo_count    (ar_count)
  );

  assign ar_vote      = (ar_out[0] & ar_out[1]) | (ar_out[0] & ar_out[2]) | (ar_out[1] & ar_out[2]);
  assign m_axi_arid   = ar_vote.id;
  assign m_axi_araddr = ar_vote.addr;
  assign m_axi_arlen  = ar_vote.len;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_fixed_q <= 1'b0;
    end else begin
      ar_fixed_q <= m_axi_arvalid && m_axi_arready && ((ar_out[0] != ar_out[1]) || (ar_out[1] != ar_out[2]));
    end
  end

  // ===========================================================================
  // Read data
  // ===========================================================================

  logic                   rready_q;
  logic [FaultCountW-1:0] fault_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rready_q <= 1'b0;
    end else begin
      rready_q <= (fault_count <= FaultCountW'(FaultHeadroom));
    end
  end

  assign m_axi_rready = rready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r0_valid_q <= 1'b0;
    end else begin
      r0_valid_q <= m_axi_rvalid && rready_q;
    end
  end

  always_ff @(posedge clk) begin
    if (m_axi_rvalid && rready_q) begin
      r0_id_q          <= m_axi_rid;
      r0_data_q        <= m_axi_rdata;
      r0_error_q       <= m_axi_rresp[1];
      r0_resp_decerr_q <= m_axi_rresp[0];
      r0_last_q        <= m_axi_rlast;
    end
  end

  // Stage 1: tracker lookup done, address table read under way
  logic                  r1_valid_q;
  logic [  AXI_ID_W-1:0] r1_id_q;
  logic [AXI_DATA_W-1:0] r1_data_q;
  logic [     BeatW-1:0] r1_beat_q;
  logic                  r1_error_q;
  logic                  r1_decerr_q;
  logic                  r1_log_fault_q;
  logic [           2:0] r1_bursts_q;
  logic                  r1_finish_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r1_valid_q     <= 1'b0;
      r1_log_fault_q <= 1'b0;
    end else begin
      r1_valid_q     <= r0_valid_q && r0_known;
      r1_log_fault_q <= r0_log_fault;
    end
  end

  always_ff @(posedge clk) begin
    if (r0_valid_q) begin
      r1_id_q     <= r0_id_q;
      r1_data_q   <= r0_data_q;
      r1_beat_q   <= r0_beat;
      r1_error_q  <= r0_error_q;
      r1_decerr_q <= r0_resp_decerr_q;
      r1_bursts_q <= bursts_q[r0_id_q];
      r1_finish_q <= r0_finish;
    end
  end

  // Address table check, once per request
  logic [Ids-1:0] info_seen_q;
  logic           info_bad;
  logic           info_log;
  logic           info_fixed_q;

  assign info_bad = r1_valid_q && (info_single || info_double);
  assign info_log = info_bad && info_double && !info_seen_q[r1_id_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      info_seen_q  <= '0;
      info_fixed_q <= 1'b0;
    end else begin
      if (r1_valid_q) begin
        info_seen_q[r1_id_q] <= !r1_finish_q && (info_seen_q[r1_id_q] || info_bad);
      end
      info_fixed_q <= info_bad && !info_double && !info_seen_q[r1_id_q];
    end
  end

  assign rd_req_corrected = CORRECTED_W'(arb_corrected) + CORRECTED_W'(ar_fixed_q) + CORRECTED_W'(split_fixed_q) +
      CORRECTED_W'(info_fixed_q);

  // Stage 2: line rotated into place, steered by ID
  logic          [CLIENTS-1:0] out_valid_q;
  wz_mem_rdata_t               out_rdata_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= '0;
    end else begin
      out_valid_q <= '0;
      if (r1_valid_q) begin
        out_valid_q[client_of(r1_id_q[AXI_ID_W-1-:2])] <= 1'b1;
      end
    end
  end

  // A tile-state line in the upper half of its beat is moved down
  always_ff @(posedge clk) begin
    if (r1_valid_q) begin
      out_rdata_q.id    <= r1_id_q;
      out_rdata_q.beat  <= r1_beat_q;
      out_rdata_q.data  <= info_rdata.half ? {r1_data_q[127:0], r1_data_q[255:128]} : r1_data_q;
      out_rdata_q.error <= r1_error_q || info_double;
    end
  end

  assign client_rdata_valid = out_valid_q;
  assign client_rdata       = out_rdata_q;
  assign rd_beat_done       = r0_valid_q;

  // ===========================================================================
  // Fault records, one per burst with an error response
  // ===========================================================================

  // A request whose table word cannot be corrected fails every beat, and its one record
  // names no address or tile, because neither is known
  wz_fault_rec_t fault_in;
  logic          fault_in_ready;
  logic          fault_log;

  assign fault_log = (r1_log_fault_q && !info_double) || info_log;

  always_comb begin
    fault_in.cause    = r1_decerr_q ? FAULT_AXI_DECERR : FAULT_AXI_SLVERR;
    fault_in.addr     = info_rdata.addr + ADDR_W'({r1_bursts_q, {BurstBytesLog2{1'b0}}});
    fault_in.surface  = info_rdata.surface;
    fault_in.tile_x   = info_rdata.tile_x;
    fault_in.tile_y   = info_rdata.tile_y;
    fault_in.draw_idx = '0;
    if (info_double) begin
      fault_in       = '0;
      fault_in.cause = FAULT_WB_ERROR;
    end
  end

  wz_fifo #(
      .WIDTH($bits(wz_fault_rec_t)),
      .DEPTH(FaultDepth)
  ) u_fault_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (fault_log),
      .fifo_in_ready (fault_in_ready),
      .fifo_in_data  (fault_in),
      .fifo_out_valid(rd_fault_valid),
      .fifo_out_ready(rd_fault_ready),
      .fifo_out_data (rd_fault),
      .fifo_count    (fault_count)
  );

  // ===========================================================================
  // Idle
  // ===========================================================================

  logic tracker_empty_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracker_empty_q <= 1'b1;
    end else begin
      tracker_empty_q <= (slot_valid_q == '0) && !push_valid;
    end
  end

  assign rd_idle = tracker_empty_q && !push_valid && !addr_busy && !split_valid && (ar_count == '0) && !r0_valid_q &&
      !r1_valid_q && (out_valid_q == '0) && (fault_count == '0) && (held_valid == '0);

  /* verilator lint_off UNUSEDSIGNAL */  // kept for the bound checker
  logic unused_fault_in_ready;
  assign unused_fault_in_ready = fault_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
