// =============================================================================
// wz_codec_enc_out.sv : Encoder output side, block packing and raw beats
// =============================================================================

module wz_codec_enc_out
  import wz_pkg::*;
  import wz_codec_pkg::*;
#(
    parameter int unsigned MSAA_MAX = MSAA_MAX_DEFAULT
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   job_valid,
    output logic                                   job_ready,
    input  wz_codec_enc_job_t                      job,
    input  logic                                   side_write,
    input  logic                                   side_write_slot,
    input  logic               [CODEC_BEATS_W-1:0] side_write_beat,
    input  logic               [ SIDE_FIELD_W-1:0] side_write_data,
    output logic                                   raw_read,
    output logic               [   ENC_SLOT_W-1:0] raw_slot,
    output logic               [CODEC_BEATS_W-1:0] raw_beat,
    input  logic               [   AXI_DATA_W-1:0] raw_rdata,
    input  logic                                   raw_double,
    input  logic                                   raw_single,
    output logic                                   raw_release,
    output logic               [   ENC_SLOT_W-1:0] raw_release_slot,
    output logic                                   side_single,
    output logic                                   side_busy,
    output logic                                   side_busy_slot,
    output logic                                   codec_cache_enc_valid,
    input  logic                                   codec_cache_enc_ready,
    output wz_codec_enc_info_t                     codec_cache_enc_info,
    output wz_codec_enc_beat_t                     codec_cache_enc_beat,
    output logic                                   out_idle
);

  // One entry holds the fields of one raw beat in all three candidate formats
  localparam int unsigned SideBeats = 8 * MSAA_MAX;
  localparam int unsigned SideDepth = 2 * SideBeats;
  localparam int unsigned SideAddrW = $clog2(SideDepth);

  function automatic logic [SideAddrW-1:0] side_addr(input logic slot,
                                                     input logic [SideAddrW-1:0] beat);
    return SideAddrW'(slot ? SideBeats : 0) + beat;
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
  logic               [CODEC_BEATS_W-1:0] read_beat_q;
  logic               [CODEC_BEATS_W-1:0] reads_total;
  logic               [CODEC_BEATS_W-1:0] job_depth_beats;
  logic               [CODEC_BEATS_W-1:0] read_block_beat;
  logic                                   advance;
  logic                                   read_issue;
  logic                                   read_last;
  logic                                   side_read;
  logic                                   out_valid_q;
  wz_codec_enc_beat_t                     out_beat_q;
  wz_codec_enc_info_t                     out_info_q;
  logic                                   out_raw_q;
  logic               [   ENC_SLOT_W-1:0] out_slot_q;
  beat_ctx_t                              read_ctx;
  logic                                   out_last_fire;

  assign job_ready = !active_q;
  assign raw_job = job_q.info.state == TSTATE_RAW;
  assign job_depth_beats = depth_beats(job_q.format, job_q.samples_log2);
  assign reads_total = raw_job ? job_q.info.beats : job_depth_beats;
  assign advance = !out_valid_q || codec_cache_enc_ready;
  assign read_issue = active_q && advance;
  assign read_last = read_beat_q == reads_total - 1'b1;
  assign raw_read = read_issue && raw_job;
  assign side_read = read_issue && !raw_job;
  assign raw_slot = job_q.tile_slot;
  assign raw_beat = read_beat_q;
  assign out_last_fire = out_valid_q && codec_cache_enc_ready && out_beat_q.last;
  assign raw_release = out_last_fire && out_raw_q;
  assign raw_release_slot = out_slot_q;

  // Header chunk of the block beat that this read completes
  assign read_block_beat = (job_q.info.state == TSTATE_C41) ? read_beat_q >> 2 : read_beat_q >> 1;

  assign read_ctx.info = job_q.info;
  assign read_ctx.raw = raw_job;
  assign read_ctx.pair_b = job_q.pair_b;
  assign read_ctx.error = job_q.error;
  assign read_ctx.tile_slot = job_q.tile_slot;
  assign read_ctx.depth_beats = job_depth_beats;
  assign read_ctx.chunk = (read_block_beat < CODEC_BEATS_W'(HEADER_CHUNKS)) ?
      job_q.header[CHUNK_W*read_block_beat[1:0]+:CHUNK_W] : '0;

  // The read side is free once its last read is issued
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q    <= 1'b0;
      read_beat_q <= '0;
    end else begin
      if (job_valid) begin
        active_q    <= 1'b1;
        read_beat_q <= '0;
      end else if (read_issue) begin
        read_beat_q <= read_beat_q + 1'b1;
        if (read_last) begin
          active_q <= 1'b0;
        end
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

  logic [AXI_DATA_W-1:0] side_rdata;
  logic                  side_single_raw;
  logic                  side_double;

  wz_codec_buf #(
      .DEPTH(SideDepth)
  ) u_side (
      .clk       (clk),
      .buf_write (side_write && side_write_beat < CODEC_BEATS_W'(SideBeats)),
      .buf_waddr (side_addr(side_write_slot, SideAddrW'(side_write_beat))),
      .buf_wdata (AXI_DATA_W'(side_write_data)),
      .buf_read  (side_read),
      .buf_raddr (side_addr(job_q.side_slot, SideAddrW'(read_beat_q))),
      .buf_rdata (side_rdata),
      .buf_single(side_single_raw),
      .buf_double(side_double)
  );

  // ===========================================================================
  // Read pipeline: q1 buffer read, q2 corrected
  // ===========================================================================

  logic                          q1_valid_q;
  logic                          q1_last_q;
  logic      [CODEC_BEATS_W-1:0] q1_beat_q;
  beat_ctx_t                     q1_ctx_q;
  logic                          q2_valid_q;
  logic                          q2_last_q;
  logic      [CODEC_BEATS_W-1:0] q2_beat_q;
  beat_ctx_t                     q2_ctx_q;
  logic      [   AXI_DATA_W-1:0] q2_data_q;
  logic                          q2_error_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q1_valid_q  <= 1'b0;
      q2_valid_q  <= 1'b0;
      side_single <= 1'b0;
    end else begin
      side_single <= advance && q1_valid_q && (q1_ctx_q.raw ? raw_single : side_single_raw);
      if (advance) begin
        q1_valid_q <= read_issue;
        q2_valid_q <= q1_valid_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_issue) begin
      q1_last_q <= read_last;
      q1_beat_q <= read_beat_q;
      q1_ctx_q  <= read_ctx;
    end
    if (advance && q1_valid_q) begin
      q2_last_q  <= q1_last_q;
      q2_beat_q  <= q1_beat_q;
      q2_ctx_q   <= q1_ctx_q;
      q2_data_q  <= q1_ctx_q.raw ? raw_rdata : side_rdata;
      q2_error_q <= q1_ctx_q.raw ? raw_double : side_double;
    end
  end

  // ===========================================================================
  // Packing and output
  // ===========================================================================

  logic [  FIELD_W-1:0] pack_q;
  logic [  FIELD_W-1:0] pack_next;
  logic [SLICE21_W-1:0] slice21;
  logic [          1:0] slice_index;
  logic                 slice_closes;
  logic                 q2_c41;
  logic                 tile_error_q;
  logic                 tile_error;

  assign q2_c41 = q2_ctx_q.info.state == TSTATE_C41;
  assign slice21 = q2_ctx_q.pair_b ? q2_data_q[SLICE41_W+SLICE21_W+:SLICE21_W] :
      q2_data_q[SLICE41_W+:SLICE21_W];
  assign slice_index = q2_c41 ? q2_beat_q[1:0] : {1'b0, q2_beat_q[0]};
  assign slice_closes = q2_c41 ? (q2_beat_q[1:0] == 2'd3) : q2_beat_q[0];

  always_comb begin
    pack_next = pack_q;
    if (q2_c41) begin
      pack_next[SLICE41_W*slice_index+:SLICE41_W] = q2_data_q[SLICE41_W-1:0];
    end else begin
      pack_next[SLICE21_W*slice_index[0]+:SLICE21_W] = slice21;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && q2_valid_q) begin
      pack_q <= pack_next;
    end
  end

  // A buffer error marks every later beat of its tile
  assign tile_error = (q2_beat_q != '0 && tile_error_q) || q2_error_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      tile_error_q <= 1'b0;
    end else begin
      if (advance && q2_valid_q) begin
        tile_error_q <= tile_error;
      end
      if (advance) begin
        out_valid_q <= q2_valid_q && (q2_ctx_q.raw || slice_closes);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance && q2_valid_q) begin
      out_info_q               <= q2_ctx_q.info;
      out_raw_q                <= q2_ctx_q.raw;
      out_slot_q               <= q2_ctx_q.tile_slot;
      out_beat_q.data          <= q2_ctx_q.raw ? q2_data_q : {q2_ctx_q.chunk, pack_next};
      out_beat_q.stencil_plane <= q2_ctx_q.raw && (q2_beat_q >= q2_ctx_q.depth_beats);
      out_beat_q.last          <= q2_last_q;
      out_beat_q.error         <= q2_ctx_q.error || tile_error;
    end
  end

  assign codec_cache_enc_valid = out_valid_q;
  assign codec_cache_enc_beat = out_beat_q;
  assign codec_cache_enc_info = out_info_q;
  assign out_idle = !active_q && !q1_valid_q && !q2_valid_q && !out_valid_q;
  assign side_busy = active_q && !raw_job;
  assign side_busy_slot = job_q.side_slot;

endmodule
