// =============================================================================
// wz_codec_enc_out.sv : Encoder output side, block packing and raw beats
// =============================================================================

module wz_codec_enc_out
  import wz_pkg::*;
  import wz_codec_pkg::*;
#(
    parameter int unsigned MSAA_MAX = MSAA_MAX_DEFAULT
) (
    input  logic                                                     clk,
    input  logic                                                     rst_n,
    input  logic                                                     job_valid,
    output logic                                                     job_ready,
    input  wz_codec_enc_job_t                                        job,
    input  logic                                                     side_write,
    input  logic               [ FIELD_SLOT_W-1:0]                   side_write_slot,
    input  logic               [CODEC_BEATS_W-1:0]                   side_write_row,
    input  logic               [   XFER_BEATS-1:0][SIDE_FIELD_W-1:0] side_write_data,
    output logic                                                     raw_read,
    output logic               [   ENC_SLOT_W-1:0]                   raw_slot,
    output logic               [CODEC_BEATS_W-1:0]                   raw_row,
    input  logic               [       XFER_W-1:0]                   raw_rdata,
    input  logic                                                     raw_double,
    input  logic                                                     raw_single,
    output logic                                                     raw_release,
    output logic               [   ENC_SLOT_W-1:0]                   raw_release_slot,
    output logic                                                     side_release,
    output logic               [ FIELD_SLOT_W-1:0]                   side_release_slot,
    output logic                                                     side_single,
    output logic                                                     codec_cache_enc_valid,
    input  logic                                                     codec_cache_enc_ready,
    output wz_codec_enc_info_t                                       codec_cache_enc_info,
    output wz_codec_enc_beat_t                                       codec_cache_enc_beat,
    output logic                                                     out_idle
);

  // One row holds the fields of one transfer (four raw beats) in all three candidate formats
  localparam int unsigned SideRows = 2 * MSAA_MAX;
  localparam int unsigned SideDepth = FIELD_SLOTS * SideRows;
  localparam int unsigned SideAddrW = $clog2(SideDepth);
  localparam int unsigned SideW = XFER_BEATS * SIDE_FIELD_W;

  function automatic logic [SideAddrW-1:0] side_addr(input logic [FIELD_SLOT_W-1:0] slot,
                                                     input logic [CODEC_BEATS_W-1:0] row);
    return SideAddrW'(32'(slot) * SideRows + 32'(row));
  endfunction

  // Context of one tile, carried with each of its beats down the read pipeline so that the
  // next tile's reads follow the last read of this one
  typedef struct packed {
    wz_codec_enc_info_t       info;
    logic                     raw;
    logic                     pair_b;
    logic                     error;
    logic [ENC_SLOT_W-1:0]    tile_slot;
    logic [CODEC_BEATS_W-1:0] depth_beats;
    logic [CHUNK_W-1:0]       chunk;
  } beat_ctx_t;

  // ===========================================================================
  // Job and read control
  // ===========================================================================

  wz_codec_enc_job_t                      job_q;
  logic                                   active_q;
  logic                                   raw_job;
  logic                                   c41_job;
  logic               [CODEC_BEATS_W-1:0] beat_q;
  logic               [CODEC_BEATS_W-1:0] side_row;
  logic                                   advance;
  logic                                   read_issue;
  logic                                   read_last;
  logic                                   read_row;
  logic                                   side_read;
  logic                                   out_valid_q;
  wz_codec_enc_beat_t                     out_beat_q;
  wz_codec_enc_info_t                     out_info_q;
  logic                                   out_raw_q;
  logic               [   ENC_SLOT_W-1:0] out_slot_q;
  beat_ctx_t                              read_ctx;
  logic                                   out_last_fire;

  // Each beat issues from its own cycle. A raw row holds four beats, a field row one C41
  // block beat or two C21 block beats, and only the first beat of a row reads it.
  assign raw_job = job_q.info.state == TSTATE_RAW;
  assign c41_job = job_q.info.state == TSTATE_C41;
  assign advance = !out_valid_q || codec_cache_enc_ready;
  assign read_issue = active_q && advance;
  assign read_last = beat_q == job_q.info.beats - 1'b1;
  assign read_row = raw_job ? (beat_q[1:0] == '0) : (c41_job || !beat_q[0]);
  assign job_ready = !active_q || (read_issue && read_last);
  assign raw_read = read_issue && raw_job && read_row;
  assign side_read = read_issue && !raw_job && read_row;
  assign raw_slot = job_q.tile_slot;
  assign raw_row = beat_q >> 2;
  assign side_row = c41_job ? beat_q : beat_q >> 1;
  assign out_last_fire = out_valid_q && codec_cache_enc_ready && out_beat_q.last;
  assign raw_release = out_last_fire && out_raw_q;
  assign raw_release_slot = out_slot_q;
  assign side_release = read_issue && read_last && !raw_job;
  assign side_release_slot = job_q.field_slot;

  assign read_ctx.info = job_q.info;
  assign read_ctx.raw = raw_job;
  assign read_ctx.pair_b = job_q.pair_b;
  assign read_ctx.error = job_q.error;
  assign read_ctx.tile_slot = job_q.tile_slot;
  assign read_ctx.depth_beats = depth_beats(job_q.format, job_q.samples_log2);
  assign read_ctx.chunk = (beat_q < CODEC_BEATS_W'(HEADER_CHUNKS)) ? job_q.header[CHUNK_W*beat_q[1:0]+:CHUNK_W] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      beat_q   <= '0;
    end else begin
      if (read_issue) begin
        beat_q <= beat_q + 1'b1;
        if (read_last) begin
          active_q <= 1'b0;
        end
      end
      if (job_valid) begin
        active_q <= 1'b1;
        beat_q   <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (job_valid) begin
      job_q <= job;
    end
  end

  // ===========================================================================
  // Held fields
  // ===========================================================================

  logic [SideW-1:0] side_rdata;
  logic             side_single_raw;
  logic             side_double;

  wz_codec_buf #(
      .DEPTH(SideDepth),
      .WIDTH(SideW)
  ) u_side (
      .clk       (clk),
      .buf_write (side_write && side_write_row < CODEC_BEATS_W'(SideRows)),
      .buf_waddr (side_addr(side_write_slot, side_write_row)),
      .buf_wdata (side_write_data),
      .buf_read  (side_read),
      .buf_raddr (side_addr(job_q.field_slot, side_row)),
      .buf_rdata (side_rdata),
      .buf_single(side_single_raw),
      .buf_double(side_double)
  );

  // ===========================================================================
  // Read pipeline: q1 buffer read, then the beat is corrected, packed and registered
  // ===========================================================================

  logic                          q1_valid_q;
  logic                          q1_last_q;
  logic                          q1_read_q;
  logic      [CODEC_BEATS_W-1:0] q1_beat_q;
  beat_ctx_t                     q1_ctx_q;
  logic      [      FIELD_W-1:0] pack;
  logic      [    SLICE21_W-1:0] slice21      [XFER_BEATS];
  logic                          q1_error;
  logic                          tile_error_q;
  logic                          tile_error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q1_valid_q  <= 1'b0;
      side_single <= 1'b0;
    end else begin
      side_single <= advance && q1_valid_q && q1_read_q && (q1_ctx_q.raw ? raw_single : side_single_raw);
      if (advance) begin
        q1_valid_q <= read_issue;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_issue) begin
      q1_last_q <= read_last;
      q1_read_q <= read_row;
      q1_beat_q <= beat_q;
      q1_ctx_q  <= read_ctx;
    end
  end

  for (genvar k = 0; k < XFER_BEATS; k++) begin : g_slice
    assign slice21[k] = q1_ctx_q.pair_b ? side_rdata[SIDE_FIELD_W*k+SLICE41_W+SLICE21_W+:SLICE21_W] :
        side_rdata[SIDE_FIELD_W*k+SLICE41_W+:SLICE21_W];
  end

  // A C41 block beat packs the four raw beats of one row, a C21 block beat two of them
  always_comb begin
    pack = '0;
    if (q1_ctx_q.info.state == TSTATE_C41) begin
      for (int unsigned k = 0; k < XFER_BEATS; k++) begin
        pack[SLICE41_W*k+:SLICE41_W] = side_rdata[SIDE_FIELD_W*k+:SLICE41_W];
      end
    end else begin
      pack = q1_beat_q[0] ? {slice21[3], slice21[2]} : {slice21[1], slice21[0]};
    end
  end

  // A buffer error marks every later beat of its tile
  assign q1_error   = q1_ctx_q.raw ? raw_double : side_double;
  assign tile_error = (q1_beat_q != '0 && tile_error_q) || q1_error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      tile_error_q <= 1'b0;
    end else if (advance) begin
      out_valid_q <= q1_valid_q;
      if (q1_valid_q) begin
        tile_error_q <= tile_error;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance && q1_valid_q) begin
      out_info_q <= q1_ctx_q.info;
      out_raw_q <= q1_ctx_q.raw;
      out_slot_q <= q1_ctx_q.tile_slot;
      out_beat_q.data <= q1_ctx_q.raw ? raw_rdata[AXI_DATA_W*q1_beat_q[1:0]+:AXI_DATA_W] : {q1_ctx_q.chunk, pack};
      out_beat_q.stencil_plane <= q1_ctx_q.raw && (q1_beat_q >= q1_ctx_q.depth_beats);
      out_beat_q.last <= q1_last_q;
      out_beat_q.error <= q1_ctx_q.error || tile_error;
    end
  end

  assign codec_cache_enc_valid = out_valid_q;
  assign codec_cache_enc_beat  = out_beat_q;
  assign codec_cache_enc_info  = out_info_q;
  assign out_idle              = !active_q && !q1_valid_q && !out_valid_q;

endmodule
