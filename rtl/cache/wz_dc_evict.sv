// =============================================================================
// wz_dc_evict.sv : Depth cache write-back engine
// =============================================================================

// Tiles are read one at a time, line by line, into a line buffer that carries a
// parity bit per 64-bit word. The tile stays in its write-back state until every
// write response has arrived and the tile table has taken the raw state, so a miss on
// the tile cannot read memory before the write lands. Write ids are the slot index.
module wz_dc_evict
  import wz_pkg::*;
  import wz_dc_pkg::*;
#(
    parameter int unsigned WB_SLOTS   = 4,
    parameter int unsigned JOB_DEPTH  = 4,
    parameter int unsigned LINE_DEPTH = 8
) (
    input logic clk,
    input logic rst_n,

    // Jobs from the tag stage
    input  logic          tags_evict_push,
    input  dc_evict_job_t tags_evict_job,
    output logic          evict_tags_room,

    // Line reads
    output logic            evict_arb_valid,
    output dc_bank_req_t    evict_arb_req,
    input  logic            arb_evict_grant,
    input  logic            banks_evict_rsp_valid,
    input  wz_line_rd_rsp_t banks_evict_rsp,

    // Memory writes
    output logic          cache_mem_wr_valid,
    input  logic          mem_cache_wr_ready,
    output wz_mem_req_t   cache_mem_wr_req,
    output logic          cache_mem_wdata_valid,
    input  logic          mem_cache_wdata_ready,
    output wz_mem_wdata_t cache_mem_wdata,
    input  logic          mem_cache_wresp_valid,
    input  wz_mem_wresp_t mem_cache_wresp,

    // Tile table
    output logic            cache_ttab_update_valid,
    input  logic            ttab_cache_update_ready,
    output wz_ttab_update_t cache_ttab_update,

    // Completion and poison
    output logic                                evict_tags_done_valid,
    input  logic                                tags_evict_done_ready,
    output logic            [CACHE_ENTRY_W-1:0] evict_tags_done_entry,
    output logic                                evict_tags_done_drop,
    output logic                                evict_tags_poison_valid,
    output logic            [CACHE_ENTRY_W-1:0] evict_tags_poison_entry,
    output wz_fault_cause_e                     evict_tags_poison_cause,
    output logic                                cache_ctrl_tile_written,

    output logic evict_chk_wresp_unexpected,
    output logic evict_chk_overflow,
    output logic evict_tags_idle
);

  localparam int unsigned SlotW = $clog2(WB_SLOTS);

  typedef enum logic [2:0] {
    SLOT_FREE   = 3'd0,
    SLOT_WRITE  = 3'd1,
    SLOT_UPDATE = 3'd2,
    SLOT_POISON = 3'd3,
    SLOT_DONE   = 3'd4
  } slot_state_e;

  typedef enum logic [1:0] {
    ENG_IDLE = 2'd0,
    ENG_REQ  = 2'd1,
    ENG_READ = 2'd2
  } engine_state_e;

  typedef struct packed {
    logic [LINE_W-1:0]     data;
    logic [LINE_WORDS-1:0] parity;
    logic                  bad;
    logic                  last;
    logic [SlotW-1:0]      slot;
  } wb_line_t;

  // ===========================================================================
  // Job queue
  // ===========================================================================

  logic                                    job_valid;
  dc_evict_job_t                           job;
  logic                                    job_pop;
  logic          [$clog2(JOB_DEPTH+1)-1:0] job_count;

  wz_fifo #(
      .WIDTH($bits(dc_evict_job_t)),
      .DEPTH(JOB_DEPTH)
  ) u_job_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (tags_evict_push),
      .fifo_in_ready (evict_tags_room),
      .fifo_in_data  (tags_evict_job),
      .fifo_out_valid(job_valid),
      .fifo_out_ready(job_pop),
      .fifo_out_data (job),
      .fifo_count    (job_count)
  );

  // ===========================================================================
  // Slots waiting for write responses
  // ===========================================================================

  slot_state_e   [WB_SLOTS-1:0]      slot_state_q;
  dc_evict_job_t [WB_SLOTS-1:0]      slot_job_q;
  logic          [WB_SLOTS-1:0][1:0] slot_resp_left_q;
  logic          [WB_SLOTS-1:0]      slot_wb_error_q;
  logic          [WB_SLOTS-1:0]      slot_line_error_q;
  logic                              slot_free_valid;
  logic          [   SlotW-1:0]      slot_free;

  always_comb begin
    slot_free_valid = 1'b0;
    slot_free       = '0;
    for (int s = WB_SLOTS - 1; s >= 0; s--) begin
      if (slot_state_q[s] == SLOT_FREE) begin
        slot_free_valid = 1'b1;
        slot_free       = SlotW'(s);
      end
    end
  end

  // ===========================================================================
  // Read engine
  // ===========================================================================

  engine_state_e                            eng_state_q;
  logic          [               SlotW-1:0] eng_slot_q;
  logic                                     eng_stencil_q;
  logic          [                     5:0] eng_line_q;
  logic          [                     5:0] eng_lines;
  logic                                     eng_start;
  logic                                     wr_req_valid_q;
  logic          [                     2:0] inflight_q;
  logic          [$clog2(LINE_DEPTH+1)-1:0] line_count;
  logic                                     line_room;
  logic                                     read_ok;
  logic                                     read_last;
  logic                                     line_pop;
  /* verilator lint_off UNUSEDSIGNAL */  // draw index not part of the request
  dc_tile_t                                 eng_tile;
  /* verilator lint_on UNUSEDSIGNAL */

  assign eng_tile = slot_job_q[eng_slot_q].tile;
  assign eng_lines = plane_lines(eng_tile.format, eng_tile.samples_log2, eng_stencil_q);
  assign eng_start = (eng_state_q == ENG_IDLE) && job_valid && slot_free_valid;
  assign job_pop = eng_start;

  // Reads are issued only with room for every line in flight
  assign read_ok = (eng_state_q == ENG_READ) && ((32'(line_count) + 32'(inflight_q)) < (LINE_DEPTH - 1));
  assign read_last = (eng_line_q == eng_lines - 6'd1);

  assign evict_arb_valid = read_ok;
  assign evict_arb_req.write = 1'b0;
  assign evict_arb_req.addr.cache_entry = eng_tile.entry;
  assign evict_arb_req.addr.stencil_plane = eng_stencil_q;
  assign evict_arb_req.addr.line = LINE_IN_TILE_W'(eng_line_q);
  assign evict_arb_req.lock = 1'b0;
  assign evict_arb_req.unlock = 1'b0;
  assign evict_arb_req.data = '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_state_q    <= ENG_IDLE;
      eng_slot_q     <= '0;
      eng_stencil_q  <= 1'b0;
      eng_line_q     <= '0;
      wr_req_valid_q <= 1'b0;
    end else begin
      case (eng_state_q)
        ENG_IDLE: begin
          if (eng_start) begin
            eng_state_q    <= ENG_REQ;
            eng_slot_q     <= slot_free;
            eng_stencil_q  <= 1'b0;
            eng_line_q     <= '0;
            wr_req_valid_q <= 1'b1;
          end
        end
        ENG_REQ: begin
          if (mem_cache_wr_ready) begin
            wr_req_valid_q <= 1'b0;
            eng_state_q    <= ENG_READ;
          end
        end
        default: begin
          if (read_ok && arb_evict_grant) begin
            if (!read_last) begin
              eng_line_q <= eng_line_q + 1'b1;
            end else if (!eng_stencil_q && has_stencil_plane(eng_tile.format)) begin
              eng_stencil_q  <= 1'b1;
              eng_line_q     <= '0;
              eng_state_q    <= ENG_REQ;
              wr_req_valid_q <= 1'b1;
            end else begin
              eng_state_q <= ENG_IDLE;
            end
          end
        end
      endcase
    end
  end

  assign cache_mem_wr_valid          = wr_req_valid_q;
  assign cache_mem_wr_req.id         = AXI_ID_W'(eng_slot_q);
  assign cache_mem_wr_req.obj        = eng_stencil_q ? OBJ_STENCIL : OBJ_DEPTH;
  assign cache_mem_wr_req.surface    = eng_tile.surface;
  assign cache_mem_wr_req.tile_x     = eng_tile.tile_x;
  assign cache_mem_wr_req.tile_y     = eng_tile.tile_y;
  assign cache_mem_wr_req.first_beat = '0;
  assign cache_mem_wr_req.beats      = 7'({eng_lines, 1'b0});

  // Lines in flight through the banks
  logic [DC_RD_LAT-1:0] pipe_last_q;
  logic [DC_RD_LAT-1:0][SlotW-1:0] pipe_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q  <= '0;
      pipe_last_q <= '0;
      pipe_slot_q <= '0;
    end else begin
      inflight_q  <= inflight_q + 3'(read_ok && arb_evict_grant) - 3'(banks_evict_rsp_valid);
      pipe_last_q <= {pipe_last_q[DC_RD_LAT-2:0], read_ok && arb_evict_grant && read_last};
      pipe_slot_q <= {pipe_slot_q[DC_RD_LAT-2:0], eng_slot_q};
    end
  end

  // ===========================================================================
  // Line buffer and beats
  // ===========================================================================

  wb_line_t line_in;
  wb_line_t line_out;
  logic     line_out_valid;
  logic     beat_high_q;

  assign line_in.data   = banks_evict_rsp.data;
  assign line_in.parity = line_parity(banks_evict_rsp.data);
  assign line_in.bad    = banks_evict_rsp.poisoned;
  assign line_in.last   = pipe_last_q[DC_RD_LAT-1];
  assign line_in.slot   = pipe_slot_q[DC_RD_LAT-1];

  wz_fifo_ram #(
      .WIDTH($bits(wb_line_t)),
      .DEPTH(LINE_DEPTH)
  ) u_line_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (banks_evict_rsp_valid),
      .fifo_in_ready (line_room),
      .fifo_in_data  (line_in),
      .fifo_out_valid(line_out_valid),
      .fifo_out_ready(line_pop),
      .fifo_out_data (line_out),
      .fifo_count    (line_count)
  );

  assign evict_chk_overflow = banks_evict_rsp_valid && !line_room;

  assign cache_mem_wdata_valid = line_out_valid;
  assign cache_mem_wdata.data  = beat_high_q ? line_out.data[LINE_W-1-:AXI_DATA_W] : line_out.data[AXI_DATA_W-1:0];
  assign cache_mem_wdata.strb = '1;
  assign cache_mem_wdata.last = beat_high_q && line_out.last;
  assign line_pop = line_out_valid && mem_cache_wdata_ready && beat_high_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_high_q <= 1'b0;
    end else if (line_out_valid && mem_cache_wdata_ready) begin
      beat_high_q <= !beat_high_q;
    end
  end

  logic line_error;

  assign line_error = line_pop && (line_out.bad || (line_parity(line_out.data) != line_out.parity));

  // ===========================================================================
  // Slot progress
  // ===========================================================================

  logic [SlotW-1:0] resp_slot;
  logic             update_valid;
  logic [SlotW-1:0] update_slot;
  logic             update_hold_q;
  logic [SlotW-1:0] update_slot_q;
  logic             done_pick_valid;
  logic [SlotW-1:0] done_pick;
  logic             poison_pick_valid;
  logic [SlotW-1:0] poison_pick;

  assign resp_slot = mem_cache_wresp.id[SlotW-1:0];
  assign evict_chk_wresp_unexpected = mem_cache_wresp_valid &&
      ((32'(mem_cache_wresp.id) >= WB_SLOTS) || slot_state_q[resp_slot] != SLOT_WRITE ||
       slot_resp_left_q[resp_slot] == '0);

  always_comb begin
    update_valid      = 1'b0;
    update_slot       = '0;
    done_pick_valid   = 1'b0;
    done_pick         = '0;
    poison_pick_valid = 1'b0;
    poison_pick       = '0;
    for (int s = WB_SLOTS - 1; s >= 0; s--) begin
      if (slot_state_q[s] == SLOT_UPDATE && !update_hold_q) begin
        update_valid = 1'b1;
        update_slot  = SlotW'(s);
      end
      if (slot_state_q[s] == SLOT_DONE) begin
        done_pick_valid = 1'b1;
        done_pick       = SlotW'(s);
      end
      if (slot_state_q[s] == SLOT_POISON) begin
        poison_pick_valid = 1'b1;
        poison_pick       = SlotW'(s);
      end
    end
    if (update_hold_q) begin
      update_valid = 1'b1;
      update_slot  = update_slot_q;
    end
  end

  // The offered update stays on one slot until the tile table takes it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_hold_q <= 1'b0;
      update_slot_q <= '0;
    end else begin
      update_hold_q <= update_valid && !ttab_cache_update_ready;
      update_slot_q <= update_slot;
    end
  end

  assign cache_ttab_update_valid = update_valid;
  assign cache_ttab_update.surface = slot_job_q[update_slot].tile.surface;
  assign cache_ttab_update.tile_x = slot_job_q[update_slot].tile.tile_x;
  assign cache_ttab_update.tile_y = slot_job_q[update_slot].tile.tile_y;
  assign cache_ttab_update.state = TSTATE_RAW;

  assign evict_tags_poison_valid = poison_pick_valid;
  assign evict_tags_poison_entry = slot_job_q[poison_pick].tile.entry;
  // A failed write response poisons without a record because the memory interface has logged it
  assign evict_tags_poison_cause = slot_line_error_q[poison_pick] ? FAULT_ECC_DCACHE : FAULT_NONE;

  assign evict_tags_done_valid = done_pick_valid;
  assign evict_tags_done_entry = slot_job_q[done_pick].tile.entry;
  assign evict_tags_done_drop = slot_job_q[done_pick].drop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_state_q            <= '{default: SLOT_FREE};
      slot_job_q              <= '0;
      slot_resp_left_q        <= '0;
      slot_wb_error_q         <= '0;
      slot_line_error_q       <= '0;
      cache_ctrl_tile_written <= 1'b0;
    end else begin
      cache_ctrl_tile_written <= 1'b0;
      if (line_error) begin
        slot_line_error_q[line_out.slot] <= 1'b1;
      end
      for (int unsigned s = 0; s < WB_SLOTS; s++) begin
        logic [1:0] left;
        left = slot_resp_left_q[s];
        if (mem_cache_wresp_valid && resp_slot == SlotW'(s) && left != '0) begin
          left = left - 2'd1;
          if (mem_cache_wresp.error) begin
            slot_wb_error_q[s] <= 1'b1;
          end
        end
        slot_resp_left_q[s] <= left;
        if (slot_state_q[s] == SLOT_WRITE && left == '0 && !eng_busy_on(SlotW'(s))) begin
          slot_state_q[s] <= SLOT_UPDATE;
        end
      end
      if (update_valid && ttab_cache_update_ready) begin
        slot_state_q[update_slot] <= (slot_wb_error_q[update_slot] || slot_line_error_q[update_slot]) ?
            SLOT_POISON : SLOT_DONE;
        cache_ctrl_tile_written <= 1'b1;
      end
      if (poison_pick_valid) begin
        slot_state_q[poison_pick] <= SLOT_DONE;
      end
      if (done_pick_valid && tags_evict_done_ready) begin
        slot_state_q[done_pick] <= SLOT_FREE;
      end

      // A new slot starts after the per-slot updates above
      if (eng_start) begin
        slot_state_q[slot_free]      <= SLOT_WRITE;
        slot_job_q[slot_free]        <= job;
        slot_resp_left_q[slot_free]  <= 2'd1 + 2'(has_stencil_plane(job.tile.format));
        slot_wb_error_q[slot_free]   <= 1'b0;
        slot_line_error_q[slot_free] <= 1'b0;
      end
    end
  end

  // A slot is still being read while the engine works on it
  function automatic logic eng_busy_on(input logic [SlotW-1:0] slot);
    return (eng_state_q != ENG_IDLE) && (eng_slot_q == slot);
  endfunction

  assign evict_tags_idle = (job_count == '0) && (eng_state_q == ENG_IDLE) && (inflight_q == '0) &&
      !line_out_valid && (line_count == '0) && !(|slot_state_q);

endmodule
