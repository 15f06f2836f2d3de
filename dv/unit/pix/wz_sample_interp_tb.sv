// =============================================================================
// wz_sample_interp_tb.sv : Plane evaluation and conversion against the model
// =============================================================================

module wz_sample_interp_tb;
  import wz_pkg::*;

  localparam int unsigned InterpLat = 5;
  localparam int unsigned EvalLat = 3;
  localparam int unsigned MaxVectors = 4000;

  typedef logic [QUAD_COV_W-1:0][ZFIX_W-1:0] zfix_quad_t;
  typedef logic [QUAD_COV_W-1:0][SAMPLE_WORD_W-1:0] word_quad_t;

  logic                                                    clk;
  logic                                                    rst_n;
  logic                                                    early_interp_valid;
  logic     [LANES-1:0]                                    early_interp_lane_valid;
  wz_quad_t [LANES-1:0]                                    early_interp_quad;
  logic                                                    interp_early_valid;
  logic     [LANES-1:0]                                    interp_early_lane_valid;
  logic     [LANES-1:0][QUAD_COV_W-1:0][SAMPLE_WORD_W-1:0] interp_early_depth;

  wz_sample_interp #(
      .MSAA_MAX(8)
  ) dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .early_interp_valid     (early_interp_valid),
      .early_interp_lane_valid(early_interp_lane_valid),
      .early_interp_quad      (early_interp_quad),
      .interp_early_valid     (interp_early_valid),
      .interp_early_lane_valid(interp_early_lane_valid),
      .interp_early_depth     (interp_early_depth)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  wz_pix_watchdog u_watchdog (.clk(clk));

  // Model vectors
  logic       [ 1:0] vec_format [MaxVectors];
  logic       [ 1:0] vec_samples[MaxVectors];
  logic       [ 3:0] vec_quad   [MaxVectors];
  logic       [35:0] vec_a      [MaxVectors];
  logic       [31:0] vec_b      [MaxVectors];
  logic       [31:0] vec_c      [MaxVectors];
  zfix_quad_t        vec_zfix   [MaxVectors];
  word_quad_t        vec_word   [MaxVectors];
  int                vec_count;

  task automatic load_vectors(input string path);
    int file;
    int fields;
    logic [63:0] value;
    logic [63:0] head[6];
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);
    vec_count = 0;
    while (vec_count < MaxVectors) begin
      fields = 0;
      for (int index = 0; index < 6; index++) begin
        fields += $fscanf(file, "%h", head[index]);
      end
      if (fields <= 0) break;
      if (fields != 6) $fatal(1, "unparsed vector %0d", vec_count);
      vec_format[vec_count]  = head[0][1:0];
      vec_samples[vec_count] = head[1][1:0];
      vec_quad[vec_count]    = head[2][3:0];
      vec_a[vec_count]       = head[3][35:0];
      vec_b[vec_count]       = head[4][31:0];
      vec_c[vec_count]       = head[5][31:0];
      for (int index = 0; index < QUAD_COV_W; index++) begin
        if ($fscanf(file, "%h", value) != 1) $fatal(1, "short vector %0d", vec_count);
        vec_zfix[vec_count][index] = value[32:0];
      end
      for (int index = 0; index < QUAD_COV_W; index++) begin
        if ($fscanf(file, "%h", value) != 1) $fatal(1, "short vector %0d", vec_count);
        vec_word[vec_count][index] = value[31:0];
      end
      vec_count++;
    end
    $fclose(file);
    if (vec_count < 50) $fatal(1, "too few vectors");
  endtask

  // Expected traffic
  typedef struct {
    logic       valid;
    logic [1:0] lane_valid;
    int         vector[2];
  } expect_t;

  expect_t expect_q      [$];
  int      errors;
  int      quads_checked;

  function automatic int samples_of(input int vector);
    return 1 << vec_samples[vector];
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      expect_t want;
      want.valid      = early_interp_valid;
      want.lane_valid = early_interp_valid ? early_interp_lane_valid : 2'b00;
      want.vector[0]  = drive_vector[0];
      want.vector[1]  = drive_vector[1];
      expect_q.push_back(want);
      if (expect_q.size() > InterpLat) begin
        want = expect_q.pop_front();
        if (interp_early_valid !== want.valid || interp_early_lane_valid !== want.lane_valid) begin
          $error("valid %b/%b, expected %b/%b", interp_early_valid, interp_early_lane_valid, want.valid,
                 want.lane_valid);
          errors++;
        end else begin
          for (int lane = 0; lane < LANES; lane++) begin
            if (want.lane_valid[lane]) begin
              int vector;
              vector = want.vector[lane];
              quads_checked++;
              for (int pixel = 0; pixel < 4; pixel++) begin
                for (int sample = 0; sample < samples_of(vector); sample ++) begin
                  if (interp_early_depth[lane][pixel*8+sample] !== vec_word[vector][pixel*8+sample]) begin
                    $error("vector %0d lane %0d pixel %0d sample %0d: %h, expected %h", vector, lane, pixel,
                           sample, interp_early_depth[lane][pixel*8+sample],
                           vec_word[vector][pixel*8+sample]);
                    errors++;
                  end
                end
              end
            end
          end
        end
      end
    end
  end

  // Plane values at the evaluation output, lane 0
  int eval_vector_q[$];
  always @(posedge clk) begin
    if (rst_n) begin
      eval_vector_q.push_back((early_interp_valid && early_interp_lane_valid[0]) ? drive_vector[0] : -1);
      if (eval_vector_q.size() > EvalLat) begin
        int vector;
        vector = eval_vector_q.pop_front();
        if (vector >= 0) begin
          for (int pixel = 0; pixel < 4; pixel++) begin
            for (int sample = 0; sample < samples_of(vector); sample ++) begin
              if (dut.g_eval[0].u_plane_eval.eval_zfix_out[pixel*8+sample] !== vec_zfix[vector][pixel*8+sample])
              begin
                $error("vector %0d zfix pixel %0d sample %0d: %h, expected %h", vector, pixel, sample,
                       dut.g_eval[0].u_plane_eval.eval_zfix_out[pixel*8+sample],
                       vec_zfix[vector][pixel*8+sample]);
                errors++;
              end
            end
          end
        end
      end
    end
  end

  int drive_vector[2];

  function automatic wz_quad_t quad_of(input int vector);
    wz_quad_t quad;
    quad              = wz_quad_t'($urandom());
    quad.format       = wz_format_e'(vec_format[vector]);
    quad.samples_log2 = vec_samples[vector];
    quad.quad_idx     = vec_quad[vector];
    quad.plane_a      = vec_a[vector];
    quad.plane_b      = vec_b[vector];
    quad.plane_c      = vec_c[vector];
    return quad;
  endfunction

  initial begin
    string path;
    int unsigned seed;
    int next;
    errors        = 0;
    quads_checked = 0;
    drive_vector  = '{0, 0};
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "+vectors=<dir>/plane.hex is required");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    load_vectors(path);

    rst_n                   = 1'b0;
    early_interp_valid      = 1'b0;
    early_interp_lane_valid = '0;
    early_interp_quad       = '0;
    repeat (3) @(posedge clk);
    #0.5 rst_n = 1'b1;

    for (int pass = 0; pass < 2; pass++) begin
      next = 0;
      while (next < vec_count) begin
        @(negedge clk);
        early_interp_valid      = 1'b0;
        early_interp_lane_valid = '0;
        if (pass == 0 || $urandom_range(0, 2) != 0) begin
          int partner;
          early_interp_valid      = 1'b1;
          early_interp_lane_valid = 2'b01;
          drive_vector[0]         = next;
          early_interp_quad[0]    = quad_of(next);
          early_interp_quad[1]    = wz_quad_t'($urandom());
          // lane 1 takes the next vector with the same sample count, at up to 4x
          partner                 = -1;
          if (vec_samples[next] != 2'd3) begin
            for (int search = next + 1; search < vec_count && search < next + 16; search++) begin
              if (vec_samples[search] == vec_samples[next]) begin
                partner = search;
                break;
              end
            end
          end
          if (partner >= 0 && $urandom_range(0, 4) != 0) begin
            early_interp_lane_valid = 2'b11;
            drive_vector[1]         = partner;
            early_interp_quad[1]    = quad_of(partner);
          end
          next++;
        end
        if (pass == 1 && next == vec_count / 2 && early_interp_valid) begin
          // reset in mid-traffic
          @(posedge clk);
          #0.1 rst_n = 1'b0;
          early_interp_valid = 1'b0;
          expect_q.delete();
          eval_vector_q.delete();
          @(posedge clk);
          #0.1;
          if (interp_early_valid !== 1'b0) begin
            $error("valid during reset");
            errors++;
          end
          rst_n = 1'b1;
        end
      end
    end
    @(negedge clk);
    early_interp_valid = 1'b0;
    repeat (InterpLat + 2) @(posedge clk);
    if (quads_checked < vec_count) begin
      $error("only %0d quads checked", quads_checked);
      errors++;
    end
    if (errors != 0) $fatal(1, "wz_sample_interp_tb FAILED: %0d errors", errors);
    $display("wz_sample_interp_tb PASSED: %0d quads checked", quads_checked);
    $finish;
  end

endmodule
