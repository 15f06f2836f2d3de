// =============================================================================
// wz_front_commit.sv : Commit and fast-clear sequencing, active tables
// =============================================================================

module wz_front_commit
  import wz_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             commit_start_valid,
    input  wz_event_e                        commit_start_code,
    input  logic           [ DRAW_IDX_W-1:0] commit_start_arg,
    input  logic                             commit_pipe_empty,
    input  logic                             commit_all_retired,
    input  logic           [DRAW_STATES-1:0] commit_draw_busy,
    input  logic           [   SURFACES-1:0] commit_surface_busy,
    output logic                             commit_busy_next,
    output logic                             commit_idle,
    output logic           [CORRECTED_W-1:0] commit_fixed_count,
    input  wz_draw_state_t [DRAW_STATES-1:0] ctrl_front_draw_staging,
    input  wz_surface_t    [   SURFACES-1:0] ctrl_front_surf_staging,
    output wz_draw_state_t [DRAW_STATES-1:0] front_all_draw_state,
    output wz_surface_t    [   SURFACES-1:0] front_all_surface,
    output logic                             front_cache_surf_inval_valid,
    output logic           [ SURF_IDX_W-1:0] front_cache_surf_inval_idx,
    input  logic                             cache_front_surf_inval_done,
    output logic                             front_ttab_surf_inval_valid,
    output logic           [ SURF_IDX_W-1:0] front_ttab_surf_inval_idx,
    input  logic                             ttab_front_surf_inval_done,
    output logic                             front_hiz_surf_inval_valid,
    output logic           [ SURF_IDX_W-1:0] front_hiz_surf_inval_idx,
    input  logic                             hiz_front_surf_inval_done,
    output logic                             front_cache_clear_valid,
    input  logic                             cache_front_clear_ready,
    output wz_clear_cmd_t                    front_cache_clear,
    input  logic                             cache_front_clear_done,
    output logic                             front_hiz_clear_valid,
    input  logic                             hiz_front_clear_ready,
    output wz_clear_cmd_t                    front_hiz_clear,
    input  logic                             hiz_front_clear_done,
    output logic                             front_ttab_clear_valid,
    input  logic                             ttab_front_clear_ready,
    output wz_clear_cmd_t                    front_ttab_clear,
    input  logic                             ttab_front_clear_done
);

  localparam int unsigned CommitArgW = DRAW_IDX_W;

  typedef enum logic [3:0] {
    COMMIT_IDLE,
    COMMIT_DRAIN,
    COMMIT_CACHE_REQ,
    COMMIT_CACHE_WAIT,
    COMMIT_TTAB_REQ,
    COMMIT_TTAB_WAIT,
    COMMIT_HIZ_REQ,
    COMMIT_HIZ_WAIT,
    CLEAR_CACHE_REQ,
    CLEAR_CACHE_WAIT,
    CLEAR_HIZ_REQ,
    CLEAR_HIZ_WAIT,
    CLEAR_TTAB_REQ,
    CLEAR_TTAB_WAIT
  } commit_state_e;

  commit_state_e                  commit_state_q;
  commit_state_e                  commit_state_next;

  // ===========================================================================
  // Commit sequencing
  // ===========================================================================

  logic                           commit_surface_q;
  logic                           commit_fast_clear_q;
  logic          [CommitArgW-1:0] commit_idx_q;
  logic                           commit_clear;
  logic                           draw_copy;
  logic                           surface_copy;
  logic                           clear_copy;
  wz_clear_cmd_t                  clear_cmd_q;

  // A fast clear waits for every earlier packet, a commit for those of its own entry
  always_comb begin
    if (commit_fast_clear_q) begin
      commit_clear = commit_all_retired;
    end else if (commit_surface_q) begin
      commit_clear = commit_pipe_empty && !commit_surface_busy[commit_idx_q[SURF_IDX_W-1:0]];
    end else begin
      commit_clear = commit_pipe_empty && !commit_draw_busy[commit_idx_q];
    end
  end

  always_comb begin
    commit_state_next = commit_state_q;
    draw_copy         = 1'b0;
    surface_copy      = 1'b0;
    clear_copy        = 1'b0;
    unique case (commit_state_q)
      COMMIT_IDLE: begin
        if (commit_start_valid) begin
          commit_state_next = COMMIT_DRAIN;
        end
      end
      COMMIT_DRAIN: begin
        if (commit_clear) begin
          if (commit_fast_clear_q) begin
            commit_state_next = CLEAR_CACHE_REQ;
          end else if (commit_surface_q) begin
            commit_state_next = COMMIT_CACHE_REQ;
          end else begin
            draw_copy         = 1'b1;
            commit_state_next = COMMIT_IDLE;
          end
        end
      end
      COMMIT_CACHE_REQ: begin
        commit_state_next = COMMIT_CACHE_WAIT;
      end
      COMMIT_CACHE_WAIT: begin
        if (cache_front_surf_inval_done) begin
          commit_state_next = COMMIT_TTAB_REQ;
        end
      end
      COMMIT_TTAB_REQ: begin
        commit_state_next = COMMIT_TTAB_WAIT;
      end
      COMMIT_TTAB_WAIT: begin
        if (ttab_front_surf_inval_done) begin
          commit_state_next = COMMIT_HIZ_REQ;
        end
      end
      COMMIT_HIZ_REQ: begin
        commit_state_next = COMMIT_HIZ_WAIT;
      end
      COMMIT_HIZ_WAIT: begin
        if (hiz_front_surf_inval_done) begin
          surface_copy      = 1'b1;
          commit_state_next = COMMIT_IDLE;
        end
      end

      // Fast clear: depth cache, then HiZ, then the tile states
      CLEAR_CACHE_REQ: begin
        if (cache_front_clear_ready) begin
          commit_state_next = CLEAR_CACHE_WAIT;
        end
      end
      CLEAR_CACHE_WAIT: begin
        if (cache_front_clear_done) begin
          commit_state_next = CLEAR_HIZ_REQ;
        end
      end
      CLEAR_HIZ_REQ: begin
        if (hiz_front_clear_ready) begin
          commit_state_next = CLEAR_HIZ_WAIT;
        end
      end
      CLEAR_HIZ_WAIT: begin
        if (hiz_front_clear_done) begin
          commit_state_next = CLEAR_TTAB_REQ;
        end
      end
      CLEAR_TTAB_REQ: begin
        if (ttab_front_clear_ready) begin
          commit_state_next = CLEAR_TTAB_WAIT;
        end
      end
      CLEAR_TTAB_WAIT: begin
        if (ttab_front_clear_done) begin
          clear_copy        = 1'b1;
          commit_state_next = COMMIT_IDLE;
        end
      end
      default: begin
        commit_state_next = COMMIT_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_state_q      <= COMMIT_IDLE;
      commit_surface_q    <= 1'b0;
      commit_fast_clear_q <= 1'b0;
      commit_idx_q        <= '0;
    end else begin
      commit_state_q <= commit_state_next;
      if (commit_start_valid) begin
        commit_surface_q <= (commit_start_code == EVT_SURF_COMMIT);
        commit_fast_clear_q <= (commit_start_code == EVT_FAST_CLEAR);
        commit_idx_q        <= (commit_start_code == EVT_DRAW_COMMIT) ?
            commit_start_arg : CommitArgW'(commit_start_arg[SURF_IDX_W-1:0]);
      end
    end
  end

  // Clear command, taken from the staging entry when the clear takes effect
  always_ff @(posedge clk) begin
    if (commit_state_q == COMMIT_DRAIN && commit_clear && commit_fast_clear_q) begin
      clear_cmd_q.surface <= commit_idx_q[SURF_IDX_W-1:0];
      clear_cmd_q.x0 <= ctrl_front_surf_staging[commit_idx_q[SURF_IDX_W-1:0]].clear_x0;
      clear_cmd_q.y0 <= ctrl_front_surf_staging[commit_idx_q[SURF_IDX_W-1:0]].clear_y0;
      clear_cmd_q.x1 <= ctrl_front_surf_staging[commit_idx_q[SURF_IDX_W-1:0]].clear_x1;
      clear_cmd_q.y1 <= ctrl_front_surf_staging[commit_idx_q[SURF_IDX_W-1:0]].clear_y1;
      clear_cmd_q.clear_depth <= ctrl_front_surf_staging[commit_idx_q[SURF_IDX_W-1:0]].clear_depth;
      clear_cmd_q.clear_stencil <= ctrl_front_surf_staging[commit_idx_q[SURF_IDX_W-1:0]].clear_stencil;
    end
  end

  assign front_cache_clear_valid      = (commit_state_q == CLEAR_CACHE_REQ);
  assign front_cache_clear            = clear_cmd_q;
  assign front_hiz_clear_valid        = (commit_state_q == CLEAR_HIZ_REQ);
  assign front_hiz_clear              = clear_cmd_q;
  assign front_ttab_clear_valid       = (commit_state_q == CLEAR_TTAB_REQ);
  assign front_ttab_clear             = clear_cmd_q;

  assign front_cache_surf_inval_valid = (commit_state_q == COMMIT_CACHE_REQ);
  assign front_cache_surf_inval_idx   = commit_idx_q[SURF_IDX_W-1:0];
  assign front_ttab_surf_inval_valid  = (commit_state_q == COMMIT_TTAB_REQ);
  assign front_ttab_surf_inval_idx    = commit_idx_q[SURF_IDX_W-1:0];
  assign front_hiz_surf_inval_valid   = (commit_state_q == COMMIT_HIZ_REQ);
  assign front_hiz_surf_inval_idx     = commit_idx_q[SURF_IDX_W-1:0];

  // ===========================================================================
  // Active tables
  // ===========================================================================

  // Both tables are read by every unit in the cycle they are needed, so each entry is
  // held three times and voted rather than decoded
  logic        [DRAW_STATES-1:0] draw_fixed;
  logic        [   SURFACES-1:0] surface_fixed;
  wz_surface_t [   SURFACES-1:0] surface_next;
  logic        [CORRECTED_W-1:0] fixed_count;
  logic        [CORRECTED_W-1:0] fixed_count_q;

  // Entries rewritten by their vote, each counted
  always_comb begin
    fixed_count = '0;
    for (int entry = 0; entry < DRAW_STATES; entry++) begin
      fixed_count = fixed_count + CORRECTED_W'(draw_fixed[entry]);
    end
    for (int entry = 0; entry < SURFACES; entry++) begin
      fixed_count = fixed_count + CORRECTED_W'(surface_fixed[entry]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fixed_count_q <= '0;
    end else begin
      fixed_count_q <= fixed_count;
    end
  end

  assign commit_fixed_count = fixed_count_q;

  for (genvar draw = 0; draw < DRAW_STATES; draw++) begin : g_draw_table
    wz_vote_reg #(
        .WIDTH($bits(wz_draw_state_t))
    ) u_entry (
        .clk       (clk),
        .rst_n     (rst_n),
        .vote_write(draw_copy && commit_idx_q == DRAW_IDX_W'(draw)),
        .vote_wdata(ctrl_front_draw_staging[draw]),
        .vote_rdata(front_all_draw_state[draw]),
        .vote_fixed(draw_fixed[draw])
    );
  end

  for (genvar surface = 0; surface < SURFACES; surface++) begin : g_surface_table
    logic surface_commit;
    logic surface_write;

    assign surface_commit = surface_copy && commit_idx_q[SURF_IDX_W-1:0] == SURF_IDX_W'(surface);
    assign surface_write  = surface_commit || (clear_copy && clear_cmd_q.surface == SURF_IDX_W'(surface));

    always_comb begin
      surface_next[surface] = front_all_surface[surface];
      if (surface_commit) begin
        surface_next[surface] = ctrl_front_surf_staging[surface];
      end else begin
        surface_next[surface].clear_depth   = clear_cmd_q.clear_depth;
        surface_next[surface].clear_stencil = clear_cmd_q.clear_stencil;
        surface_next[surface].clear_x0      = clear_cmd_q.x0;
        surface_next[surface].clear_y0      = clear_cmd_q.y0;
        surface_next[surface].clear_x1      = clear_cmd_q.x1;
        surface_next[surface].clear_y1      = clear_cmd_q.y1;
      end
    end

    wz_vote_reg #(
        .WIDTH($bits(wz_surface_t))
    ) u_entry (
        .clk       (clk),
        .rst_n     (rst_n),
        .vote_write(surface_write),
        .vote_wdata(surface_next[surface]),
        .vote_rdata(front_all_surface[surface]),
        .vote_fixed(surface_fixed[surface])
    );
  end

  // ===========================================================================
  // Status
  // ===========================================================================

  assign commit_busy_next = (commit_state_next != COMMIT_IDLE);
  assign commit_idle      = (commit_state_q == COMMIT_IDLE);

endmodule
