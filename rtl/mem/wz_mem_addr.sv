// =============================================================================
// wz_mem_addr.sv : Tile object address generation pipeline
// =============================================================================

// With COPIES = 3 the request is carried and the address computed three times, each copy
// from its own input, and the caller votes the copies where the address leaves the block.
// The stage valid flags are held once per copy and voted, so the copies always move
// together and a flipped flag is rewritten in the next cycle.
module wz_mem_addr
  import wz_pkg::*;
#(
    parameter int unsigned TAG_BITS = 1,
    parameter int unsigned COPIES   = 1
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  wz_surface_t [SURFACES-1:0]              front_all_surface,
    input  logic                                    addr_in_valid,
    output logic                                    addr_in_ready,
    input  wz_mem_req_t [  COPIES-1:0]              addr_in_req,
    input  logic        [  COPIES-1:0][TAG_BITS-1:0] addr_in_tag,
    output logic                                    addr_out_valid,
    input  logic                                    addr_out_ready,
    output wz_mem_req_t [  COPIES-1:0]              addr_out_req,
    output logic        [  COPIES-1:0][TAG_BITS-1:0] addr_out_tag,
    output logic        [  COPIES-1:0][  ADDR_W-1:0] addr_out_addr,
    output logic        [  COPIES-1:0]              addr_out_half,
    output logic                                    addr_busy
);

  localparam int unsigned IndexW = 2 * TILE_COORD_W;
  localparam int unsigned OffsetW = IndexW + 12;
  localparam int unsigned PageW = 12;
  localparam int unsigned BeatBytesLog2 = 5;

  function automatic logic vote(input logic [COPIES-1:0] copies);
    logic [2:0] three;
    three = 3'(copies);
    if (COPIES < 3) return three[0];
    return (three[0] & three[1]) | (three[0] & three[2]) | (three[1] & three[2]);
  endfunction

  // ===========================================================================
  // Stage valid flags
  // ===========================================================================

  logic [COPIES-1:0] s1_valid_q;
  logic [COPIES-1:0] s2_valid_q;
  logic [COPIES-1:0] s3_valid_q;
  logic              s1_valid;
  logic              s2_valid;
  logic              s3_valid;
  logic              s1_ready;
  logic              s2_ready;
  logic              s3_ready;

  assign s1_valid = vote(s1_valid_q);
  assign s2_valid = vote(s2_valid_q);
  assign s3_valid = vote(s3_valid_q);

  for (genvar c = 0; c < COPIES; c++) begin : g_valid
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        s1_valid_q[c] <= 1'b0;
        s2_valid_q[c] <= 1'b0;
        s3_valid_q[c] <= 1'b0;
      end else begin
        s1_valid_q[c] <= s1_ready ? addr_in_valid : s1_valid;
        s2_valid_q[c] <= s2_ready ? s1_valid : s2_valid;
        s3_valid_q[c] <= s3_ready ? s2_valid : s3_valid;
      end
    end
  end

  // ===========================================================================
  // Address copies
  // ===========================================================================

  for (genvar c = 0; c < COPIES; c++) begin : g_copy

    // Stage 1: tile index
    wz_mem_req_t                    s1_req_q;
    logic        [    TAG_BITS-1:0] s1_tag_q;
    logic        [      IndexW-1:0] s1_index_q;
    logic        [             3:0] s1_shift_q;
    logic        [  ADDR_W-1:PageW] s1_base_q;

    /* verilator lint_off UNUSEDSIGNAL */  // clear fields belong to the caches
    wz_surface_t                    in_surface;
    /* verilator lint_on UNUSEDSIGNAL */
    logic        [      IndexW-1:0] in_index;
    logic        [             3:0] in_shift;
    logic        [  ADDR_W-1:PageW] in_base;

    assign in_surface = front_all_surface[addr_in_req[c].surface];

    assign in_index = tile_index(addr_in_req[c].tile_x, addr_in_req[c].tile_y, in_surface.tiles_x_log2,
                                in_surface.tiles_y_log2);

    // Object size as a shift, and its base
    always_comb begin
      in_shift = '0;
      in_base  = '0;
      case (addr_in_req[c].obj)
        OBJ_DEPTH: begin
          in_shift = 4'd6 + 4'(in_surface.samples_log2) + 4'(bytes_per_sample_log2(in_surface.format));
          in_base  = in_surface.depth_base[ADDR_W-1:PageW];
        end
        OBJ_STENCIL: begin
          in_shift = 4'd6 + 4'(in_surface.samples_log2);
          in_base  = in_surface.stencil_base[ADDR_W-1:PageW];
        end
        OBJ_HIZ: begin
          in_shift = 4'd2;
          in_base  = in_surface.hiz_base[ADDR_W-1:PageW];
        end
        default: begin
          in_shift = 4'd0;
          in_base  = in_surface.tstate_base[ADDR_W-1:PageW];
        end
      endcase
    end

    (* keep *)
    always_ff @(posedge clk) begin
      if (s1_ready && addr_in_valid) begin
        s1_req_q   <= addr_in_req[c];
        s1_tag_q   <= addr_in_tag[c];
        s1_index_q <= in_index;
        s1_shift_q <= in_shift;
        s1_base_q  <= in_base;
      end
    end

    // Stage 2: offset inside the surface object
    wz_mem_req_t                  s2_req_q;
    logic        [  TAG_BITS-1:0] s2_tag_q;
    /* verilator lint_off UNUSEDSIGNAL */  // offsets are 16-byte multiples
    logic        [   OffsetW-1:0] s2_offset_q;
    /* verilator lint_on UNUSEDSIGNAL */
    logic        [ADDR_W-1:PageW] s2_base_q;
    logic        [   OffsetW-1:0] s1_offset;

    // A tile-state line is 16 bytes for 64 tiles, read as its 32-byte beat
    always_comb begin
      if (s1_req_q.obj == OBJ_TSTATE) begin
        s1_offset = OffsetW'({s1_index_q[IndexW-1:6], 4'b0000});
      end else if (s1_req_q.obj == OBJ_HIZ) begin
        // A HiZ request may name any tile of its line, and always moves the line's beat
        s1_offset = OffsetW'({s1_index_q[IndexW-1:3], 5'b00000});
      end else begin
        s1_offset = (OffsetW'(s1_index_q) << s1_shift_q) + OffsetW'({s1_req_q.first_beat, 5'b00000});
      end
    end

    (* keep *)
    always_ff @(posedge clk) begin
      if (s2_ready && s1_valid) begin
        s2_req_q    <= s1_req_q;
        s2_tag_q    <= s1_tag_q;
        s2_offset_q <= s1_offset;
        s2_base_q   <= s1_base_q;
      end
    end

    // Stage 3: base add
    wz_mem_req_t                s3_req_q;
    logic        [TAG_BITS-1:0] s3_tag_q;
    logic        [  ADDR_W-1:0] s3_addr_q;
    logic                       s3_half_q;
    logic        [  ADDR_W-1:4] s2_addr;

    // Bases are 4 KB aligned, so only the page number is added
    assign s2_addr = {s2_base_q + (ADDR_W - PageW)'(s2_offset_q[OffsetW-1:PageW]), s2_offset_q[PageW-1:4]};

    (* keep *)
    always_ff @(posedge clk) begin
      if (s3_ready && s2_valid) begin
        s3_req_q  <= s2_req_q;
        s3_tag_q  <= s2_tag_q;
        s3_addr_q <= {s2_addr[ADDR_W-1:BeatBytesLog2], {BeatBytesLog2{1'b0}}};
        s3_half_q <= (s2_req_q.obj == OBJ_TSTATE) && s2_addr[4];
      end
    end

    assign addr_out_req[c]  = s3_req_q;
    assign addr_out_tag[c]  = s3_tag_q;
    assign addr_out_addr[c] = s3_addr_q;
    assign addr_out_half[c] = s3_half_q;
  end

  // ===========================================================================
  // Flow control
  // ===========================================================================

  assign s3_ready       = addr_out_ready || !s3_valid;
  assign s2_ready       = s3_ready || !s2_valid;
  assign s1_ready       = s2_ready || !s1_valid;
  assign addr_in_ready  = s1_ready;

  assign addr_out_valid = s3_valid;
  assign addr_busy      = s1_valid || s2_valid || s3_valid;

`ifndef SYNTHESIS

  // Testbench access by hierarchical call: flips bits of one copy's stage-3 address
  function automatic void inject_error(input int unsigned copy, input logic [ADDR_W-1:0] flip_mask);
    case (copy)
      0: g_copy[0].s3_addr_q = g_copy[0].s3_addr_q ^ flip_mask;
      default: $error("%m: inject_error reaches copy 0 only");
    endcase
  endfunction

`endif

endmodule
