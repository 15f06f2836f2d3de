// =============================================================================
// wz_codec_tb.sv : Codec testbench against the reference model vectors
// =============================================================================

// Vector parsing mixes file integers with port fields
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
// Vector fields are plain integers of which the ports take the low bits
/* verilator lint_off UNUSEDSIGNAL */

module wz_codec_tb #(
    parameter int unsigned MSAA_MAX = 8
);
  import wz_pkg::*;

  localparam int unsigned WatchdogCycles = 2000000;
  localparam int unsigned EncRepeats = 6;

  typedef logic [AXI_DATA_W-1:0] beat_t;

  typedef struct {
    string name;
    int    format;
    int    samples_log2;
    int    compress_en;
    beat_t beats[$];
  } enc_case_t;

  typedef struct {
    string name;
    int    format;
    int    samples_log2;
    int    state;
    int    reject;
    beat_t beats[$];
    beat_t expect_beats[$];
  } dec_case_t;

  typedef struct {
    int    state;
    int    range_lo;
    int    range_hi;
    int    error;
    beat_t beats[$];
    logic  stencil[$];
    logic  beat_error[$];
  } enc_result_t;

  typedef struct {
    int    reject;
    int    error;
    beat_t beats[$];
    logic  stencil[$];
    int    gaps;
    int    transfers;
  } dec_result_t;

  logic                     clk;
  logic                     rst_n;
  logic                     enc_in_valid;
  logic                     enc_in_ready;
  wz_codec_enc_tile_t       enc_in_tile;
  wz_codec_lines_t          enc_in_lines;
  logic                     enc_out_valid;
  logic                     enc_out_ready;
  wz_codec_enc_info_t       enc_out_info;
  wz_codec_enc_beat_t       enc_out_beat;
  logic                     dec_in_valid;
  logic                     dec_in_ready;
  wz_codec_dec_tile_t       dec_in_tile;
  wz_codec_beat_t           dec_in_beat;
  logic                     dec_out_valid;
  logic                     dec_out_ready;
  wz_codec_dec_lines_t      dec_out_lines;
  logic               [1:0] corrected;
  logic                     idle;
  logic                     enc_idle;
  logic                     dec_idle;

  wz_codec #(
      .MSAA_MAX(MSAA_MAX)
  ) u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cache_codec_enc_valid(enc_in_valid),
      .cache_codec_enc_ready(enc_in_ready),
      .cache_codec_enc_tile (enc_in_tile),
      .cache_codec_enc_lines(enc_in_lines),
      .codec_cache_enc_valid(enc_out_valid),
      .codec_cache_enc_ready(enc_out_ready),
      .codec_cache_enc_info (enc_out_info),
      .codec_cache_enc_beat (enc_out_beat),
      .cache_codec_dec_valid(dec_in_valid),
      .cache_codec_dec_ready(dec_in_ready),
      .cache_codec_dec_tile (dec_in_tile),
      .cache_codec_dec_beat (dec_in_beat),
      .codec_cache_dec_valid(dec_out_valid),
      .codec_cache_dec_ready(dec_out_ready),
      .codec_cache_dec_lines(dec_out_lines),
      .codec_cache_corrected(corrected),
      .codec_cache_enc_idle (enc_idle),
      .codec_cache_dec_idle (dec_idle)
  );

  assign idle = enc_idle && dec_idle;

  // ===========================================================================
  // Clock, watchdog, checks
  // ===========================================================================

  int unsigned cycle;
  int unsigned passed;
  int unsigned failed;
  int unsigned corrected_count;
  int unsigned enc_in_stalls;
  int unsigned dec_in_stalls;
  int unsigned stall_percent;
  int unsigned seed;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    corrected_count <= corrected_count + corrected;
    if (enc_in_valid && !enc_in_ready) enc_in_stalls <= enc_in_stalls + 1;
    if (dec_in_valid && !dec_in_ready) dec_in_stalls <= dec_in_stalls + 1;
    if (cycle > WatchdogCycles) begin
      $display("FAIL watchdog: no progress after %0d cycles", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "codec unit test stopped by its cycle watchdog");
    end
  end

  // Transfer windows of the rate runs: first and last cycle with a transfer taken
  int unsigned enc_in_taken;
  int unsigned enc_in_first;
  int unsigned enc_in_last;
  int unsigned dec_out_taken;
  int unsigned dec_out_first;
  int unsigned dec_out_last;

  always @(posedge clk) begin
    if (enc_in_valid && enc_in_ready) begin
      if (enc_in_taken == 0) enc_in_first <= cycle;
      enc_in_last  <= cycle;
      enc_in_taken <= enc_in_taken + 1;
    end
    if (dec_out_valid && dec_out_ready) begin
      if (dec_out_taken == 0) dec_out_first <= cycle;
      dec_out_last  <= cycle;
      dec_out_taken <= dec_out_taken + 1;
    end
  end

  // Rates get a verdict of their own, so that a missed rate does not hide a wrong result
  int unsigned rates_met;
  int unsigned rates_missed;

  task automatic rate_check(input bit condition, input string what);
    if (condition) begin
      rates_met++;
    end else begin
      rates_missed++;
      $display("RATE MISSED %s", what);
    end
  endtask

  task automatic check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s", what);
    end
  endtask

  // ===========================================================================
  // Vectors
  // ===========================================================================

  enc_case_t enc_cases[$];
  dec_case_t dec_cases[$];

  task automatic read_vectors(input string path);
    int fd;
    string kind;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    forever begin
      void'($fscanf(fd, "%s", kind));
      if (kind == "E") begin
        enc_case_t ec;
        int count;
        void'($fscanf(
            fd, "%s %d %d %d %d", ec.name, ec.format, ec.samples_log2, ec.compress_en, count
        ));
        for (int i = 0; i < count; i++) begin
          beat_t b;
          void'($fscanf(fd, "%h", b));
          ec.beats.push_back(b);
        end
        enc_cases.push_back(ec);
      end else if (kind == "D") begin
        dec_case_t dc;
        int count_in;
        int count_out;
        void'($fscanf(
            fd,
            "%s %d %d %d %d %d %d",
            dc.name,
            dc.format,
            dc.samples_log2,
            dc.state,
            count_in,
            dc.reject,
            count_out
        ));
        for (int i = 0; i < count_in; i++) begin
          beat_t b;
          void'($fscanf(fd, "%h", b));
          dc.beats.push_back(b);
        end
        for (int i = 0; i < count_out; i++) begin
          beat_t b;
          void'($fscanf(fd, "%h", b));
          dc.expect_beats.push_back(b);
        end
        dec_cases.push_back(dc);
      end else begin
        break;
      end
    end
    $fclose(fd);
  endtask

  // ===========================================================================
  // Drivers and monitors
  // ===========================================================================

  function automatic bit stall();
    return ($urandom % 100) < stall_percent;
  endfunction

  // Two lines (four beats) per transfer, and a lone last line in line 0. Under backpressure
  // half of the pairs are sent as two lone lines.
  task automatic drive_enc(input enc_case_t ec);
    for (int i = 0; i < ec.beats.size(); i += 4) begin
      bit pair;
      pair = i + 4 <= ec.beats.size();
      if (pair && stall_percent != 0 && ($urandom % 2) == 0) begin
        for (int half = 0; half < 2; half++) begin
          while (stall()) begin
            enc_in_valid <= 1'b0;
            @(posedge clk);
          end
          enc_in_valid <= 1'b1;
          enc_in_tile.format <= wz_format_e'(ec.format);
          enc_in_tile.samples_log2 <= 2'(ec.samples_log2);
          enc_in_tile.compress_en <= 1'(ec.compress_en);
          enc_in_lines.data <= {256'(0), 256'(0), ec.beats[i+2*half+1], ec.beats[i+2*half]};
          enc_in_lines.pair <= 1'b0;
          enc_in_lines.last <= half == 1 && i + 4 >= ec.beats.size();
          @(negedge clk);
          while (!enc_in_ready) @(negedge clk);
          @(posedge clk);
        end
        continue;
      end
      while (stall()) begin
        enc_in_valid <= 1'b0;
        @(posedge clk);
      end
      enc_in_valid <= 1'b1;
      enc_in_tile.format <= wz_format_e'(ec.format);
      enc_in_tile.samples_log2 <= 2'(ec.samples_log2);
      enc_in_tile.compress_en <= 1'(ec.compress_en);
      enc_in_lines.data <= {
        pair ? ec.beats[i+3] : '0, pair ? ec.beats[i+2] : '0, ec.beats[i+1], ec.beats[i]
      };
      enc_in_lines.pair <= pair;
      enc_in_lines.last <= i + (pair ? 4 : 2) >= ec.beats.size();
      @(negedge clk);
      while (!enc_in_ready) @(negedge clk);
      @(posedge clk);
    end
  endtask

  task automatic collect_enc(output enc_result_t result);
    result.beats      = {};
    result.stencil    = {};
    result.beat_error = {};
    result.error      = 0;
    forever begin
      bit done;
      done = 0;
      enc_out_ready <= !stall();
      @(negedge clk);
      if (enc_out_valid && enc_out_ready) begin
        result.state = int'(enc_out_info.state);
        result.range_lo = int'(enc_out_info.range_lo);
        result.range_hi = int'(enc_out_info.range_hi);
        result.error |= int'(enc_out_beat.error);
        result.beats.push_back(enc_out_beat.data);
        result.stencil.push_back(enc_out_beat.stencil_plane);
        result.beat_error.push_back(enc_out_beat.error);
        done = enc_out_beat.last;
      end
      @(posedge clk);
      if (done) break;
    end
    check(result.beats.size() == int'(enc_out_info.beats), "encoder beat count matches its info");
  endtask

  task automatic drive_dec(input int format, input int samples_log2, input int state,
                           input beat_t beats[$]);
    for (int i = 0; i < beats.size(); i++) begin
      while (stall()) begin
        dec_in_valid <= 1'b0;
        @(posedge clk);
      end
      dec_in_valid <= 1'b1;
      dec_in_tile.format <= wz_format_e'(format);
      dec_in_tile.samples_log2 <= 2'(samples_log2);
      dec_in_tile.state <= wz_tile_state_e'(state);
      dec_in_beat.data <= beats[i];
      dec_in_beat.last <= i == beats.size() - 1;
      @(negedge clk);
      while (!dec_in_ready) @(negedge clk);
      @(posedge clk);
    end
  endtask

  // Gaps count cycles between output beats of one tile while ready is held
  task automatic collect_dec(output dec_result_t result);
    bit started;
    result.beats = {};
    result.stencil = {};
    result.reject = 0;
    result.error = 0;
    result.gaps = 0;
    result.transfers = 0;
    started = 0;
    forever begin
      bit done;
      done = 0;
      dec_out_ready <= !stall();
      @(negedge clk);
      if (dec_out_valid && dec_out_ready) begin
        started = 1;
        result.transfers++;
        for (int part = 0; part < (dec_out_lines.pair ? 4 : 2); part++) begin
          result.beats.push_back(dec_out_lines.data[part/2][AXI_DATA_W*(part%2)+:AXI_DATA_W]);
          result.stencil.push_back(dec_out_lines.stencil_plane);
        end
        if (dec_out_lines.last) begin
          result.reject = int'(dec_out_lines.reject);
          result.error = int'(dec_out_lines.error);
          done = 1;
        end
      end else if (started && dec_out_ready) begin
        result.gaps++;
      end
      @(posedge clk);
      if (done) break;
    end
  endtask

  // A decoded block leaves at one transfer (two lines) per clock once it starts, unless its
  // block beats, which arrive at one per clock, outnumber its transfers. A raw tile passes
  // at the input rate, one transfer per four beats.
  function automatic bit rate_ok(input int state, input int block_beats, input dec_result_t d);
    if (state == 3) return d.gaps <= 3 * d.transfers;
    return d.gaps <= ((block_beats > d.transfers) ? block_beats - d.transfers : 0);
  endfunction

  function automatic int raw_depth_beats(input int format, input int samples_log2);
    return (format == 0 ? 4 : 8) << samples_log2;
  endfunction

  function automatic bit stencil_flags_ok(input logic flags[$], input int format,
                                          input int samples_log2, input bit raw);
    for (int i = 0; i < flags.size(); i++) begin
      if (flags[i] != (raw && format == 2 && i >= raw_depth_beats(format, samples_log2))) return 0;
    end
    return 1;
  endfunction

  // ===========================================================================
  // Phases
  // ===========================================================================

  int results_fd;
  int unsigned enc_cycles;
  int unsigned enc_beats_in;

  // Encoder tiles back to back, results to the file, then each block back through the decoder
  task automatic run_encoder(input bit record);
    enc_result_t results[$];
    int unsigned start;
    results = {};
    start   = cycle;
    fork
      begin
        foreach (enc_cases[i]) drive_enc(enc_cases[i]);
        enc_in_valid <= 1'b0;
      end
      begin
        foreach (enc_cases[i]) begin
          enc_result_t r;
          collect_enc(r);
          results.push_back(r);
        end
      end
    join
    if (record) begin
      enc_cycles   = cycle - start;
      enc_beats_in = 0;
      foreach (enc_cases[i]) enc_beats_in += enc_cases[i].beats.size();
    end
    foreach (results[i]) begin
      check(results[i].error == 0, {"no buffer error on ", enc_cases[i].name});
      check(
          stencil_flags_ok(
          results[i].stencil, enc_cases[i].format, enc_cases[i].samples_log2, results[i].state == 3
          ), {"stencil plane flags of ", enc_cases[i].name});
      if (record) begin
        $fdisplay(results_fd, "E %s %0d %0d %04x %04x %0d", enc_cases[i].name, results[i].state,
                  results[i].beats.size(), results[i].range_lo, results[i].range_hi,
                  results[i].error);
        foreach (results[i].beats[j]) $fdisplay(results_fd, "%064x", results[i].beats[j]);
      end
    end

    // Round trip through the decoder
    fork
      begin
        foreach (results[i])
        drive_dec(enc_cases[i].format, enc_cases[i].samples_log2, results[i].state,
                  results[i].beats);
        dec_in_valid <= 1'b0;
      end
      begin
        foreach (results[i]) begin
          dec_result_t d;
          collect_dec(d);
          check(d.reject == 0 && d.error == 0, {"round trip accepted: ", enc_cases[i].name});
          check(d.beats == enc_cases[i].beats, {"round trip data: ", enc_cases[i].name});
          check(stencil_flags_ok(d.stencil, enc_cases[i].format, enc_cases[i].samples_log2, 1'b1), {
                "round trip stencil flags: ", enc_cases[i].name});
          if (stall_percent == 0)
            check(rate_ok(results[i].state, results[i].beats.size(), d), {
                  "round trip output rate: ", enc_cases[i].name});
        end
      end
    join
  endtask

  // Rates on back-to-back tiles of one kind at the sample ceiling, no backpressure. Input
  // stalls are the cycles in which a beat was offered and not taken.
  task automatic measure(input string prefix, input string label);
    enc_case_t picked[$];
    enc_case_t stream[$];
    enc_result_t results[$];
    int unsigned beats;
    int unsigned start;
    int unsigned enc_span;
    int unsigned dec_span;
    int unsigned enc_stalls;
    int unsigned dec_stalls;
    int unsigned out_beats;
    int unsigned dec_bound;
    int unsigned enc_beats;
    int unsigned enc_bound;
    string enc_bound_name;
    real enc_rate;
    real enc_need;
    real dec_rate;
    real dec_need;
    picked = {};
    foreach (enc_cases[i]) begin
      if (enc_cases[i].samples_log2 == $clog2(
              MSAA_MAX
          ) && enc_cases[i].format != 2 && enc_cases[i].name.substr(
              0, prefix.len() - 1
          ) == prefix) begin
        picked.push_back(enc_cases[i]);
      end
    end
    // The encoder streams the tiles several times over, so that its slots cannot hide the
    // rate at which it frees them
    stream = {};
    repeat (EncRepeats) foreach (picked[i]) stream.push_back(picked[i]);
    enc_beats = 0;
    foreach (stream[i]) enc_beats += stream[i].beats.size();
    enc_stalls = enc_in_stalls;
    enc_in_taken = 0;
    start = cycle;
    fork
      begin
        foreach (stream[i]) drive_enc(stream[i]);
        enc_in_valid <= 1'b0;
      end
      begin
        foreach (stream[i]) begin
          enc_result_t r;
          collect_enc(r);
          results.push_back(r);
        end
      end
    join
    enc_span   = cycle - start;
    enc_stalls = enc_in_stalls - enc_stalls;
    foreach (stream[i]) begin
      check(results[i].state == results[i % picked.size()].state && results[i].beats == results[i % picked.size()].beats,
            {label, " rate run repeats its encoding: ", stream[i].name});
    end

    // A tile needs the larger of its input transfers and its output beats in cycles, because
    // the output side writes one beat per clock, the rate of the memory's write channel
    enc_bound = 0;
    foreach (stream[i]) begin
      int unsigned transfers;
      transfers = (stream[i].beats.size() + 3) / 4;
      enc_bound += (results[i].beats.size() > transfers) ? results[i].beats.size() : transfers;
    end
    beats = 0;
    foreach (picked[i]) beats += picked[i].beats.size();
    out_beats  = 0;
    foreach (picked[i]) out_beats += results[i].beats.size();
    dec_stalls = dec_in_stalls;
    dec_out_taken = 0;
    start = cycle;
    fork
      begin
        foreach (picked[i]) begin
          drive_dec(picked[i].format, picked[i].samples_log2, results[i].state, results[i].beats);
        end
        dec_in_valid <= 1'b0;
      end
      begin
        foreach (picked[i]) begin
          dec_result_t d;
          collect_dec(d);
          check(d.beats == picked[i].beats && d.reject == 0, {label, " rate run: ", picked[i].name
                });
        end
      end
    join
    dec_span   = cycle - start;
    dec_stalls = dec_in_stalls - dec_stalls;
    $display("encoder %s: %0d raw beats in %0d cycles, %0d input stall cycles", label, enc_beats,
             enc_span, enc_stalls);
    $display("decoder %s: %0d raw beats in %0d cycles, %0d input stall cycles for %0d block beats",
             label, beats, dec_span, dec_stalls, out_beats);

    // Rates over the transfer windows against two lines per clock. The decoder's bound per
    // tile is also its input, one block beat per clock. The window's last cycle is written at
    // the clock edge that ends the collection, so it is read one edge later.
    @(posedge clk);
    enc_rate = real'(enc_beats / 2) / real'(enc_in_last - enc_in_first + 1);
    enc_need = real'(enc_beats / 2) / real'(enc_bound);
    dec_bound = 0;
    foreach (picked[i]) begin
      int unsigned lines;
      lines = picked[i].beats.size() / 2;
      dec_bound += (results[i].beats.size() > lines / 2) ? results[i].beats.size() : lines / 2;
    end
    dec_rate = real'(beats / 2) / real'(dec_out_last - dec_out_first + 1);
    dec_need = real'(beats / 2) / real'(dec_bound);
    enc_bound_name = (enc_bound * 2 > enc_beats / 2) ? "output" : "input";
    $display("encoder %s rate: %0d raw lines in %0d cycles, %0.2f lines per clock against %0.2f (%s bound)",
             label, enc_beats / 2, enc_in_last - enc_in_first + 1, enc_rate, enc_need, enc_bound_name);
    $display("decoder %s rate: %0d raw lines in %0d cycles, %0.2f lines per clock against %0.2f", label,
             beats / 2, dec_out_last - dec_out_first + 1, dec_rate, dec_need);
    rate_check(enc_rate >= enc_need, {"encoder takes two lines per clock or its output bound: ", label});
    rate_check(dec_rate >= dec_need, {"decoder writes two lines per clock or its input bound: ", label});
  endtask

  // Decoder rate on the planar D16 and D24S8 blocks of one sample count, back to back with
  // no backpressure. These blocks have no more transfers than beats, so the memory is the
  // limit when the decoder takes a block beat in every cycle. The output window is printed
  // against the sum over the blocks of the larger of beats and transfers, which a decoder
  // that starts a one-beat block sooner than a two-beat one can exceed by a cycle.
  task automatic measure_decoder(input int samples_log2);
    enc_case_t picked[$];
    enc_result_t results[$];
    int unsigned beats;
    int unsigned block_total;
    int unsigned transfer_total;
    int unsigned dec_stalls;
    real dec_rate;
    real dec_need;
    string label;
    picked = {};
    foreach (enc_cases[i]) begin
      if (enc_cases[i].samples_log2 == samples_log2 && enc_cases[i].format != 2 &&
          enc_cases[i].name.substr(0, 5) == "planar") begin
        picked.push_back(enc_cases[i]);
      end
    end
    label = $sformatf("%0dx blocks", 1 << samples_log2);
    fork
      begin
        foreach (picked[i]) drive_enc(picked[i]);
        enc_in_valid <= 1'b0;
      end
      begin
        foreach (picked[i]) begin
          enc_result_t r;
          collect_enc(r);
          results.push_back(r);
        end
      end
    join

    // Raw tiles do not pass the decoder in the depth cache, so only blocks are timed
    for (int i = results.size() - 1; i >= 0; i--) begin
      if (results[i].state == 3) begin
        results.delete(i);
        picked.delete(i);
      end
    end
    dec_out_taken = 0;
    dec_stalls = dec_in_stalls;
    fork
      begin
        foreach (results[i]) begin
          drive_dec(picked[i].format, picked[i].samples_log2, results[i].state, results[i].beats);
        end
        dec_in_valid <= 1'b0;
      end
      begin
        foreach (results[i]) begin
          dec_result_t d;
          collect_dec(d);
          check(d.beats == picked[i].beats && d.reject == 0, {label, " decoder rate run: ", picked[i].name});
        end
      end
    join
    @(posedge clk);
    dec_stalls = dec_in_stalls - dec_stalls;
    beats = 0;
    block_total = 0;
    transfer_total = 0;
    foreach (picked[i]) begin
      beats += picked[i].beats.size();
      block_total += results[i].beats.size();
      transfer_total += (picked[i].beats.size() + 3) / 4;
    end
    check(transfer_total <= block_total, {label, " decoder rate run has no more transfers than block beats"});
    dec_rate = real'(beats / 2) / real'(dec_out_last - dec_out_first + 1);
    dec_need = real'(beats / 2) / real'(block_total);
    $display("decoder %s: %0d block beats, %0d input stall cycles", label, block_total, dec_stalls);
    $display("decoder %s rate: %0d raw lines in %0d cycles, %0.2f lines per clock against %0.2f", label,
             beats / 2, dec_out_last - dec_out_first + 1, dec_rate, dec_need);
    rate_check(dec_stalls == 0, {"decoder takes a block beat per clock: ", label});
  endtask

  // Decoder vectors: reference-model blocks, valid and malformed
  task automatic run_decoder();
    fork
      begin
        foreach (dec_cases[i])
        drive_dec(dec_cases[i].format, dec_cases[i].samples_log2, dec_cases[i].state,
                  dec_cases[i].beats);
        dec_in_valid <= 1'b0;
      end
      begin
        foreach (dec_cases[i]) begin
          dec_result_t d;
          collect_dec(d);
          check(d.beats.size() == dec_cases[i].expect_beats.size(), {
                "decoder beat count: ", dec_cases[i].name});
          check(d.reject == dec_cases[i].reject, {"decoder verdict: ", dec_cases[i].name});
          if (!dec_cases[i].reject) begin
            check(d.beats == dec_cases[i].expect_beats, {"decoder data: ", dec_cases[i].name});
          end
          check(d.error == 0, {"decoder buffer error: ", dec_cases[i].name});
          if (stall_percent == 0 && !dec_cases[i].reject) begin
            check(rate_ok(dec_cases[i].state, dec_cases[i].beats.size(), d), {
                  "decoder output rate: ", dec_cases[i].name});
          end
        end
      end
    join
  endtask

  // ===========================================================================
  // Buffer error injection
  // ===========================================================================

  function automatic int first_case(input int format, input int samples_log2, input string prefix);
    foreach (enc_cases[i]) begin
      if (enc_cases[i].format == format && enc_cases[i].samples_log2 == samples_log2 &&
          enc_cases[i].name.substr(
              0, prefix.len() - 1
          ) == prefix)
        return i;
    end
    return -1;
  endfunction

  // Reads of the flipped word in its slot, so that a flip after the last read cannot pass. A
  // slot row holds one transfer of four beats.
  localparam int unsigned EncSlots = wz_codec_pkg::ENC_SLOTS;
  localparam int unsigned FlipRow = 1;
  localparam int unsigned FlipBeat = FlipRow * wz_codec_pkg::XFER_BEATS;

  logic        [EncSlots-1:0] enc_buf_read;
  int unsigned                enc_buf_raddr [EncSlots];
  int                         flip_slot;
  int unsigned                flip_reads;

  for (genvar k = 0; k < EncSlots; k++) begin : g_enc_tap
    assign enc_buf_read[k]  = u_dut.u_enc.g_slot[k].u_buf.u_ram.ram_read;
    assign enc_buf_raddr[k] = 32'(u_dut.u_enc.g_slot[k].u_buf.u_ram.ram_raddr);
  end

  always @(posedge clk) begin
    if (flip_slot >= 0 && enc_buf_read[flip_slot] && enc_buf_raddr[flip_slot] == FlipRow) begin
      flip_reads <= flip_reads + 1;
    end
  end

  task automatic inject_encoder(input int index, input bit double_error);
    enc_result_t r;
    int slot;
    int unsigned reads_before;
    logic [287:0] mask;
    mask = double_error ? 288'h3 << 8 : 288'h1 << 17;
    slot = int'(u_dut.u_enc.u_in.fill_slot_q);
    reads_before = flip_reads;
    fork
      begin
        drive_enc(enc_cases[index]);
        enc_in_valid <= 1'b0;
        case (slot)
          0: u_dut.u_enc.g_slot[0].u_buf.u_ram.inject_error(FlipRow, mask);
          1: u_dut.u_enc.g_slot[1].u_buf.u_ram.inject_error(FlipRow, mask);
          2: u_dut.u_enc.g_slot[2].u_buf.u_ram.inject_error(FlipRow, mask);
          3: u_dut.u_enc.g_slot[3].u_buf.u_ram.inject_error(FlipRow, mask);
          4: u_dut.u_enc.g_slot[4].u_buf.u_ram.inject_error(FlipRow, mask);
          5: u_dut.u_enc.g_slot[5].u_buf.u_ram.inject_error(FlipRow, mask);
          6: u_dut.u_enc.g_slot[6].u_buf.u_ram.inject_error(FlipRow, mask);
          7: u_dut.u_enc.g_slot[7].u_buf.u_ram.inject_error(FlipRow, mask);
          default: $fatal(1, "encoder slot %0d has no injection branch", slot);
        endcase
        flip_slot = slot;
      end
      collect_enc(r);
    join
    flip_slot = -1;
    check(flip_reads > reads_before, {"flipped encoder word read back: ", enc_cases[index].name});
    if (double_error) begin
      bit flagged;
      flagged = r.beat_error.size() > FlipBeat;
      foreach (r.beat_error[j]) if (j >= FlipBeat && !r.beat_error[j]) flagged = 0;
      check(flagged, {"encoder flags every beat from the double error on: ", enc_cases[index].name});
    end else begin
      check(r.error == 0, {"encoder corrects a single error: ", enc_cases[index].name});
      if (results_fd != 0) begin
        $fdisplay(results_fd, "E %s %0d %0d %04x %04x %0d", enc_cases[index].name, r.state,
                  r.beats.size(), r.range_lo, r.range_hi, r.error);
        foreach (r.beats[j]) $fdisplay(results_fd, "%064x", r.beats[j]);
      end
    end
  endtask

  task automatic inject_decoder(input int index, input bit double_error);
    dec_result_t d;
    int row;
    logic [287:0] mask;
    mask = double_error ? 288'h5 << 3 : 288'h1 << 3;
    row  = int'(u_dut.u_dec.in_row_q);
    // The flip follows the write of the block's first row, because expansion starts before
    // the block is complete
    fork
      begin
        drive_dec(dec_cases[index].format, dec_cases[index].samples_log2, dec_cases[index].state,
                  dec_cases[index].beats);
        dec_in_valid <= 1'b0;
      end
      begin
        forever begin
          @(negedge clk);
          if (u_dut.u_dec.u_buf.u_ram.ram_write &&
              int'(u_dut.u_dec.u_buf.u_ram.ram_waddr) == row)
            break;
        end
        @(negedge clk);
        u_dut.u_dec.u_buf.u_ram.inject_error(row, mask);
      end
      collect_dec(d);
    join
    if (double_error) begin
      check(d.error == 1, {"decoder flags a double error: ", dec_cases[index].name});
    end else begin
      check(d.error == 0 && d.reject == 0 && d.beats == dec_cases[index].expect_beats, {
            "decoder corrects a single error: ", dec_cases[index].name});
    end
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    string vectors;
    string results;
    int unsigned corrected_before;
    int dec_index;

    if (!$value$plusargs("vectors=%s", vectors)) $fatal(1, "+vectors= missing");
    if (!$value$plusargs("results=%s", results)) $fatal(1, "+results= missing");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    read_vectors(vectors);
    results_fd = $fopen(results, "w");

    cycle = 0;
    rates_met = 0;
    rates_missed = 0;
    enc_in_taken = 0;
    dec_out_taken = 0;
    flip_slot = -1;
    flip_reads = 0;
    stall_percent = 0;
    rst_n = 1'b0;
    enc_in_valid = 1'b0;
    enc_out_ready = 1'b0;
    dec_in_valid = 1'b0;
    dec_out_ready = 1'b0;
    enc_in_tile = '0;
    enc_in_lines = '0;
    dec_in_tile = '0;
    dec_in_beat = '0;

    // Ports closed in reset
    repeat (3) begin
      @(posedge clk);
      check(!enc_in_ready && !dec_in_ready && !enc_out_valid && !dec_out_valid,
            "ports closed in reset");
    end
    rst_n <= 1'b1;
    @(posedge clk);

    // Full rate, then with backpressure on every port
    run_encoder(1'b1);
    $display("encoder: %0d raw beats in %0d cycles", enc_beats_in, enc_cycles);
    run_decoder();
    measure("planar1", "planar");
    measure("random", "raw");
    for (int samples_log2 = 0; samples_log2 < $clog2(MSAA_MAX); samples_log2++) measure_decoder(samples_log2);
    stall_percent = 30;
    run_encoder(1'b0);
    run_decoder();
    stall_percent = 0;

    // Single errors are corrected and counted, double errors flagged
    corrected_before = corrected_count;
    inject_encoder(first_case(1, $clog2(MSAA_MAX), "planar1"), 1'b0);
    check(corrected_count > corrected_before, "encoder buffer correction counted");
    inject_encoder(first_case(2, $clog2(MSAA_MAX), "random"), 1'b1);
    dec_index = -1;
    foreach (dec_cases[i])
    if (dec_cases[i].name == $sformatf("dec_c21_f1s%0d", MSAA_MAX)) dec_index = i;
    corrected_before = corrected_count;
    inject_decoder(dec_index, 1'b0);
    check(corrected_count > corrected_before, "decoder buffer correction counted");
    inject_decoder(dec_index, 1'b1);

    // Reset in mid-tile, then a tile in the first cycle after reset. The tile is the longest
    // one, because a transfer can be taken in every cycle.
    fork
      drive_enc(enc_cases[first_case(2, $clog2(MSAA_MAX), "random")]);
      begin
        repeat (2) @(posedge clk);
        rst_n <= 1'b0;
      end
    join_any
    disable fork;
    enc_in_valid <= 1'b0;
    repeat (2) @(posedge clk);
    check(!enc_in_ready && !enc_out_valid && !dec_out_valid,
          "ports closed in reset during traffic");
    rst_n <= 1'b1;
    begin
      enc_result_t r;
      fork
        begin
          drive_enc(enc_cases[1]);
          enc_in_valid <= 1'b0;
        end
        collect_enc(r);
      join
      check(r.beats.size() > 0 && r.error == 0, "encoder works after reset in mid-tile");
    end

    // The same for the decoder, with a block offered as reset ends
    fork
      drive_dec(dec_cases[1].format, dec_cases[1].samples_log2, dec_cases[1].state,
                dec_cases[1].beats);
      begin
        @(posedge clk);
        rst_n <= 1'b0;
      end
    join_any
    disable fork;
    dec_in_valid <= 1'b0;
    repeat (2) @(posedge clk);
    check(!dec_in_ready && !dec_out_valid, "decoder closed in reset during traffic");
    rst_n <= 1'b1;
    begin
      dec_result_t d;
      fork
        begin
          drive_dec(dec_cases[0].format, dec_cases[0].samples_log2, dec_cases[0].state,
                    dec_cases[0].beats);
          dec_in_valid <= 1'b0;
        end
        collect_dec(d);
      join
      check(d.reject == dec_cases[0].reject && d.beats == dec_cases[0].expect_beats,
            "decoder works after reset in mid-block");
    end
    repeat (20) @(posedge clk);
    check(idle == 1'b1, "codec idle at the end");

    $fclose(results_fd);
    $display("rates: %0d met, %0d missed", rates_met, rates_missed);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "%0d codec unit checks failed", failed);
    $finish;
  end

endmodule
