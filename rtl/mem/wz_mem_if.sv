// =============================================================================
// wz_mem_if.sv : Memory interface, AXI4 master for the caches
// =============================================================================

module wz_mem_if
  import wz_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       reset_done,
    input wz_surface_t [SURFACES-1:0] front_all_surface,

    // Depth cache
    input  logic          cache_mem_rd_valid,
    output logic          mem_cache_rd_ready,
    input  wz_mem_req_t   cache_mem_rd_req,
    output logic          mem_cache_rdata_valid,
    output wz_mem_rdata_t mem_cache_rdata,
    input  logic          cache_mem_wr_valid,
    output logic          mem_cache_wr_ready,
    input  wz_mem_req_t   cache_mem_wr_req,
    input  logic          cache_mem_wdata_valid,
    output logic          mem_cache_wdata_ready,
    input  wz_mem_wdata_t cache_mem_wdata,
    output logic          mem_cache_wresp_valid,
    output wz_mem_wresp_t mem_cache_wresp,

    // Tile table
    input  logic          ttab_mem_rd_valid,
    output logic          mem_ttab_rd_ready,
    input  wz_mem_req_t   ttab_mem_rd_req,
    output logic          mem_ttab_rdata_valid,
    output wz_mem_rdata_t mem_ttab_rdata,
    input  logic          ttab_mem_wr_valid,
    output logic          mem_ttab_wr_ready,
    input  wz_mem_req_t   ttab_mem_wr_req,
    input  logic          ttab_mem_wdata_valid,
    output logic          mem_ttab_wdata_ready,
    input  wz_mem_wdata_t ttab_mem_wdata,
    output logic          mem_ttab_wresp_valid,
    output wz_mem_wresp_t mem_ttab_wresp,

    // HiZ
    input  logic          hiz_mem_rd_valid,
    output logic          mem_hiz_rd_ready,
    input  wz_mem_req_t   hiz_mem_rd_req,
    output logic          mem_hiz_rdata_valid,
    output wz_mem_rdata_t mem_hiz_rdata,
    input  logic          hiz_mem_wr_valid,
    output logic          mem_hiz_wr_ready,
    input  wz_mem_req_t   hiz_mem_wr_req,
    input  logic          hiz_mem_wdata_valid,
    output logic          mem_hiz_wdata_ready,
    input  wz_mem_wdata_t hiz_mem_wdata,
    output logic          mem_hiz_wresp_valid,
    output wz_mem_wresp_t mem_hiz_wresp,

    // AXI4 master
    output logic [  AXI_ID_W-1:0] m_axi_awid,
    output logic [    ADDR_W-1:0] m_axi_awaddr,
    output logic [ AXI_LEN_W-1:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic                  m_axi_awlock,
    output logic [           3:0] m_axi_awcache,
    output logic [           2:0] m_axi_awprot,
    output logic [           3:0] m_axi_awqos,
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    input  logic [  AXI_ID_W-1:0] m_axi_bid,
    input  logic [           1:0] m_axi_bresp,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,
    output logic [  AXI_ID_W-1:0] m_axi_arid,
    output logic [    ADDR_W-1:0] m_axi_araddr,
    output logic [ AXI_LEN_W-1:0] m_axi_arlen,
    output logic [           2:0] m_axi_arsize,
    output logic [           1:0] m_axi_arburst,
    output logic                  m_axi_arlock,
    output logic [           3:0] m_axi_arcache,
    output logic [           2:0] m_axi_arprot,
    output logic [           3:0] m_axi_arqos,
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    input  logic [  AXI_ID_W-1:0] m_axi_rid,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,

    // Control
    output logic                                 mem_ctrl_fault_valid,
    input  logic                                 ctrl_mem_fault_ready,
    output wz_fault_rec_t                        mem_ctrl_fault,
    output logic          [7:0]                  mem_ctrl_bytes_read,
    output logic          [7:0]                  mem_ctrl_bytes_written,
    output logic                                 mem_ctrl_ecc_corrected,
    output logic          [1:0][CORRECTED_W-1:0] mem_ctrl_req_corrected,
    output logic                                 mem_ctrl_idle
);

  localparam int unsigned Clients = 3;
  localparam int unsigned ClientCache = 0;
  localparam int unsigned ClientTtab = 1;
  localparam int unsigned ClientHiz = 2;

  // ===========================================================================
  // Client ports gathered by index
  // ===========================================================================

  logic          [Clients-1:0] client_rd_valid;
  logic          [Clients-1:0] client_rd_ready;
  wz_mem_req_t   [Clients-1:0] client_rd_req;
  logic          [Clients-1:0] client_rdata_valid;
  wz_mem_rdata_t               client_rdata;
  logic          [Clients-1:0] client_wr_valid;
  logic          [Clients-1:0] client_wr_ready;
  wz_mem_req_t   [Clients-1:0] client_wr_req;
  logic          [Clients-1:0] client_wdata_valid;
  logic          [Clients-1:0] client_wdata_ready;
  wz_mem_wdata_t [Clients-1:0] client_wdata;
  logic          [Clients-1:0] client_wresp_valid;
  wz_mem_wresp_t               client_wresp;

  assign client_rd_valid[ClientCache]    = cache_mem_rd_valid;
  assign client_rd_valid[ClientTtab]     = ttab_mem_rd_valid;
  assign client_rd_valid[ClientHiz]      = hiz_mem_rd_valid;
  assign client_rd_req[ClientCache]      = cache_mem_rd_req;
  assign client_rd_req[ClientTtab]       = ttab_mem_rd_req;
  assign client_rd_req[ClientHiz]        = hiz_mem_rd_req;
  assign client_wr_valid[ClientCache]    = cache_mem_wr_valid;
  assign client_wr_valid[ClientTtab]     = ttab_mem_wr_valid;
  assign client_wr_valid[ClientHiz]      = hiz_mem_wr_valid;
  assign client_wr_req[ClientCache]      = cache_mem_wr_req;
  assign client_wr_req[ClientTtab]       = ttab_mem_wr_req;
  assign client_wr_req[ClientHiz]        = hiz_mem_wr_req;
  assign client_wdata_valid[ClientCache] = cache_mem_wdata_valid;
  assign client_wdata_valid[ClientTtab]  = ttab_mem_wdata_valid;
  assign client_wdata_valid[ClientHiz]   = hiz_mem_wdata_valid;
  assign client_wdata[ClientCache]       = cache_mem_wdata;
  assign client_wdata[ClientTtab]        = ttab_mem_wdata;
  assign client_wdata[ClientHiz]         = hiz_mem_wdata;

  assign mem_cache_rd_ready              = client_rd_ready[ClientCache];
  assign mem_ttab_rd_ready               = client_rd_ready[ClientTtab];
  assign mem_hiz_rd_ready                = client_rd_ready[ClientHiz];
  assign mem_cache_rdata_valid           = client_rdata_valid[ClientCache];
  assign mem_ttab_rdata_valid            = client_rdata_valid[ClientTtab];
  assign mem_hiz_rdata_valid             = client_rdata_valid[ClientHiz];
  assign mem_cache_rdata                 = client_rdata;
  assign mem_ttab_rdata                  = client_rdata;
  assign mem_hiz_rdata                   = client_rdata;
  assign mem_cache_wr_ready              = client_wr_ready[ClientCache];
  assign mem_ttab_wr_ready               = client_wr_ready[ClientTtab];
  assign mem_hiz_wr_ready                = client_wr_ready[ClientHiz];
  assign mem_cache_wdata_ready           = client_wdata_ready[ClientCache];
  assign mem_ttab_wdata_ready            = client_wdata_ready[ClientTtab];
  assign mem_hiz_wdata_ready             = client_wdata_ready[ClientHiz];
  assign mem_cache_wresp_valid           = client_wresp_valid[ClientCache];
  assign mem_ttab_wresp_valid            = client_wresp_valid[ClientTtab];
  assign mem_hiz_wresp_valid             = client_wresp_valid[ClientHiz];
  assign mem_cache_wresp                 = client_wresp;
  assign mem_ttab_wresp                  = client_wresp;
  assign mem_hiz_wresp                   = client_wresp;

  // ===========================================================================
  // Read and write paths
  // ===========================================================================

  logic          rd_fault_valid;
  logic          rd_fault_ready;
  wz_fault_rec_t rd_fault;
  logic          rd_beat_done;
  logic          rd_idle;
  logic          wr_fault_valid;
  logic          wr_fault_ready;
  wz_fault_rec_t wr_fault;
  logic          wr_idle;

  logic rd_axi_arvalid;
  logic rd_axi_rready;
  logic wr_axi_awvalid;
  logic wr_axi_wvalid;
  logic wr_axi_bready;

  wz_mem_rd #(
      .CLIENTS(Clients)
  ) u_rd (
      .clk               (clk),
      .rst_n             (rst_n),
      .front_all_surface (front_all_surface),
      .client_rd_valid   (client_rd_valid),
      .client_rd_ready   (client_rd_ready),
      .client_rd_req     (client_rd_req),
      .client_rdata_valid(client_rdata_valid),
      .client_rdata      (client_rdata),
      .m_axi_arid        (m_axi_arid),
      .m_axi_araddr      (m_axi_araddr),
      .m_axi_arlen       (m_axi_arlen),
      .m_axi_arvalid     (rd_axi_arvalid),
      .m_axi_arready     (m_axi_arready),
      .m_axi_rid         (m_axi_rid),
      .m_axi_rdata       (m_axi_rdata),
      .m_axi_rresp       (m_axi_rresp),
      .m_axi_rlast       (m_axi_rlast),
      .m_axi_rvalid      (m_axi_rvalid),
      .m_axi_rready      (rd_axi_rready),
      .rd_fault_valid    (rd_fault_valid),
      .rd_fault_ready    (rd_fault_ready),
      .rd_fault          (rd_fault),
      .rd_beat_done      (rd_beat_done),
      .rd_req_corrected  (mem_ctrl_req_corrected[0]),
      .rd_idle           (rd_idle)
  );

  wz_mem_wr #(
      .CLIENTS(Clients)
  ) u_wr (
      .clk               (clk),
      .rst_n             (rst_n),
      .front_all_surface (front_all_surface),
      .client_wr_valid   (client_wr_valid),
      .client_wr_ready   (client_wr_ready),
      .client_wr_req     (client_wr_req),
      .client_wdata_valid(client_wdata_valid),
      .client_wdata_ready(client_wdata_ready),
      .client_wdata      (client_wdata),
      .client_wresp_valid(client_wresp_valid),
      .client_wresp      (client_wresp),
      .m_axi_awid        (m_axi_awid),
      .m_axi_awaddr      (m_axi_awaddr),
      .m_axi_awlen       (m_axi_awlen),
      .m_axi_awvalid     (wr_axi_awvalid),
      .m_axi_awready     (m_axi_awready),
      .m_axi_wdata       (m_axi_wdata),
      .m_axi_wstrb       (m_axi_wstrb),
      .m_axi_wlast       (m_axi_wlast),
      .m_axi_wvalid      (wr_axi_wvalid),
      .m_axi_wready      (m_axi_wready),
      .m_axi_bid         (m_axi_bid),
      .m_axi_bresp       (m_axi_bresp),
      .m_axi_bvalid      (m_axi_bvalid),
      .m_axi_bready      (wr_axi_bready),
      .wr_fault_valid    (wr_fault_valid),
      .wr_fault_ready    (wr_fault_ready),
      .wr_fault          (wr_fault),
      .wr_ecc_corrected  (mem_ctrl_ecc_corrected),
      .wr_req_corrected  (mem_ctrl_req_corrected[1]),
      .wr_idle           (wr_idle)
  );

  // AXI handshakes, enabled by the registered reset-done flag
  assign m_axi_arvalid = reset_done && rd_axi_arvalid;
  assign m_axi_rready  = reset_done && rd_axi_rready;
  assign m_axi_awvalid = reset_done && wr_axi_awvalid;
  assign m_axi_wvalid  = reset_done && wr_axi_wvalid;
  assign m_axi_bready  = reset_done && wr_axi_bready;

  // Fixed AXI attributes
  assign m_axi_awsize  = 3'b101;
  assign m_axi_awburst = 2'b01;
  assign m_axi_awlock  = 1'b0;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot  = 3'b000;
  assign m_axi_awqos   = 4'b0000;
  assign m_axi_arsize  = 3'b101;
  assign m_axi_arburst = 2'b01;
  assign m_axi_arlock  = 1'b0;
  assign m_axi_arcache = 4'b0011;
  assign m_axi_arprot  = 3'b000;
  assign m_axi_arqos   = 4'b0000;

  // ===========================================================================
  // Fault records to control, alternating between the paths
  // ===========================================================================

  logic          fault_valid_q;
  wz_fault_rec_t fault_q;
  logic          fault_last_write_q;
  logic          fault_take_write;
  logic          fault_load;

  assign fault_load       = !fault_valid_q || ctrl_mem_fault_ready;
  assign fault_take_write = wr_fault_valid && (!rd_fault_valid || !fault_last_write_q);
  assign rd_fault_ready   = fault_load && !fault_take_write;
  assign wr_fault_ready   = fault_load && fault_take_write;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault_valid_q      <= 1'b0;
      fault_last_write_q <= 1'b0;
    end else if (fault_load) begin
      fault_valid_q <= rd_fault_valid || wr_fault_valid;
      if (rd_fault_valid || wr_fault_valid) begin
        fault_last_write_q <= fault_take_write;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fault_load) begin
      fault_q <= fault_take_write ? wr_fault : rd_fault;
    end
  end

  assign mem_ctrl_fault_valid = fault_valid_q;
  assign mem_ctrl_fault       = fault_q;

  // ===========================================================================
  // Byte counts
  // ===========================================================================

  logic [7:0] bytes_read_q;
  logic [7:0] bytes_written_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bytes_read_q    <= '0;
      bytes_written_q <= '0;
    end else begin
      bytes_read_q    <= rd_beat_done ? 8'(AXI_STRB_W) : '0;
      bytes_written_q <= (m_axi_wvalid && m_axi_wready) ? 8'($countones(m_axi_wstrb)) : '0;
    end
  end

  assign mem_ctrl_bytes_read    = bytes_read_q;
  assign mem_ctrl_bytes_written = bytes_written_q;

  // ===========================================================================
  // Idle
  // ===========================================================================

  logic idle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q <= 1'b0;
    end else begin
      idle_q <= rd_idle && wr_idle && !fault_valid_q;
    end
  end

  assign mem_ctrl_idle = idle_q;

endmodule
