// =============================================================================
// wz_mem_wr.sv : Write requests, merging, AW/W bursts and responses
// =============================================================================

// A tile-state write is one beat of which the client fills bytes [15:0]. The two lines
// that share a beat are merged into one full-strobe write when they arrive together.
module wz_mem_wr
  import wz_pkg::*;
#(
    parameter int unsigned CLIENTS = 3
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  wz_surface_t   [   SURFACES-1:0] front_all_surface,
    input  logic          [    CLIENTS-1:0] client_wr_valid,
    output logic          [    CLIENTS-1:0] client_wr_ready,
    input  wz_mem_req_t   [    CLIENTS-1:0] client_wr_req,
    input  logic          [    CLIENTS-1:0] client_wdata_valid,
    output logic          [    CLIENTS-1:0] client_wdata_ready,
    input  wz_mem_wdata_t [    CLIENTS-1:0] client_wdata,
    output logic          [    CLIENTS-1:0] client_wresp_valid,
    output wz_mem_wresp_t                   client_wresp,
    output logic          [   AXI_ID_W-1:0] m_axi_awid,
    output logic          [     ADDR_W-1:0] m_axi_awaddr,
    output logic          [  AXI_LEN_W-1:0] m_axi_awlen,
    output logic                            m_axi_awvalid,
    input  logic                            m_axi_awready,
    output logic          [ AXI_DATA_W-1:0] m_axi_wdata,
    output logic          [ AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                            m_axi_wlast,
    output logic                            m_axi_wvalid,
    input  logic                            m_axi_wready,
    input  logic          [   AXI_ID_W-1:0] m_axi_bid,
    input  logic          [            1:0] m_axi_bresp,
    input  logic                            m_axi_bvalid,
    output logic                            m_axi_bready,
    output logic                            wr_fault_valid,
    input  logic                            wr_fault_ready,
    output wz_fault_rec_t                   wr_fault,
    output logic                            wr_ecc_corrected,
    output logic          [CORRECTED_W-1:0] wr_req_corrected,
    output logic                           wr_idle
);

  localparam int unsigned Ids = 1 << AXI_ID_W;
  localparam int unsigned ClientW = $clog2(CLIENTS);
  localparam int unsigned BeatW = MEM_BEAT_IDX_W;
  localparam int unsigned MaxBurst = 16;
  localparam int unsigned MergeWait = 8;
  localparam int unsigned FaultDepth = 4;
  localparam int unsigned FaultCountW = $clog2(FaultDepth + 1);
  localparam int unsigned BurstBytesLog2 = 9;
  localparam int unsigned HalfW = AXI_DATA_W / 2;
  localparam int unsigned HalfStrbW = AXI_STRB_W / 2;
  localparam int unsigned Copies = 3;

  typedef struct packed {
    logic [ADDR_W-1:0]       addr;
    logic [SURF_IDX_W-1:0]   surface;
    logic [TILE_COORD_W-1:0] tile_x;
    logic [TILE_COORD_W-1:0] tile_y;
  } wr_info_t;

  localparam int unsigned InfoW = $bits(wr_info_t);
  localparam int unsigned InfoCheckW = secded_check_w(InfoW);

  // Order of write data: one record per AW burst
  typedef struct packed {
    logic [ClientW-1:0]  client;
    logic [AXI_ID_W-1:0] id;
    logic [4:0]          len;
    logic                merged;
    logic                line_write;
    logic                half;
  } w_order_t;

  // Splitter control flags
  typedef struct packed {
    logic       valid;
    logic       line;
    logic       half;
    logic       first;
    logic [3:0] wait_count;
  } split_ctl_t;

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
  // Per-ID write tracker, one request per ID
  // ===========================================================================

  logic        [     Ids-1:0]               busy_q;
  logic        [     Ids-1:0][         2:0] issued_q;
  logic        [     Ids-1:0][         2:0] done_q;
  logic        [     Ids-1:0]               all_issued_q;
  logic        [     Ids-1:0]               error_q;
  logic        [     Ids-1:0]               data_error_q;
  logic                                     data_error_valid;
  logic        [AXI_ID_W-1:0]               data_error_id;
  logic        [     Ids-1:0]               partner_valid_q;
  logic        [     Ids-1:0][AXI_ID_W-1:0] partner_id_q;

  logic                                     push_valid;
  wz_mem_req_t                              push_req;
  wz_mem_req_t                              push_copy;

  logic                                     emit_valid;
  logic        [AXI_ID_W-1:0]               emit_id;
  logic                                     emit_last;
  logic                                     merge;
  logic        [AXI_ID_W-1:0]               merge_partner_id;

  logic                                     b1_valid_q;
  logic                                     b1_partner_phase_q;
  logic        [AXI_ID_W-1:0]               b1_id_q;
  logic                                     b1_error_q;
  logic                                     b1_decerr_q;
  logic                                     b1_first;
  logic                                     b1_complete;
  logic                                     b1_error_total;

  assign b1_first = b1_valid_q && !b1_partner_phase_q;
  assign b1_complete    = b1_first && all_issued_q[b1_id_q] && (done_q[b1_id_q] + 1'b1 == issued_q[b1_id_q]);
  assign b1_error_total = error_q[b1_id_q] || b1_error_q || data_error_q[b1_id_q];

  // A beat that left the write buffer with an uncorrectable error fails its whole request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_error_q <= '0;
    end else begin
      if (push_valid) begin
        data_error_q[push_req.id] <= 1'b0;
      end
      if (data_error_valid) begin
        data_error_q[data_error_id] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q          <= '0;
      issued_q        <= '0;
      done_q          <= '0;
      all_issued_q    <= '0;
      error_q         <= '0;
      partner_valid_q <= '0;
    end else begin
      // Request accepted
      if (push_valid) begin
        busy_q[push_req.id]          <= 1'b1;
        issued_q[push_req.id]        <= '0;
        done_q[push_req.id]          <= '0;
        all_issued_q[push_req.id]    <= 1'b0;
        error_q[push_req.id]         <= 1'b0;
        partner_valid_q[push_req.id] <= 1'b0;
      end

      // Burst issued
      if (emit_valid) begin
        issued_q[emit_id] <= issued_q[emit_id] + 1'b1;
        if (emit_last) begin
          all_issued_q[emit_id] <= 1'b1;
        end
        if (merge) begin
          partner_valid_q[emit_id]       <= 1'b1;
          issued_q[merge_partner_id]     <= 3'd1;
          all_issued_q[merge_partner_id] <= 1'b1;
        end
      end

      // Write response
      if (b1_first) begin
        done_q[b1_id_q]  <= done_q[b1_id_q] + 1'b1;
        error_q[b1_id_q] <= b1_error_total;
        if (b1_complete) begin
          busy_q[b1_id_q] <= 1'b0;
        end
      end
      if (b1_valid_q && b1_partner_phase_q) begin
        busy_q[partner_id_q[b1_id_q]] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (emit_valid && merge) begin
      partner_id_q[emit_id] <= merge_partner_id;
    end
  end

  // ===========================================================================
  // Client requests and arbitration
  // ===========================================================================

  // A request whose ID still has a write in flight is not accepted, so a write
  // is only ever accepted on a free ID.
  logic        [CLIENTS-1:0] client_block;
  logic        [CLIENTS-1:0] held_valid;
  wz_mem_req_t [CLIENTS-1:0] held_req;
  logic        [CLIENTS-1:0] eligible;
  logic                      grant_valid;
  logic                      addr_in_ready;
  logic                      arb_corrected;

  always_comb begin
    for (int c = 0; c < CLIENTS; c++) begin
      client_block[c] = busy_q[client_wr_req[c].id];
      eligible[c]     = !busy_q[held_req[c].id];
    end
  end

  wz_mem_arb #(
      .CLIENTS(CLIENTS)
  ) u_arb (
      .clk              (clk),
      .rst_n            (rst_n),
      .arb_active       (active_q),
      .client_arb_valid (client_wr_valid),
      .arb_client_ready (client_wr_ready),
      .client_arb_req   (client_wr_req),
      .client_arb_block (client_block),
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

  // ===========================================================================
  // Address generation
  // ===========================================================================

  // Three address copies, voted at the AW port as on the read side
  wz_mem_req_t [Copies-1:0]             addr_in_copies;
  logic                                 addr_out_valid;
  logic                                 addr_out_ready;
  /* verilator lint_off UNUSEDSIGNAL */  // first beat is used up by the address stage
  wz_mem_req_t [Copies-1:0]             addr_out_req;
  wz_mem_req_t                          addr_out_vote;
  logic        [Copies-1:0]             addr_out_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [Copies-1:0][ADDR_W-1:0] addr_out_addr;
  logic        [Copies-1:0]             addr_out_half;
  logic        [  ADDR_W-1:0]           addr_out_addr_vote;
  logic                                 addr_out_half_vote;
  logic                                 addr_busy;

  assign addr_in_copies = {push_req, push_copy, push_req};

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
      .addr_in_tag      ('0),
      .addr_out_valid   (addr_out_valid),
      .addr_out_ready   (addr_out_ready),
      .addr_out_req     (addr_out_req),
      .addr_out_tag     (addr_out_tag),
      .addr_out_addr    (addr_out_addr),
      .addr_out_half    (addr_out_half),
      .addr_busy        (addr_busy)
  );

  assign addr_out_vote      = (addr_out_req[0] & addr_out_req[1]) | (addr_out_req[0] & addr_out_req[2]) |
      (addr_out_req[1] & addr_out_req[2]);
  assign addr_out_addr_vote = (addr_out_addr[0] & addr_out_addr[1]) | (addr_out_addr[0] & addr_out_addr[2]) |
      (addr_out_addr[1] & addr_out_addr[2]);
  assign addr_out_half_vote = (addr_out_half[0] & addr_out_half[1]) | (addr_out_half[0] & addr_out_half[2]) |
      (addr_out_half[1] & addr_out_half[2]);

  // ===========================================================================
  // Request address table
  // ===========================================================================

  wr_info_t                  info_wdata;
  logic     [InfoCheckW-1:0] info_wcheck;
  wr_info_t                  info_stored;
  logic     [InfoCheckW-1:0] info_check;
  wr_info_t                  info_rdata;
  logic                      info_single;
  logic                      info_double;
  logic                      info_read;
  logic     [  AXI_ID_W-1:0] info_raddr;

  assign info_wdata.addr    = addr_out_addr_vote;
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
      .DEPTH(Ids),
      .WIDTH(InfoCheckW + InfoW)
  ) u_info_ram (
      .clk      (clk),
      .ram_write(addr_out_valid && addr_out_ready),
      .ram_waddr(addr_out_vote.id),
      .ram_wdata({info_wcheck, info_wdata}),
      .ram_read (info_read),
      .ram_raddr(info_raddr),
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
  // Burst splitter and merge
  // ===========================================================================

  logic [Copies-1:0][AXI_ID_W-1:0]     split_id_q;
  logic [Copies-1:0][  ADDR_W-1:0]     split_addr_q;
  logic [Copies-1:0][     BeatW:0]     split_left_q;
  logic [  AXI_ID_W-1:0]               split_id;
  logic [    ADDR_W-1:0]               split_addr;
  logic [       BeatW:0]               split_left;
  split_ctl_t                          split_ctl;
  split_ctl_t                          split_ctl_next;
  logic                                split_ctl_fixed;
  logic                                split_fixed_q;
  logic [     BeatW+1:0]               split_to_page;
  logic [       BeatW:0]               split_len;
  logic                                split_single_line;
  logic                                split_hold;
  logic                                split_done;
  logic                                aw_in_ready;
  logic                                order_in_ready;
  logic                                next_line;

  assign split_id   = (split_id_q[0] & split_id_q[1]) | (split_id_q[0] & split_id_q[2]) |
      (split_id_q[1] & split_id_q[2]);
  assign split_addr = (split_addr_q[0] & split_addr_q[1]) | (split_addr_q[0] & split_addr_q[2]) |
      (split_addr_q[1] & split_addr_q[2]);
  assign split_left = (split_left_q[0] & split_left_q[1]) | (split_left_q[0] & split_left_q[2]) |
      (split_left_q[1] & split_left_q[2]);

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

  // The other line of the same beat, next in line
  assign split_single_line = split_ctl.valid && split_ctl.line && split_ctl.first;
  assign next_line = addr_out_valid && (addr_out_vote.obj == OBJ_TSTATE) && (addr_out_vote.beats == 7'd1);
  assign merge = split_single_line && next_line && (addr_out_addr_vote == split_addr) &&
      (addr_out_half_vote != split_ctl.half);
  assign merge_partner_id = addr_out_vote.id;

  // A lone line waits a few cycles for its neighbour
  assign split_hold = split_single_line && !addr_out_valid && (split_ctl.wait_count != 4'(MergeWait));

  assign emit_valid = split_ctl.valid && !split_hold && aw_in_ready && order_in_ready;
  assign emit_id = split_id;
  assign emit_last = merge || (split_len == split_left);
  assign split_done = emit_valid && emit_last;
  assign addr_out_ready = merge ? emit_valid : (!split_ctl.valid || split_done);

  always_comb begin
    split_ctl_next = split_ctl;
    if (emit_valid && merge) begin
      split_ctl_next.valid = 1'b0;
    end else if (addr_out_ready) begin
      split_ctl_next.valid = addr_out_valid;
    end
    if (addr_out_ready && addr_out_valid && !merge) begin
      split_ctl_next.line       = (addr_out_vote.obj == OBJ_TSTATE) && (addr_out_vote.beats == 7'd1);
      split_ctl_next.half       = addr_out_half_vote;
      split_ctl_next.first      = 1'b1;
      split_ctl_next.wait_count = '0;
    end else begin
      if (emit_valid) begin
        split_ctl_next.first = 1'b0;
      end
      if (split_hold) begin
        split_ctl_next.wait_count = split_ctl.wait_count + 1'b1;
      end
    end
  end

  // The flags decide the line steering of every beat, so they are voted like the addresses
  wz_vote_reg #(
      .WIDTH($bits(split_ctl_t))
  ) u_split_ctl (
      .clk       (clk),
      .rst_n     (rst_n),
      .vote_write(1'b1),
      .vote_wdata(split_ctl_next),
      .vote_rdata(split_ctl),
      .vote_fixed(split_ctl_fixed)
  );

  for (genvar c = 0; c < Copies; c++) begin : g_split
    (* keep *)
    always_ff @(posedge clk) begin
      if (addr_out_ready && addr_out_valid && !merge) begin
        split_id_q[c]   <= addr_out_req[c].id;
        split_addr_q[c] <= addr_out_addr[c];
        split_left_q[c] <= addr_out_req[c].beats;
      end else if (emit_valid) begin
        split_id_q[c]   <= split_id;
        split_addr_q[c] <= split_addr + ADDR_W'({split_len, 5'b00000});
        split_left_q[c] <= split_left - split_len;
      end
    end
  end

  // AW channel register, three copies voted at the port
  typedef struct packed {
    logic [AXI_ID_W-1:0]  id;
    logic [ADDR_W-1:0]    addr;
    logic [AXI_LEN_W-1:0] len;
  } aw_entry_t;

  aw_entry_t [Copies-1:0] aw_in;
  aw_entry_t [Copies-1:0] aw_out;
  aw_entry_t              aw_vote;
  logic      [       1:0] aw_count;
  logic                   aw_fixed_q;

  for (genvar c = 0; c < Copies; c++) begin : g_aw_in
    assign aw_in[c].id   = split_id_q[c];
    assign aw_in[c].addr = split_addr_q[c];
    assign aw_in[c].len  = merge ? '0 : AXI_LEN_W'(split_len - 1'b1);
  end

  wz_fifo #(
      .WIDTH(Copies * $bits(aw_entry_t)),
      .DEPTH(2)
  ) u_aw_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (emit_valid),
      .fifo_in_ready (aw_in_ready),
      .fifo_in_data  (aw_in),
      .fifo_out_valid(m_axi_awvalid),
      .fifo_out_ready(m_axi_awready),
      .fifo_out_data (aw_out),
      .fifo_count    (aw_count)
  );

  assign aw_vote      = (aw_out[0] & aw_out[1]) | (aw_out[0] & aw_out[2]) | (aw_out[1] & aw_out[2]);
  assign m_axi_awid   = aw_vote.id;
  assign m_axi_awaddr = aw_vote.addr;
  assign m_axi_awlen  = aw_vote.len;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_fixed_q <= 1'b0;
    end else begin
      aw_fixed_q <= m_axi_awvalid && m_axi_awready && ((aw_out[0] != aw_out[1]) || (aw_out[1] != aw_out[2]));
    end
  end

  // Write data order, three copies of each record voted at the head
  w_order_t [Copies-1:0] order_in;
  w_order_t [Copies-1:0] order_copies;
  w_order_t              order_out;
  logic                  order_out_valid;
  logic                  order_out_ready;
  logic     [       2:0] order_count;
  logic                  order_fixed_q;

  assign order_in[0].client     = client_of(split_id[AXI_ID_W-1-:2]);
  assign order_in[0].id         = split_id;
  assign order_in[0].len        = merge ? 5'd1 : 5'(split_len);
  assign order_in[0].merged     = merge;
  assign order_in[0].line_write = split_ctl.line;
  assign order_in[0].half       = split_ctl.half;
  assign order_in[1]            = order_in[0];
  assign order_in[2]            = order_in[0];

  wz_fifo #(
      .WIDTH(Copies * $bits(w_order_t)),
      .DEPTH(4)
  ) u_order_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (emit_valid),
      .fifo_in_ready (order_in_ready),
      .fifo_in_data  (order_in),
      .fifo_out_valid(order_out_valid),
      .fifo_out_ready(order_out_ready),
      .fifo_out_data (order_copies),
      .fifo_count    (order_count)
  );

  assign order_out = (order_copies[0] & order_copies[1]) | (order_copies[0] & order_copies[2]) |
      (order_copies[1] & order_copies[2]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      split_fixed_q <= 1'b0;
      order_fixed_q <= 1'b0;
    end else begin
      split_fixed_q <= split_ctl_fixed;
      order_fixed_q <= order_out_ready &&
          ((order_copies[0] != order_copies[1]) || (order_copies[1] != order_copies[2]));
    end
  end

  logic info_fixed_q;

  assign wr_req_corrected = CORRECTED_W'(arb_corrected) + CORRECTED_W'(aw_fixed_q) + CORRECTED_W'(split_fixed_q) +
      CORRECTED_W'(order_fixed_q) + CORRECTED_W'(info_fixed_q);

  // ===========================================================================
  // Write data
  // ===========================================================================

  logic                          w_in_ready;
  logic          [          3:0] w_count_q;
  logic                          w_second_q;
  logic          [    HalfW-1:0] w_hold_data_q;
  logic          [HalfStrbW-1:0] w_hold_strb_q;
  logic                          w_take;
  logic                          w_push;
  logic                          w_last;
  /* verilator lint_off UNUSEDSIGNAL */  // the end-of-request flag is checked by assertions
  wz_mem_wdata_t                 w_client;
  /* verilator lint_on UNUSEDSIGNAL */
  wz_axi_w_t                     w_beat;

  assign w_client = client_wdata[order_out.client];
  assign w_take = active_q && order_out_valid && w_in_ready && client_wdata_valid[order_out.client];
  assign w_last = (5'(w_count_q) + 5'd1 == order_out.len);

  // The first line of a merged pair waits in the hold register
  assign w_push = w_take && !(order_out.merged && !w_second_q);

  always_comb begin
    client_wdata_ready = '0;
    client_wdata_ready[order_out.client] = active_q && order_out_valid && w_in_ready;
  end

  always_comb begin
    w_beat.data = w_client.data;
    w_beat.strb = w_client.strb;
    w_beat.last = w_last;
    if (order_out.merged) begin
      if (order_out.half) begin
        w_beat.data = {w_hold_data_q, w_client.data[HalfW-1:0]};
        w_beat.strb = {w_hold_strb_q, w_client.strb[HalfStrbW-1:0]};
      end else begin
        w_beat.data = {w_client.data[HalfW-1:0], w_hold_data_q};
        w_beat.strb = {w_client.strb[HalfStrbW-1:0], w_hold_strb_q};
      end
    end else if (order_out.line_write) begin
      if (order_out.half) begin
        w_beat.data = {w_client.data[HalfW-1:0], {HalfW{1'b0}}};
        w_beat.strb = {w_client.strb[HalfStrbW-1:0], {HalfStrbW{1'b0}}};
      end else begin
        w_beat.data = {{HalfW{1'b0}}, w_client.data[HalfW-1:0]};
        w_beat.strb = {{HalfStrbW{1'b0}}, w_client.strb[HalfStrbW-1:0]};
      end
    end
  end

  assign order_out_ready = w_push && w_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_count_q  <= '0;
      w_second_q <= 1'b0;
    end else begin
      if (w_push) begin
        w_count_q  <= w_last ? '0 : w_count_q + 1'b1;
        w_second_q <= 1'b0;
      end else if (w_take) begin
        w_second_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (w_take && !w_push) begin
      w_hold_data_q <= w_client.data[HalfW-1:0];
      w_hold_strb_q <= w_client.strb[HalfStrbW-1:0];
    end
  end

  // ===========================================================================
  // Write buffer with SECDED
  // ===========================================================================

  logic                data_error_q1;
  logic [AXI_ID_W-1:0] data_error_id_q;
  logic                data_error_ctl_q;
  logic                wbuf_empty;

  wz_mem_wbuf u_wbuf (
      .clk               (clk),
      .rst_n             (rst_n),
      .wbuf_in_valid     (w_push),
      .wbuf_in_ready     (w_in_ready),
      .wbuf_in_beat      (w_beat),
      .wbuf_in_id        (order_out.id),
      .m_axi_wdata       (m_axi_wdata),
      .m_axi_wstrb       (m_axi_wstrb),
      .m_axi_wlast       (m_axi_wlast),
      .m_axi_wvalid      (m_axi_wvalid),
      .m_axi_wready      (m_axi_wready),
      .wbuf_ecc_corrected(wr_ecc_corrected),
      .wbuf_error_valid  (data_error_q1),
      .wbuf_error_id     (data_error_id_q),
      .wbuf_error_ctl    (data_error_ctl_q),
      .wbuf_empty        (wbuf_empty)
  );

  assign data_error_valid = data_error_q1 && !data_error_ctl_q;
  assign data_error_id    = data_error_id_q;

  // The request's tile is read from a copy of the address table, because the response
  // path owns the read port of the first one
  wr_info_t                  data_error_stored;
  logic     [InfoCheckW-1:0] data_error_check;
  wr_info_t                  data_error_info;
  logic                      data_error_single;
  logic                      data_error_double;
  logic                      data_error_rec_q;
  logic                      data_error_rec_ctl_q;

  wz_ram_1r1w #(
      .DEPTH(Ids),
      .WIDTH(InfoCheckW + InfoW)
  ) u_info_copy (
      .clk      (clk),
      .ram_write(addr_out_valid && addr_out_ready),
      .ram_waddr(addr_out_vote.id),
      .ram_wdata({info_wcheck, info_wdata}),
      .ram_read (data_error_q1),
      .ram_raddr(data_error_id_q),
      .ram_rdata({data_error_check, data_error_stored})
  );

  wz_secded_dec #(
      .DATA_W(InfoW)
  ) u_info_copy_dec (
      .dec_data      (data_error_stored),
      .dec_check     (data_error_check),
      .dec_data_fixed(data_error_info),
      .dec_single    (data_error_single),
      .dec_double    (data_error_double)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_error_rec_q <= 1'b0;
    end else begin
      data_error_rec_q <= data_error_q1;
    end
  end

  always_ff @(posedge clk) begin
    if (data_error_q1) begin
      data_error_rec_ctl_q <= data_error_ctl_q;
    end
  end

  // ===========================================================================
  // Write responses
  // ===========================================================================

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic                error;
    logic                decerr;
  } b_entry_t;

  b_entry_t       b_in;
  b_entry_t       b_head;
  logic           b_head_valid;
  logic           b_pop;
  logic     [1:0] b_count;
  logic           b1_ready;

  assign b_in.id     = m_axi_bid;
  assign b_in.error  = m_axi_bresp[1];
  assign b_in.decerr = m_axi_bresp[0];

  wz_fifo #(
      .WIDTH($bits(b_entry_t)),
      .DEPTH(2)
  ) u_b_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (m_axi_bvalid),
      .fifo_in_ready (m_axi_bready),
      .fifo_in_data  (b_in),
      .fifo_out_valid(b_head_valid),
      .fifo_out_ready(b_pop),
      .fifo_out_data (b_head),
      .fifo_count    (b_count)
  );

  // A merged write answers its partner one cycle later
  assign b1_ready   = !b1_valid_q || !(b1_complete && partner_valid_q[b1_id_q]);
  assign b_pop      = b_head_valid && b1_ready;
  assign info_read  = b_pop;
  assign info_raddr = b_head.id;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b1_valid_q         <= 1'b0;
      b1_partner_phase_q <= 1'b0;
    end else if (b1_ready) begin
      b1_valid_q         <= b_head_valid;
      b1_partner_phase_q <= 1'b0;
    end else begin
      b1_partner_phase_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (b_pop) begin
      b1_id_q     <= b_head.id;
      b1_error_q  <= b_head.error;
      b1_decerr_q <= b_head.decerr;
    end else if (b1_valid_q && !b1_partner_phase_q) begin
      b1_error_q <= b1_error_total;
    end
  end

  logic          [CLIENTS-1:0] resp_valid_q;
  wz_mem_wresp_t               resp_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resp_valid_q <= '0;
    end else begin
      resp_valid_q <= '0;
      if (b1_complete) begin
        resp_valid_q[client_of(b1_id_q[AXI_ID_W-1-:2])] <= 1'b1;
      end else if (b1_valid_q && b1_partner_phase_q) begin
        resp_valid_q[client_of(partner_id_q[b1_id_q][AXI_ID_W-1-:2])] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (b1_complete) begin
      resp_q.id    <= b1_id_q;
      resp_q.error <= b1_error_total;
    end else if (b1_valid_q && b1_partner_phase_q) begin
      resp_q.id    <= partner_id_q[b1_id_q];
      resp_q.error <= b1_error_q;
    end
  end

  assign client_wresp_valid = resp_valid_q;
  assign client_wresp       = resp_q;

  // ===========================================================================
  // Fault records, one per error response
  // ===========================================================================

  wz_fault_rec_t                   fault_in;
  logic                            fault_log;
  logic                            fault_in_ready;
  logic          [FaultCountW-1:0] fault_count;

  wz_fault_rec_t                   wb_fault_in;
  wz_fault_rec_t                   wb_fault_out;
  logic                            wb_fault_valid;
  logic                            wb_fault_pop;
  logic          [            1:0] wb_fault_count;
  logic                            response_log;
  /* verilator lint_off UNUSEDSIGNAL */  // kept for the bound checker
  logic                            wb_fault_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // A table word that cannot be corrected leaves the record's address and tile at zero
  logic wb_info_unknown;

  assign wb_info_unknown      = data_error_rec_ctl_q || data_error_double;
  assign wb_fault_in.cause    = FAULT_WB_ERROR;
  assign wb_fault_in.addr     = wb_info_unknown ? '0 : data_error_info.addr;
  assign wb_fault_in.surface  = wb_info_unknown ? '0 : data_error_info.surface;
  assign wb_fault_in.tile_x   = wb_info_unknown ? '0 : data_error_info.tile_x;
  assign wb_fault_in.tile_y   = wb_info_unknown ? '0 : data_error_info.tile_y;
  assign wb_fault_in.draw_idx = '0;

  wz_fifo #(
      .WIDTH($bits(wz_fault_rec_t)),
      .DEPTH(2)
  ) u_wb_fault_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (data_error_rec_q),
      .fifo_in_ready (wb_fault_in_ready),
      .fifo_in_data  (wb_fault_in),
      .fifo_out_valid(wb_fault_valid),
      .fifo_out_ready(wb_fault_pop),
      .fifo_out_data (wb_fault_out),
      .fifo_count    (wb_fault_count)
  );

  // Response records go first, so a buffer record waits at most for the responses of one cycle
  assign response_log = b1_first && b1_error_q;

  // A table word is counted when a record is built from it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      info_fixed_q <= 1'b0;
    end else begin
      info_fixed_q <= (response_log && info_single) ||
          (data_error_rec_q && !data_error_rec_ctl_q && data_error_single);
    end
  end
  assign fault_log    = response_log || wb_fault_valid;
  assign wb_fault_pop = wb_fault_valid && !response_log && fault_in_ready;

  always_comb begin
    if (response_log) begin
      fault_in.cause    = b1_decerr_q ? FAULT_AXI_DECERR : FAULT_AXI_SLVERR;
      fault_in.addr     = info_rdata.addr + ADDR_W'({done_q[b1_id_q], {BurstBytesLog2{1'b0}}});
      fault_in.surface  = info_rdata.surface;
      fault_in.tile_x   = info_rdata.tile_x;
      fault_in.tile_y   = info_rdata.tile_y;
      fault_in.draw_idx = '0;
      if (info_double) begin
        fault_in.addr    = '0;
        fault_in.surface = '0;
        fault_in.tile_x  = '0;
        fault_in.tile_y  = '0;
      end
    end else begin
      fault_in = wb_fault_out;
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
      .fifo_out_valid(wr_fault_valid),
      .fifo_out_ready(wr_fault_ready),
      .fifo_out_data (wr_fault),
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
      tracker_empty_q <= (busy_q == '0) && !push_valid;
    end
  end

  assign wr_idle = tracker_empty_q && !push_valid && !addr_busy && !split_ctl.valid && (aw_count == '0) && (order_count == '0) &&
      wbuf_empty && (b_count == '0) && !b1_valid_q && (resp_valid_q == '0) && (fault_count == '0) &&
      (held_valid == '0) && (wb_fault_count == '0) && !data_error_q1 && !data_error_rec_q;

  /* verilator lint_off UNUSEDSIGNAL */  // kept for the bound checker
  logic unused_fault_in_ready;
  assign unused_fault_in_ready = fault_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
