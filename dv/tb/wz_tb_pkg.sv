// =============================================================================
// wz_tb_pkg.sv : Shared testbench state and shader hash
// =============================================================================

package wz_tb_pkg;
  import wz_pkg::*;

  // ===========================================================================
  // Test status
  // ===========================================================================

  longint unsigned cycle = 0;
  int unsigned quads_in_flight = QUADS_IN_FLIGHT_DEFAULT;
  int unsigned ring_size = 2 * QUADS_IN_FLIGHT_DEFAULT;
  int unsigned error_count;
  int unsigned error_limit = 40;
  string test_dir = ".";
  string test_name = "unnamed";

  function automatic void tb_error(input string unit_name, input string text);
    error_count++;
    if (error_count <= error_limit) begin
      $display("[%0d] ERROR %s: %s", cycle, unit_name, text);
    end
    if (error_count == error_limit) begin
      $display("[%0d] further errors are counted but not printed", cycle);
    end
    if (error_count == 5 * error_limit) begin
      $display("TEST %s FAIL (stopped after %0d errors)", test_name, error_count);
      $finish;
    end
  endfunction

  // Issue and report order, for the order check of the runner
  int order_log;

  // Reports carry the index of the expected quad they were matched with, or -1
  function automatic void log_order(input string kind, input int unsigned tag, input int entry = -1);
    if (order_log != 0) $fdisplay(order_log, "%s %0d %0d", kind, tag, entry);
  endfunction

  function automatic void tb_note(input string unit_name, input string text);
    $display("[%0d] %s: %s", cycle, unit_name, text);
  endfunction

  // Percent chance, for ready and valid throttling
  function automatic bit chance(input int unsigned percent);
    return ($urandom_range(99, 0) < percent);
  endfunction

  // ===========================================================================
  // Shader programs (the same hash as the Python model)
  // ===========================================================================

  localparam logic [31:0] SALT_DISCARD = 32'h0000_D15C;
  localparam logic [31:0] SALT_DEPTH = 32'h0000_DE97;
  localparam logic [31:0] SALT_SPECIAL = 32'h0000_5FEC;

  localparam logic [31:0] SPECIAL_DEPTHS[16] = '{
      32'h7FC0_0000,
      32'h7F80_0001,
      32'hFFC0_0000,
      32'h8000_0000,
      32'h0000_0000,
      32'h3F80_0000,
      32'h3F80_0001,
      32'h4000_0000,
      32'h7F80_0000,
      32'hFF80_0000,
      32'hBF80_0000,
      32'h0000_0001,
      32'h007F_FFFF,
      32'h3F7F_FFFF,
      32'h3E80_0000,
      32'h3F00_0000
  };

  typedef struct {
    int unsigned discard;
    bit          has_depth;
    logic [31:0] depth_lo;
    logic [31:0] depth_hi;
    int unsigned special;
  } program_t;

  program_t programs[DRAW_STATES];
  logic [31:0] scene_seed;

  function automatic logic [31:0] mix32(input logic [31:0] value);
    logic [31:0] x;
    x = value;
    x = x ^ (x >> 16);
    x = x * 32'h7FEB_352D;
    x = x ^ (x >> 15);
    x = x * 32'h846C_A68B;
    x = x ^ (x >> 16);
    return x;
  endfunction

  function automatic logic [31:0] pixel_hash(input int unsigned draw_idx, input logic [31:0] salt,
                                             input logic [31:0] px, input logic [31:0] py);
    logic [31:0] h;
    h = mix32(scene_seed ^ (32'(draw_idx) << 16) ^ salt);
    h = mix32(h ^ px);
    return mix32(h ^ py);
  endfunction

  function automatic void shader_outputs(input int unsigned draw_idx, input logic [31:0] px,
                                         input logic [31:0] py, output bit discard,
                                         output logic [31:0] depth);
    logic [31:0] h_discard;
    logic [31:0] h_depth;
    logic [31:0] h_special;
    logic [32:0] span;
    program_t    shader_program;
    shader_program = programs[draw_idx];
    h_discard = pixel_hash(draw_idx, SALT_DISCARD, px, py);
    discard = ({24'd0, h_discard[7:0]} < shader_program.discard);
    h_depth = pixel_hash(draw_idx, SALT_DEPTH, px, py);
    if (!shader_program.has_depth) begin
      depth = h_depth;
      return;
    end
    span      = 33'(shader_program.depth_hi) - 33'(shader_program.depth_lo) + 33'd1;
    depth     = shader_program.depth_lo + 32'(33'(h_depth) % span);
    h_special = pixel_hash(draw_idx, SALT_SPECIAL, px, py);
    if ({24'd0, h_special[7:0]} < shader_program.special) begin
      depth = SPECIAL_DEPTHS[h_special[11:8]];
    end
  endfunction

  function automatic void load_programs(input string path);
    int                 fd;
    int                 index;
    int unsigned        discard;
    int unsigned        has_depth;
    logic        [31:0] lo;
    logic        [31:0] hi;
    int unsigned        special;
    foreach (programs[i]) begin
      programs[i] = '{discard: 0, has_depth: 0, depth_lo: 0, depth_hi: 0, special: 0};
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      tb_error("tb", $sformatf("cannot open %s", path));
      return;
    end
    while ($fscanf(
        fd, "%d %d %d %h %h %d", index, discard, has_depth, lo, hi, special
    ) == 6) begin
      programs[index] = '{
          discard: discard,
          has_depth: has_depth[0],
          depth_lo: lo,
          depth_hi: hi,
          special: special
      };
    end
    $fclose(fd);
  endfunction

  // Absolute pixel of a quad-relative pixel
  function automatic void quad_pixel(input logic [TILE_COORD_W-1:0] tile_x,
                                     input logic [TILE_COORD_W-1:0] tile_y,
                                     input logic [QUAD_IDX_W-1:0] quad_idx, input int unsigned pixel,
                                     output logic [31:0] px, output logic [31:0] py);
    logic [5:0] morton;
    morton = {quad_idx, 2'(pixel)};
    px     = 32'(tile_x) * 8 + 32'({morton[4], morton[2], morton[0]});
    py     = 32'(tile_y) * 8 + 32'({morton[5], morton[3], morton[1]});
  endfunction

  // ===========================================================================
  // Quads between the shader model and the color back end checker
  // ===========================================================================

  typedef struct {
    logic [TILE_COORD_W-1:0] tile_x;
    logic [TILE_COORD_W-1:0] tile_y;
    logic [QUAD_IDX_W-1:0]   quad_idx;
    logic [DRAW_IDX_W-1:0]   draw_idx;
    logic [QUAD_COV_W-1:0]   coverage;
    longint unsigned         issue_cycle;
    bit                      returned;
  } issued_t;

  issued_t issued[int unsigned];

  // Latency probe and throughput window
  bit probe_armed;
  longint unsigned probe_accept_cycle;
  bit probe_accepted;
  bit measuring;
  longint unsigned measure_first_accept;
  bit measure_started;
  longint unsigned measure_samples;
  longint unsigned last_cbe_cycle;

  // ===========================================================================
  // Fault detections for the record timing check
  // ===========================================================================

  // Each entry spans the cycles in which a fault can be detected, as seen at the ports or by the
  // injector: the beats of a failing or rejected fill, a failing write response, a bad return, an
  // overdue quad's bound, or the read of a corrupted word.
  typedef struct {
    longint unsigned   cycle;
    longint unsigned   last_cycle;
    int unsigned       cause;
    logic [ADDR_W-1:0] addr;
    bit                any_addr;
    bit                used;
  } fault_trigger_t;

  // The reset checks skip the first clock edge of the run. With random initial state the
  // synchronized reset can start low, which gives no edge, so flops behind it take their reset
  // value only at that first edge.
  bit reset_checks_on;

  bit             fault_watch;
  fault_trigger_t fault_triggers[$];

  function automatic void fault_trigger(input int unsigned cause, input logic [ADDR_W-1:0] addr,
                                        input bit any_addr = 0);
    if (fault_watch) begin
      fault_triggers.push_back('{cycle: cycle, last_cycle: cycle, cause: cause, addr: addr, any_addr: any_addr,
                                 used: 1'b0});
    end
  endfunction

endpackage
