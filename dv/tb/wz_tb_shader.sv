// =============================================================================
// wz_tb_shader.sv : Shader array model with out-of-order returns
// =============================================================================

module wz_tb_shader
  import wz_pkg::*;
  import wz_tb_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          issue_valid,
    output logic                          issue_ready,
    input  logic              [LANES-1:0] issue_lane_valid,
    input  wz_shader_issue_t  [LANES-1:0] issue_quad,
    output logic                          return_valid,
    input  logic                          return_ready,
    output logic              [LANES-1:0] return_lane_valid,
    output wz_shader_return_t [LANES-1:0] return_quad
);

  typedef struct {
    wz_shader_return_t quad;
    longint unsigned   due_cycle;
    bit                stale;
  } pending_t;

  pending_t        pending            [$];
  // Full shader tag, epoch included, of each outstanding ring tag
  logic [SHADER_TAG_W-1:0] issued_tag[int unsigned];
  int unsigned     ready_percent = 80;
  int unsigned     latency_min = 1;
  int unsigned     latency_max = 300;
  bit              force_ready;
  longint unsigned quads_issued;
  bit              probe_done;
  int unsigned     probe_latency;
  int unsigned     watchdog_bound;
  int unsigned     overdue_min;
  int unsigned     overdue_max;
  int unsigned     bad_returns;
  int unsigned     issued_total;
  int unsigned     returned_total;
  int unsigned     cover_issue_pairs;
  int unsigned     cover_issue_stalls;
  int unsigned     cover_return_lane1;

  // Quads kept across a reset, one of which returns once a new quad takes its ring index
  bit                          keep_stale;
  pending_t                    stale          [$];
  int unsigned                 stale_hold = 3000;
  logic        [LANES-1:0]     return_stale;

  initial begin
    void'($value$plusargs("shd_ready=%d", ready_percent));
    void'($value$plusargs("shd_lat_min=%d", latency_min));
    void'($value$plusargs("shd_lat_max=%d", latency_max));
    issue_ready       = 1'b0;
    return_valid      = 1'b0;
    return_lane_valid = '0;
    return_quad       = '0;
  end

  // Returns within a cycle of the watchdog bound may be reported or not
  function automatic void count_overdue(input longint unsigned latency);
    if (watchdog_bound == 0) return;
    if (latency > longint'(watchdog_bound) + 1) overdue_min++;
    if (latency + 1 >= longint'(watchdog_bound)) overdue_max++;
  endfunction

  // A return of a tag that is not outstanding
  function automatic void push_bad_return();
    wz_shader_return_t quad;
    int unsigned       tag;
    tag = 0;
    while (issued.exists(tag) && tag + 1 < ring_size) tag++;
    quad     = '0;
    quad.tag = TAG_W'(tag);
    pending.push_back('{quad: quad, due_cycle: cycle, stale: 1'b0});
    bad_returns++;
  endfunction

  function automatic bit idle();
    return pending.size() == 0 && !return_valid;
  endfunction

  function automatic wz_shader_return_t shade(input wz_shader_issue_t quad);
    wz_shader_return_t result;
    result     = '0;
    result.tag = quad.tag;
    for (int pixel = 0; pixel < QUAD_PIXELS; pixel++) begin
      logic [31:0] px;
      logic [31:0] py;
      bit          discard;
      logic [31:0] depth;
      quad_pixel(quad.tile_x, quad.tile_y, quad.quad_idx, pixel, px, py);
      shader_outputs(int'(quad.draw_idx), px, py, discard, depth);
      result.discard[pixel]      = discard;
      result.depth[pixel*32+:32] = depth;
    end
    return result;
  endfunction

  function automatic void accept(input wz_shader_issue_t quad);
    int unsigned key;
    key = int'(quad.tag[TAG_W-1:0]);
    if (issued.exists(key)) begin
      tb_error("shader", $sformatf("tag %0d issued again while outstanding", quad.tag));
    end
    if (key >= ring_size) begin
      tb_error("shader", $sformatf("tag %0d outside the ring of %0d", quad.tag, ring_size));
    end
    if (issued_total - returned_total >= quads_in_flight) begin
      tb_error("shader", $sformatf(
               "tag %0d issued with %0d quads already outstanding", quad.tag, issued_total - returned_total));
    end
    issued_total++;
    log_order("I", int'(quad.tag));
    if (quad.coverage == '0) begin
      tb_error("shader", $sformatf("tag %0d issued with empty coverage", quad.tag));
    end
    issued_tag[key] = quad.tag;
    issued[key] = '{
        tile_x: quad.tile_x,
        tile_y: quad.tile_y,
        quad_idx: quad.quad_idx,
        draw_idx: quad.draw_idx,
        coverage: quad.coverage,
        issue_cycle: cycle,
        returned: 0
    };
    pending.push_back('{quad: shade(quad), due_cycle: cycle + 64'($urandom_range(latency_max, latency_min)),
                        stale: 1'b0});
    quads_issued++;

    // The old quad of this ring index returns now with the tag it was issued under, and the new
    // quad's own return is held back so that only the old one can complete it
    if (stale.size() != 0) begin
      int match;
      match = -1;
      foreach (stale[i]) begin
        if (match < 0 && int'(stale[i].quad.tag) % ring_size == key % ring_size) match = i;
      end
      if (match >= 0) begin
        pending[pending.size()-1].due_cycle = cycle + longint'(stale_hold);
        pending.push_back('{quad: stale[match].quad, due_cycle: cycle, stale: 1'b1});
        tb_note("shader", $sformatf("tag %0d issued before the reset returns after tag %0d is issued",
                                    stale[match].quad.tag, quad.tag));
        stale.delete();
      end
    end
  endfunction

  // Issue side
  always @(posedge clk) begin
    if (!rst_n) begin
      issue_ready <= 1'b0;
      issued_total = 0;
    end else begin
      if (issue_valid && probe_armed && probe_accepted && !probe_done) begin
        probe_latency = int'(cycle - probe_accept_cycle);
        probe_done    = 1'b1;
      end
      if (issue_valid && !issue_ready) cover_issue_stalls++;
      if (issue_valid && issue_ready) begin
        if (issue_lane_valid == 2'b11) cover_issue_pairs++;
        if (!issue_lane_valid[0]) tb_error("shader", "issue with lane 1 valid and lane 0 idle");
        for (int lane = 0; lane < LANES; lane++) begin
          if (issue_lane_valid[lane]) accept(issue_quad[lane]);
        end
      end
      issue_ready <= force_ready || chance(ready_percent);
    end
  end

  // Return side: any two due quads, in random order, any lane mask
  always @(posedge clk) begin
    if (!rst_n) begin
      if (keep_stale) begin
        stale = pending;
        keep_stale = 1'b0;
      end
      pending.delete();
      returned_total = 0;
      return_valid      <= 1'b0;
      return_lane_valid <= '0;
      return_stale      <= '0;
    end else begin
      if (return_valid && return_ready) begin
        for (int lane = 0; lane < LANES; lane++) begin
          if (return_lane_valid[lane]) begin
            int unsigned key;
            key = int'(return_quad[lane].tag[TAG_W-1:0]);
            if (return_stale[lane]) begin
              fault_trigger(FAULT_BAD_RETURN, ADDR_W'(return_quad[lane].tag));
            end else if (issued.exists(key) && !issued[key].returned && issued_tag[key] == return_quad[lane].tag) begin
              issued[key].returned = 1'b1;
              returned_total++;
              count_overdue(cycle - issued[key].issue_cycle);
            end else begin
              fault_trigger(FAULT_BAD_RETURN, ADDR_W'(return_quad[lane].tag));
            end
          end
        end
      end
      if (!return_valid || return_ready) begin
        int                            due   [$];
        logic              [LANES-1:0] lanes;
        wz_shader_return_t [LANES-1:0] quads;
        logic              [LANES-1:0] stales;
        return_valid <= 1'b0;
        stales = '0;
        due.delete();
        lanes = '0;
        quads = '0;
        foreach (pending[i]) begin
          if (pending[i].due_cycle <= cycle) due.push_back(i);
        end
        due.shuffle();
        if (due.size() != 0) begin
          int unsigned count;
          count = (due.size() > 1 && chance(60)) ? 2 : 1;
          for (int lane = 0; lane < int'(count); lane++) begin
            quads[lane]  = pending[due[lane]].quad;
            stales[lane] = pending[due[lane]].stale;
            lanes[lane]  = 1'b1;
          end
          // a lone quad goes out on either lane
          if (count == 1 && chance(30)) begin
            quads[1]  = quads[0];
            quads[0]  = '0;
            stales[1] = stales[0];
            stales[0] = 1'b0;
            lanes     = 2'b10;
            cover_return_lane1++;
          end
          due = due[0:count-1];
          due.rsort();
          foreach (due[i]) pending.delete(due[i]);
          return_valid      <= 1'b1;
          return_lane_valid <= lanes;
          return_quad       <= quads;
          return_stale      <= stales;
        end
      end
    end
  end

  // Overdue quads, at the cycle the watchdog bound runs out
  always @(posedge clk) begin
    if (rst_n && fault_watch && watchdog_bound != 0) begin
      foreach (issued[key]) begin
        if (!issued[key].returned && cycle == issued[key].issue_cycle + longint'(watchdog_bound)) begin
          fault_trigger(FAULT_WATCHDOG, ADDR_W'(issued_tag[key]));
        end
      end
    end
  end

  a_issue_hold :
  assert property (@(posedge clk) disable iff (!rst_n) issue_valid && !issue_ready |=> issue_valid && $stable(
      {issue_lane_valid, issue_quad}
  ))
  else $error("shader: issue payload changed while waiting");
  a_no_issue_in_reset :
  assert property (@(posedge clk) reset_checks_on && !rst_n |-> !issue_valid && !return_ready)
  else $error("shader: issue valid or return ready asserted in reset");

endmodule
