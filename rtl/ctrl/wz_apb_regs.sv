// =============================================================================
// wz_apb_regs.sv : APB4 slave, register decode and staging tables
// =============================================================================

module wz_apb_regs
  import wz_pkg::*;
#(
    parameter int unsigned IRQ_BITS = 6
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic                                              regs_out_of_reset,
    input  logic                                              apb_psel,
    input  logic                                              apb_penable,
    input  logic                                              apb_pwrite,
    input  logic           [  APB_ADDR_W-1:0]                 apb_paddr,
    input  logic           [  APB_DATA_W-1:0]                 apb_pwdata,
    input  logic           [APB_DATA_W/8-1:0]                 apb_pstrb,
    /* verilator lint_off UNUSEDSIGNAL */  // protection attributes are not checked
    input  logic           [             2:0]                 apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic           [  APB_DATA_W-1:0]                 apb_prdata,
    output logic                                              apb_pready,
    output logic                                              apb_pslverr,
    // Read-only values
    input  logic           [  APB_DATA_W-1:0]                 regs_build,
    input  logic           [  APB_DATA_W-1:0]                 regs_status,
    input  logic           [  APB_DATA_W-1:0]                 regs_irq_status,
    input  logic           [  APB_DATA_W-1:0]                 regs_fence,
    input  logic           [  APB_DATA_W-1:0]                 regs_fault_count,
    input  logic           [  APB_DATA_W-1:0]                 regs_fault_info,
    input  logic           [  APB_DATA_W-1:0]                 regs_fault_tile,
    input  logic           [  APB_DATA_W-1:0]                 regs_fault_addr_lo,
    input  logic           [  APB_DATA_W-1:0]                 regs_fault_addr_hi,
    input  logic           [  APB_DATA_W-1:0]                 regs_fault_overflow,
    input  logic           [  APB_DATA_W-1:0]                 regs_query_status,
    input  logic           [    COUNTERS-1:0][APB_DATA_W-1:0] regs_counter,
    input  logic           [ QUERY_SLOTS-1:0][APB_DATA_W-1:0] regs_query_result,
    input  logic                                              regs_flush_busy,
    input  logic                                              regs_abort_busy,
    // Stored fields
    output wz_draw_state_t [ DRAW_STATES-1:0]                 regs_draw_staging,
    output wz_surface_t    [    SURFACES-1:0]                 regs_surf_staging,
    output logic           [             1:0]                 regs_abort_mode,
    output logic           [    IRQ_BITS-1:0]                 regs_irq_enable,
    output logic           [  APB_DATA_W-1:0]                 regs_watchdog,
    // Write events
    output logic                                              regs_flush_start,
    output logic                                              regs_abort_start,
    output logic           [    IRQ_BITS-1:0]                 regs_irq_clear,
    output logic           [    COUNTERS-1:0]                 regs_counter_clear,
    output logic                                              regs_fault_pop,
    output logic                                              regs_overflow_clear
);

  localparam int unsigned WordIdxW = 4;
  localparam int unsigned StagingWords = 16;
  localparam int unsigned ByteW = 8;
  localparam int unsigned ApbBytes = APB_DATA_W / ByteW;
  localparam logic [APB_ADDR_W-1:0] RegUnlistedBase = 12'h0A0;
  localparam logic [APB_ADDR_W-1:0] RegSurfEnd = 12'h900;

  typedef enum logic [2:0] {
    ACCESS_NONE,
    ACCESS_RW,
    ACCESS_RO,
    ACCESS_CLEAR,
    ACCESS_WO
  } access_e;

  typedef logic [StagingWords-1:0][APB_DATA_W-1:0] entry_words_t;

  // Writable bits per staging word; other bits read as zero
  localparam entry_words_t DrawMask = {
    {(StagingWords - DRAW_WORDS) {32'h0}},
    32'hFFFF_FFFF,
    32'hFFFF_FFFF,
    32'hFFFF_FFFF,
    32'hFFFF_FFFF,
    32'h0000_0FFF,
    32'h00FF_FFFF,
    32'h0000_0FFF,
    32'h00FF_FFFF,
    32'h0000_FFFF
  };

  localparam entry_words_t SurfMask = {
    {(StagingWords - SURF_WORDS) {32'h0}},
    32'h0FFF_0FFF,
    32'h0FFF_0FFF,
    32'h0000_00FF,
    32'hFFFF_FFFF,
    32'h0000_1FFF,
    32'h0000_00FF,
    32'hFFFF_F000,
    32'h0000_00FF,
    32'hFFFF_F000,
    32'h0000_00FF,
    32'hFFFF_F000,
    32'h0000_00FF,
    32'hFFFF_F000
  };

  // ===========================================================================
  // Address decode
  // ===========================================================================

  logic    [  WordIdxW-1:0] word_idx;
  logic                     in_low;
  logic                     in_counter;
  logic                     in_query;
  logic                     in_draw;
  logic                     in_surf;
  logic    [DRAW_IDX_W-1:0] draw_idx;
  logic    [SURF_IDX_W-1:0] surf_idx;
  access_e                  access;

  assign word_idx   = apb_paddr[WordIdxW+1:2];
  assign in_low     = (apb_paddr < REG_CNT_BASE);
  assign in_counter = (apb_paddr >= REG_CNT_BASE) && (apb_paddr < REG_QUERY_BASE);
  assign in_query   = (apb_paddr >= REG_QUERY_BASE) && (apb_paddr < RegUnlistedBase);
  assign in_draw    = (apb_paddr >= REG_DRAW_BASE) && (apb_paddr < REG_SURF_BASE);
  assign in_surf    = (apb_paddr >= REG_SURF_BASE) && (apb_paddr < RegSurfEnd);
  assign draw_idx   = apb_paddr[WordIdxW+5:WordIdxW+2];
  assign surf_idx   = apb_paddr[WordIdxW+3:WordIdxW+2];

  always_comb begin
    access = ACCESS_NONE;
    if (apb_paddr[1:0] != 2'b00) begin
      access = ACCESS_NONE;
    end else if (in_low) begin
      unique case ({
        apb_paddr[APB_ADDR_W-1:2], 2'b00
      })
        REG_CTRL, REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_WATCHDOG: access = ACCESS_RW;
        REG_FAULT_POP:                                          access = ACCESS_WO;
        REG_FAULT_OVERFLOW:                                     access = ACCESS_CLEAR;
        default:                                                access = ACCESS_RO;
      endcase
    end else if (in_counter) begin
      access = ACCESS_CLEAR;
    end else if (in_query) begin
      access = ACCESS_RO;
    end else if (in_draw) begin
      access = (word_idx < WordIdxW'(DRAW_WORDS)) ? ACCESS_RW : ACCESS_NONE;
    end else if (in_surf) begin
      access = (word_idx < WordIdxW'(SURF_WORDS)) ? ACCESS_RW : ACCESS_NONE;
    end
  end

  // ===========================================================================
  // Stored registers
  // ===========================================================================

  entry_words_t [DRAW_STATES-1:0] draw_words_q;
  entry_words_t [   SURFACES-1:0] surf_words_q;
  logic         [            1:0] abort_mode_q;
  logic         [   IRQ_BITS-1:0] irq_enable_q;
  logic         [ APB_DATA_W-1:0] watchdog_q;

  // ===========================================================================
  // Read data, captured in the setup phase
  // ===========================================================================

  logic         [ APB_DATA_W-1:0] read_data;

  always_comb begin
    read_data = '0;
    if (in_low) begin
      unique case ({
        apb_paddr[APB_ADDR_W-1:2], 2'b00
      })
        REG_ID:             read_data = BLOCK_ID;
        REG_BUILD:          read_data = regs_build;
        REG_CTRL:           read_data = {28'd0, abort_mode_q, regs_abort_busy, regs_flush_busy};
        REG_STATUS:         read_data = regs_status;
        REG_IRQ_STATUS:     read_data = regs_irq_status;
        REG_IRQ_ENABLE:     read_data = APB_DATA_W'(irq_enable_q);
        REG_FENCE:          read_data = regs_fence;
        REG_WATCHDOG:       read_data = watchdog_q;
        REG_FAULT_COUNT:    read_data = regs_fault_count;
        REG_FAULT_INFO:     read_data = regs_fault_info;
        REG_FAULT_TILE:     read_data = regs_fault_tile;
        REG_FAULT_ADDR_LO:  read_data = regs_fault_addr_lo;
        REG_FAULT_ADDR_HI:  read_data = regs_fault_addr_hi;
        REG_FAULT_OVERFLOW: read_data = regs_fault_overflow;
        REG_QUERY_STATUS:   read_data = regs_query_status;
        default:            read_data = '0;
      endcase
    end else if (in_counter) begin
      read_data = regs_counter[word_idx];
    end else if (in_query) begin
      read_data = regs_query_result[word_idx[QUERY_IDX_W-1:0]];
    end else if (in_draw) begin
      read_data = draw_words_q[draw_idx][word_idx];
    end else if (in_surf) begin
      read_data = surf_words_q[surf_idx][word_idx];
    end
    if (access == ACCESS_NONE || access == ACCESS_WO) begin
      read_data = '0;
    end
  end

  // A transfer is captured in its first cycle, normally the setup phase, so the
  // access phase completes with no wait state and registered read data.
  logic                  captured_q;
  logic [APB_DATA_W-1:0] read_data_q;
  logic                  error_q;
  logic                  access_error;
  logic                  access_error_now;
  logic                  complete;
  logic                  write_fire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      captured_q  <= 1'b0;
      read_data_q <= '0;
      error_q     <= 1'b0;
    end else begin
      if (complete) begin
        captured_q <= 1'b0;
      end else if (apb_psel && !captured_q) begin
        captured_q  <= 1'b1;
        read_data_q <= apb_pwrite ? '0 : read_data;
        error_q     <= access_error_now;
      end
    end
  end

  // An access phase right after reset had its setup phase in reset, so it is served from the
  // decode directly. Ready follows the out-of-reset flag alone and no access waits.
  assign access_error_now = (access == ACCESS_NONE) || (apb_pwrite && access == ACCESS_RO);
  assign access_error     = captured_q ? error_q : access_error_now;

  assign apb_pready       = regs_out_of_reset;
  assign complete         = apb_psel && apb_penable && apb_pready;
  assign apb_prdata       = !complete ? '0 : captured_q ? read_data_q : apb_pwrite ? '0 : read_data;
  assign apb_pslverr      = complete && access_error;
  assign write_fire       = complete && apb_pwrite && !access_error;

  // ===========================================================================
  // Writes
  // ===========================================================================

  logic [APB_DATA_W-1:0] byte_mask;
  logic                  low_write;

  for (genvar byte_lane = 0; byte_lane < ApbBytes; byte_lane++) begin : g_byte_mask
    assign byte_mask[byte_lane*ByteW+:ByteW] = {ByteW{apb_pstrb[byte_lane]}};
  end

  assign low_write = write_fire && in_low;

  function automatic logic [APB_DATA_W-1:0] merge(input logic [APB_DATA_W-1:0] old_value,
                                                  input logic [APB_DATA_W-1:0] new_value,
                                                  input logic [APB_DATA_W-1:0] enable);
    return (old_value & ~enable) | (new_value & enable);
  endfunction

  // Control, interrupt enable and watchdog
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_mode_q <= '0;
      irq_enable_q <= '0;
      watchdog_q   <= '0;
    end else if (low_write) begin
      if (apb_paddr == REG_CTRL && apb_pstrb[0]) begin
        abort_mode_q <= apb_pwdata[3:2];
      end
      if (apb_paddr == REG_IRQ_ENABLE && apb_pstrb[0]) begin
        irq_enable_q <= apb_pwdata[IRQ_BITS-1:0];
      end
      if (apb_paddr == REG_WATCHDOG) begin
        watchdog_q <= merge(watchdog_q, apb_pwdata, byte_mask);
      end
    end
  end

  // Staging tables
  wz_apb_staging #(
      .ENTRIES(DRAW_STATES),
      .WORDS  (DRAW_WORDS),
      .SLOTS  (StagingWords),
      .MASK   (DrawMask)
  ) u_draw_staging (
      .clk              (clk),
      .rst_n            (rst_n),
      .staging_write    (write_fire && in_draw),
      .staging_entry    (draw_idx),
      .staging_word     (word_idx),
      .staging_wdata    (apb_pwdata),
      .staging_byte_mask(byte_mask),
      .staging_words    (draw_words_q)
  );

  wz_apb_staging #(
      .ENTRIES(SURFACES),
      .WORDS  (SURF_WORDS),
      .SLOTS  (StagingWords),
      .MASK   (SurfMask)
  ) u_surf_staging (
      .clk              (clk),
      .rst_n            (rst_n),
      .staging_write    (write_fire && in_surf),
      .staging_entry    (surf_idx),
      .staging_word     (word_idx),
      .staging_wdata    (apb_pwdata),
      .staging_byte_mask(byte_mask),
      .staging_words    (surf_words_q)
  );

  // ===========================================================================
  // Staging words to table entries
  // ===========================================================================

  function automatic wz_stencil_face_t face_of(input logic [23:0] masks, input logic [11:0] ops);
    wz_stencil_face_t face;
    face.ref_value     = masks[7:0];
    face.read_mask     = masks[15:8];
    face.write_mask    = masks[23:16];
    face.func          = wz_cmp_e'(ops[2:0]);
    face.fail_op       = wz_stencil_op_e'(ops[5:3]);
    face.depth_fail_op = wz_stencil_op_e'(ops[8:6]);
    face.pass_op       = wz_stencil_op_e'(ops[11:9]);
    return face;
  endfunction

  for (genvar draw = 0; draw < DRAW_STATES; draw++) begin : g_draw_out
    /* verilator lint_off UNUSEDSIGNAL */  // words past the entry read as zero
    entry_words_t words;
    /* verilator lint_on UNUSEDSIGNAL */
    assign words = draw_words_q[draw];
    always_comb begin
      regs_draw_staging[draw].surface               = words[0][1:0];
      regs_draw_staging[draw].depth_test_en         = words[0][2];
      regs_draw_staging[draw].depth_write_en        = words[0][3];
      regs_draw_staging[draw].depth_func            = wz_cmp_e'(words[0][6:4]);
      regs_draw_staging[draw].reverse_z             = words[0][7];
      regs_draw_staging[draw].stencil_en            = words[0][8];
      regs_draw_staging[draw].bounds_en             = words[0][9];
      regs_draw_staging[draw].cons_depth            = wz_cons_depth_e'(words[0][11:10]);
      regs_draw_staging[draw].shader_writes_depth   = words[0][12];
      regs_draw_staging[draw].shader_discards       = words[0][13];
      regs_draw_staging[draw].shader_writes_storage = words[0][14];
      regs_draw_staging[draw].early_override        = words[0][15];
      regs_draw_staging[draw].front                 = face_of(words[1][23:0], words[2][11:0]);
      regs_draw_staging[draw].back                  = face_of(words[3][23:0], words[4][11:0]);
      regs_draw_staging[draw].bounds_min            = words[5];
      regs_draw_staging[draw].bounds_max            = words[6];
      regs_draw_staging[draw].viewport_min          = words[7];
      regs_draw_staging[draw].viewport_max          = words[8];
    end
  end

  for (genvar surf = 0; surf < SURFACES; surf++) begin : g_surf_out
    /* verilator lint_off UNUSEDSIGNAL */  // words past the entry read as zero
    entry_words_t words;
    /* verilator lint_on UNUSEDSIGNAL */
    assign words = surf_words_q[surf];
    always_comb begin
      regs_surf_staging[surf].depth_base    = {words[1][7:0], words[0]};
      regs_surf_staging[surf].stencil_base  = {words[3][7:0], words[2]};
      regs_surf_staging[surf].hiz_base      = {words[5][7:0], words[4]};
      regs_surf_staging[surf].tstate_base   = {words[7][7:0], words[6]};
      regs_surf_staging[surf].format        = wz_format_e'(words[8][1:0]);
      regs_surf_staging[surf].samples_log2  = words[8][3:2];
      regs_surf_staging[surf].tiles_x_log2  = words[8][7:4];
      regs_surf_staging[surf].tiles_y_log2  = words[8][11:8];
      regs_surf_staging[surf].compress_en   = words[8][12];
      regs_surf_staging[surf].clear_depth   = words[9];
      regs_surf_staging[surf].clear_stencil = words[10][7:0];
      regs_surf_staging[surf].clear_x0      = words[11][11:0];
      regs_surf_staging[surf].clear_y0      = words[11][27:16];
      regs_surf_staging[surf].clear_x1      = words[12][11:0];
      regs_surf_staging[surf].clear_y1      = words[12][27:16];
    end
  end

  // The mode written together with ABORT applies to that abort
  assign regs_abort_mode = (low_write && apb_paddr == REG_CTRL && apb_pstrb[0]) ? apb_pwdata[3:2] : abort_mode_q;
  assign regs_irq_enable = irq_enable_q;
  assign regs_watchdog = watchdog_q;

  // ===========================================================================
  // Write events
  // ===========================================================================

  assign regs_flush_start = low_write && apb_paddr == REG_CTRL && apb_pstrb[0] && apb_pwdata[0];
  assign regs_abort_start = low_write && apb_paddr == REG_CTRL && apb_pstrb[0] && apb_pwdata[1];
  assign regs_irq_clear = (low_write && apb_paddr == REG_IRQ_STATUS && apb_pstrb[0]) ?
      apb_pwdata[IRQ_BITS-1:0] : '0;
  assign regs_fault_pop = low_write && apb_paddr == REG_FAULT_POP;
  assign regs_overflow_clear = low_write && apb_paddr == REG_FAULT_OVERFLOW;

  for (genvar counter = 0; counter < COUNTERS; counter++) begin : g_counter_clear
    assign regs_counter_clear[counter] = write_fire && in_counter && word_idx == WordIdxW'(counter);
  end

endmodule
