// =============================================================================
// wz_tb_cbe.sv : Color back end model checking primitive order
// =============================================================================

module wz_tb_cbe
  import wz_pkg::*;
  import wz_tb_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     valid,
    output logic                     ready,
    input  logic         [LANES-1:0] lane_valid,
    input  wz_cbe_quad_t [LANES-1:0] quad
);

  typedef struct {
    logic [TILE_COORD_W-1:0] tile_x;
    logic [TILE_COORD_W-1:0] tile_y;
    logic [QUAD_IDX_W-1:0]   quad_idx;
    logic [DRAW_IDX_W-1:0]   draw_idx;
    logic [QUAD_COV_W-1:0]   issued_coverage;
    logic [QUAD_COV_W-1:0]   final_coverage;
    bit                      poisoned;
    bit                      poisoned_free;
    bit                      poisoned_sticky;
    bit                      aborted;
    int unsigned             group;
  } expect_t;

  expect_t                     expected           [$];
  int unsigned                 segment_start      [$];
  int unsigned                 segment;
  int unsigned                 next_index;
  int unsigned                 ready_percent = 80;
  bit                          force_ready;
  bit                          abort_window;
  longint unsigned             received;
  longint unsigned             mismatches;
  int unsigned                 cover_pairs;
  int unsigned                 cover_stalls;
  int unsigned                 cover_poisoned;
  bit                          tile_poisoned      [string];

  initial begin
    void'($value$plusargs("cbe_ready=%d", ready_percent));
    ready = 1'b0;
  end

  function automatic void load(input string path);
    int      fd;
    string   kind;
    expect_t e;
    int      fields;
    int      poisoned;
    int      aborted;
    int      group;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      tb_error("cbe", $sformatf("cannot open %s", path));
      return;
    end
    segment_start.push_back(0);
    while ($fscanf(
        fd, "%s", kind
    ) == 1) begin
      if (kind == "S") begin
        segment_start.push_back(expected.size());
        continue;
      end
      fields = $fscanf(
          fd,
          "%h %h %h %h %h %h %d %d %d",
          e.tile_x,
          e.tile_y,
          e.quad_idx,
          e.draw_idx,
          e.issued_coverage,
          e.final_coverage,
          poisoned,
          aborted,
          group
      );
      if (kind != "Q" || fields != 9) begin
        tb_error("cbe", $sformatf("unparsed line in %s", path));
        break;
      end
      // 2 leaves the flag free, for a tile whose poisoning depends on eviction timing. 3 leaves it free
      // until the tile's first poisoned report, after which every report of the tile must be poisoned.
      e.poisoned        = poisoned[0];
      e.poisoned_free   = (poisoned == 2) || (poisoned == 3);
      e.poisoned_sticky = (poisoned == 3);
      e.aborted         = aborted[0];
      e.group           = group;
      expected.push_back(e);
    end
    segment_start.push_back(expected.size());
    $fclose(fd);
    next_index = 0;
  endfunction

  // Quads of the current segment reported so far
  function automatic int unsigned segment_count();
    return next_index - segment_start[segment];
  endfunction

  // Quads the commands pushed so far will produce, set by the sequencer
  int unsigned expected_so_far;

  function automatic int unsigned segment_total();
    return segment_start[segment+1] - segment_start[segment];
  endfunction

  // Optional groups are the quads of a packet that HiZ may cull; they come all or not at all
  function automatic bit only_optional_left(input int unsigned count);
    for (int unsigned index = next_index; index < segment_start[segment] + count; index++) begin
      if (index >= segment_start[segment+1] || expected[index].group == 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void skip_optional(input int unsigned count);
    if (only_optional_left(count)) next_index = segment_start[segment] + count;
  endfunction

  function automatic bit same_quad(input issued_t rec, input expect_t e);
    return rec.tile_x == e.tile_x && rec.tile_y == e.tile_y && rec.quad_idx == e.quad_idx
        && rec.draw_idx == e.draw_idx && rec.coverage == e.issued_coverage;
  endfunction

  function automatic void skip_culled(input issued_t rec);
    while (next_index < segment_start[segment+1] && expected[next_index].group != 0
           && !same_quad(rec, expected[next_index])) begin
      int unsigned group;
      group = expected[next_index].group;
      while (next_index < segment_start[segment+1] && expected[next_index].group == group) next_index++;
    end
  endfunction

  function automatic void next_segment();
    abort_window    = 1'b0;
    expected_so_far = 0;
    segment++;
    next_index = segment_start[segment];
  endfunction

  function automatic string coverage_diff(input expect_t e, input logic [QUAD_COV_W-1:0] expect_cov,
                                          input logic [QUAD_COV_W-1:0] seen_cov);
    string text;
    int    shown;
    text  = "";
    shown = 0;
    for (int bit_index = 0; bit_index < QUAD_COV_W; bit_index++) begin
      if (expect_cov[bit_index] !== seen_cov[bit_index] && shown < 6) begin
        logic [31:0] px;
        logic [31:0] py;
        quad_pixel(e.tile_x, e.tile_y, e.quad_idx, bit_index / 8, px, py);
        text = {
          text,
          $sformatf(
              " [pixel (%0d, %0d) sample %0d expected %0d seen %0d]",
              px,
              py,
              bit_index % 8,
              expect_cov[bit_index],
              seen_cov[bit_index]
          )
        };
        shown++;
      end
    end
    return text;
  endfunction

  function automatic void check(input wz_cbe_quad_t seen);
    int unsigned key;
    expect_t     e;
    issued_t     rec;
    string       where;
    string       tile_key;
    key = int'(seen.tag);
    received++;
    if (!issued.exists(key)) begin
      log_order("C", int'(seen.tag));
      tb_error("cbe", $sformatf("tag %0d reported but not outstanding at the shader port", seen.tag));
      mismatches++;
      return;
    end
    rec = issued[key];
    issued.delete(key);
    skip_culled(rec);
    if (abort_window) begin
      // a discarding abort retires unissued quads silently, so the report may skip expected quads
      int unsigned index;
      index = next_index;
      while (index < segment_start[segment+1] && !same_quad(rec, expected[index])) index++;
      if (index < segment_start[segment+1]) next_index = index;
      if (seen.aborted) begin
        if (seen.coverage != '0 || seen.poisoned) begin
          tb_error("cbe", $sformatf("aborted report of tag %0d with coverage %08x poisoned %0d", seen.tag,
                                    seen.coverage, seen.poisoned));
        end
        log_order("C", int'(seen.tag));
        if (index < segment_start[segment+1]) next_index++;
        return;
      end
    end else if (seen.aborted) begin
      tb_error("cbe", $sformatf("tag %0d reported aborted outside a discarding abort", seen.tag));
    end
    log_order("C", int'(seen.tag), int'(next_index - segment_start[segment]));
    if (!rec.returned && !seen.aborted) begin
      tb_error("cbe", $sformatf("tag %0d reported before its shader return", seen.tag));
    end
    if (next_index >= segment_start[segment+1]) begin
      tb_error("cbe", $sformatf(
               "tag %0d (tile %0d,%0d quad %0d) reported beyond the %0d expected quads",
               seen.tag,
               rec.tile_x,
               rec.tile_y,
               rec.quad_idx,
               segment_total()
               ));
      mismatches++;
      return;
    end
    e = expected[next_index];
    where = $sformatf(
        "%s quad #%0d (tile %0d,%0d quad %0d draw %0d)",
        test_name,
        segment_count(),
        e.tile_x,
        e.tile_y,
        e.quad_idx,
        e.draw_idx
    );
    next_index++;
    if (rec.tile_x != e.tile_x || rec.tile_y != e.tile_y || rec.quad_idx != e.quad_idx
        || rec.draw_idx != e.draw_idx) begin
      tb_error("cbe", $sformatf(
               "%s: out of order, seen tag %0d for tile %0d,%0d quad %0d draw %0d",
               where,
               seen.tag,
               rec.tile_x,
               rec.tile_y,
               rec.quad_idx,
               rec.draw_idx
               ));
      mismatches++;
      return;
    end
    if (rec.coverage != e.issued_coverage) begin
      tb_error("cbe", $sformatf(
               "%s: issued coverage expected %08x seen %08x%s",
               where,
               e.issued_coverage,
               rec.coverage,
               coverage_diff(
                   e, e.issued_coverage, rec.coverage
               )
               ));
      mismatches++;
    end
    tile_key = $sformatf("%0d %0d %0d", segment, e.tile_x, e.tile_y);
    if (e.poisoned_sticky && tile_poisoned.exists(tile_key) && !seen.poisoned) begin
      tb_error("cbe", $sformatf("%s: not poisoned after an earlier report of the tile was poisoned", where));
      mismatches++;
    end
    if (e.poisoned_sticky && seen.poisoned) tile_poisoned[tile_key] = 1'b1;
    if (seen.coverage != e.final_coverage || (seen.poisoned != e.poisoned && !e.poisoned_free)
        || seen.aborted != e.aborted) begin
      tb_error("cbe", $sformatf(
               "%s: final coverage expected %08x p%0d a%0d seen %08x p%0d a%0d%s",
               where,
               e.final_coverage,
               e.poisoned,
               e.aborted,
               seen.coverage,
               seen.poisoned,
               seen.aborted,
               coverage_diff(
                   e, e.final_coverage, seen.coverage
               )
               ));
      mismatches++;
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      ready <= 1'b0;
    end else begin
      if (valid && !ready) cover_stalls++;
      if (valid && ready) begin
        if (lane_valid == 2'b11) cover_pairs++;
        for (int lane = 0; lane < LANES; lane++)
        cover_poisoned += int'(lane_valid[lane] && quad[lane].poisoned);
        if (!lane_valid[0]) tb_error("cbe", "transfer with lane 1 valid and lane 0 idle");
        for (int lane = 0; lane < LANES; lane++) begin
          if (lane_valid[lane]) check(quad[lane]);
        end
        last_cbe_cycle = cycle;
      end
      ready <= force_ready || chance(ready_percent);
    end
  end

  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(
      {lane_valid, quad}
  ))
  else $error("cbe: payload changed while waiting");
  a_no_valid_in_reset :
  assert property (@(posedge clk) reset_checks_on && !rst_n |-> !valid)
  else $error("cbe: valid asserted in reset");
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(valid))
  else $error("cbe: unknown valid");

endmodule
