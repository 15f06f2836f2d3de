// =============================================================================
// wz_ttab_write.sv : Tile-table write-backs, flush walk, fast clear and faults
// =============================================================================

module wz_ttab_write
  import wz_pkg::*;
  import wz_ttab_pkg::*;
(
    input  logic                                                    clk,
    input  logic                                                    rst_n,
    input  wz_surface_t      [      SURFACES-1:0]                   front_all_surface,
    input  ttab_line_state_e [    TTAB_LINES-1:0]                   line_state_q,
    input  logic             [    TTAB_LINES-1:0][  SURF_IDX_W-1:0] line_surface_q,
    input  logic             [    TTAB_LINES-1:0][TTAB_BLOCK_W-1:0] line_block_q,
    input  logic             [    TTAB_LINES-1:0]                   line_dirty_q,
    input  logic                                                    ctrl_ttab_flush_req,
    output logic                                                    ttab_ctrl_flush_done,
    input  logic                                                    front_ttab_surf_inval_valid,
    input  logic             [    SURF_IDX_W-1:0]                   front_ttab_surf_inval_idx,
    output logic                                                    ttab_front_surf_inval_done,
    input  logic                                                    start_evict,
    input  logic             [   TTAB_LINE_W-1:0]                   victim_line,
    input  logic                                                    pipe_drained,
    output logic                                                    job_ready,
    output logic                                                    intake_hold,
    output logic                                                    walk_hold,
    output logic                                                    freeze,
    output logic                                                    walk_job,
    output logic                                                    walk_drop,
    output logic             [   TTAB_LINE_W-1:0]                   walk_line_q,
    output logic                                                    partner_job,
    output logic             [   TTAB_LINE_W-1:0]                   partner_line_q,
    output logic                                                    wb_ram_read,
    output logic             [   TTAB_LINE_W-1:0]                   wb_ram_addr,
    input  logic             [TTAB_LINE_BITS-1:0]                   ram_rdata,
    output logic                                                    wb_done_valid,
    output logic             [   TTAB_LINE_W-1:0]                   wb_done_line,
    output logic                                                    wb_done_evict,
    output logic                                                    wb_done_error,
    output logic                                                    wb_corrected,
    input  logic             [   TTAB_MISSES-1:0]                   miss_evicting,
    input  logic                                                    front_ttab_clear_valid,
    output logic                                                    ttab_front_clear_ready,
    input  wz_clear_cmd_t                                           front_ttab_clear,
    output logic                                                    ttab_front_clear_done,
    output logic                                                    clear_req_valid,
    input  logic                                                    clear_req_ready,
    output ttab_request_t                                           clear_req,
    input  logic                                                    clear_written,
    input  logic                                                    raw_job_valid,
    output logic                                                    raw_job_ready,
    input  ttab_raw_job_t                                           raw_job,
    input  logic             [               1:0]                   raw_count,
    output logic                                                    ttab_mem_wr_valid,
    input  logic                                                    mem_ttab_wr_ready,
    output wz_mem_req_t                                             ttab_mem_wr_req,
    output logic                                                    ttab_mem_wdata_valid,
    input  logic                                                    mem_ttab_wdata_ready,
    output wz_mem_wdata_t                                           ttab_mem_wdata,
    input  logic                                                    mem_ttab_wresp_valid,
    input  wz_mem_wresp_t                                           mem_ttab_wresp,
    input  logic                                                    access_fault_valid,
    output logic                                                    access_fault_ready,
    input  ttab_fault_t                                             access_fault,
    output logic                                                    ttab_ctrl_fault_valid,
    input  logic                                                    ctrl_ttab_fault_ready,
    output wz_fault_rec_t                                           ttab_ctrl_fault,
    output logic                                                    ttab_hiz_poison_valid,
    input  logic                                                    hiz_ttab_poison_ready,
    output wz_hiz_poison_t                                          ttab_hiz_poison,
    output logic                                                    wb_done_force,
    output logic                                                    write_idle
);

  logic            job_valid;
  logic      [2:0] job_count;
  logic            job_out_valid;
  logic            job_out_ready;
  ttab_job_t       job_out;
  logic            walk_idle;
  logic            wb_idle;

  // ===========================================================================
  // Write-backs, flush and invalidate walk
  // ===========================================================================

  wz_ttab_walk u_walk (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .line_state_q               (line_state_q),
      .line_surface_q             (line_surface_q),
      .line_block_q               (line_block_q),
      .line_dirty_q               (line_dirty_q),
      .ctrl_ttab_flush_req        (ctrl_ttab_flush_req),
      .ttab_ctrl_flush_done       (ttab_ctrl_flush_done),
      .front_ttab_surf_inval_valid(front_ttab_surf_inval_valid),
      .front_ttab_surf_inval_idx  (front_ttab_surf_inval_idx),
      .ttab_front_surf_inval_done (ttab_front_surf_inval_done),
      .start_evict                (start_evict),
      .victim_line                (victim_line),
      .pipe_drained               (pipe_drained),
      .wb_idle                    (wb_idle),
      .wb_done_valid              (wb_done_valid),
      .wb_done_force              (wb_done_force),
      .wb_done_error              (wb_done_error),
      .job_ready                  (job_ready),
      .job_valid                  (job_valid),
      .job_count                  (job_count),
      .job_out_valid              (job_out_valid),
      .job_out_ready              (job_out_ready),
      .job_out                    (job_out),
      .intake_hold                (intake_hold),
      .walk_hold                  (walk_hold),
      .freeze                     (freeze),
      .walk_job                   (walk_job),
      .walk_drop                  (walk_drop),
      .walk_line_q                (walk_line_q),
      .partner_job                (partner_job),
      .partner_line_q             (partner_line_q),
      .walk_idle                  (walk_idle)
  );

  logic          wb_mem_wr_valid;
  logic          wb_mem_wr_ready;
  wz_mem_req_t   wb_mem_wr_req;
  logic          wb_mem_wdata_valid;
  logic          wb_mem_wdata_ready;
  wz_mem_wdata_t wb_mem_wdata;
  logic          wb_fault_valid;
  logic          wb_fault_ready;
  wz_fault_rec_t wb_fault;
  logic          resp_raw;

  assign resp_raw = (mem_ttab_wresp.id >= AXI_ID_W'(TTAB_RAW_ID_BASE));

  wz_ttab_wb #(
      .LINES    (TTAB_LINES),
      .LINE_BITS(TTAB_LINE_BITS)
  ) u_wb (
      .clk                 (clk),
      .rst_n               (rst_n),
      .front_all_surface   (front_all_surface),
      .wb_job_valid        (job_out_valid),
      .wb_job_ready        (job_out_ready),
      .wb_job_way          (job_out.line),
      .wb_job_evict        (job_out.evict),
      .wb_job_force        (job_out.force_drop),
      .wb_job_surface      (job_out.surface),
      .wb_job_block        (job_out.block),
      .wb_ram_read         (wb_ram_read),
      .wb_ram_addr         (wb_ram_addr),
      .wb_ram_rdata        (ram_rdata),
      .ttab_mem_wr_valid   (wb_mem_wr_valid),
      .mem_ttab_wr_ready   (wb_mem_wr_ready),
      .ttab_mem_wr_req     (wb_mem_wr_req),
      .ttab_mem_wdata_valid(wb_mem_wdata_valid),
      .mem_ttab_wdata_ready(wb_mem_wdata_ready),
      .ttab_mem_wdata      (wb_mem_wdata),
      .mem_ttab_wresp_valid(mem_ttab_wresp_valid && !resp_raw),
      .mem_ttab_wresp      (mem_ttab_wresp),
      .wb_done_valid       (wb_done_valid),
      .wb_done_way         (wb_done_line),
      .wb_done_evict       (wb_done_evict),
      .wb_done_force       (wb_done_force),
      .wb_done_error       (wb_done_error),
      .wb_fault_valid      (wb_fault_valid),
      .wb_fault_ready      (wb_fault_ready),
      .wb_fault            (wb_fault),
      .wb_corrected        (wb_corrected),
      .wb_idle             (wb_idle)
  );

  // ===========================================================================
  // Fast clear and raw tiles of the old clear value
  // ===========================================================================

  logic                 clear_quiet;
  logic                 clear_settled;
  logic                 clear_busy;
  logic           [4:0] clear_open_q;
  logic                 raw_idle;
  logic                 raw_mem_wr_valid;
  logic                 raw_mem_wr_ready;
  wz_mem_req_t          raw_mem_wr_req;
  logic                 raw_mem_wdata_valid;
  logic                 raw_mem_wdata_ready;
  wz_mem_wdata_t        raw_mem_wdata;
  logic                 raw_poison_valid;
  logic                 raw_poison_ready;
  wz_hiz_poison_t       raw_poison;

  // Lines handed to the pipeline and not yet written
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_open_q <= '0;
    end else begin
      clear_open_q <= clear_open_q + 5'(clear_req_valid && clear_req_ready) - 5'(clear_written);
    end
  end

  assign clear_settled = (clear_open_q == '0) && (raw_count == '0);
  assign clear_quiet   = (job_count == '0) && !job_valid && wb_idle && (miss_evicting == '0);

  wz_ttab_clear u_clear (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .front_all_surface     (front_all_surface),
      .front_ttab_clear_valid(front_ttab_clear_valid),
      .ttab_front_clear_ready(ttab_front_clear_ready),
      .front_ttab_clear      (front_ttab_clear),
      .ttab_front_clear_done (ttab_front_clear_done),
      .clear_quiet           (clear_quiet),
      .clear_settled         (clear_settled),
      .raw_idle              (raw_idle),
      .clear_busy            (clear_busy),
      .clear_req_valid       (clear_req_valid),
      .clear_req_ready       (clear_req_ready),
      .clear_req             (clear_req)
  );

  wz_ttab_raw u_raw (
      .clk                (clk),
      .rst_n              (rst_n),
      .front_all_surface  (front_all_surface),
      .raw_job_valid      (raw_job_valid),
      .raw_job_ready      (raw_job_ready),
      .raw_job            (raw_job),
      .raw_mem_wr_valid   (raw_mem_wr_valid),
      .mem_raw_wr_ready   (raw_mem_wr_ready),
      .raw_mem_wr_req     (raw_mem_wr_req),
      .raw_mem_wdata_valid(raw_mem_wdata_valid),
      .mem_raw_wdata_ready(raw_mem_wdata_ready),
      .raw_mem_wdata      (raw_mem_wdata),
      .mem_raw_wresp_valid(mem_ttab_wresp_valid && resp_raw),
      .mem_raw_wresp      (mem_ttab_wresp),
      .raw_poison_valid   (raw_poison_valid),
      .raw_poison_ready   (raw_poison_ready),
      .raw_poison         (raw_poison),
      .raw_idle           (raw_idle)
  );

  // ===========================================================================
  // Memory write port, shared by line write-backs and raw tiles
  // ===========================================================================

  localparam int unsigned OwnerDepth = 16;

  logic [$clog2(OwnerDepth+1)-1:0] owner_count;

  wz_ttab_wr_port #(
      .OWNER_DEPTH(OwnerDepth)
  ) u_wr_port (
      .clk                 (clk),
      .rst_n               (rst_n),
      .wb_mem_wr_valid     (wb_mem_wr_valid),
      .wb_mem_wr_ready     (wb_mem_wr_ready),
      .wb_mem_wr_req       (wb_mem_wr_req),
      .wb_mem_wdata_valid  (wb_mem_wdata_valid),
      .wb_mem_wdata_ready  (wb_mem_wdata_ready),
      .wb_mem_wdata        (wb_mem_wdata),
      .raw_mem_wr_valid    (raw_mem_wr_valid),
      .raw_mem_wr_ready    (raw_mem_wr_ready),
      .raw_mem_wr_req      (raw_mem_wr_req),
      .raw_mem_wdata_valid (raw_mem_wdata_valid),
      .raw_mem_wdata_ready (raw_mem_wdata_ready),
      .raw_mem_wdata       (raw_mem_wdata),
      .ttab_mem_wr_valid   (ttab_mem_wr_valid),
      .mem_ttab_wr_ready   (mem_ttab_wr_ready),
      .ttab_mem_wr_req     (ttab_mem_wr_req),
      .ttab_mem_wdata_valid(ttab_mem_wdata_valid),
      .mem_ttab_wdata_ready(mem_ttab_wdata_ready),
      .ttab_mem_wdata      (ttab_mem_wdata),
      .owner_count         (owner_count)
  );

  // ===========================================================================
  // Fault records and poison requests to HiZ
  // ===========================================================================

  localparam int unsigned PoisonDepth = 4;

  logic [$clog2(PoisonDepth+1)-1:0] poison_count;

  wz_ttab_fault #(
      .POISON_DEPTH(PoisonDepth)
  ) u_fault (
      .clk                  (clk),
      .rst_n                (rst_n),
      .wb_fault_valid       (wb_fault_valid),
      .wb_fault_ready       (wb_fault_ready),
      .wb_fault             (wb_fault),
      .access_fault_valid   (access_fault_valid),
      .access_fault_ready   (access_fault_ready),
      .access_fault         (access_fault),
      .raw_poison_valid     (raw_poison_valid),
      .raw_poison_ready     (raw_poison_ready),
      .raw_poison           (raw_poison),
      .ttab_ctrl_fault_valid(ttab_ctrl_fault_valid),
      .ctrl_ttab_fault_ready(ctrl_ttab_fault_ready),
      .ttab_ctrl_fault      (ttab_ctrl_fault),
      .ttab_hiz_poison_valid(ttab_hiz_poison_valid),
      .hiz_ttab_poison_ready(hiz_ttab_poison_ready),
      .ttab_hiz_poison      (ttab_hiz_poison),
      .poison_count         (poison_count)
  );

  // ===========================================================================
  // Idle
  // ===========================================================================

  assign write_idle = !clear_busy && walk_idle && (job_count == '0) && wb_idle && raw_idle && !ttab_ctrl_fault_valid &&
      (poison_count == '0) && (owner_count == '0);

endmodule
