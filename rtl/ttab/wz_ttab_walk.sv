// =============================================================================
// wz_ttab_walk.sv : Tile-table flush and invalidate walk, write-back jobs
// =============================================================================

module wz_ttab_walk
  import wz_pkg::*;
  import wz_ttab_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Line state
    input ttab_line_state_e [TTAB_LINES-1:0]                   line_state_q,
    input logic             [TTAB_LINES-1:0][  SURF_IDX_W-1:0] line_surface_q,
    input logic             [TTAB_LINES-1:0][TTAB_BLOCK_W-1:0] line_block_q,
    input logic             [TTAB_LINES-1:0]                   line_dirty_q,

    // Commands
    input  logic                  ctrl_ttab_flush_req,
    output logic                  ttab_ctrl_flush_done,
    input  logic                  front_ttab_surf_inval_valid,
    input  logic [SURF_IDX_W-1:0] front_ttab_surf_inval_idx,
    output logic                  ttab_front_surf_inval_done,

    // Eviction of a victim by the request stage
    input logic                   start_evict,
    input logic [TTAB_LINE_W-1:0] victim_line,

    // Progress of the rest of the table
    input logic pipe_drained,
    input logic wb_idle,
    input logic wb_done_valid,
    input logic wb_done_force,
    input logic wb_done_error,

    // Jobs to the write-back engine
    output logic            job_ready,
    output logic            job_valid,
    output logic      [2:0] job_count,
    output logic            job_out_valid,
    input  logic            job_out_ready,
    output ttab_job_t       job_out,

    // Walk
    output logic                   intake_hold,
    output logic                   walk_hold,
    output logic                   freeze,
    output logic                   walk_job,
    output logic                   walk_drop,
    output logic [TTAB_LINE_W-1:0] walk_line_q,
    output logic                   partner_job,
    output logic [TTAB_LINE_W-1:0] partner_line_q,
    output logic                   walk_idle
);

  localparam int unsigned Lines = TTAB_LINES;
  localparam int unsigned LineW = TTAB_LINE_W;
  localparam int unsigned Ways = TTAB_WAYS;
  localparam int unsigned WayW = TTAB_WAY_W;
  localparam int unsigned SetW = TTAB_SET_W;

  typedef enum logic [1:0] {
    WALK_IDLE,
    WALK_START,
    WALK_RUN,
    WALK_WAIT
  } walk_state_e;

  ttab_job_t                      job_in;
  walk_state_e                    walk_state_q;
  logic                           walk_flush_q;
  logic        [  SURF_IDX_W-1:0] walk_surface_q;
  logic                           flush_pending_q;
  logic                           inval_pending_q;
  logic        [  SURF_IDX_W-1:0] inval_surface_q;
  logic                           walk_match;
  logic                           partner_pending_q;
  logic                           partner_found;
  logic        [       LineW-1:0] partner_line;
  logic                           partner_settled;
  logic                           walk_step;
  logic                           flush_done_q;
  logic                           inval_done_q;
  logic                           retry_q;
  logic                           drop_q;
  logic        [TTAB_TRIES_W-1:0] tries_q;

  if (TTAB_INVAL_TRIES < 2 || TTAB_INVAL_TRIES > (1 << TTAB_TRIES_W)) begin : g_bad_tries
    $error("wz_ttab_walk: TTAB_INVAL_TRIES does not fit its counter");
  end

  // ===========================================================================
  // Job queue
  // ===========================================================================

  always_comb begin
    job_in = '0;
    if (partner_job) begin
      job_in.line       = partner_line_q;
      job_in.evict      = !walk_flush_q;
      job_in.force_drop = !walk_flush_q;
      job_in.surface    = line_surface_q[partner_line_q];
      job_in.block      = line_block_q[partner_line_q];
    end else if (walk_job) begin
      job_in.line       = walk_line_q;
      job_in.evict      = !walk_flush_q;
      job_in.force_drop = !walk_flush_q;
      job_in.surface    = line_surface_q[walk_line_q];
      job_in.block      = line_block_q[walk_line_q];
    end else begin
      job_in.line    = victim_line;
      job_in.evict   = 1'b1;
      job_in.surface = line_surface_q[victim_line];
      job_in.block   = line_block_q[victim_line];
    end
  end

  assign job_valid = start_evict || walk_job || partner_job;

  wz_fifo #(
      .WIDTH($bits(ttab_job_t)),
      .DEPTH(4)
  ) u_job_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (job_valid),
      .fifo_in_ready (job_ready),
      .fifo_in_data  (job_in),
      .fifo_out_valid(job_out_valid),
      .fifo_out_ready(job_out_ready),
      .fifo_out_data (job_out),
      .fifo_count    (job_count)
  );

  // ===========================================================================
  // Walk over every line
  // ===========================================================================

  // The ports take no request from the start. Requests taken before it, queued or parked,
  // are applied first, so that no state update reaches a line after its write-back and
  // dirties it again behind a flush. The walk begins once they and their misses are done.
  assign intake_hold = (walk_state_q == WALK_START);
  assign walk_hold   = (walk_state_q == WALK_RUN) || (walk_state_q == WALK_WAIT);
  assign freeze      = walk_hold;
  assign walk_match = walk_flush_q || (line_surface_q[walk_line_q] == walk_surface_q);

  // The other line of the same 32-byte beat follows at once, so the two writes merge
  always_comb begin
    logic [TTAB_BLOCK_W-1:0] partner_block;
    partner_block = line_block_q[walk_line_q] ^ TTAB_BLOCK_W'(1);
    partner_found = 1'b0;
    partner_line  = '0;
    for (int w = 0; w < Ways; w++) begin
      logic [LineW-1:0] line;
      line = {partner_block[SetW-1:0], WayW'(w)};
      if (line_state_q[line] == LINE_VALID && line_dirty_q[line] &&
          line_surface_q[line] == line_surface_q[walk_line_q] && line_block_q[line] == partner_block) begin
        partner_found = 1'b1;
        partner_line  = line;
      end
    end
  end

  assign partner_settled = (line_state_q[partner_line_q] == LINE_VALID) && line_dirty_q[partner_line_q];
  assign partner_job = partner_pending_q && partner_settled && job_ready;

  always_comb begin
    walk_job  = 1'b0;
    walk_drop = 1'b0;
    walk_step = 1'b0;
    if (walk_state_q == WALK_RUN && !partner_pending_q) begin
      case (line_state_q[walk_line_q])
        LINE_VALID: begin
          if (walk_match && line_dirty_q[walk_line_q] && !drop_q) begin
            walk_job  = job_ready;
            walk_step = job_ready;
          end else begin
            walk_drop = walk_match && !walk_flush_q;
            walk_step = 1'b1;
          end
        end
        LINE_PARTIAL: begin
          walk_drop = walk_match && !walk_flush_q;
          walk_step = 1'b1;
        end
        LINE_FILLING, LINE_WRITEBACK: begin
          // An invalidate waits for the line to settle
          walk_step = !walk_match || walk_flush_q;
        end
        default: begin
          walk_step = 1'b1;
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_state_q      <= WALK_IDLE;
      walk_line_q       <= '0;
      walk_flush_q      <= 1'b0;
      walk_surface_q    <= '0;
      flush_pending_q   <= 1'b0;
      inval_pending_q   <= 1'b0;
      inval_surface_q   <= '0;
      flush_done_q      <= 1'b0;
      inval_done_q      <= 1'b0;
      partner_pending_q <= 1'b0;
      partner_line_q    <= '0;
      retry_q           <= 1'b0;
      drop_q            <= 1'b0;
      tries_q           <= '0;
    end else begin
      flush_done_q <= 1'b0;
      inval_done_q <= 1'b0;
      if (wb_done_valid && wb_done_error && wb_done_force) begin
        retry_q <= 1'b1;
      end
      if (walk_job && partner_found) begin
        partner_pending_q <= 1'b1;
        partner_line_q    <= partner_line;
      end else if (partner_job || (partner_pending_q && !partner_settled)) begin
        partner_pending_q <= 1'b0;
      end
      if (ctrl_ttab_flush_req) begin
        flush_pending_q <= 1'b1;
      end
      if (front_ttab_surf_inval_valid) begin
        inval_pending_q <= 1'b1;
        inval_surface_q <= front_ttab_surf_inval_idx;
      end
      case (walk_state_q)
        WALK_IDLE: begin
          if (flush_pending_q || inval_pending_q) begin
            walk_state_q   <= WALK_START;
            walk_flush_q   <= flush_pending_q;
            walk_surface_q <= inval_surface_q;
            walk_line_q    <= '0;
            retry_q        <= 1'b0;
            drop_q         <= 1'b0;
            tries_q        <= '0;
            if (flush_pending_q) begin
              flush_pending_q <= ctrl_ttab_flush_req;
            end else begin
              inval_pending_q <= front_ttab_surf_inval_valid;
            end
          end
        end
        WALK_START: begin
          if (pipe_drained) begin
            walk_state_q <= WALK_RUN;
          end
        end
        WALK_RUN: begin
          if (walk_step && !(walk_job && partner_found)) begin
            walk_line_q <= walk_line_q + 1'b1;
            if (walk_line_q == LineW'(Lines - 1)) begin
              walk_state_q <= WALK_WAIT;
            end
          end
        end
        default: begin
          // Another pass writes a line of the invalidated surface again after an error response,
          // still to its old address because the new entry is copied only after the walk. The
          // last pass drops the line, so it can never serve the new entry.
          if (job_count == '0 && !job_valid && wb_idle) begin
            if (!walk_flush_q && retry_q) begin
              walk_state_q <= WALK_RUN;
              walk_line_q  <= '0;
              retry_q      <= 1'b0;
              if (tries_q == TTAB_TRIES_W'(TTAB_INVAL_TRIES - 1)) begin
                drop_q <= 1'b1;
              end else begin
                tries_q <= tries_q + 1'b1;
              end
            end else begin
              walk_state_q <= WALK_IDLE;
              flush_done_q <= walk_flush_q;
              inval_done_q <= !walk_flush_q;
            end
          end
        end
      endcase
    end
  end

  assign ttab_ctrl_flush_done = flush_done_q;
  assign ttab_front_surf_inval_done = inval_done_q;
  assign walk_idle = (walk_state_q == WALK_IDLE) && !flush_pending_q && !inval_pending_q;

endmodule
