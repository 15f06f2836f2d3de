// =============================================================================
// wz_tb_top.sv : Top-level testbench and command sequencer
// =============================================================================

module wz_tb_top
  import wz_pkg::*;
  import wz_tb_pkg::*;
#(
    parameter int unsigned MSAA_MAX        = MSAA_MAX_DEFAULT,
    parameter int unsigned QUADS_IN_FLIGHT = QUADS_IN_FLIGHT_DEFAULT,
    parameter int unsigned DCACHE_KB       = DCACHE_KB_DEFAULT,
    parameter int unsigned HIZ_ENTRIES     = HIZ_ENTRIES_DEFAULT
);

  // ===========================================================================
  // Clock, reset, cycle count
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // ===========================================================================
  // Port signals
  // ===========================================================================

  logic                                 rast_pkt_valid;
  logic                                 rast_pkt_ready;
  wz_raster_pkt_t                       rast_pkt;
  logic                                 shd_issue_valid;
  logic                                 shd_issue_ready;
  logic              [       LANES-1:0] shd_issue_lane_valid;
  wz_shader_issue_t  [       LANES-1:0] shd_issue_quad;
  logic                                 shd_return_valid;
  logic                                 shd_return_ready;
  logic              [       LANES-1:0] shd_return_lane_valid;
  wz_shader_return_t [       LANES-1:0] shd_return_quad;
  logic                                 cbe_valid;
  logic                                 cbe_ready;
  logic              [       LANES-1:0] cbe_lane_valid;
  wz_cbe_quad_t      [       LANES-1:0] cbe_quad;
  logic              [    AXI_ID_W-1:0] m_axi_awid;
  logic              [      ADDR_W-1:0] m_axi_awaddr;
  logic              [   AXI_LEN_W-1:0] m_axi_awlen;
  logic              [             2:0] m_axi_awsize;
  logic              [             1:0] m_axi_awburst;
  logic                                 m_axi_awlock;
  logic              [             3:0] m_axi_awcache;
  logic              [             2:0] m_axi_awprot;
  logic              [             3:0] m_axi_awqos;
  logic                                 m_axi_awvalid;
  logic                                 m_axi_awready;
  logic              [  AXI_DATA_W-1:0] m_axi_wdata;
  logic              [  AXI_STRB_W-1:0] m_axi_wstrb;
  logic                                 m_axi_wlast;
  logic                                 m_axi_wvalid;
  logic                                 m_axi_wready;
  logic              [    AXI_ID_W-1:0] m_axi_bid;
  logic              [             1:0] m_axi_bresp;
  logic                                 m_axi_bvalid;
  logic                                 m_axi_bready;
  logic              [    AXI_ID_W-1:0] m_axi_arid;
  logic              [      ADDR_W-1:0] m_axi_araddr;
  logic              [   AXI_LEN_W-1:0] m_axi_arlen;
  logic              [             2:0] m_axi_arsize;
  logic              [             1:0] m_axi_arburst;
  logic                                 m_axi_arlock;
  logic              [             3:0] m_axi_arcache;
  logic              [             2:0] m_axi_arprot;
  logic              [             3:0] m_axi_arqos;
  logic                                 m_axi_arvalid;
  logic                                 m_axi_arready;
  logic              [    AXI_ID_W-1:0] m_axi_rid;
  logic              [  AXI_DATA_W-1:0] m_axi_rdata;
  logic              [             1:0] m_axi_rresp;
  logic                                 m_axi_rlast;
  logic                                 m_axi_rvalid;
  logic                                 m_axi_rready;
  logic                                 apb_psel;
  logic                                 apb_penable;
  logic                                 apb_pwrite;
  logic              [  APB_ADDR_W-1:0] apb_paddr;
  logic              [  APB_DATA_W-1:0] apb_pwdata;
  logic              [APB_DATA_W/8-1:0] apb_pstrb;
  logic              [             2:0] apb_pprot;
  logic              [  APB_DATA_W-1:0] apb_prdata;
  logic                                 apb_pready;
  logic                                 apb_pslverr;
  logic                                 irq;

  // ===========================================================================
  // Design under test
  // ===========================================================================

  wz_top #(
      .MSAA_MAX       (MSAA_MAX),
      .QUADS_IN_FLIGHT(QUADS_IN_FLIGHT),
      .DCACHE_KB      (DCACHE_KB),
      .HIZ_ENTRIES    (HIZ_ENTRIES)
  ) u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .rast_pkt_valid       (rast_pkt_valid),
      .rast_pkt_ready       (rast_pkt_ready),
      .rast_pkt             (rast_pkt),
      .shd_issue_valid      (shd_issue_valid),
      .shd_issue_ready      (shd_issue_ready),
      .shd_issue_lane_valid (shd_issue_lane_valid),
      .shd_issue_quad       (shd_issue_quad),
      .shd_return_valid     (shd_return_valid),
      .shd_return_ready     (shd_return_ready),
      .shd_return_lane_valid(shd_return_lane_valid),
      .shd_return_quad      (shd_return_quad),
      .cbe_valid            (cbe_valid),
      .cbe_ready            (cbe_ready),
      .cbe_lane_valid       (cbe_lane_valid),
      .cbe_quad             (cbe_quad),
      .m_axi_awid           (m_axi_awid),
      .m_axi_awaddr         (m_axi_awaddr),
      .m_axi_awlen          (m_axi_awlen),
      .m_axi_awsize         (m_axi_awsize),
      .m_axi_awburst        (m_axi_awburst),
      .m_axi_awlock         (m_axi_awlock),
      .m_axi_awcache        (m_axi_awcache),
      .m_axi_awprot         (m_axi_awprot),
      .m_axi_awqos          (m_axi_awqos),
      .m_axi_awvalid        (m_axi_awvalid),
      .m_axi_awready        (m_axi_awready),
      .m_axi_wdata          (m_axi_wdata),
      .m_axi_wstrb          (m_axi_wstrb),
      .m_axi_wlast          (m_axi_wlast),
      .m_axi_wvalid         (m_axi_wvalid),
      .m_axi_wready         (m_axi_wready),
      .m_axi_bid            (m_axi_bid),
      .m_axi_bresp          (m_axi_bresp),
      .m_axi_bvalid         (m_axi_bvalid),
      .m_axi_bready         (m_axi_bready),
      .m_axi_arid           (m_axi_arid),
      .m_axi_araddr         (m_axi_araddr),
      .m_axi_arlen          (m_axi_arlen),
      .m_axi_arsize         (m_axi_arsize),
      .m_axi_arburst        (m_axi_arburst),
      .m_axi_arlock         (m_axi_arlock),
      .m_axi_arcache        (m_axi_arcache),
      .m_axi_arprot         (m_axi_arprot),
      .m_axi_arqos          (m_axi_arqos),
      .m_axi_arvalid        (m_axi_arvalid),
      .m_axi_arready        (m_axi_arready),
      .m_axi_rid            (m_axi_rid),
      .m_axi_rdata          (m_axi_rdata),
      .m_axi_rresp          (m_axi_rresp),
      .m_axi_rlast          (m_axi_rlast),
      .m_axi_rvalid         (m_axi_rvalid),
      .m_axi_rready         (m_axi_rready),
      .apb_psel             (apb_psel),
      .apb_penable          (apb_penable),
      .apb_pwrite           (apb_pwrite),
      .apb_paddr            (apb_paddr),
      .apb_pwdata           (apb_pwdata),
      .apb_pstrb            (apb_pstrb),
      .apb_pprot            (apb_pprot),
      .apb_prdata           (apb_prdata),
      .apb_pready           (apb_pready),
      .apb_pslverr          (apb_pslverr),
      .irq                  (irq)
  );

  bind wz_top wz_tb_probes u_probes (.*);

  // ===========================================================================
  // Bus-functional models
  // ===========================================================================

  wz_tb_raster u_raster (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(rast_pkt_valid),
      .ready(rast_pkt_ready),
      .pkt  (rast_pkt)
  );

  wz_tb_shader u_shader (
      .clk              (clk),
      .rst_n            (rst_n),
      .issue_valid      (shd_issue_valid),
      .issue_ready      (shd_issue_ready),
      .issue_lane_valid (shd_issue_lane_valid),
      .issue_quad       (shd_issue_quad),
      .return_valid     (shd_return_valid),
      .return_ready     (shd_return_ready),
      .return_lane_valid(shd_return_lane_valid),
      .return_quad      (shd_return_quad)
  );

  wz_tb_cbe u_cbe (
      .clk       (clk),
      .rst_n     (rst_n),
      .valid     (cbe_valid),
      .ready     (cbe_ready),
      .lane_valid(cbe_lane_valid),
      .quad      (cbe_quad)
  );

  wz_tb_axi_mem u_mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .awid   (m_axi_awid),
      .awaddr (m_axi_awaddr),
      .awlen  (m_axi_awlen),
      .awsize (m_axi_awsize),
      .awburst(m_axi_awburst),
      .awlock (m_axi_awlock),
      .awcache(m_axi_awcache),
      .awprot (m_axi_awprot),
      .awqos  (m_axi_awqos),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .wdata  (m_axi_wdata),
      .wstrb  (m_axi_wstrb),
      .wlast  (m_axi_wlast),
      .wvalid (m_axi_wvalid),
      .wready (m_axi_wready),
      .bid    (m_axi_bid),
      .bresp  (m_axi_bresp),
      .bvalid (m_axi_bvalid),
      .bready (m_axi_bready),
      .arid   (m_axi_arid),
      .araddr (m_axi_araddr),
      .arlen  (m_axi_arlen),
      .arsize (m_axi_arsize),
      .arburst(m_axi_arburst),
      .arlock (m_axi_arlock),
      .arcache(m_axi_arcache),
      .arprot (m_axi_arprot),
      .arqos  (m_axi_arqos),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .rid    (m_axi_rid),
      .rdata  (m_axi_rdata),
      .rresp  (m_axi_rresp),
      .rlast  (m_axi_rlast),
      .rvalid (m_axi_rvalid),
      .rready (m_axi_rready)
  );

  wz_tb_apb u_apb (
      .clk    (clk),
      .rst_n  (rst_n),
      .psel   (apb_psel),
      .penable(apb_penable),
      .pwrite (apb_pwrite),
      .paddr  (apb_paddr),
      .pwdata (apb_pwdata),
      .pstrb  (apb_pstrb),
      .pprot  (apb_pprot),
      .prdata (apb_prdata),
      .pready (apb_pready),
      .pslverr(apb_pslverr)
  );

  // ===========================================================================
  // Port rules not owned by one model
  // ===========================================================================

  // Internal reset ends at the third edge that samples rst_n high
  logic rst_seen_1;
  logic rst_seen_2;
  logic rst_seen_3;
  logic reset_window;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rst_seen_1 <= 1'b0;
      rst_seen_2 <= 1'b0;
      rst_seen_3 <= 1'b0;
    end else begin
      rst_seen_1 <= 1'b1;
      rst_seen_2 <= rst_seen_1;
      rst_seen_3 <= rst_seen_2;
    end
  end

  assign reset_window = !(rst_n && rst_seen_1 && rst_seen_2 && rst_seen_3);

  // Transfers in the first cycle after internal reset, and the interrupt, sampled at the clock edge
  logic first_cycle_done;
  logic first_raster_accepted;
  logic first_return_accepted;
  logic irq_sampled;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_cycle_done      <= 1'b0;
      first_raster_accepted <= 1'b0;
      first_return_accepted <= 1'b0;
    end else if (!reset_window && !first_cycle_done) begin
      first_cycle_done      <= 1'b1;
      first_raster_accepted <= rast_pkt_valid && rast_pkt_ready;
      first_return_accepted <= shd_return_valid && shd_return_ready;
    end
  end

  always @(posedge clk) irq_sampled <= irq;

  always @(posedge clk) reset_checks_on <= 1'b1;

  // Where the cycles of an abort go, from the CTRL write to the interrupt
  bit              phase_open;
  longint unsigned phase_start;
  longint unsigned phase_report;
  longint unsigned phase_depth_response;
  longint unsigned phase_table_response;

  always @(posedge clk) begin
    if (!rst_n) begin
      phase_open = 1'b0;
    end else if (apb_psel && apb_penable && apb_pready && apb_pwrite && apb_paddr == REG_CTRL && apb_pwdata[1]) begin
      phase_open           = 1'b1;
      phase_start          = cycle;
      phase_report         = cycle;
      phase_depth_response = cycle;
      phase_table_response = cycle;
    end else if (phase_open) begin
      if (cbe_valid && cbe_ready) phase_report = cycle;
      if (m_axi_bvalid && m_axi_bready && m_axi_bid < 32) phase_depth_response = cycle;
      if (m_axi_bvalid && m_axi_bready && m_axi_bid >= 32) phase_table_response = cycle;
      if (irq) begin
        $display("MEASURE abort_phases last report %0d, last depth write response %0d, last HiZ or tile-table write response %0d, interrupt %0d",
                 phase_report - phase_start, phase_depth_response - phase_start,
                 phase_table_response - phase_start, cycle - phase_start);
        phase_open = 1'b0;
      end
    end
  end

  // Port trace for the first cycles of a run (+trace_ports=N)
  int unsigned trace_ports;

  always @(posedge clk) begin
    if (cycle < longint'(trace_ports)) begin
      $display(
          "[%0d] ports: rst_n %b window %b rast %b/%b ret %b/%b issue %b/%b cbe %b/%b apb %b/%b ar %b/%b aw %b/%b w %b/%b irq %b",
          cycle, rst_n, reset_window, rast_pkt_valid, rast_pkt_ready, shd_return_valid, shd_return_ready,
          shd_issue_valid, shd_issue_ready, cbe_valid, cbe_ready, apb_psel, apb_pready, m_axi_arvalid,
          m_axi_arready, m_axi_awvalid, m_axi_awready, m_axi_wvalid, m_axi_wready, irq);
    end
  end

  a_reset_quiet :
  assert property (@(posedge clk) reset_checks_on && reset_window |->
                                   !rast_pkt_ready && !shd_return_ready && !m_axi_bready && !m_axi_rready
                                   && !apb_pready && !shd_issue_valid && !cbe_valid && !m_axi_awvalid
                                   && !m_axi_wvalid && !m_axi_arvalid && !irq)
  else $error("tb: a port accepts or offers a transfer, or irq is set, during reset");
  a_always_ready :
  assert property (@(posedge clk) !reset_window |-> shd_return_ready && apb_pready)
  else $error("tb: shader return or APB not ready outside reset");

  a_rast_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rast_pkt_valid && !rast_pkt_ready |=> $stable(
      rast_pkt
  ))
  else $error("tb: raster payload changed while waiting");
  a_irq_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(irq))
  else $error("tb: unknown irq");
  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {rast_pkt_ready, shd_issue_valid, shd_return_ready, cbe_valid}
  ))
  else $error("tb: unknown handshake output");

  // Fault reporting delay: with +fault_irq=N the interrupt must be raised within N cycles of each
  // AXI error response (the last beat of a failing read burst, or a failing write response)
  int unsigned     fault_irq_limit;
  longint unsigned fault_deadline;
  bit              fault_waiting;
  bit              read_failed      [64];

  always @(posedge clk) begin
    if (!rst_n) begin
      fault_waiting <= 1'b0;
      foreach (read_failed[id]) read_failed[id] <= 1'b0;
    end else if (fault_irq_limit != 0) begin
      if (m_axi_rvalid && m_axi_rready) begin
        if (m_axi_rlast) read_failed[m_axi_rid] <= 1'b0;
        else if (m_axi_rresp[1]) read_failed[m_axi_rid] <= 1'b1;
      end
      if (irq) begin
        fault_waiting <= 1'b0;
      end else if ((m_axi_rvalid && m_axi_rready && m_axi_rlast && (m_axi_rresp[1] || read_failed[m_axi_rid]))
                   || (m_axi_bvalid && m_axi_bready && m_axi_bresp[1])) begin
        if (!fault_waiting) fault_deadline <= cycle + longint'(fault_irq_limit);
        fault_waiting <= 1'b1;
      end else if (fault_waiting && cycle > fault_deadline) begin
        tb_error("tb", $sformatf("no interrupt within %0d cycles of an AXI error response", fault_irq_limit));
        fault_waiting <= 1'b0;
      end
    end
  end

  localparam int unsigned FAULT_BOUND = 64;
  localparam int unsigned TTAB_LINES = 128;

  // ===========================================================================
  // Fault detections at the AXI port
  // ===========================================================================

  typedef struct {
    logic [ADDR_W-1:0] addr;
    int unsigned       beats;
  } burst_t;

  burst_t            read_open  [64][$];
  logic [ADDR_W-1:0] write_open [64][$];
  logic [       1:0] read_resp  [64];
  int                read_trigger [64][$];

  function automatic int unsigned resp_cause(input logic [1:0] resp);
    return (resp == AXI_RESP_DECERR) ? FAULT_AXI_DECERR : FAULT_AXI_SLVERR;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (read_open[id]) read_open[id].delete();
      foreach (write_open[id]) write_open[id].delete();
      foreach (read_resp[id]) read_resp[id] = '0;
      foreach (read_trigger[id]) read_trigger[id].delete();
    end else begin
      if (m_axi_arvalid && m_axi_arready) begin
        read_open[m_axi_arid].push_back('{addr: m_axi_araddr, beats: int'(m_axi_arlen) + 1});
      end
      if (m_axi_awvalid && m_axi_awready) write_open[m_axi_awid].push_back(m_axi_awaddr);
      // The first failing beat and the first beat of a block are the earliest points of detection
      if (m_axi_rvalid && m_axi_rready && read_open[m_axi_rid].size() != 0) begin
        burst_t            burst;
        logic [ADDR_W-1:0] block;
        burst = read_open[m_axi_rid][0];
        if (m_axi_rresp[1] && !read_resp[m_axi_rid][1]) begin
          read_resp[m_axi_rid] = m_axi_rresp;
          fault_trigger(resp_cause(m_axi_rresp), burst.addr);
          if (fault_watch) read_trigger[m_axi_rid].push_back(fault_triggers.size() - 1);
        end
        if (!read_resp[m_axi_rid][0] && u_mem.rejects(burst.addr, burst.beats, block)) begin
          read_resp[m_axi_rid][0] = 1'b1;
          fault_trigger(FAULT_CODEC_REJECT, block);
          if (fault_watch) read_trigger[m_axi_rid].push_back(fault_triggers.size() - 1);
        end

        // the bound runs from the last beat, when the whole burst has been seen
        if (m_axi_rlast) begin
          foreach (read_trigger[m_axi_rid][k]) begin
            if (read_trigger[m_axi_rid][k] >= 0 && read_trigger[m_axi_rid][k] < fault_triggers.size()) begin
              fault_triggers[read_trigger[m_axi_rid][k]].last_cycle = cycle;
            end
          end
          read_trigger[m_axi_rid].delete();
          void'(read_open[m_axi_rid].pop_front());
          read_resp[m_axi_rid] = '0;
        end
      end
      if (m_axi_bvalid && m_axi_bready && write_open[m_axi_bid].size() != 0) begin
        logic [ADDR_W-1:0] addr;
        addr = write_open[m_axi_bid].pop_front();
        if (m_axi_bresp[1]) fault_trigger(resp_cause(m_axi_bresp), addr);
      end
    end
  end

  // ===========================================================================
  // Fault record arrivals
  // ===========================================================================

  // With +fault_watch the FIFO count is read whenever APB is free, so each record's arrival is
  // known to lie after the previous read and no later than the read that first counts it.
  longint unsigned arrival_early[$];
  longint unsigned arrival_late [$];
  bit              poll_paused;

  task automatic poll_faults();
    logic            [31:0] count;
    longint unsigned        previous;
    previous = cycle;
    forever begin
      if (poll_paused || reset_window) begin
        @(posedge clk);
        previous = cycle;
        continue;
      end
      u_apb.read(REG_FAULT_COUNT, count);
      if (!poll_paused) begin
        while (arrival_late.size() < int'(count[4:0])) begin
          arrival_early.push_back(previous + 1);
          arrival_late.push_back(cycle);
        end
      end
      previous = cycle;
    end
  endtask

  task automatic pause_polling();
    poll_paused = 1'b1;
    wait_cycles(6);
  endtask

  task automatic resume_polling();
    arrival_early.delete();
    arrival_late.delete();
    fault_triggers.delete();
    poll_paused = 1'b0;
  endtask

  // The record's detection: an unused trigger of its cause and address, no later than its arrival.
  // Among those the earliest that still meets the deadline is taken.
  int unsigned     timed_records;
  longint unsigned worst_delay;

  function automatic void time_record(input int unsigned index, input int unsigned cause,
                                      input logic [ADDR_W-1:0] addr, input logic [31:0] tile);
    longint unsigned early;
    longint unsigned late;
    int              pick;
    int              late_pick;
    if (!fault_watch) return;
    if (index < arrival_late.size()) begin
      early = arrival_early[index];
      late  = arrival_late[index];
    end else begin
      early = cycle;
      late  = cycle;
    end
    pick      = -1;
    late_pick = -1;
    foreach (fault_triggers[k]) begin
      if (!fault_triggers[k].used && fault_triggers[k].cause == cause && fault_triggers[k].cycle <= late
          && (fault_triggers[k].any_addr || fault_triggers[k].addr == addr)) begin
        if (early <= fault_triggers[k].last_cycle + FAULT_BOUND) begin
          if (pick < 0) pick = k;
        end else if (late_pick < 0) begin
          late_pick = k;
        end
      end
    end
    if (pick >= 0) begin
      fault_triggers[pick].used = 1'b1;
      timed_records++;
      tb_note("tb", $sformatf("fault record cause %0d tile %08x arrived %0d to %0d cycles after its detection", cause,
                              tile, early - fault_triggers[pick].last_cycle, late - fault_triggers[pick].last_cycle));
      if (late > fault_triggers[pick].last_cycle + worst_delay) worst_delay = late - fault_triggers[pick].last_cycle;
    end else if (late_pick >= 0) begin
      fault_triggers[late_pick].used = 1'b1;
      tb_error("tb", $sformatf(
               "fault record cause %0d tile %08x address %010x arrived %0d to %0d cycles after its detection, beyond %0d",
               cause, tile, addr, early - fault_triggers[late_pick].last_cycle,
               late - fault_triggers[late_pick].last_cycle,
               FAULT_BOUND));
    end else begin
      tb_error("tb", $sformatf(
               "fault record cause %0d tile %08x address %010x (arrived by cycle %0d) follows no detection seen at the ports",
               cause, tile, addr, late));
    end
  endfunction

  // Abort window: the terms of the idle bound, measured at the ports
  bit              abort_tracking;
  longint unsigned abort_last_return;
  longint unsigned abort_last_fill;
  int unsigned     abort_depth_beats;
  int unsigned     abort_encoded_lines;
  int unsigned     abort_encoded_tiles;
  int unsigned     abort_hiz_beats;
  int unsigned     abort_ttab_beats;
  longint unsigned abort_ring;
  longint unsigned segment_tags;
  longint unsigned write_latency_max;
  int unsigned     aw_order         [$];
  longint unsigned wlast_cycles     [$];
  longint unsigned wdone            [64][$];

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_order.delete();
      wlast_cycles.delete();
      foreach (wdone[id]) wdone[id].delete();
    end else begin
      if (m_axi_awvalid && m_axi_awready) aw_order.push_back(int'(m_axi_awid));
      if (m_axi_wvalid && m_axi_wready && m_axi_wlast) wlast_cycles.push_back(cycle);
      while (aw_order.size() != 0 && wlast_cycles.size() != 0) begin
        wdone[aw_order.pop_front()].push_back(wlast_cycles.pop_front());
      end
      if (m_axi_bvalid && m_axi_bready && wdone[m_axi_bid].size() != 0) begin
        longint unsigned latency;
        latency = cycle - wdone[m_axi_bid].pop_front();
        if (abort_tracking && latency > write_latency_max) write_latency_max = latency;
      end
      if (abort_tracking) begin
        if (shd_return_valid && shd_return_ready && shd_return_lane_valid != '0) begin
          abort_last_return = cycle;
          abort_ring = ring_entries();
        end
        if (m_axi_rvalid && m_axi_rready) begin
          abort_last_fill = cycle;
          abort_ring = ring_entries();
        end
        if (u_dut.u_depth_cache.tags_evict_push) begin
          abort_encoded_lines += int'(wz_dc_pkg::plane_lines(
              u_dut.u_depth_cache.tags_evict_job.tile.format, u_dut.u_depth_cache.tags_evict_job.tile.samples_log2, 1'b0
          ));
          if (wz_dc_pkg::has_stencil_plane(u_dut.u_depth_cache.tags_evict_job.tile.format)) begin
            abort_encoded_lines += int'(wz_dc_pkg::plane_lines(
                u_dut.u_depth_cache.tags_evict_job.tile.format,
                u_dut.u_depth_cache.tags_evict_job.tile.samples_log2,
                1'b1
            ));
          end
          abort_encoded_tiles++;
        end
        if (m_axi_awvalid && m_axi_awready) begin
          if (m_axi_awid < 32) abort_depth_beats += int'(m_axi_awlen) + 1;
          else if (m_axi_awid < 48) abort_ttab_beats += int'(m_axi_awlen) + 1;
          else abort_hiz_beats += int'(m_axi_awlen) + 1;
        end
      end
    end
  end

  // ===========================================================================
  // Command sequencer
  // ===========================================================================

  longint unsigned timeout_cycles = 2_000_000;
  int unsigned     poll_gap = 4;
  bit              trace;
  int unsigned     reset_hold = 6;
  string           cmd_path;
  string           mem_path;
  longint unsigned flush_end_writes;

  function automatic logic [31:0] build_word();
    return {12'd0, 4'($clog2(HIZ_ENTRIES)), 8'(DCACHE_KB), 4'($clog2(QUADS_IN_FLIGHT)), 4'($clog2(MSAA_MAX))};
  endfunction

  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_raster_empty();
    while (!u_raster.empty()) @(posedge clk);
  endtask

  task automatic poll(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] mask, input logic [31:0] value,
                      output longint unsigned seen_cycle);
    logic            [31:0] data;
    longint unsigned        start;
    start = cycle;
    forever begin
      u_apb.read(addr, data);
      if ((data & mask) == value) break;
      if (cycle - start > 4 * longint'(stall_limit)) begin
        tb_error("tb", $sformatf(
                 "register %03x still reads %08x after %0d cycles, waiting for %08x under mask %08x",
                 addr,
                 data,
                 cycle - start,
                 value,
                 mask
                 ));
        break;
      end
      wait_cycles(poll_gap);
    end
    seen_cycle = cycle;
  endtask

  // Gives up when no report arrives for half the stall limit, so that the flush and dump still run.
  // Quads of packets that HiZ may cull need not arrive, and are skipped once the block is idle.
  task automatic wait_reported(input int unsigned count, input string what);
    longint unsigned last_count;
    longint unsigned last_change;
    last_count  = u_cbe.segment_count();
    last_change = cycle;
    while (u_cbe.segment_count() < count && !u_cbe.only_optional_left(count)
           && cycle - last_change < longint'(stall_limit / 2)) begin
      @(posedge clk);
      if (u_cbe.segment_count() != last_count) begin
        last_count  = u_cbe.segment_count();
        last_change = cycle;
      end
    end
    if (u_cbe.segment_count() != count && !u_cbe.only_optional_left(count)) begin
      tb_error("tb", $sformatf("%s: %0d quads reported, expected %0d", what, u_cbe.segment_count(), count));
    end
  endtask

  task automatic settle_reported(input int unsigned count);
    u_cbe.skip_optional(count);
  endtask

  task automatic report_probe();
    if (probe_armed && u_shader.probe_done) begin
      $display("MEASURE latency %0d cycles", u_shader.probe_latency);
      $display("MEASURE latency_stages%s", u_dut.u_probes.stamp_report());
      probe_armed = 1'b0;
      u_shader.force_ready = 1'b0;
    end else if (probe_armed && probe_accepted) begin
      tb_error("tb", "latency probe accepted but no quad reached the shader port");
      probe_armed = 1'b0;
    end
  endtask

  task automatic do_idle(input int unsigned count);
    longint unsigned seen;
    wait_raster_empty();
    wait_reported(count, "idle");
    poll(REG_STATUS, 32'h1, 32'h1, seen);
    settle_reported(count);
    report_probe();
  endtask

  // The interrupt is the OR of the enabled status bits
  task automatic check_irq();
    logic [31:0] status;
    logic [31:0] enable;
    u_apb.read(REG_IRQ_STATUS, status);
    u_apb.read(REG_IRQ_ENABLE, enable);
    if (irq_sampled !== |(status & enable)) begin
      tb_error("tb", $sformatf("irq %0d with IRQ_STATUS %08x and IRQ_ENABLE %08x", irq_sampled, status, enable
               ));
    end
  endtask

  // A flush first waits for every packet accepted before the CTRL write to be reported, at the pace
  // of the shader and the color back end, so the limit counts from the later of the write and the
  // last report. Only the write-back after the last report is the flush's own work.
  task automatic poll_flush(input int unsigned index, input int unsigned count, output longint unsigned last_report,
                            output longint unsigned seen_cycle);
    logic        [31:0] data;
    int unsigned        reported;
    reported    = u_cbe.segment_count();
    last_report = cycle;
    forever begin
      u_apb.read(REG_CTRL, data);
      if (!data[0]) break;
      if (u_cbe.segment_count() != reported) begin
        reported    = u_cbe.segment_count();
        last_report = cycle;
      end
      if (cycle - last_report > 4 * longint'(stall_limit)) begin
        tb_error("tb", $sformatf(
                 "flush %0d: FLUSH set %0d cycles after the last report, %0d of %0d quads reported",
                 index,
                 cycle - last_report,
                 u_cbe.segment_count(),
                 count
                 ));
        break;
      end
      wait_cycles(poll_gap);
    end
    seen_cycle = cycle;
  endtask

  task automatic do_flush(input int unsigned index, input int unsigned count);
    longint unsigned        start;
    longint unsigned        last_report;
    longint unsigned        seen;
    logic            [31:0] data;
    wait_raster_empty();
    u_apb.write(REG_CTRL, 32'h1);
    start = cycle;
    poll_flush(index, count, last_report, seen);
    $display("STATS flush %0d cleared by cycle %0d, %0d cycles after the CTRL write and %0d after the last report",
             index, seen, seen - start, seen - last_report);

    // Earlier quads reported first
    if (u_cbe.segment_count() < count && !u_cbe.only_optional_left(count)) begin
      tb_error("tb", $sformatf(
               "flush %0d: FLUSH clear with %0d of %0d quads reported", index, u_cbe.segment_count(), count));
    end
    wait_reported(count, $sformatf("flush %0d", index));
    settle_reported(count);
    u_apb.check(REG_IRQ_STATUS, 32'h4, 32'h4);
    check_irq();
    u_apb.write(REG_IRQ_STATUS, 32'h4);
    u_apb.check(REG_IRQ_STATUS, 32'h0, 32'h4);
    if (!u_mem.idle()) tb_error("tb", $sformatf("flush %0d done with AXI transactions outstanding", index));
    if (u_mem.axi_log != 0) $fdisplay(u_mem.axi_log, "F %0d", cycle);
    u_mem.dump($sformatf("%s/dump_%0d.txt", test_dir, index));
    report_probe();
    u_apb.read(REG_STATUS, data);
    if (!data[0]) tb_error("tb", $sformatf("flush %0d: STATUS.IDLE clear after the flush", index));
  endtask

  typedef struct {
    int unsigned             cause;
    logic [TILE_COORD_W-1:0] tile_x;
    logic [TILE_COORD_W-1:0] tile_y;
    logic [ADDR_W-1:0]       low;
    logic [ADDR_W-1:0]       high;
    bit                      optional;
    bit                      matched;
    bit                      once;
    bit                      zero;
    bit                      named;
    int unsigned             surface;
    int unsigned             draw_idx;
  } fault_expect_t;

  fault_expect_t fault_expect[$];

  // A record matches an expectation by cause, tile and address range, and by surface and draw
  // index where the expectation names them. A zero range takes any address unless zero is set.
  function automatic bit fault_matches(input fault_expect_t expect_fault, input logic [31:0] info,
                                       input logic [31:0] tile, input logic [ADDR_W-1:0] addr);
    if (info[3:0] != expect_fault.cause[3:0]) return 1'b0;
    if (expect_fault.tile_x != '1 && (tile[11:0] != expect_fault.tile_x || tile[27:16] != expect_fault.tile_y)) begin
      return 1'b0;
    end
    if (expect_fault.zero && addr != '0) return 1'b0;
    if (expect_fault.high != '0 && (addr < expect_fault.low || addr > expect_fault.high)) return 1'b0;
    if (expect_fault.named && (32'(info[5:4]) != expect_fault.surface || 32'(info[9:6]) != expect_fault.draw_idx)) begin
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // Every logged record must match an expected fault, and every expected fault must appear. An
  // expectation marked once takes exactly one record, so a duplicate record is an error too.
  // Records beyond the 16 that the FIFO holds are dropped and counted, so with a drop the
  // expectations left unmatched must account for the dropped count.
  task automatic check_faults(input bit all_optional, input bit with_watchdog);
    int unsigned missing;
    int unsigned missing_optional;
    int unsigned overdue;
    logic [31:0] dropped;
    logic [31:0] count;
    logic [31:0] info;
    logic [31:0] tile;
    logic [31:0] addr_lo;
    logic [31:0] addr_hi;
    if (fault_watch) pause_polling();
    overdue = 0;
    u_apb.read(REG_FAULT_COUNT, count);
    if (count == 0 && !all_optional) tb_error("tb", "an expected fault record was not logged");
    for (int i = 0; i < int'(count); i++) begin
      logic [ADDR_W-1:0] addr;
      bit                found;
      u_apb.read(REG_FAULT_INFO, info);
      u_apb.read(REG_FAULT_TILE, tile);
      u_apb.read(REG_FAULT_ADDR_LO, addr_lo);
      u_apb.read(REG_FAULT_ADDR_HI, addr_hi);
      u_apb.write(REG_FAULT_POP, 32'h1);
      addr  = {addr_hi[7:0], addr_lo};
      found = 1'b0;
      time_record(i, 32'(info[3:0]), addr, tile);
      if (info[3:0] == FAULT_WATCHDOG) overdue++;
      foreach (fault_expect[k]) begin
        if (!found && fault_expect[k].once && !fault_expect[k].matched
            && fault_matches(fault_expect[k], info, tile, addr)) begin
          fault_expect[k].matched = 1'b1;
          found = 1'b1;
        end
      end
      if (!found) begin
        foreach (fault_expect[k]) begin
          if (!fault_expect[k].once && fault_matches(fault_expect[k], info, tile, addr)) begin
            fault_expect[k].matched = 1'b1;
            found = 1'b1;
          end
        end
      end
      if (!info[31] || !found) begin
        tb_error("tb", $sformatf(
                 "unexpected fault record: info %08x tile %08x address %010x", info, tile, addr));
      end
    end
    missing = 0;
    missing_optional = 0;
    foreach (fault_expect[k]) begin
      if (!fault_expect[k].matched && fault_expect[k].optional) missing_optional++;
      else if (!fault_expect[k].matched) missing++;
    end
    u_apb.read(REG_FAULT_OVERFLOW, dropped);
    if (!with_watchdog && dropped != 0) begin
      u_apb.check(REG_IRQ_STATUS, 32'h21, 32'h21);
      if (count != 16) tb_error("tb", $sformatf("%0d records dropped with %0d in the FIFO", dropped, count));
      if (dropped < missing || dropped > missing + missing_optional) begin
        tb_error("tb", $sformatf("%0d records dropped, but %0d expected records (and %0d optional) are missing",
                                 dropped, missing, missing_optional));
      end
      $display("MEASURE fault_records_dropped %0d, FIFO full with %0d, expected records missing %0d", dropped,
               count, missing);
    end else begin
      if (!with_watchdog) u_apb.check(REG_IRQ_STATUS, 32'h0, 32'h20);
      foreach (fault_expect[k]) begin
        if (!fault_expect[k].matched && !fault_expect[k].optional) begin
          tb_error("tb", $sformatf(
                   "no fault record with cause %0d for tile %0d,%0d%s",
                   fault_expect[k].cause,
                   fault_expect[k].tile_x,
                   fault_expect[k].tile_y,
                   fault_expect[k].named ? $sformatf(" surface %0d draw %0d", fault_expect[k].surface,
                                                     fault_expect[k].draw_idx) : ""
                   ));
        end
      end
    end
    fault_expect.delete();
    if (with_watchdog) begin
      if (overdue + dropped < u_shader.overdue_min || overdue > u_shader.overdue_max) begin
        tb_error("tb", $sformatf("%0d watchdog records (%0d records dropped), expected %0d to %0d", overdue,
                                 dropped, u_shader.overdue_min, u_shader.overdue_max));
      end
      if (u_shader.overdue_min != 0) u_apb.check(REG_IRQ_STATUS, 32'h10, 32'h10);
      u_apb.write(REG_IRQ_STATUS, 32'h10);
      u_shader.overdue_min = 0;
      u_shader.overdue_max = 0;
    end
    if (fault_watch) begin
      $display("MEASURE fault_records %0d timed against their detection, longest at most %0d cycles (bound %0d)",
               timed_records, worst_delay, FAULT_BOUND);
      resume_polling();
    end
    if (count != 0) u_apb.check(REG_IRQ_STATUS, 32'h1, 32'h1);
    u_apb.write(REG_IRQ_STATUS, 32'h21);
    u_apb.write(REG_FAULT_OVERFLOW, 32'h0);
    u_apb.check(REG_FAULT_COUNT, 32'h0, 32'h1F);
    u_apb.check(REG_STATUS, 32'h0, 32'h8);
  endtask

  // A register, or the sum of two, within the range the model allows; a label prints it as a figure
  task automatic check_range(input logic [APB_ADDR_W-1:0] addr, input logic [APB_ADDR_W-1:0] second,
                             input logic [31:0] low, input logic [31:0] high, input string label);
    logic [31:0] value;
    logic [31:0] other;
    u_apb.read(addr, value);
    if (second != '1) begin
      u_apb.read(second, other);
      value += other;
    end
    if (value < low || value > high) begin
      tb_error("tb", $sformatf("register %03x%s reads %0d, expected %0d to %0d", addr,
                               (second != '1) ? $sformatf(" plus %03x", second) : "", value, low, high));
    end
    if (label != "-") $display("MEASURE %s %0d of at most %0d, at least %0d", label, value, high, low);
  endtask

  // Overdue quads each leave one record, in the FIFO or counted as dropped
  task automatic check_watchdog();
    logic [31:0] count;
    logic [31:0] dropped;
    logic [31:0] info;
    if (fault_watch) pause_polling();
    u_apb.read(REG_FAULT_COUNT, count);
    u_apb.read(REG_FAULT_OVERFLOW, dropped);
    if (count + dropped < u_shader.overdue_min || count + dropped > u_shader.overdue_max) begin
      tb_error("tb", $sformatf(
               "%0d watchdog records (%0d dropped), expected %0d to %0d",
               count + dropped,
               dropped,
               u_shader.overdue_min,
               u_shader.overdue_max
               ));
    end
    for (int i = 0; i < int'(count); i++) begin
      u_apb.read(REG_FAULT_INFO, info);
      if (info[3:0] != FAULT_WATCHDOG || !info[31]) begin
        tb_error("tb", $sformatf("fault record %08x is not a watchdog record", info));
      end
      u_apb.write(REG_FAULT_POP, 32'h1);
    end
    if (u_shader.overdue_min != 0) u_apb.check(REG_IRQ_STATUS, 32'h10, 32'h10);
    u_apb.write(REG_IRQ_STATUS, 32'h31);
    u_apb.write(REG_FAULT_OVERFLOW, 32'h0);
    u_shader.overdue_min = 0;
    u_shader.overdue_max = 0;
    if (fault_watch) resume_polling();
  endtask

  task automatic do_measure_stop(input int unsigned count);
    longint unsigned seen;
    longint unsigned span;
    wait_raster_empty();
    wait_reported(count, "measure");
    poll(REG_STATUS, 32'h1, 32'h1, seen);
    settle_reported(count);
    measuring = 1'b0;
    if (!measure_started) begin
      tb_error("tb", "measure window saw no tile packet");
      return;
    end
    span = seen - measure_first_accept + 1;
    $display("MEASURE samples %0d cycles %0d samples_per_clock %0.2f (last color output at +%0d)",
             measure_samples, span, real'(measure_samples) / real'(span),
             (last_cbe_cycle > measure_first_accept) ? last_cbe_cycle - measure_first_accept : 0);
  endtask

  // Reset in mid-traffic, then a transfer on the raster, shader return and APB ports in the first
  // cycle after internal reset; the return names no outstanding tag, so it is logged as a bad return
  task automatic do_reset(input int unsigned delay, input logic [31:0] fence_value);
    wz_raster_pkt_t  fence;
    longint unsigned accepted_before;
    wait_cycles(delay);
    if (fault_watch) pause_polling();
    @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);

    // An abort cut by this reset stays in force until the reset is applied, so a report made
    // before this edge may still be an aborted one
    u_cbe.abort_window = 1'b0;
    @(posedge clk);
    u_raster.flush();
    segment_tags = u_raster.tags_accepted;
    issued.delete();
    u_cbe.next_segment();
    log_order("S", 0);
    if (u_mem.axi_log != 0) $fdisplay(u_mem.axi_log, "S %0d", cycle);
    u_mem.load(mem_path);
    fence = '0;
    fence.is_event = 1'b1;
    fence.event_pkt.code = EVT_FENCE;
    fence.event_pkt.arg = fence_value;
    u_raster.push(fence);
    u_raster.hold_in_reset = 1'b1;
    u_shader.force_ready = 1'b1;
    u_cbe.force_ready = 1'b1;
    wait_cycles(reset_hold);
    accepted_before = u_raster.accepted;
    rst_n <= 1'b1;

    // The shader model clears its queue while it still sees reset at this edge, so the
    // return is pushed half a cycle later, still ahead of the internal reset release
    @(negedge clk);
    u_shader.push_bad_return();
    wait_cycles(2);

    // the APB setup phase, the held packet and the return all meet the first cycle after internal reset
    u_apb.check(REG_ID, BLOCK_ID, 32'hFFFF_FFFF);
    wait_cycles(2);
    if (!first_raster_accepted) begin
      tb_error("tb", "packet offered in the first cycle after reset was not accepted in that cycle");
    end
    if (!first_return_accepted) begin
      tb_error("tb", "shader return offered in the first cycle after reset was not accepted in that cycle");
    end
    if (u_raster.accepted == accepted_before) tb_error("tb", "packet offered during reset still waits");
    u_raster.hold_in_reset = 1'b0;
    u_shader.force_ready = 1'b0;
    u_cbe.force_ready = 1'b0;
    if (fault_watch) resume_polling();
  endtask

  // A fast clear holds every later packet at the port until its tile states are written, so a
  // clear that was the last packet taken, with the next packet still waiting, is outstanding
  bit last_taken_clear;

  always @(posedge clk) begin
    if (!rst_n) last_taken_clear <= 1'b0;
    else if (rast_pkt_valid && rast_pkt_ready) begin
      last_taken_clear <= rast_pkt.is_event && rast_pkt.event_pkt.code == EVT_FAST_CLEAR;
    end
  end

  int unsigned abort_on_fill = 0;

  function automatic bit clear_holds_port();
    return last_taken_clear && rast_pkt_valid && !rast_pkt_ready;
  endfunction

  // Reads outstanding on an ID range (depth 0 to 31, tile table 32 to 47, HiZ 48 to 63)
  function automatic bit reads_open(input int low, input int high);
    for (int id = low; id <= high; id++) begin
      if (u_mem.reads[id].size() != 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Packet accepted in the first cycle in which the abort reports done
  bit              abort_access_armed;
  longint unsigned abort_access_irq_cycle;
  longint unsigned abort_access_accept_cycle;
  bit              abort_access_irq_seen;
  bit              abort_access_accepted;

  always @(posedge clk) begin
    if (abort_access_armed) begin
      if (irq && !abort_access_irq_seen) begin
        abort_access_irq_seen  <= 1'b1;
        abort_access_irq_cycle <= cycle;
      end
      if (rast_pkt_valid && rast_pkt_ready && !abort_access_accepted) begin
        abort_access_accepted     <= 1'b1;
        abort_access_accept_cycle <= cycle;
      end
    end
  end

  // Abort in mid-traffic: the idle bound of the specification, the ports in the first cycle after
  // idle, and no AXI transaction left open or started before the next packet is accepted. With a
  // reset delay the block is reset while the abort runs. With access set, a packet with no covered
  // sample waits at the held port and must be taken in the first cycle that reports the abort done.
  task automatic do_abort(input bit discard, input bit invalidate, input int unsigned delay,
                          input int unsigned reset_after, input logic [31:0] fence_value, input bit access,
                          input int dirty_lines);
    logic            [31:0] enable;
    logic            [31:0] status;
    longint unsigned        start;
    longint unsigned        done;
    longint unsigned        bound;
    longint unsigned        last_event;
    longint unsigned        accepted_before;
    int unsigned            depth_lines;
    longint unsigned        ttab_lines_before;
    longint unsigned        ttab_lines;
    longint unsigned        rounds;
    bit                     held_by_event;
    longint unsigned        held_cycles;
    wait_cycles(delay);

    // With abort_on_fill the CTRL write waits for a tile-table line fill, so that one is outstanding
    if (abort_on_fill != 0) begin
      longint unsigned waited;
      waited = 0;
      while (!reads_open(32, 47) && waited < longint'(stall_limit)) begin
        @(posedge clk);
        waited++;
      end
      if (!reads_open(32, 47)) tb_error("tb", "no tile-table line fill outstanding before the abort");
    end

    u_apb.read(REG_IRQ_ENABLE, enable);
    u_apb.write(REG_IRQ_ENABLE, 32'h8);
    u_apb.check(REG_IRQ_STATUS, 32'h0, 32'h8);
    abort_last_return = 0;
    abort_last_fill   = 0;
    abort_depth_beats = 0;
    abort_encoded_lines = 0;
    abort_encoded_tiles = 0;
    abort_hiz_beats   = 0;
    abort_ttab_beats  = 0;
    abort_ring        = ring_entries();
    ttab_lines_before = u_mem.ttab_lines_written;
    write_latency_max = 0;
    abort_tracking    = 1'b1;
    u_cbe.abort_window = discard;

    // No new packet is offered until the checks are done. A packet already on the wire stays there,
    // and it may be accepted in the cycle the abort ends, which ends the quiet window below.
    u_raster.paused = 1'b1;
    u_apb.write(REG_CTRL, {28'd0, invalidate, discard, 2'b10});
    start = cycle;
    accepted_before = u_raster.accepted;
    $display("COVER abort_with_reads %0d abort_with_writes %0d abort_with_returns %0d",
             u_mem.reads_outstanding != 0, u_mem.writes_outstanding != 0, issued_not_returned() != 0);
    $display("COVER abort_with_depth_fill %0d abort_with_ttab_fill %0d abort_with_hiz_fill %0d",
             reads_open(0, 31), reads_open(32, 47), reads_open(48, 63));
    $display("COVER abort_with_clear %0d", clear_holds_port());

    // packets not yet offered are dropped in discard mode, and held at the port in drain mode
    if (discard) u_raster.flush();

    if (reset_after != 0) begin
      wait_cycles(reset_after);
      if (irq) tb_error("tb", $sformatf("abort done within %0d cycles, before the reset", reset_after));
      abort_tracking = 1'b0;
      u_raster.paused = 1'b0;
      do_reset(0, fence_value);
      u_apb.check(REG_CTRL, 32'h0, 32'hF);
      u_apb.check(REG_IRQ_STATUS, 32'h0, 32'h8);
      return;
    end

    if (access) begin
      wz_raster_pkt_t empty;
      while (rast_pkt_ready && !irq) @(posedge clk);
      empty = '0;
      abort_access_irq_seen = 1'b0;
      abort_access_accepted = 1'b0;
      abort_access_armed = 1'b1;
      u_raster.offer_alone(empty);
      accepted_before++;
    end

    while (!irq && cycle - start < longint'(4 * stall_limit)) @(posedge clk);
    done = cycle;
    abort_quiet_accepted = accepted_before;
    abort_quiet_end = done + 200;
    abort_quiet = irq;
    if (!rast_pkt_ready || !shd_return_ready) begin
      tb_error("tb", $sformatf("abort done but ready is low: raster %b shader return %b", rast_pkt_ready,
                               shd_return_ready));
    end

    // A commit or fast clear left on the wire and taken as the abort ends holds the port on its own
    held_by_event = rast_pkt_valid && rast_pkt_ready && rast_pkt.is_event &&
        (rast_pkt.event_pkt.code == EVT_DRAW_COMMIT || rast_pkt.event_pkt.code == EVT_SURF_COMMIT ||
         rast_pkt.event_pkt.code == EVT_FAST_CLEAR);
    @(posedge clk);
    if (held_by_event) begin
      held_cycles = 0;
      while (!rast_pkt_ready && held_cycles < longint'(stall_limit)) begin
        @(posedge clk);
        held_cycles++;
      end
      if (!rast_pkt_ready) begin
        tb_error("tb", $sformatf("port still held %0d cycles after a commit taken as the abort ended", held_cycles));
      end else begin
        tb_note("tb", $sformatf("commit taken as the abort ended held the port for %0d cycles", held_cycles));
      end
    end
    if (!rast_pkt_ready || !shd_return_ready) begin
      tb_error("tb", $sformatf("first cycle after the abort: raster ready %b shader return ready %b",
                               rast_pkt_ready, shd_return_ready));
    end
    abort_tracking = 1'b0;
    if (access) begin
      wait_cycles(2);
      abort_access_armed = 1'b0;
      u_raster.restore_held();
      if (!abort_access_accepted || !abort_access_irq_seen) begin
        tb_error("tb", "the packet held at the port during the abort was not taken");
      end else if (abort_access_accept_cycle != abort_access_irq_cycle) begin
        tb_error("tb", $sformatf("packet held during the abort taken at cycle %0d, done reported at cycle %0d",
                                 abort_access_accept_cycle, abort_access_irq_cycle));
      end else begin
        tb_note("tb", "packet held during the abort taken in the first cycle that reports done");
      end
    end
    if (!irq) begin
      tb_error("tb", $sformatf("abort not done after %0d cycles: %s", done - start, state_summary()));
      u_raster.paused = 1'b0;
      return;
    end
    if (!u_mem.idle()) tb_error("tb", "abort done with AXI transactions outstanding");
    if (u_mem.axi_log != 0) $fdisplay(u_mem.axi_log, "A %0d", cycle);
    u_apb.read(REG_STATUS, status);
    if (u_raster.accepted == accepted_before && status[2:0] != 3'b001) begin
      tb_error("tb", $sformatf("STATUS %08x after the abort, expected IDLE alone", status));
    end else if (status[2:1] != 2'b00) begin
      tb_error("tb", $sformatf("STATUS %08x after the abort, expected no command running", status));
    end
    u_apb.check(REG_CTRL, {28'd0, invalidate, discard, 2'b00}, 32'hF);
    u_apb.check(REG_IRQ_STATUS, 32'h8, 32'h8);

    // T_idle <= max(T_R, T_F) + N_p + N_q + 4*N_depth + N_t + 2*L_t + W_t + N_hiz + N_ttab + L_w
    //           + R*(L_w + 32) + 64,
    // R = ceil(N_hiz/12) + ceil(N_ttab/12) + 1, from the CTRL write. N_p + N_q is the bound on
    // untagged packets and ring entries at the last return or fill. N_depth and N_t are the raw lines and the count of the depth tiles that the
    // write-back engine took after the CTRL write, L_t the raw lines of the largest tile, and the
    // HiZ and tile-table counts are the lines written back (a HiZ line one beat, a tile-table line
    // one strobe half).
    last_event = abort_last_return > abort_last_fill ? abort_last_return : abort_last_fill;
    last_event = last_event > start ? last_event - start : 0;
    depth_lines = abort_encoded_lines;
    if (dirty_lines >= 0) begin
      $display("MEASURE abort_depth_lines %0d dirty in the model, %0d taken by the write-back engine", dirty_lines,
               depth_lines);
    end
    ttab_lines = u_mem.ttab_lines_written - ttab_lines_before;
    rounds = (longint'(abort_hiz_beats) + 11) / 12 + (ttab_lines + 11) / 12 + 1;
    bound = last_event + abort_ring + 4 * longint'(depth_lines) + longint'(abort_encoded_tiles) +
        2 * 5 * longint'(MSAA_MAX) + TTAB_LINES
        + longint'(abort_hiz_beats) + ttab_lines + write_latency_max + rounds * (write_latency_max + 32) + 64;
    $display("MEASURE abort_idle %0d cycles, bound %0d (last return or fill %0d, ring entries %0d, depth tiles %0d of %0d lines, depth beats written %0d, HiZ %0d, tile table %0d, write latency %0d)",
             done - start, bound, last_event, abort_ring, abort_encoded_tiles, depth_lines, abort_depth_beats,
             abort_hiz_beats, ttab_lines, write_latency_max);
    if (done - start > bound) begin
      tb_error("tb", $sformatf("abort reached idle after %0d cycles, beyond the bound %0d", done - start, bound));
    end

    while (abort_quiet) @(posedge clk);
    u_apb.write(REG_IRQ_STATUS, 32'h8);
    u_apb.write(REG_IRQ_ENABLE, enable);
    u_raster.paused = 1'b0;
  endtask

  // Nothing new on AXI from the end of an abort until the next packet is accepted
  bit              abort_quiet;
  longint unsigned abort_quiet_accepted;
  longint unsigned abort_quiet_end;

  always @(posedge clk) begin
    if (abort_quiet) begin
      if (u_raster.accepted != abort_quiet_accepted || cycle > abort_quiet_end) begin
        abort_quiet <= 1'b0;
      end else if (m_axi_arvalid || m_axi_awvalid || m_axi_wvalid) begin
        tb_error("tb", "AXI request after the abort reached idle, before any packet was accepted");
        abort_quiet <= 1'b0;
      end
    end
  end

  // Busy cycles: cleared while idle, then at least the cycles with a quad at the shader and at most
  // the cycles elapsed, and unchanged while idle
  longint unsigned busy_start;
  longint unsigned busy_floor;
  bit              busy_window;

  always @(posedge clk) if (busy_window && issued.size() != 0) busy_floor <= busy_floor + 1;

  task automatic do_busy(input bit stop);
    logic [31:0] value;
    logic [31:0] again;
    if (!stop) begin
      u_apb.write(REG_CNT_BASE + 12'(4 * CNT_BUSY_CYCLES), 32'h0);
      busy_start  = cycle;
      busy_floor  = 0;
      busy_window = 1'b1;
      return;
    end
    busy_window = 1'b0;
    u_apb.read(REG_CNT_BASE + 12'(4 * CNT_BUSY_CYCLES), value);
    if (longint'(value) < busy_floor || longint'(value) > cycle - busy_start) begin
      tb_error("tb", $sformatf("BUSY_CYCLES %0d, expected %0d to %0d", value, busy_floor, cycle - busy_start));
    end
    wait_cycles(200);
    u_apb.read(REG_CNT_BASE + 12'(4 * CNT_BUSY_CYCLES), again);
    if (again != value) tb_error("tb", $sformatf("BUSY_CYCLES moved from %0d to %0d while idle", value, again));
    $display("MEASURE busy_cycles %0d (at least %0d, window %0d)", value, busy_floor, cycle - busy_start);
  endtask

  // More fault records than the FIFO holds: 16 kept, the rest counted as dropped
  task automatic check_overflow(input int unsigned total, input int unsigned cause);
    logic [31:0] info;
    if (fault_watch) pause_polling();
    u_apb.check(REG_FAULT_COUNT, 32'd16, 32'h1F);
    u_apb.check(REG_FAULT_OVERFLOW, 32'(total - 16), 32'hFFFF_FFFF);
    u_apb.check(REG_IRQ_STATUS, 32'h21, 32'h21);
    u_apb.check(REG_STATUS, 32'h0000_1008, 32'h0000_FF08);
    for (int i = 0; i < 16; i++) begin
      u_apb.read(REG_FAULT_INFO, info);
      if (info[3:0] != 4'(cause) || !info[31]) tb_error("tb", $sformatf("fault record %08x, expected cause %0d",
                                                                      info, cause));
      u_apb.write(REG_FAULT_POP, 32'h1);
    end
    u_apb.check(REG_FAULT_COUNT, 32'h0, 32'h1F);
    u_apb.write(REG_IRQ_STATUS, 32'h21);
    u_apb.write(REG_FAULT_OVERFLOW, 32'h0);
    u_apb.check(REG_FAULT_OVERFLOW, 32'h0, 32'hFFFF_FFFF);
    if (fault_watch) resume_polling();
  endtask

  function automatic wz_raster_pkt_t tile_packet(input string line, output int unsigned expected_quads);
    wz_raster_pkt_t                  packet;
    logic           [          11:0] tile_x;
    logic           [          11:0] tile_y;
    logic           [           3:0] draw_idx;
    int                              back;
    logic           [TILE_COV_W-1:0] coverage;
    logic           [          35:0] plane_a;
    logic           [          31:0] plane_b;
    logic           [          31:0] plane_c;
    logic           [          32:0] z_min;
    logic           [          32:0] z_max;
    string                           kind;
    if ($sscanf(
            line,
            "%s %h %h %h %d %h %h %h %h %h %h %d",
            kind,
            tile_x,
            tile_y,
            draw_idx,
            back,
            coverage,
            plane_a,
            plane_b,
            plane_c,
            z_min,
            z_max,
            expected_quads
        ) != 12) begin
      tb_error("tb", $sformatf("unparsed packet line: %s", line));
    end
    packet                   = '0;
    packet.tile.tile_x       = tile_x;
    packet.tile.tile_y       = tile_y;
    packet.tile.draw_idx     = draw_idx;
    packet.tile.back_facing  = back[0];
    packet.tile.coverage     = coverage;
    packet.tile.plane_a      = plane_a;
    packet.tile.plane_b      = plane_b;
    packet.tile.plane_c      = plane_c;
    packet.tile.z_vertex_min = z_min;
    packet.tile.z_vertex_max = z_max;
    return packet;
  endfunction

  // The number after a key such as "surface=", or -1 where the line has no such key
  function automatic int field_value(input string line, input string key);
    int value;
    for (int i = 0; i + key.len() <= line.len(); i++) begin
      if (line.substr(i, i + key.len() - 1) == key) begin
        if ($sscanf(line.substr(i + key.len(), line.len() - 1), "%d", value) == 1) return value;
        return -1;
      end
    end
    return -1;
  endfunction

  function automatic bit line_has(input string line, input string word);
    for (int i = 0; i + word.len() <= line.len(); i++) begin
      if (line.substr(i, i + word.len() - 1) == word) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic run_commands();
    int           fd;
    string        line;
    string        kind;
    logic  [31:0] a;
    logic  [31:0] b;
    logic  [31:0] c;
    bit           next_probe;
    fd = $fopen(cmd_path, "r");
    if (fd == 0) begin
      tb_error("tb", $sformatf("cannot open %s", cmd_path));
      return;
    end
    next_probe = 1'b0;
    while ($fgets(
        line, fd
    ) > 0) begin
      if (line.len() < 1) continue;
      kind = line.substr(0, 0);
      if (trace) tb_note("cmd", line.substr(0, line.len() - 2));
      case (kind)
        "A", "B": begin
          c = 32'hF;
          void'($sscanf(line.substr(2, line.len() - 1), "%h %h %h", a, b, c));
          u_apb.write(APB_ADDR_W'(a), b, kind == "B", c[3:0]);
        end
        "V": begin
          void'($sscanf(line, "V %h", a));
          wait_raster_empty();
          u_apb.check(APB_ADDR_W'(a), 32'h0, 32'hFFFF_FFFF, 1'b1);
        end
        "C": begin
          u_apb.check(REG_CNT_BASE + 12'(4 * CNT_BYTES_READ), 32'(u_mem.bytes_read), 32'hFFFF_FFFF);
          u_apb.check(REG_CNT_BASE + 12'(4 * CNT_BYTES_WRITTEN), 32'(u_mem.bytes_written), 32'hFFFF_FFFF);
        end
        "R": begin
          void'($sscanf(line, "R %h %h %h", a, b, c));
          wait_raster_empty();
          u_apb.check(APB_ADDR_W'(a), b, c);
        end
        "T": begin
          int unsigned expected_quads;
          u_raster.push(tile_packet(line, expected_quads), next_probe);
          u_cbe.expected_so_far = expected_quads;
          next_probe = 1'b0;
        end
        "E": begin
          wz_raster_pkt_t packet;
          void'($sscanf(line, "E %d %d %h", a, b, c));
          packet                = '0;
          packet.is_event       = 1'b1;
          packet.event_pkt.code = wz_event_e'(a[2:0]);
          packet.event_pkt.flag = b[0];
          packet.event_pkt.arg  = c;
          u_raster.push(packet);
        end
        "G": begin
          longint unsigned seen;
          void'($sscanf(line, "G %h", a));
          wait_raster_empty();
          poll(REG_FENCE, 32'hFFFF_FFFF, a, seen);
        end
        "P": begin
          void'($sscanf(line, "P %d", a));
          u_raster.push_gap(a);
        end
        "I": begin
          void'($sscanf(line, "I %d", a));
          do_idle(a);
        end
        "F": begin
          c = 0;
          void'($sscanf(line, "F %d %d %d", a, b, c));
          do_flush(a, b);

          // A flush right after another must find every line clean and write nothing
          if (c != 0) begin
            $display("MEASURE flush_writes %0d AXI write bursts since the previous flush",
                     u_mem.write_bursts - flush_end_writes);
            if (u_mem.write_bursts != flush_end_writes) begin
              tb_error("tb", $sformatf("flush %0d: %0d AXI write bursts after the previous flush, expected none", a,
                                       u_mem.write_bursts - flush_end_writes));
            end
          end
          flush_end_writes = u_mem.write_bursts;
        end
        "L": begin
          probe_armed = 1'b1;
          probe_accepted = 1'b0;
          u_shader.probe_done = 1'b0;
          u_shader.force_ready = 1'b1;
          next_probe = 1'b1;
        end
        "M": begin
          if (line.substr(2, 6) == "start") begin
            measuring = 1'b1;
            measure_started = 1'b0;
            measure_samples = 0;
          end else begin
            void'($sscanf(line, "M stop %d", a));
            do_measure_stop(a);
          end
        end
        "X": begin
          c = 0;
          void'($sscanf(line, "X %d %h %d", a, b, c));
          u_shader.keep_stale = c != 0;
          do_reset(a, b);
        end
        "Z": begin
          void'($sscanf(line, "Z %d", a));
          wait_reported(a, "end");
          settle_reported(a);
          break;
        end
        "K": begin
          fault_expect_t expect_fault;
          logic [39:0] low;
          logic [39:0] high;
          int          surface;
          int          draw_idx;
          void'($sscanf(line, "K %d %h %h %h %h", a, b, c, low, high));
          surface  = field_value(line, "surface=");
          draw_idx = field_value(line, "draw=");
          expect_fault = '{
              cause: a,
              tile_x: b[11:0],
              tile_y: c[11:0],
              low: low,
              high: high,
              optional: line_has(line, " optional"),
              matched: 1'b0,
              once: line_has(line, " once"),
              zero: line_has(line, " zero"),
              named: surface >= 0 && draw_idx >= 0,
              surface: surface,
              draw_idx: draw_idx
          };
          fault_expect.push_back(expect_fault);
        end
        "J": check_faults(line_has(line, "optional"), line_has(line, "watchdog"));
        "O": begin
          void'($sscanf(line, "O %d %d", a, b));
          check_overflow(a, b);
        end
        "W": do_busy(line.substr(2, 5) == "stop");
        "Q": begin
          int unsigned reset_after;
          int unsigned access;
          int          dirty_lines;
          logic [31:0] fence_value;
          dirty_lines = -1;
          void'($sscanf(line, "Q %d %d %d %d %h %d %d", a, b, c, reset_after, fence_value, access, dirty_lines));
          do_abort(a[0], b[0], c, reset_after, fence_value, access[0], dirty_lines);
        end
        "N": begin
          logic  [31:0] low;
          logic  [31:0] high;
          string        label;
          void'($sscanf(line, "N %h %h %h %h %s", a, b, low, high, label));
          wait_raster_empty();
          check_range(APB_ADDR_W'(a), APB_ADDR_W'(b), low, high, label);
        end
        "D": begin
          void'($sscanf(line, "D %d", a));
          u_apb.write(REG_WATCHDOG, a);
          u_shader.watchdog_bound = a;
        end
        "Y": check_watchdog();
        "U": begin
          wait_raster_empty();
          u_shader.push_bad_return();
        end
        "H": begin
          u_apb.write(REG_CTRL, 32'h1);
        end
        "#": ;
        default: tb_error("tb", $sformatf("unknown command: %s", line));
      endcase
    end
    $fclose(fd);
  endtask

  wz_tb_inject u_inject (.clk(clk));

  // ===========================================================================
  // Test
  // ===========================================================================

  initial begin
    void'($value$plusargs("test_dir=%s", test_dir));
    void'($value$plusargs("test_name=%s", test_name));
    void'($value$plusargs("timeout=%d", timeout_cycles));
    void'($value$plusargs("stall_limit=%d", stall_limit));
    trace = $test$plusargs("trace");
    void'($value$plusargs("trace_ports=%d", trace_ports));
    void'($value$plusargs("seed=%d", scene_seed));
    void'($value$plusargs("fault_irq=%d", fault_irq_limit));
    void'($value$plusargs("abort_on_fill=%d", abort_on_fill));
    quads_in_flight = QUADS_IN_FLIGHT;
    ring_size = 2 * QUADS_IN_FLIGHT;
    $display("RING %0d", ring_size);
    cmd_path = {test_dir, "/cmd.txt"};
    mem_path = {test_dir, "/mem_init.txt"};
    load_programs({test_dir, "/programs.txt"});
    order_log = $fopen({test_dir, "/order.txt"}, "w");
    if ($test$plusargs("axi_log")) u_mem.axi_log = $fopen({test_dir, "/axi.txt"}, "w");
    u_cbe.load({test_dir, "/expect.txt"});
    u_mem.load(mem_path);
    u_mem.load_errors({test_dir, "/errors.txt"});
    // a falling edge before the first clock applies every asynchronous reset
    #0.2 rst_n = 1'b0;
    wait_cycles(reset_hold);
    rst_n <= 1'b1;
    wait_cycles(3);
    u_apb.check(REG_ID, BLOCK_ID, 32'hFFFF_FFFF);
    u_apb.check(REG_BUILD, build_word(), 32'h000F_FFFF);
    if (fault_irq_limit != 0) u_apb.write(REG_IRQ_ENABLE, 32'h1);
    fault_watch = $test$plusargs("fault_watch");
    if (fault_watch) begin
      fork
        poll_faults();
      join_none
    end
    run_commands();
    u_inject.check_finished();
    if (issued.size() != 0) begin
      tb_error("tb", $sformatf("%0d quads issued to the shader were never reported", issued.size()));
    end
    $display(
        "STATS cycles %0d packets %0d quads_issued %0d quads_reported %0d axi_read_bursts %0d axi_write_bursts %0d",
        cycle, u_raster.accepted, u_shader.quads_issued, u_cbe.received, u_mem.read_bursts,
        u_mem.write_bursts);
    $display("TRAFFIC depth_read_bytes %0d depth_write_bytes %0d", 32 * u_mem.depth_read_beats,
             32 * u_mem.depth_write_beats);
    $display(
        "COVER raster_stall %0d issue_pair %0d issue_stall %0d return_lane1_only %0d cbe_pair %0d cbe_stall %0d",
        u_raster.stall_cycles, u_shader.cover_issue_pairs, u_shader.cover_issue_stalls,
        u_shader.cover_return_lane1, u_cbe.cover_pairs, u_cbe.cover_stalls);
    $display(
        "COVER cbe_poisoned %0d axi_read_reorder %0d axi_read_interleave %0d axi_w_before_aw %0d axi_read_error %0d axi_write_error %0d",
        u_cbe.cover_poisoned, u_mem.cover_reorder, u_mem.cover_interleave, u_mem.cover_w_before_aw,
        u_mem.read_errors_sent, u_mem.write_errors_sent);
    $fclose(order_log);
    order_log = 0;
    if (u_mem.axi_log != 0) $fclose(u_mem.axi_log);
    if (error_count == 0) $display("TEST %s PASS", test_name);
    else $display("TEST %s FAIL (%0d errors)", test_name, error_count);
    $finish;
  end

  // Progress watchdog: a handshake on some port at least every stall_limit cycles while work is pending
  int unsigned     stall_limit = 20000;
  longint unsigned last_progress;

  always @(posedge clk) begin
    if (!rst_n || (rast_pkt_valid && rast_pkt_ready) || (shd_issue_valid && shd_issue_ready)
        || (shd_return_valid && shd_return_ready) || (cbe_valid && cbe_ready) || (m_axi_arvalid && m_axi_arready)
        || (m_axi_rvalid && m_axi_rready) || (m_axi_awvalid && m_axi_awready) || (m_axi_wvalid && m_axi_wready)
        || (m_axi_bvalid && m_axi_bready) || (apb_psel && apb_penable && apb_pready)
        || (u_raster.empty() && (u_cbe.segment_count() >= u_cbe.expected_so_far
                                 || u_cbe.only_optional_left(u_cbe.expected_so_far)))
        ) begin
      last_progress <= cycle;
    end else if (cycle - last_progress > longint'(stall_limit)) begin
      tb_error("tb", $sformatf("no progress for %0d cycles: %s", stall_limit, state_summary()));
      $display("TEST %s FAIL (%0d errors)", test_name, error_count);
      $finish;
    end
  end

  // Order-ring entries and untagged packets together at most: tags of the packets accepted in this
  // segment, as if none were culled, less the quads already reported, which retired one tag each.
  // An untagged packet counts at least one tag.
  function automatic longint unsigned ring_entries();
    longint unsigned tags;
    tags = u_raster.tags_accepted - segment_tags;
    tags = (tags > longint'(u_cbe.segment_count())) ? tags - longint'(u_cbe.segment_count()) : 0;
    return tags;
  endfunction

  function automatic int unsigned issued_not_returned();
    int unsigned count;
    count = 0;
    foreach (issued[tag]) count += int'(!issued[tag].returned);
    return count;
  endfunction

  function automatic string state_summary();
    return $sformatf(
        {
          "raster queue %0d valid %b ready %b, %0d packets accepted, %0d quads issued and not",
          " reported (%0d not returned), %0d of %0d reported, AXI reads %0d writes %0d outstanding"
        },
        u_raster.queue.size(),
        rast_pkt_valid,
        rast_pkt_ready,
        u_raster.accepted,
        issued.size(),
        issued_not_returned(),
        u_cbe.segment_count(),
        u_cbe.segment_total(),
        u_mem.reads_outstanding,
        u_mem.writes_outstanding
    );
  endfunction

  // Cycle watchdog
  always @(posedge clk) begin
    if (cycle == timeout_cycles) begin
      tb_error("tb", $sformatf(
               "watchdog: test still running after %0d cycles: %s", timeout_cycles, state_summary()));
      $display("TEST %s FAIL (%0d errors)", test_name, error_count);
      $finish;
    end
  end

endmodule
