// =============================================================================
// wz_mem_if_chk.sv : Memory interface AXI and client assertions
// =============================================================================

module wz_mem_if_chk
  import wz_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           mem_cache_rd_ready,
    input logic                           mem_ttab_rd_ready,
    input logic                           mem_hiz_rd_ready,
    input logic                           mem_cache_wr_ready,
    input logic                           mem_ttab_wr_ready,
    input logic                           mem_hiz_wr_ready,
    input logic                           mem_cache_rdata_valid,
    input logic                           mem_ttab_rdata_valid,
    input logic                           mem_hiz_rdata_valid,
    input logic          [  AXI_ID_W-1:0] m_axi_awid,
    input logic          [    ADDR_W-1:0] m_axi_awaddr,
    input logic          [ AXI_LEN_W-1:0] m_axi_awlen,
    input logic                           m_axi_awvalid,
    input logic                           m_axi_awready,
    input logic          [AXI_DATA_W-1:0] m_axi_wdata,
    input logic          [AXI_STRB_W-1:0] m_axi_wstrb,
    input logic                           m_axi_wlast,
    input logic                           m_axi_wvalid,
    input logic                           m_axi_wready,
    input logic                           m_axi_bready,
    input logic          [  AXI_ID_W-1:0] m_axi_arid,
    input logic          [    ADDR_W-1:0] m_axi_araddr,
    input logic          [ AXI_LEN_W-1:0] m_axi_arlen,
    input logic                           m_axi_arvalid,
    input logic                           m_axi_arready,
    input logic                           m_axi_rready,
    input logic                           mem_ctrl_fault_valid,
    input logic                           ctrl_mem_fault_ready,
    input wz_fault_rec_t                  mem_ctrl_fault,
    input logic                           wr_w_failed
);

  // Sampling the reset in properties is intended, not a second reset domain
  /* verilator lint_off SYNCASYNCNET */

  // Quiet in reset, once the reset has been seen at a clock edge
  a_reset_quiet :
  assert property (@(posedge clk) (!rst_n ##1 !rst_n) |-> !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid &&
                   !m_axi_rready && !m_axi_bready && !mem_ctrl_fault_valid)
  else $error("%m: AXI handshake active in reset");

  a_reset_clients :
  assert property (@(posedge clk) (!rst_n ##1 !rst_n) |-> !mem_cache_rd_ready && !mem_ttab_rd_ready && !mem_hiz_rd_ready &&
                   !mem_cache_wr_ready && !mem_ttab_wr_ready && !mem_hiz_wr_ready)
  else $error("%m: client request accepted in reset");

  // Channel payloads held until taken
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid && !m_axi_arready |=>
                   m_axi_arvalid && $stable(
      m_axi_arid
  ) && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arlen
  ))
  else $error("%m: AR changed before it was taken");

  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid && !m_axi_awready |=>
                   m_axi_awvalid && $stable(
      m_axi_awid
  ) && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ))
  else $error("%m: AW changed before it was taken");

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid && !m_axi_wready |=>
                   m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wstrb
  ) && $stable(
      m_axi_wlast
  ))
  else $error("%m: W changed before it was taken");

  a_fault_hold :
  assert property (@(posedge clk) disable iff (!rst_n) mem_ctrl_fault_valid && !ctrl_mem_fault_ready |=>
                   mem_ctrl_fault_valid && $stable(
      mem_ctrl_fault
  ))
  else $error("%m: fault record changed before it was taken");

  // Burst shape
  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |->
                   m_axi_arlen < 8'd16 && m_axi_araddr[4:0] == 5'd0 &&
                   ({1'b0, m_axi_araddr[11:5]} + {1'b0, m_axi_arlen[6:0]}) < 8'd128)
  else $error("%m: AR burst too long, unaligned or across 4 KB");

  a_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |->
                   m_axi_awlen < 8'd16 && m_axi_awaddr[4:0] == 5'd0 &&
                   ({1'b0, m_axi_awaddr[11:5]} + {1'b0, m_axi_awlen[6:0]}) < 8'd128)
  else $error("%m: AW burst too long, unaligned or across 4 KB");

  // A beat that failed its write-buffer check leaves with every strobe cleared. A beat
  // without strobes can also come from the depth cache, which clears them on a failed tile.
  a_w_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid && wr_w_failed |-> m_axi_wstrb == '0)
  else $error("%m: failed W beat with strobes");

  // One read data beat per cycle, to one client
  a_rdata_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {mem_cache_rdata_valid, mem_ttab_rdata_valid, mem_hiz_rdata_valid}
  ))
  else $error("%m: read data to more than one client");

  // W beats per burst follow AW lengths, counted with helper state
  logic [7:0] w_beats_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_beats_q <= '0;
    end else if (m_axi_wvalid && m_axi_wready) begin
      w_beats_q <= m_axi_wlast ? '0 : w_beats_q + 1'b1;
    end
  end

  a_w_burst_bound :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> w_beats_q < 8'd16)
  else $error("%m: W burst longer than 16 beats");

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind wz_mem_if wz_mem_if_chk u_mem_if_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .mem_cache_rd_ready   (mem_cache_rd_ready),
    .mem_ttab_rd_ready    (mem_ttab_rd_ready),
    .mem_hiz_rd_ready     (mem_hiz_rd_ready),
    .mem_cache_wr_ready   (mem_cache_wr_ready),
    .mem_ttab_wr_ready    (mem_ttab_wr_ready),
    .mem_hiz_wr_ready     (mem_hiz_wr_ready),
    .mem_cache_rdata_valid(mem_cache_rdata_valid),
    .mem_ttab_rdata_valid (mem_ttab_rdata_valid),
    .mem_hiz_rdata_valid  (mem_hiz_rdata_valid),
    .m_axi_awid           (m_axi_awid),
    .m_axi_awaddr         (m_axi_awaddr),
    .m_axi_awlen          (m_axi_awlen),
    .m_axi_awvalid        (m_axi_awvalid),
    .m_axi_awready        (m_axi_awready),
    .m_axi_wdata          (m_axi_wdata),
    .m_axi_wstrb          (m_axi_wstrb),
    .m_axi_wlast          (m_axi_wlast),
    .m_axi_wvalid         (m_axi_wvalid),
    .m_axi_wready         (m_axi_wready),
    .m_axi_bready         (m_axi_bready),
    .m_axi_arid           (m_axi_arid),
    .m_axi_araddr         (m_axi_araddr),
    .m_axi_arlen          (m_axi_arlen),
    .m_axi_arvalid        (m_axi_arvalid),
    .m_axi_arready        (m_axi_arready),
    .m_axi_rready         (m_axi_rready),
    .mem_ctrl_fault_valid (mem_ctrl_fault_valid),
    .ctrl_mem_fault_ready (ctrl_mem_fault_ready),
    .mem_ctrl_fault       (mem_ctrl_fault),
    .wr_w_failed          (u_wr.u_wbuf.w_out_failed)
);
