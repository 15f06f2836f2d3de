// =============================================================================
// wz_ttab_access.sv : Tile-state line access, decode, update and answers
// =============================================================================

module wz_ttab_access
  import wz_pkg::*;
  import wz_ttab_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input wz_surface_t [SURFACES-1:0] front_all_surface,

    // Request stage
    input logic                             s2_advance,
    input ttab_op_e                         s2_op,
    input ttab_request_t                    s2_request_q,
    input logic          [TTAB_BLOCK_W-1:0] s2_block_q,
    input logic          [             5:0] s2_tile_q,
    input logic          [ TTAB_LINE_W-1:0] s2_line,
    input logic          [ TTAB_LINE_W-1:0] hit_line,

    // Line poison state
    input logic           [TTAB_LINES-1:0]      line_poison_q,
    input logic           [TTAB_LINES-1:0][5:0] line_poison_tile_q,
    input wz_tile_state_e [TTAB_LINES-1:0]      line_poison_state_q,
    input logic           [  SURFACES-1:0]      surface_lost_q,

    // Write-back reads and line fills
    input  logic                      wb_ram_read,
    input  logic [   TTAB_LINE_W-1:0] wb_ram_addr,
    output logic                      ram_read,
    output logic [   TTAB_LINE_W-1:0] ram_raddr,
    input  logic [TTAB_LINE_BITS-1:0] ram_rdata,
    output logic                      ram_write,
    output logic [   TTAB_LINE_W-1:0] ram_waddr,
    output logic [TTAB_LINE_BITS-1:0] ram_wdata,
    input  logic                      miss_fill_valid,
    input  logic [   TTAB_LINE_W-1:0] miss_fill_line,
    input  logic [             127:0] miss_fill_data,
    input  logic                      miss_fill_error,
    input  logic                      miss_fill_refill,
    output logic                      miss_fill_taken,

    // Tile stage
    output logic                            s3_valid_q,
    output ttab_request_t                   s3_request_q,
    output ttab_op_e                        s3_op_q,
    output logic          [TTAB_LINE_W-1:0] s3_line_q,
    output logic          [            5:0] s3_tile_q,
    output logic                            s3_ram_write,
    output logic                            s3_corrected,
    output logic                            ecc_fault,

    // Answers
    output logic               ttab_cache_state_valid,
    output wz_ttab_state_t     ttab_cache_state,
    output logic               ttab_hiz_state_valid,
    output wz_hiz_ttab_state_t ttab_hiz_state,
    output logic               answer_busy,

    // Records and raw-tile jobs
    output logic                fault_room,
    output logic                access_fault_valid,
    input  logic                access_fault_ready,
    output ttab_fault_t         access_fault,
    output logic          [2:0] fault_count,
    output logic                raw_room,
    output logic                raw_job_valid,
    input  logic                raw_job_ready,
    output ttab_raw_job_t       raw_job,
    output logic          [1:0] raw_count
);

  localparam int unsigned Tiles = TTAB_TILES;
  localparam int unsigned CodeW = TTAB_CODE_W;
  localparam int unsigned LineBits = TTAB_LINE_BITS;

  // ===========================================================================
  // Line RAM ports, SECDED (6,2) per tile
  // ===========================================================================

  logic [LineBits-1:0] s3_ram_wdata;
  logic                fill_write;
  logic [LineBits-1:0] fill_line_wdata;

  // The write-back engine reads first, the request waits a cycle
  assign ram_read = wb_ram_read || (s2_advance && (s2_op == OP_RAM || s2_op == OP_CLEAR || s2_op == OP_MATERIAL));
  assign ram_raddr = wb_ram_read ? wb_ram_addr : hit_line;

  // A fill waits for a cycle without a request write, a failed fill writes nothing
  assign fill_write = miss_fill_valid && !miss_fill_error && !s3_ram_write;
  assign miss_fill_taken = fill_write || (miss_fill_valid && miss_fill_error);
  assign ram_write = s3_ram_write || fill_write;
  assign ram_waddr = s3_ram_write ? s3_line_q : miss_fill_line;
  assign ram_wdata = s3_ram_write ? s3_ram_wdata : fill_line_wdata;

  // ===========================================================================
  // Stage 3: tile decode, update and scrub
  // ===========================================================================

  logic           [TTAB_BLOCK_W-1:0] s3_block_q;
  logic           [             5:0] s3_code;
  logic           [             1:0] s3_state_bits;
  wz_tile_state_e                    s3_state_fixed;
  logic                              s3_single;
  logic                              s3_double;
  wz_tile_state_e                    s3_new_state;
  logic           [             3:0] s3_new_check;
  logic                              s3_poisoned;
  wz_tile_state_e                    s3_answer;
  logic                              s3_line_poison;
  logic           [       Tiles-1:0] s3_raw_mask;
  logic                              s3_lost;
  logic                              s3_lost_poison;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_advance;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_advance) begin
      s3_request_q <= s2_request_q;
      s3_tile_q    <= s2_tile_q;
      s3_op_q      <= s2_op;
      s3_line_q    <= s2_line;
      s3_block_q   <= s2_block_q;
    end
  end

  assign s3_code = ram_rdata[s3_tile_q*CodeW+:CodeW];

  wz_secded_dec #(
      .DATA_W(2)
  ) u_tile_dec (
      .dec_data      (s3_code[1:0]),
      .dec_check     (s3_code[5:2]),
      .dec_data_fixed(s3_state_bits),
      .dec_single    (s3_single),
      .dec_double    (s3_double)
  );

  assign s3_state_fixed = wz_tile_state_e'(s3_state_bits);

  // A surface whose tile states were lost with a dirty line answers RAW. A depth-cache lookup
  // also poisons its tile, with no record of its own.
  assign s3_lost = s3_valid_q && (s3_op_q == OP_RAM) && !s3_request_q.is_update &&
      surface_lost_q[s3_request_q.tile.surface];
  assign s3_lost_poison = s3_lost && !s3_request_q.from_hiz;

  // The state written back: the update, the corrected state, or raw after a loss
  always_comb begin
    s3_new_state = s3_state_fixed;
    if (s3_request_q.is_update) begin
      s3_new_state = s3_request_q.state;
    end else if (s3_double || s3_lost_poison) begin
      s3_new_state = TSTATE_RAW;
    end
  end

  wz_secded_enc #(
      .DATA_W(2)
  ) u_tile_enc (
      .enc_data (s3_new_state),
      .enc_check(s3_new_check)
  );

  assign s3_line_poison = line_poison_q[s3_line_q] && (line_poison_tile_q[s3_line_q] == s3_tile_q);

  // Fixed codes of the cleared and raw states
  logic [3:0] cleared_check;
  logic [3:0] raw_check;

  wz_secded_enc #(
      .DATA_W(2)
  ) u_cleared_enc (
      .enc_data (TSTATE_CLEARED),
      .enc_check(cleared_check)
  );

  wz_secded_enc #(
      .DATA_W(2)
  ) u_raw_enc (
      .enc_data (TSTATE_RAW),
      .enc_check(raw_check)
  );

  // Cleared tiles of a materialize request, decoded line-wide. A tile that cannot be decoded
  // is left for the next access to find and poison.
  for (genvar t = 0; t < Tiles; t++) begin : g_raw_scan
    logic [1:0] state;
    logic       single;
    logic       double;

    wz_secded_dec #(
        .DATA_W(2)
    ) u_dec (
        .dec_data      (ram_rdata[t*CodeW+:2]),
        .dec_check     (ram_rdata[t*CodeW+2+:4]),
        .dec_data_fixed(state),
        .dec_single    (single),
        .dec_double    (double)
    );

    assign s3_raw_mask[t] = s3_request_q.clear_mask[t] && !double && (state == 2'(TSTATE_CLEARED));

    /* verilator lint_off UNUSEDSIGNAL */  // a corrected code is written back by the next access
    logic unused_single;
    assign unused_single = single;
    /* verilator lint_on UNUSEDSIGNAL */
  end

  always_comb begin
    s3_ram_wdata = ram_rdata;
    unique case (s3_op_q)
      OP_RAM: begin
        s3_ram_wdata[s3_tile_q*CodeW+:CodeW] = {s3_new_check, s3_new_state};
      end
      OP_MATERIAL: begin
        for (int t = 0; t < Tiles; t++) begin
          if (s3_raw_mask[t]) begin
            s3_ram_wdata[t*CodeW+:CodeW] = {raw_check, TSTATE_RAW};
          end
        end
      end
      default: begin
        for (int t = 0; t < Tiles; t++) begin
          if (s3_op_q == OP_CLEAR_FULL || s3_request_q.clear_mask[t]) begin
            s3_ram_wdata[t*CodeW+:CodeW] = {cleared_check, TSTATE_CLEARED};
          end
        end
      end
    endcase
  end

  assign s3_ram_write = s3_valid_q && (((s3_op_q == OP_RAM) && (s3_request_q.is_update || s3_single || s3_double ||
                                                                s3_lost_poison)) ||
                                       s3_op_q == OP_CLEAR || s3_op_q == OP_CLEAR_FULL ||
                                       (s3_op_q == OP_MATERIAL && s3_raw_mask != '0));
  assign s3_corrected = s3_valid_q && (s3_op_q == OP_RAM) && s3_single;

  // ===========================================================================
  // Answers
  // ===========================================================================

  always_comb begin
    s3_answer   = s3_state_fixed;
    s3_poisoned = 1'b0;
    case (s3_op_q)
      OP_RAM: begin
        s3_answer   = (s3_double || s3_lost) ? TSTATE_RAW : s3_state_fixed;
        s3_poisoned = s3_double || s3_line_poison || s3_lost;
      end
      OP_POISON_SLOT: begin
        s3_answer   = line_poison_state_q[s3_line_q];
        s3_poisoned = 1'b1;
      end
      default: begin
        s3_answer   = TSTATE_RAW;
        s3_poisoned = 1'b1;
      end
    endcase
  end

  // A lookup of a surface whose states were lost answers HiZ RAW, but not poisoned, because
  // the tile table has not poisoned that tile
  logic s3_hiz_poisoned;

  assign s3_hiz_poisoned = (s3_op_q == OP_RAM) ? (s3_double || s3_line_poison) : s3_poisoned;

  logic                              state_valid_q;
  logic                              state_hiz_q;
  logic                              state_hiz_poisoned_q;
  wz_ttab_state_t                    state_q;
  logic           [HIZ_REQ_ID_W-1:0] state_hiz_id_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_valid_q <= 1'b0;
      state_hiz_q   <= 1'b0;
    end else begin
      state_valid_q <= s3_valid_q && !s3_request_q.is_update && !s3_request_q.is_clear;
      state_hiz_q   <= s3_request_q.from_hiz;
    end
  end

  always_ff @(posedge clk) begin
    if (s3_valid_q) begin
      state_q.cache_entry  <= s3_request_q.cache_entry;
      state_q.state        <= s3_answer;
      state_q.poisoned     <= s3_poisoned;
      state_hiz_id_q       <= s3_request_q.hiz_id;
      state_hiz_poisoned_q <= s3_hiz_poisoned;
    end
  end

  assign ttab_cache_state_valid  = state_valid_q && !state_hiz_q;
  assign ttab_cache_state        = state_q;
  assign ttab_hiz_state_valid    = state_valid_q && state_hiz_q;
  assign ttab_hiz_state.id       = state_hiz_id_q;
  assign ttab_hiz_state.state    = state_q.state;
  assign ttab_hiz_state.poisoned = state_hiz_poisoned_q;
  assign answer_busy             = state_valid_q;

  // ===========================================================================
  // Records: uncorrectable states and fast clears on unreadable lines
  // ===========================================================================

  logic        clear_lost;
  logic        fault_push;
  logic        fault_in_ready;
  ttab_fault_t fault_in;
  /* verilator lint_off UNUSEDSIGNAL */  // only the tile-state base is used here
  wz_surface_t s3_surface;
  /* verilator lint_on UNUSEDSIGNAL */

  // A poison request of a lost surface is dropped while two entries wait, so that the queue
  // keeps room for HiZ lookups, whose fills may be what holds HiZ from taking poison requests.
  // HiZ uses no record of that surface until its whole-surface fast clear.
  logic        lost_poison_sent;

  assign s3_surface       = front_all_surface[s3_request_q.tile.surface];
  assign ecc_fault        = s3_valid_q && (s3_op_q == OP_RAM) && s3_double;
  assign clear_lost       = s3_valid_q && (s3_op_q == OP_FILL_FAILED) && s3_request_q.is_clear;
  assign lost_poison_sent = s3_lost_poison && (fault_count < 3'(TTAB_FAULT_DEPTH - 2));
  assign fault_push       = ecc_fault || clear_lost || lost_poison_sent;

  always_comb begin
    fault_in              = '0;
    fault_in.rec.cause    = FAULT_ECC_TTAB;
    fault_in.rec.surface  = s3_request_q.tile.surface;
    fault_in.rec.tile_x   = s3_request_q.tile.tile_x;
    fault_in.rec.tile_y   = s3_request_q.tile.tile_y;
    fault_in.rec.draw_idx = '0;
    fault_in.log          = ecc_fault || clear_lost;
    fault_in.poison       = ecc_fault || s3_lost_poison;
    fault_in.rec.addr     = s3_surface.tstate_base + ADDR_W'({s3_block_q, s3_tile_q[5:2]});
  end

  // Room is checked before a request enters this stage
  assign fault_room = (fault_count < 3'(TTAB_FAULT_DEPTH - 1));

  wz_fifo #(
      .WIDTH($bits(ttab_fault_t)),
      .DEPTH(TTAB_FAULT_DEPTH)
  ) u_fault_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (fault_push),
      .fifo_in_ready (fault_in_ready),
      .fifo_in_data  (fault_in),
      .fifo_out_valid(access_fault_valid),
      .fifo_out_ready(access_fault_ready),
      .fifo_out_data (access_fault),
      .fifo_count    (fault_count)
  );

  // Lines of cleared tiles waiting to be written out raw
  logic          raw_push;
  logic          raw_in_ready;
  ttab_raw_job_t raw_in;

  assign raw_push       = s3_valid_q && (s3_op_q == OP_MATERIAL) && (s3_raw_mask != '0);
  assign raw_in.surface = s3_request_q.tile.surface;
  assign raw_in.block   = s3_block_q;
  assign raw_in.mask    = s3_raw_mask;
  assign raw_room       = (2'(raw_count) + 2'(s3_valid_q && s3_op_q == OP_MATERIAL)) < 2'd2;

  wz_fifo #(
      .WIDTH($bits(ttab_raw_job_t)),
      .DEPTH(2)
  ) u_raw_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (raw_push),
      .fifo_in_ready (raw_in_ready),
      .fifo_in_data  (raw_in),
      .fifo_out_valid(raw_job_valid),
      .fifo_out_ready(raw_job_ready),
      .fifo_out_data (raw_job),
      .fifo_count    (raw_count)
  );

  // ===========================================================================
  // Line fill
  // ===========================================================================

  // A refill keeps the state of the poisoned tile
  for (genvar t = 0; t < Tiles; t++) begin : g_fill_encode
    logic [1:0] fill_state;
    logic [3:0] fill_check;

    assign fill_state = (miss_fill_refill && line_poison_tile_q[miss_fill_line] == 6'(t)) ?
        line_poison_state_q[miss_fill_line] : miss_fill_data[2*t+:2];

    wz_secded_enc #(
        .DATA_W(2)
    ) u_enc (
        .enc_data (fill_state),
        .enc_check(fill_check)
    );

    assign fill_line_wdata[t*CodeW+:CodeW] = {fill_check, fill_state};
  end

  /* verilator lint_off UNUSEDSIGNAL */  // room is checked before a request enters the stage
  logic unused_ready;
  assign unused_ready = fault_in_ready || raw_in_ready || s3_request_q.clear_single;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
