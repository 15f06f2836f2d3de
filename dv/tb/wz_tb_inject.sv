// =============================================================================
// wz_tb_inject.sv : Array bit-error injection and fault timing checks
// =============================================================================

module wz_tb_inject
  import wz_pkg::*;
  import wz_tb_pkg::*;
(
    input logic clk
);

  localparam int unsigned MaskW = 1024;
  localparam int unsigned FaultDeadline = 64;

  typedef enum int unsigned {
    ArrayDcBank,
    ArrayTileTable,
    ArraySlotResult,
    ArraySlotReturn,
    ArrayHazard,
    ArrayStore,
    ArrayHiz,
    ArrayMapFree,
    ArrayMissQueue,
    ArrayMissQueueEntry,
    ArrayFillBuffer,
    ArrayWriteBuffer,
    ArrayEncoder,
    ArrayEncoderField,
    ArrayDecoder,
    ArrayTagKey,
    ArrayDirtyBits,
    ArrayDrawState,
    ArrayMissTracker,
    ArrayMissEntry,
    ArrayDcWriteBuffer,
    ArrayDcWriteBufferControl,
    ArrayMapLine,
    ArraySurface,
    ArrayOrderRing,
    ArraySlotIdent,
    ArrayHizQueue,
    ArrayMemRequest,
    ArrayTileTableTag,
    ArrayHizTag,
    ArrayTileTableTagBoth,
    ArrayHizTagBoth,
    ArrayStoreWindow,
    ArrayStoreForwarded,
    ArrayHizQueueMarker,
    ArrayHizQueueReport,
    ArrayMemAddr,
    ArrayMemWaddr,
    ArrayMemReadSplit,
    ArrayMemWriteSplit,
    ArrayMemWriteOrder,
    ArrayMemReadInfo,
    ArrayDcWriteBufferLast
  } array_e;

  typedef struct {
    longint unsigned arm_packets;
    array_e          target;
    int              bit_low;
    int              bit_high;
    int unsigned     cause;
    int unsigned     surface;
    int unsigned     draw_idx;
    int unsigned     tile_x;
    int unsigned     tile_y;
    int unsigned     group;
  } inject_spec_t;

  localparam int unsigned TogetherMax = 32;

  inject_spec_t specs[$];
  inject_spec_t together_specs[$];

  // ===========================================================================
  // Injection list
  // ===========================================================================

  function automatic bit parse_spec(input string line, output inject_spec_t spec);
    string name;
    int    count;
    count = $sscanf(
        line,
        "%d %s %d %d %d %d %d %d %d %d",
        spec.arm_packets,
        name,
        spec.bit_low,
        spec.bit_high,
        spec.cause,
        spec.surface,
        spec.draw_idx,
        spec.tile_x,
        spec.tile_y,
        spec.group
    );
    // A line without a group field is read again, because $sscanf may report the missing
    // field as the end of input
    if (count != 10) begin
      count = $sscanf(
          line,
          "%d %s %d %d %d %d %d %d %d",
          spec.arm_packets,
          name,
          spec.bit_low,
          spec.bit_high,
          spec.cause,
          spec.surface,
          spec.draw_idx,
          spec.tile_x,
          spec.tile_y
      );
      spec.group = 0;
      if (count != 9) return 1'b0;
    end
    case (name)
      "dc_bank":        spec.target = ArrayDcBank;
      "ttab":           spec.target = ArrayTileTable;
      "slot_result":    spec.target = ArraySlotResult;
      "slot_return":    spec.target = ArraySlotReturn;
      "hazard":         spec.target = ArrayHazard;
      "store":          spec.target = ArrayStore;
      "hiz":            spec.target = ArrayHiz;
      "map_free":       spec.target = ArrayMapFree;
      "dc_queue":       spec.target = ArrayMissQueue;
      "dc_queue_entry": spec.target = ArrayMissQueueEntry;
      "fill_buf":       spec.target = ArrayFillBuffer;
      "wbuf":           spec.target = ArrayWriteBuffer;
      "codec_enc":      spec.target = ArrayEncoder;
      "codec_field":    spec.target = ArrayEncoderField;
      "codec_dec":      spec.target = ArrayDecoder;
      "dc_tag":         spec.target = ArrayTagKey;
      "dc_dirty":       spec.target = ArrayDirtyBits;
      "draw_state":     spec.target = ArrayDrawState;
      "miss":           spec.target = ArrayMissTracker;
      "miss_entry":     spec.target = ArrayMissEntry;
      "dc_wbuf":        spec.target = ArrayDcWriteBuffer;
      "dc_wbuf_control": spec.target = ArrayDcWriteBufferControl;
      "map_line":       spec.target = ArrayMapLine;
      "surface":        spec.target = ArraySurface;
      "order_ring":     spec.target = ArrayOrderRing;
      "slot_ident":     spec.target = ArraySlotIdent;
      "hiz_queue":      spec.target = ArrayHizQueue;
      "mem_req":        spec.target = ArrayMemRequest;
      "ttab_tag":       spec.target = ArrayTileTableTag;
      "hiz_tag":        spec.target = ArrayHizTag;
      "ttab_tag_both":  spec.target = ArrayTileTableTagBoth;
      "hiz_tag_both":   spec.target = ArrayHizTagBoth;
      "store_window":   spec.target = ArrayStoreWindow;
      "store_forwarded": spec.target = ArrayStoreForwarded;
      "hiz_queue_marker": spec.target = ArrayHizQueueMarker;
      "hiz_queue_report": spec.target = ArrayHizQueueReport;
      "mem_addr":       spec.target = ArrayMemAddr;
      "mem_waddr":      spec.target = ArrayMemWaddr;
      "mem_rsplit":     spec.target = ArrayMemReadSplit;
      "mem_wsplit":     spec.target = ArrayMemWriteSplit;
      "mem_worder":     spec.target = ArrayMemWriteOrder;
      "mem_rinfo":      spec.target = ArrayMemReadInfo;
      "dc_wbuf_last":   spec.target = ArrayDcWriteBufferLast;
      default:          return 1'b0;
    endcase
    return 1'b1;
  endfunction

  task automatic load_specs();
    int           fd;
    string        line;
    string        plusarg;
    inject_spec_t spec;
    fd = $fopen({test_dir, "/inject.txt"}, "r");
    if (fd != 0) begin
      while ($fgets(
          line, fd
      ) > 0) begin
        if (line.len() < 2) continue;
        if (!parse_spec(line, spec)) tb_error("inject", $sformatf("bad injection line: %s", line));
        else if (spec.group != 0) together_specs.push_back(spec);
        else specs.push_back(spec);
      end
      $fclose(fd);
    end
    if ($value$plusargs("inject=%s", plusarg)) begin
      foreach (plusarg[i]) if (plusarg[i] == ",") plusarg[i] = " ";
      if (!parse_spec(plusarg, spec)) tb_error("inject", $sformatf("bad +inject: %s", plusarg));
      else specs.push_back(spec);
    end
  endtask

  function automatic logic [MaskW-1:0] flip_mask(input inject_spec_t spec);
    logic [MaskW-1:0] mask;
    mask = '0;
    mask[spec.bit_low] = 1'b1;
    if (spec.bit_high >= 0) mask[spec.bit_high] = 1'b1;
    return mask;
  endfunction

  // ===========================================================================
  // RAM port taps
  // ===========================================================================

  logic        [DC_BANKS-1:0]            bank_read;
  int unsigned                           bank_addr      [DC_BANKS];
  logic                                  ttab_read;
  int unsigned                           ttab_addr;
  logic        [         1:0]            result_write;
  logic        [         1:0]            result_read;
  int unsigned                           result_waddr   [       2];
  int unsigned                           result_raddr   [       2];
  logic        [         1:0][LANES-1:0] return_write;
  int unsigned                           return_waddr   [       2] [LANES];
  logic                                  store_write;
  logic                                  store_read;
  int unsigned                           store_waddr;
  int unsigned                           store_raddr;
  logic                                  hiz_read;
  int unsigned                           hiz_addr;
  logic        [   LANES-1:0]            hazard_checked;
  int unsigned                           hazard_idx     [   LANES];
  logic        [   LANES-1:0]            ring_grant;
  int unsigned                           ring_grant_slot[   LANES];

  for (genvar b = 0; b < DC_BANKS; b++) begin : g_bank_tap
    assign bank_read[b] = wz_tb_top.u_dut.u_depth_cache.u_banks.g_bank[b].u_ram.ram_en &&
        !wz_tb_top.u_dut.u_depth_cache.u_banks.g_bank[b].u_ram.ram_write;
    assign bank_addr[b] = 32'(wz_tb_top.u_dut.u_depth_cache.u_banks.g_bank[b].u_ram.ram_addr);
  end

  assign ttab_read = wz_tb_top.u_dut.u_tile_table.u_line_ram.ram_read;
  assign ttab_addr = 32'(wz_tb_top.u_dut.u_tile_table.u_line_ram.ram_raddr);

  for (genvar b = 0; b < 2; b++) begin : g_slot_tap
    assign result_write[b] = wz_tb_top.u_dut.u_order_tracker.u_slots.g_bank[b].u_result_ram.ram_write;
    assign result_read[b]  = wz_tb_top.u_dut.u_order_tracker.u_slots.g_bank[b].u_result_ram.ram_read;
    assign result_waddr[b] = 32'(wz_tb_top.u_dut.u_order_tracker.u_slots.g_bank[b].u_result_ram.ram_waddr);
    assign result_raddr[b] = 32'(wz_tb_top.u_dut.u_order_tracker.u_slots.g_bank[b].u_result_ram.ram_raddr);
    for (genvar l = 0; l < LANES; l++) begin : g_lane
      assign return_write[b][l] = wz_tb_top.u_dut.u_order_tracker.u_slots.g_bank[b].g_lane[l].u_return_ram.ram_write;
      assign return_waddr[b][l] =
          32'(wz_tb_top.u_dut.u_order_tracker.u_slots.g_bank[b].g_lane[l].u_return_ram.ram_waddr);
    end
  end

  assign hiz_read = wz_tb_top.u_dut.u_hiz.u_pipe.s1_read;
  assign hiz_addr = 32'(wz_tb_top.u_dut.u_hiz.u_pipe.s1_op_q.line);

  assign store_write = wz_tb_top.u_dut.u_tile_front.u_packet_store.u_ram.ram_write;
  assign store_read  = wz_tb_top.u_dut.u_tile_front.u_packet_store.u_ram.ram_read;
  assign store_waddr = 32'(wz_tb_top.u_dut.u_tile_front.u_packet_store.u_ram.ram_waddr);
  assign store_raddr = 32'(wz_tb_top.u_dut.u_tile_front.u_packet_store.u_ram.ram_raddr);

  logic                                  map_free_read;
  int unsigned                           map_free_addr;
  logic                                  missq_valid;
  logic                                  missq_pop;
  logic        [         3:0]            fill_write;
  logic        [         3:0]            fill_read;
  int unsigned                           fill_waddr     [       4];
  int unsigned                           fill_raddr     [       4];

  // Depth-cache write IDs, the only requests whose beats are flipped
  localparam int unsigned DepthIds = 32;

  logic                                  wbuf_valid;
  logic                                  wbuf_pop;
  int unsigned                           wbuf_id;

  // A head offered and refused must not change, so a flip lands only in a head's first cycle
  logic wbuf_held;
  logic missq_held;

  always @(posedge clk) begin
    wbuf_held  <= wbuf_valid && !wz_tb_top.u_dut.u_mem_if.u_wr.u_wbuf.u_w_fifo.fifo_out_ready;
    missq_held <= missq_valid && !wz_tb_top.u_dut.u_depth_cache.u_queues.u_miss_queue.fifo_out_ready;
  end

  assign wbuf_valid    = wz_tb_top.u_dut.u_mem_if.u_wr.u_wbuf.u_w_fifo.fifo_out_valid;
  assign wbuf_pop      = wz_tb_top.u_dut.u_mem_if.u_wr.u_wbuf.w_coded_pop;
  assign wbuf_id       = 32'(wz_tb_top.u_dut.u_mem_if.u_wr.u_wbuf.w_coded_out.ctl[6:1]);
  assign map_free_read = wz_tb_top.u_dut.u_depth_cache.u_units.u_map_free.ram_read;
  assign map_free_addr = 32'(wz_tb_top.u_dut.u_depth_cache.u_units.u_map_free.ram_raddr);
  assign missq_valid   = wz_tb_top.u_dut.u_depth_cache.u_queues.u_miss_queue.fifo_out_valid;
  assign missq_pop     = missq_valid && wz_tb_top.u_dut.u_depth_cache.u_queues.u_miss_queue.fifo_out_ready;

  // Fill-buffer RAM 2p+h holds half h of the ring lines of parity p
  for (genvar h = 0; h < 4; h++) begin : g_fill_tap
    assign fill_write[h] = wz_tb_top.u_dut.u_depth_cache.u_miss.g_fb[h].u_fb.ram_write;
    assign fill_read[h]  = wz_tb_top.u_dut.u_depth_cache.u_miss.g_fb[h].u_fb.ram_read;
    assign fill_waddr[h] = 32'(wz_tb_top.u_dut.u_depth_cache.u_miss.g_fb[h].u_fb.ram_waddr);
    assign fill_raddr[h] = 32'(wz_tb_top.u_dut.u_depth_cache.u_miss.g_fb[h].u_fb.ram_raddr);
  end

  localparam int unsigned EncSlots = wz_codec_pkg::ENC_SLOTS;

  logic [EncSlots-1:0] enc_full;
  logic [EncSlots-1:0] enc_full_seen;
  bit                  enc_victim_sent = 1'b0;
  logic [EncSlots-1:0] enc_read;
  int unsigned         enc_raddr   [EncSlots];
  logic                dec_write;
  logic                dec_read;
  int unsigned         dec_waddr;
  int unsigned         dec_raddr;
  logic                field_write;
  logic                field_read;
  int unsigned         field_waddr;
  int unsigned         field_raddr;

  for (genvar k = 0; k < EncSlots; k++) begin : g_enc_tap
    assign enc_full[k]  = wz_tb_top.u_dut.u_depth_cache.u_codec.u_enc.u_in.slot_full_q[k];
    assign enc_read[k]  = wz_tb_top.u_dut.u_depth_cache.u_codec.u_enc.g_slot[k].u_buf.u_ram.ram_read;
    assign enc_raddr[k] = 32'(wz_tb_top.u_dut.u_depth_cache.u_codec.u_enc.g_slot[k].u_buf.u_ram.ram_raddr);
  end
  assign dec_write = wz_tb_top.u_dut.u_depth_cache.u_codec.u_dec.u_buf.u_ram.ram_write;
  assign dec_read  = wz_tb_top.u_dut.u_depth_cache.u_codec.u_dec.u_buf.u_ram.ram_read;
  assign dec_waddr = 32'(wz_tb_top.u_dut.u_depth_cache.u_codec.u_dec.u_buf.u_ram.ram_waddr);
  assign dec_raddr = 32'(wz_tb_top.u_dut.u_depth_cache.u_codec.u_dec.u_buf.u_ram.ram_raddr);
  assign field_write = wz_tb_top.u_dut.u_depth_cache.u_codec.u_enc.u_out.u_side.u_ram.ram_write;
  assign field_read = wz_tb_top.u_dut.u_depth_cache.u_codec.u_enc.u_out.u_side.u_ram.ram_read;
  assign field_waddr = 32'(wz_tb_top.u_dut.u_depth_cache.u_codec.u_enc.u_out.u_side.u_ram.ram_waddr);
  assign field_raddr = 32'(wz_tb_top.u_dut.u_depth_cache.u_codec.u_enc.u_out.u_side.u_ram.ram_raddr);

  task automatic flip_encoder(input int unsigned slot, input int unsigned row, input logic [MaskW-1:0] mask);
    case (slot)
      0: wz_tb_top.u_dut.u_depth_cache.u_codec.u_enc.g_slot[0].u_buf.u_ram.inject_error(row, mask);
      1: wz_tb_top.u_dut.u_depth_cache.u_codec.u_enc.g_slot[1].u_buf.u_ram.inject_error(row, mask);
      2: wz_tb_top.u_dut.u_depth_cache.u_codec.u_enc.g_slot[2].u_buf.u_ram.inject_error(row, mask);
      3: wz_tb_top.u_dut.u_depth_cache.u_codec.u_enc.g_slot[3].u_buf.u_ram.inject_error(row, mask);
      4: wz_tb_top.u_dut.u_depth_cache.u_codec.u_enc.g_slot[4].u_buf.u_ram.inject_error(row, mask);
      5: wz_tb_top.u_dut.u_depth_cache.u_codec.u_enc.g_slot[5].u_buf.u_ram.inject_error(row, mask);
      6: wz_tb_top.u_dut.u_depth_cache.u_codec.u_enc.g_slot[6].u_buf.u_ram.inject_error(row, mask);
      7: wz_tb_top.u_dut.u_depth_cache.u_codec.u_enc.g_slot[7].u_buf.u_ram.inject_error(row, mask);
      default: tb_error("inject", $sformatf("encoder slot %0d has no injection branch", slot));
    endcase
  endtask

  for (genvar l = 0; l < LANES; l++) begin : g_ring_tap
    assign ring_grant[l]      = wz_tb_top.u_dut.u_order_tracker.u_ring.grant_valid[l];
    assign ring_grant_slot[l] = 32'(wz_tb_top.u_dut.u_order_tracker.u_ring.grant_slot[l]);
  end

  // HiZ queue head, raw until a failing word has been decoded
  logic                       hizq_valid;
  logic                       hizq_pop;
  wz_hiz_pkg::hiz_queue_key_t hizq_key;

  assign hizq_valid = wz_tb_top.u_dut.u_hiz.u_queue.coded_valid;
  assign hizq_pop   = wz_tb_top.u_dut.u_hiz.u_queue.coded_pop;
  assign hizq_key   = wz_tb_top.u_dut.u_hiz.u_queue.fifo_out_key;

  // Read request register of the depth cache, in its first cycle held
  logic        memreq_valid;
  logic        memreq_seen;
  wz_mem_req_t memreq;

  assign memreq_valid = wz_tb_top.u_dut.u_mem_if.u_rd.u_arb.held_valid_q[0];
  assign memreq       = wz_tb_top.u_dut.u_mem_if.u_rd.u_arb.held_req_q[0];

  always @(posedge clk) memreq_seen <= memreq_valid;

  for (genvar l = 0; l < LANES; l++) begin : g_hazard_tap
    assign hazard_checked[l] = wz_tb_top.u_dut.u_order_tracker.u_hazard.req_checked[l];
    assign hazard_idx[l]     = 32'(wz_tb_top.u_dut.u_order_tracker.u_hazard.req_idx[l]);
  end

  // ===========================================================================
  // Flips by hierarchical call
  // ===========================================================================

  // Generate scopes cannot be indexed by a variable, so each instance gets its own branch
  task automatic flip_bank(input int unsigned bank, input int unsigned addr, input logic [MaskW-1:0] mask);
    case (bank)
      0: wz_tb_top.u_dut.u_depth_cache.u_banks.g_bank[0].u_ram.inject_error(addr, mask);
      1: wz_tb_top.u_dut.u_depth_cache.u_banks.g_bank[1].u_ram.inject_error(addr, mask);
      2: wz_tb_top.u_dut.u_depth_cache.u_banks.g_bank[2].u_ram.inject_error(addr, mask);
      3: wz_tb_top.u_dut.u_depth_cache.u_banks.g_bank[3].u_ram.inject_error(addr, mask);
      4: wz_tb_top.u_dut.u_depth_cache.u_banks.g_bank[4].u_ram.inject_error(addr, mask);
      5: wz_tb_top.u_dut.u_depth_cache.u_banks.g_bank[5].u_ram.inject_error(addr, mask);
      6: wz_tb_top.u_dut.u_depth_cache.u_banks.g_bank[6].u_ram.inject_error(addr, mask);
      default: wz_tb_top.u_dut.u_depth_cache.u_banks.g_bank[7].u_ram.inject_error(addr, mask);
    endcase
  endtask

  task automatic flip_result(input int unsigned bank, input int unsigned addr, input logic [MaskW-1:0] mask);
    if (bank == 0) wz_tb_top.u_dut.u_order_tracker.u_slots.g_bank[0].u_result_ram.inject_error(addr, mask);
    else wz_tb_top.u_dut.u_order_tracker.u_slots.g_bank[1].u_result_ram.inject_error(addr, mask);
  endtask

  task automatic flip_ident(input int unsigned bank, input int unsigned addr, input logic [MaskW-1:0] mask);
    if (bank == 0) wz_tb_top.u_dut.u_order_tracker.u_slots.g_bank[0].u_ident_ram.inject_error(addr, mask);
    else wz_tb_top.u_dut.u_order_tracker.u_slots.g_bank[1].u_ident_ram.inject_error(addr, mask);
  endtask

  task automatic flip_return(input int unsigned bank, input int unsigned lane, input int unsigned addr,
                             input logic [MaskW-1:0] mask);
    case ({
      bank[0], lane[0]
    })
      2'b00:   wz_tb_top.u_dut.u_order_tracker.u_slots.g_bank[0].g_lane[0].u_return_ram.inject_error(addr, mask);
      2'b01:   wz_tb_top.u_dut.u_order_tracker.u_slots.g_bank[0].g_lane[1].u_return_ram.inject_error(addr, mask);
      2'b10:   wz_tb_top.u_dut.u_order_tracker.u_slots.g_bank[1].g_lane[0].u_return_ram.inject_error(addr, mask);
      default: wz_tb_top.u_dut.u_order_tracker.u_slots.g_bank[1].g_lane[1].u_return_ram.inject_error(addr, mask);
    endcase
  endtask

  // A HiZ bit number names the array of the tile's position, 64 bits apart
  task automatic flip_hiz(input int unsigned addr, input inject_spec_t spec);
    logic [MaskW-1:0] mask;
    mask = '0;
    mask[spec.bit_low%64] = 1'b1;
    if (spec.bit_high >= 0) mask[spec.bit_high%64] = 1'b1;
    case (spec.bit_low / 64)
      0: wz_tb_top.u_dut.u_hiz.u_pipe.g_array[0].u_records.inject_error(addr, mask);
      1: wz_tb_top.u_dut.u_hiz.u_pipe.g_array[1].u_records.inject_error(addr, mask);
      2: wz_tb_top.u_dut.u_hiz.u_pipe.g_array[2].u_records.inject_error(addr, mask);
      3: wz_tb_top.u_dut.u_hiz.u_pipe.g_array[3].u_records.inject_error(addr, mask);
      4: wz_tb_top.u_dut.u_hiz.u_pipe.g_array[4].u_records.inject_error(addr, mask);
      5: wz_tb_top.u_dut.u_hiz.u_pipe.g_array[5].u_records.inject_error(addr, mask);
      6: wz_tb_top.u_dut.u_hiz.u_pipe.g_array[6].u_records.inject_error(addr, mask);
      default: wz_tb_top.u_dut.u_hiz.u_pipe.g_array[7].u_records.inject_error(addr, mask);
    endcase
  endtask

  task automatic flip_fill(input int unsigned half, input int unsigned addr, input logic [MaskW-1:0] mask);
    case (half)
      0: wz_tb_top.u_dut.u_depth_cache.u_miss.g_fb[0].u_fb.inject_error(addr, mask);
      1: wz_tb_top.u_dut.u_depth_cache.u_miss.g_fb[1].u_fb.inject_error(addr, mask);
      2: wz_tb_top.u_dut.u_depth_cache.u_miss.g_fb[2].u_fb.inject_error(addr, mask);
      default: wz_tb_top.u_dut.u_depth_cache.u_miss.g_fb[3].u_fb.inject_error(addr, mask);
    endcase
  endtask

  // Copy 0 of a voted draw-state entry; generate scopes cannot be indexed by a variable
  task automatic flip_draw_state(input int unsigned draw, input logic [$bits(wz_draw_state_t)-1:0] mask);
    case (draw)
      0:       wz_tb_top.u_dut.u_tile_front.u_commit.g_draw_table[0].u_entry.inject_error(0, mask);
      1:       wz_tb_top.u_dut.u_tile_front.u_commit.g_draw_table[1].u_entry.inject_error(0, mask);
      2:       wz_tb_top.u_dut.u_tile_front.u_commit.g_draw_table[2].u_entry.inject_error(0, mask);
      3:       wz_tb_top.u_dut.u_tile_front.u_commit.g_draw_table[3].u_entry.inject_error(0, mask);
      4:       wz_tb_top.u_dut.u_tile_front.u_commit.g_draw_table[4].u_entry.inject_error(0, mask);
      5:       wz_tb_top.u_dut.u_tile_front.u_commit.g_draw_table[5].u_entry.inject_error(0, mask);
      6:       wz_tb_top.u_dut.u_tile_front.u_commit.g_draw_table[6].u_entry.inject_error(0, mask);
      7:       wz_tb_top.u_dut.u_tile_front.u_commit.g_draw_table[7].u_entry.inject_error(0, mask);
      8:       wz_tb_top.u_dut.u_tile_front.u_commit.g_draw_table[8].u_entry.inject_error(0, mask);
      9:       wz_tb_top.u_dut.u_tile_front.u_commit.g_draw_table[9].u_entry.inject_error(0, mask);
      10:      wz_tb_top.u_dut.u_tile_front.u_commit.g_draw_table[10].u_entry.inject_error(0, mask);
      11:      wz_tb_top.u_dut.u_tile_front.u_commit.g_draw_table[11].u_entry.inject_error(0, mask);
      12:      wz_tb_top.u_dut.u_tile_front.u_commit.g_draw_table[12].u_entry.inject_error(0, mask);
      13:      wz_tb_top.u_dut.u_tile_front.u_commit.g_draw_table[13].u_entry.inject_error(0, mask);
      14:      wz_tb_top.u_dut.u_tile_front.u_commit.g_draw_table[14].u_entry.inject_error(0, mask);
      default: wz_tb_top.u_dut.u_tile_front.u_commit.g_draw_table[15].u_entry.inject_error(0, mask);
    endcase
  endtask

  // Copy 0 of a voted surface entry
  task automatic flip_surface(input int unsigned surface, input logic [$bits(wz_surface_t)-1:0] mask);
    case (surface)
      0:       wz_tb_top.u_dut.u_tile_front.u_commit.g_surface_table[0].u_entry.inject_error(0, mask);
      1:       wz_tb_top.u_dut.u_tile_front.u_commit.g_surface_table[1].u_entry.inject_error(0, mask);
      2:       wz_tb_top.u_dut.u_tile_front.u_commit.g_surface_table[2].u_entry.inject_error(0, mask);
      default: wz_tb_top.u_dut.u_tile_front.u_commit.g_surface_table[3].u_entry.inject_error(0, mask);
    endcase
  endtask

  // One bit of the depth base address of a surface entry
  function automatic logic [$bits(wz_surface_t)-1:0] surface_base_mask(input inject_spec_t spec);
    wz_surface_t mask;
    mask = '0;
    mask.depth_base[spec.bit_low%ADDR_W] = 1'b1;
    return mask;
  endfunction

  // The same map word in every requester's line-access copy, so whichever requester reads it
  // first finds one flipped bit
  task automatic flip_map_line(input int unsigned entry, input logic [MaskW-1:0] mask);
    wz_tb_top.u_dut.u_depth_cache.u_units.g_copy[0].u_map.inject_error(entry, mask);
    wz_tb_top.u_dut.u_depth_cache.u_units.g_copy[1].u_map.inject_error(entry, mask);
    wz_tb_top.u_dut.u_depth_cache.u_units.g_copy[2].u_map.inject_error(entry, mask);
    wz_tb_top.u_dut.u_depth_cache.u_units.g_copy[3].u_map.inject_error(entry, mask);
    wz_tb_top.u_dut.u_depth_cache.u_units.g_copy[4].u_map.inject_error(entry, mask);
    wz_tb_top.u_dut.u_depth_cache.u_units.g_copy[5].u_map.inject_error(entry, mask);
    wz_tb_top.u_dut.u_depth_cache.u_units.g_copy[6].u_map.inject_error(entry, mask);
    wz_tb_top.u_dut.u_depth_cache.u_units.g_copy[7].u_map.inject_error(entry, mask);
    wz_tb_top.u_dut.u_depth_cache.u_units.g_copy[8].u_map.inject_error(entry, mask);
    wz_tb_top.u_dut.u_depth_cache.u_units.g_copy[9].u_map.inject_error(entry, mask);
    wz_tb_top.u_dut.u_depth_cache.u_units.g_copy[10].u_map.inject_error(entry, mask);
  endtask

  // The compare-function bits of a draw-state entry, whatever the layout of the struct
  function automatic logic [$bits(wz_draw_state_t)-1:0] draw_func_mask(input inject_spec_t spec);
    wz_draw_state_t mask;
    logic [2:0]     func;
    func = 3'(1 << (spec.bit_low % 3));
    if (spec.bit_high >= 0) func = func | 3'(1 << (spec.bit_high % 3));
    mask = '0;
    mask.depth_func = wz_cmp_e'(func);
    return mask;
  endfunction

  // The cache-entry bits of a miss-queue word, which holds a grant in its low bits
  function automatic logic [MaskW-1:0] queue_entry_mask(input inject_spec_t spec);
    wz_grant_t word;
    word = '0;
    word.cache_entry[spec.bit_low%CACHE_ENTRY_W] = 1'b1;
    if (spec.bit_high >= 0) word.cache_entry[spec.bit_high%CACHE_ENTRY_W] = 1'b1;
    return MaskW'(word);
  endfunction

  // A bank read or write that names the entry this cycle
  function automatic bit map_access(input int unsigned entry);
    for (int b = 0; b < DC_BANKS; b++) begin
      if ((wz_tb_top.u_dut.u_depth_cache.u_banks.arb_banks_rd_valid[b] &&
           32'(wz_tb_top.u_dut.u_depth_cache.u_banks.arb_banks_rd[b].addr.cache_entry) == entry) ||
          (wz_tb_top.u_dut.u_depth_cache.u_banks.arb_banks_wr_valid[b] &&
           32'(wz_tb_top.u_dut.u_depth_cache.u_banks.arb_banks_wr[b].addr.cache_entry) == entry))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // ===========================================================================
  // Injection sequence
  // ===========================================================================

  longint unsigned detect_cycles[$];
  int unsigned     finished = 0;

  // Flips are applied on the falling edge, between the request and the RAM clock edge that serves it
  task automatic run_spec(input inject_spec_t spec);
    logic        [MaskW-1:0] mask;
    bit                      done;
    int unsigned             bank;
    int unsigned             lane;
    int unsigned             addr;
    wz_grant_t               head;
    mask = flip_mask(spec);
    wait (wz_tb_top.u_raster.accepted >= spec.arm_packets);
    done = 1'b0;
    while (!done) begin
      @(negedge clk);
      case (spec.target)
        ArrayDcBank: begin
          for (int b = 0; b < DC_BANKS && !done; b++) begin
            if (bank_read[b]) begin
              flip_bank(b, bank_addr[b], mask);
              tb_note("inject", $sformatf("depth-cache bank %0d line %0d flipped on read", b, bank_addr[b]));
              done = 1'b1;
            end
          end
        end
        ArrayTileTable: begin
          if (ttab_read) begin
            wz_tb_top.u_dut.u_tile_table.u_line_ram.inject_error(ttab_addr, mask);
            tb_note("inject", $sformatf("tile-table line %0d flipped on read", ttab_addr));
            done = 1'b1;
          end
        end
        ArrayHiz: begin
          if (hiz_read) begin
            flip_hiz(hiz_addr, spec);
            tb_note("inject", $sformatf("HiZ record array %0d line %0d flipped on read", spec.bit_low / 64, hiz_addr));
            done = 1'b1;
          end
        end
        ArraySlotResult: begin
          for (int b = 0; b < 2 && !done; b++) begin
            if (result_write[b]) begin
              bank = b;
              addr = result_waddr[b];
              done = 1'b1;
            end
          end
          if (done) begin
            @(negedge clk);
            flip_result(bank, addr, mask);
            tb_note("inject", $sformatf("late-slot result bank %0d entry %0d flipped after write", bank, addr));

            // Detection is the first read of the corrupted entry
            while (!(result_read[bank] && result_raddr[bank] == addr)) @(negedge clk);
          end
        end
        ArraySlotIdent: begin
          for (int b = 0; b < 2 && !done; b++) begin
            if (result_write[b]) begin
              bank = b;
              addr = result_waddr[b];
              done = 1'b1;
            end
          end
          if (done) begin
            @(negedge clk);
            flip_ident(bank, addr, mask);
            tb_note("inject", $sformatf("late-slot identity copy bank %0d entry %0d flipped after write", bank, addr));
            while (!(result_read[bank] && result_raddr[bank] == addr)) @(negedge clk);
          end
        end
        ArrayOrderRing: begin
          // Copy 0 of the first granted quad's slot word, once the grant has written it
          for (int l = 0; l < LANES && !done; l++) begin
            if (ring_grant[l]) begin
              addr = ring_grant_slot[l];
              done = 1'b1;
            end
          end
          if (done) begin
            @(negedge clk);
            wz_tb_top.u_dut.u_order_tracker.u_ring.inject_error(0, addr, mask[7:0]);
            tb_note("inject", $sformatf("order-ring slot %0d copy 0 flipped after its grant", addr));
          end
        end
        ArraySlotReturn: begin
          for (int b = 0; b < 2 && !done; b++) begin
            for (int l = 0; l < LANES && !done; l++) begin
              if (return_write[b][l]) begin
                bank = b;
                lane = l;
                addr = return_waddr[b][l];
                done = 1'b1;
              end
            end
          end
          if (done) begin
            @(negedge clk);
            flip_return(bank, lane, addr, mask);
            tb_note("inject", $sformatf(
                    "late-slot return bank %0d lane %0d entry %0d flipped after write", bank, lane, addr));
            while (!(result_read[bank] && result_raddr[bank] == addr)) @(negedge clk);
          end
        end
        ArrayStore, ArrayStoreForwarded: begin
          if (store_write) begin
            addr = store_waddr;
            done = 1'b1;
            @(negedge clk);
            wz_tb_top.u_dut.u_tile_front.u_packet_store.u_ram.inject_error(addr, mask);
            tb_note("inject", $sformatf("packet-store entry %0d flipped after write", addr));
            while (!(store_read && store_raddr == addr)) @(negedge clk);
            if (spec.target == ArrayStoreForwarded && !wz_tb_top.u_dut.u_tile_front.u_packet_store.window_hit()) begin
              tb_error("inject", $sformatf("packet-store entry %0d was not answered from the window", addr));
            end
          end
        end
        ArrayStoreWindow: begin
          // Window place 0 holds the entry that is being written, and it must still be in the
          // window when it is read
          if (store_write) begin
            addr = store_waddr;
            done = 1'b1;
            if (!wz_tb_top.u_dut.u_tile_front.u_packet_store.inject_window_error(addr, mask)) begin
              tb_error("inject", $sformatf("packet-store entry %0d is not in the window as it is written", addr));
            end
            tb_note("inject", $sformatf("packet-store window copy of entry %0d flipped as it was written", addr));
            while (!(store_read && store_raddr == addr)) @(negedge clk);
            if (!wz_tb_top.u_dut.u_tile_front.u_packet_store.window_hit()) begin
              tb_error("inject", $sformatf("packet-store entry %0d had left the window when it was read", addr));
            end
          end
        end
        ArrayMapFree: begin
          if (map_free_read) begin
            wz_tb_top.u_dut.u_depth_cache.u_units.u_map_free.inject_error(0, map_free_addr, mask);
            tb_note("inject", $sformatf("free-path unit map copy 0 entry %0d flipped on read", map_free_addr));
            done = 1'b1;
          end
        end
        ArrayMissQueue, ArrayMissQueueEntry: begin
          if (missq_valid && !missq_held) begin
            if (spec.target == ArrayMissQueueEntry) begin
              head =
                  wz_grant_t'(wz_tb_top.u_dut.u_depth_cache.u_queues.u_miss_queue.fifo_out_data[$bits(wz_grant_t)-1:0]);
              mask = queue_entry_mask(spec);

              // The mask assumes the grant layout, so the head must read back as the victim's word
              if (32'(head.desc.tile_x) != spec.tile_x || 32'(head.desc.tile_y) != spec.tile_y
                  || 32'(head.desc.surface) != spec.surface) begin
                tb_error("inject", $sformatf(
                         "miss-queue head reads as tile %0d,%0d of surface %0d, not the victim",
                         head.desc.tile_x,
                         head.desc.tile_y,
                         head.desc.surface
                         ));
              end
            end
            wz_tb_top.u_dut.u_depth_cache.u_queues.u_miss_queue.inject_error(mask);
            tb_note("inject", $sformatf(
                    "miss-queue head word flipped, cache entry %0d, mask %0h", head.cache_entry, mask));
            done = 1'b1;

            // Detection is the pop of the corrupted head
            while (!missq_pop) @(negedge clk);
          end
        end
        ArrayFillBuffer: begin
          for (int h = 0; h < 4 && !done; h++) begin
            if (fill_write[h]) begin
              bank = h;
              addr = fill_waddr[h];
              done = 1'b1;
            end
          end
          if (done) begin
            @(negedge clk);
            flip_fill(bank, addr, mask);
            tb_note("inject", $sformatf("fill-buffer RAM %0d row %0d flipped after write", bank, addr));
            while (!(fill_read[bank] && fill_raddr[bank] == addr)) @(negedge clk);
          end
        end
        ArrayTileTableTag, ArrayTileTableTagBoth: begin
          // Copy 0 of the line that the victim's lookup hits, flipped before its compare, and
          // copy 1 as well for a flip in both
          if (wz_tb_top.u_dut.u_tile_table.s2_valid_q && wz_tb_top.u_dut.u_tile_table.u_tags.hit &&
              32'(wz_tb_top.u_dut.u_tile_table.s2_request_q.tile.surface) == spec.surface &&
              32'(wz_tb_top.u_dut.u_tile_table.s2_request_q.tile.tile_x) == spec.tile_x &&
              32'(wz_tb_top.u_dut.u_tile_table.s2_request_q.tile.tile_y) == spec.tile_y) begin
            addr = 32'(wz_tb_top.u_dut.u_tile_table.u_tags.hit_line);
            wz_tb_top.u_dut.u_tile_table.u_lines.inject_key_error(
                0, addr, mask[wz_ttab_pkg::TTAB_BLOCK_W+SURF_IDX_W-1:0]);
            if (spec.target == ArrayTileTableTagBoth) begin
              wz_tb_top.u_dut.u_tile_table.u_lines.inject_key_error(
                  1, addr, mask[wz_ttab_pkg::TTAB_BLOCK_W+SURF_IDX_W-1:0]);
            end
            tb_note("inject", $sformatf("tile-table line %0d identity flipped at its lookup", addr));
            done = 1'b1;
          end
        end
        ArrayTagKey: begin
          int entry;
          entry = wz_tb_top.u_dut.u_depth_cache.u_tags.entry_of_key(
              {2'(spec.surface), 12'(spec.tile_x), 12'(spec.tile_y)});
          if (entry < 0) tb_error("inject", "the tag-key victim tile is not resident at the injection");
          else wz_tb_top.u_dut.u_depth_cache.u_tags.inject_key_error(0, entry, 26'(mask));
          tb_note("inject", $sformatf("tag entry %0d key copy 0 flipped", entry));
          done = 1'b1;
        end
        ArrayHizTag, ArrayHizTagBoth: begin
          int line;
          line = wz_tb_top.u_dut.u_hiz.line_of_tile(spec.surface, 12'(spec.tile_x), 12'(spec.tile_y));
          if (line < 0) begin
            tb_error("inject", "the HiZ-tag victim tile is not resident at the injection");
          end else begin
            wz_tb_top.u_dut.u_hiz.inject_tag_error(0, line, 32'(mask));
            if (spec.target == ArrayHizTagBoth) wz_tb_top.u_dut.u_hiz.inject_tag_error(1, line, 32'(mask));
          end
          tb_note("inject", $sformatf("HiZ line %0d tag flipped", line));
          done = 1'b1;
        end
        ArrayDirtyBits: begin
          // The lowest dirty bit of the victim is cleared once its packet has finished
          int entry;
          logic [wz_dc_pkg::DIRTY_W-1:0] lines;
          entry = wz_tb_top.u_dut.u_depth_cache.u_tags.entry_of_key(
              {2'(spec.surface), 12'(spec.tile_x), 12'(spec.tile_y)});
          if (entry >= 0) begin
            lines = wz_tb_top.u_dut.u_depth_cache.u_tags.dirty_lines_of(entry);
            if (lines != '0 && wz_tb_top.u_dut.u_depth_cache.u_tags.ent_pins_q[entry] == '0) begin
              for (int l = 0; l < wz_dc_pkg::DIRTY_W && !done; l++) begin
                if (lines[l]) begin
                  wz_tb_top.u_dut.u_depth_cache.u_tags.inject_dirty_error(entry, l);
                  tb_note("inject", $sformatf("tag entry %0d dirty bit of line %0d cleared", entry, l));
                  done = 1'b1;
                end
              end
            end
          end
        end
        ArrayMissTracker: begin
          // The victim's entry is flipped once its first beat is in, so its read has been issued
          for (int m = 0; m < $bits(wz_tb_top.u_dut.u_depth_cache.u_miss.m_valid_q) && !done; m++) begin
            wz_dc_pkg::dc_tile_t tile;
            wz_dc_pkg::dc_tile_t flip;
            tile = wz_tb_top.u_dut.u_depth_cache.u_miss.m_tile_q[m];
            if (wz_tb_top.u_dut.u_depth_cache.u_miss.m_valid_q[m] &&
                wz_tb_top.u_dut.u_depth_cache.u_miss.m_recv_q[m] != '0 && 32'(tile.surface) == spec.surface &&
                32'(tile.tile_x) == spec.tile_x && 32'(tile.tile_y) == spec.tile_y) begin
              flip = '0;
              flip.tile_x[spec.bit_low%TILE_COORD_W] = 1'b1;
              wz_tb_top.u_dut.u_depth_cache.u_miss.inject_tile_error(m, flip);
              tb_note("inject", $sformatf("miss-tracker entry %0d tile field flipped during its fill", m));
              done = 1'b1;
            end
          end

          // Detection is the completion of the fill
          if (done) while (!wz_tb_top.u_dut.u_depth_cache.u_miss.miss_tags_fill_done_valid) @(negedge clk);
        end
        ArrayMissEntry: begin
          // The cache-entry field is flipped once the first beat is in, so every line of the fill is
          // written after the flip. The bit is chosen so that the field then names a resident entry.
          for (int m = 0; m < $bits(wz_tb_top.u_dut.u_depth_cache.u_miss.m_valid_q) && !done; m++) begin
            wz_dc_pkg::dc_tile_t tile;
            wz_dc_pkg::dc_tile_t flip;
            tile = wz_tb_top.u_dut.u_depth_cache.u_miss.m_tile_q[m];
            if (wz_tb_top.u_dut.u_depth_cache.u_miss.m_valid_q[m] &&
                wz_tb_top.u_dut.u_depth_cache.u_miss.m_recv_q[m] != '0 && 32'(tile.surface) == spec.surface &&
                32'(tile.tile_x) == spec.tile_x && 32'(tile.tile_y) == spec.tile_y) begin
              flip = '0;
              for (int b = 0; b < CACHE_ENTRY_W && flip == '0; b++) begin
                int unsigned other;
                other = 32'(tile.entry) ^ (32'd1 << b);
                if (other < $bits(wz_tb_top.u_dut.u_depth_cache.u_tags.ent_state_q) / 2 &&
                    wz_tb_top.u_dut.u_depth_cache.u_tags.ent_state_q[other] ==
                    2'd2) begin
                  flip.entry[b] = 1'b1;
                end
              end
              if (flip == '0) tb_error("inject", "no resident entry differs from the victim's entry in one bit");
              wz_tb_top.u_dut.u_depth_cache.u_miss.inject_tile_error(m, flip);
              tb_note("inject", $sformatf("miss-tracker entry %0d cache entry %0d flipped to %0d during its fill", m,
                                          tile.entry, tile.entry ^ flip.entry));
              done = 1'b1;
            end
          end
          if (done) while (!wz_tb_top.u_dut.u_depth_cache.u_miss.miss_tags_fill_done_valid) @(negedge clk);
        end
        ArrayDcWriteBuffer, ArrayDcWriteBufferControl: begin
          // The victim's first line at the head of the depth cache's write buffer, before it is
          // read. The flipped bits count from the line's data field, or from the entry's control
          // word, which sits just above its check bits at the bottom of the entry.
          int entry;
          int shift;
          entry = wz_tb_top.u_dut.u_depth_cache.u_tags.entry_of_key(
              {2'(spec.surface), 12'(spec.tile_x), 12'(spec.tile_y)});
          shift = (spec.target == ArrayDcWriteBufferControl) ?
              int'(wz_pkg::secded_check_w($bits(wz_tb_top.u_dut.u_depth_cache.u_evict.line_control))) :
              $bits(wz_tb_top.u_dut.u_depth_cache.u_evict.line_out) - LINE_W;
          if (entry >= 0 && wz_tb_top.u_dut.u_depth_cache.u_evict.line_out_valid &&
              32'(wz_tb_top.u_dut.u_depth_cache.u_evict.line_out.control.entry) == entry) begin
            wz_tb_top.u_dut.u_depth_cache.u_evict.u_line_fifo.inject_error(mask << shift);
            tb_note("inject", $sformatf("depth-cache write-buffer head line of entry %0d flipped", entry));
            done = 1'b1;
            while (!(wz_tb_top.u_dut.u_depth_cache.u_evict.evict_codec_enc_valid &&
                     wz_tb_top.u_dut.u_depth_cache.u_evict.codec_evict_enc_ready))
            @(negedge clk);
          end
        end
        ArrayDcWriteBufferLast: begin
          // The victim's last line at the head of the depth cache's write buffer, so that the next
          // tile's first line follows it directly
          int entry;
          entry = wz_tb_top.u_dut.u_depth_cache.u_tags.entry_of_key(
              {2'(spec.surface), 12'(spec.tile_x), 12'(spec.tile_y)});
          if (entry >= 0 && wz_tb_top.u_dut.u_depth_cache.u_evict.line_out_valid &&
              wz_tb_top.u_dut.u_depth_cache.u_evict.line_control.last &&
              32'(wz_tb_top.u_dut.u_depth_cache.u_evict.line_control.entry) == entry) begin
            wz_tb_top.u_dut.u_depth_cache.u_evict.u_line_fifo.inject_error(
                mask << ($bits(wz_tb_top.u_dut.u_depth_cache.u_evict.line_out) - LINE_W));
            tb_note("inject", $sformatf("depth-cache write-buffer last line of entry %0d flipped", entry));
            done = 1'b1;
            while (!(wz_tb_top.u_dut.u_depth_cache.u_evict.evict_codec_enc_valid &&
                     wz_tb_top.u_dut.u_depth_cache.u_evict.codec_evict_enc_ready))
            @(negedge clk);
          end
        end
        ArrayMapLine: begin
          // The victim's map word is flipped once the allocation has written it, and detection is
          // the first bank access that names the entry
          int entry;
          entry = wz_tb_top.u_dut.u_depth_cache.u_tags.entry_of_key(
              {2'(spec.surface), 12'(spec.tile_x), 12'(spec.tile_y)});
          if (entry >= 0) begin
            while (wz_tb_top.u_dut.u_depth_cache.u_units.map_write_q &&
                   32'(wz_tb_top.u_dut.u_depth_cache.u_units.map_waddr_q) == entry)
            @(negedge clk);
            flip_map_line(entry, mask);
            tb_note("inject", $sformatf("line-access unit map word of entry %0d flipped in every copy", entry));
            done = 1'b1;
            while (!map_access(entry)) @(negedge clk);
          end
        end
        ArraySurface: begin
          flip_surface(spec.surface, surface_base_mask(spec));
          tb_note("inject", $sformatf("surface entry %0d copy 0 depth base flipped", spec.surface));
          done = 1'b1;
        end
        ArrayHizQueue: begin
          // The victim's descriptor waits at the head for its line fill, and its body is flipped there
          if (hizq_valid && hizq_key.kind == wz_hiz_pkg::OP_DESC && 32'(hizq_key.tile.surface) == spec.surface &&
              32'(hizq_key.tile.tile_x) == spec.tile_x && 32'(hizq_key.tile.tile_y) == spec.tile_y) begin
            wz_tb_top.u_dut.u_hiz.u_queue.inject_error(mask[383:0], '0);
            tb_note("inject", $sformatf("HiZ queue head body flipped, mask %0h", mask[383:0]));
            done = 1'b1;

            // Detection is the pop of the corrupted head
            while (!hizq_pop) @(negedge clk);
          end
        end
        ArrayHizQueueMarker: begin
          // The first marker that waits in the queue is flipped at the head
          if (hizq_valid && hizq_key.kind == wz_hiz_pkg::OP_MARKER) begin
            wz_tb_top.u_dut.u_hiz.u_queue.inject_error(mask[383:0], '0);
            tb_note("inject", $sformatf("HiZ queue head marker body flipped, mask %0h", mask[383:0]));
            done = 1'b1;
            while (!hizq_pop) @(negedge clk);
          end
        end
        ArrayHizQueueReport: begin
          // The victim's range report waits behind a line fill, and its body is flipped at the head
          if (hizq_valid && hizq_key.kind == wz_hiz_pkg::OP_REPORT && 32'(hizq_key.tile.surface) == spec.surface &&
              32'(hizq_key.tile.tile_x) == spec.tile_x && 32'(hizq_key.tile.tile_y) == spec.tile_y) begin
            wz_tb_top.u_dut.u_hiz.u_queue.inject_error(mask[383:0], '0);
            tb_note("inject", $sformatf("HiZ queue head report body flipped, mask %0h", mask[383:0]));
            done = 1'b1;
            while (!hizq_pop) @(negedge clk);
          end
        end
        ArrayMemAddr: begin
          // Copy 0 of the victim's depth read address in the last address stage, in its page bits
          if (wz_tb_top.u_dut.u_mem_if.u_rd.u_addr.s3_valid &&
              wz_tb_top.u_dut.u_mem_if.u_rd.u_addr.g_copy[0].s3_req_q.obj == OBJ_DEPTH &&
              32'(wz_tb_top.u_dut.u_mem_if.u_rd.u_addr.g_copy[0].s3_req_q.surface) == spec.surface &&
              32'(wz_tb_top.u_dut.u_mem_if.u_rd.u_addr.g_copy[0].s3_req_q.tile_x) == spec.tile_x &&
              32'(wz_tb_top.u_dut.u_mem_if.u_rd.u_addr.g_copy[0].s3_req_q.tile_y) == spec.tile_y) begin
            wz_tb_top.u_dut.u_mem_if.u_rd.u_addr.inject_error(0, mask[ADDR_W-1:0] << 12);
            tb_note("inject", $sformatf("read address copy 0 flipped in the address stage, mask %0h",
                                        mask[ADDR_W-1:0] << 12));
            done = 1'b1;
          end
        end
        ArrayMemWaddr: begin
          if (wz_tb_top.u_dut.u_mem_if.u_wr.u_addr.s3_valid &&
              wz_tb_top.u_dut.u_mem_if.u_wr.u_addr.g_copy[0].s3_req_q.obj == OBJ_DEPTH &&
              32'(wz_tb_top.u_dut.u_mem_if.u_wr.u_addr.g_copy[0].s3_req_q.surface) == spec.surface &&
              32'(wz_tb_top.u_dut.u_mem_if.u_wr.u_addr.g_copy[0].s3_req_q.tile_x) == spec.tile_x &&
              32'(wz_tb_top.u_dut.u_mem_if.u_wr.u_addr.g_copy[0].s3_req_q.tile_y) == spec.tile_y) begin
            wz_tb_top.u_dut.u_mem_if.u_wr.u_addr.inject_error(0, mask[ADDR_W-1:0] << 12);
            tb_note("inject", $sformatf("write address copy 0 flipped in the address stage, mask %0h",
                                        mask[ADDR_W-1:0] << 12));
            done = 1'b1;
          end
        end
        ArrayMemReadSplit: begin
          // Copy 0 of the read splitter's valid flag while it holds a depth read
          if (wz_tb_top.u_dut.u_mem_if.u_rd.split_valid && !wz_tb_top.u_dut.u_mem_if.u_rd.split_id[AXI_ID_W-1]) begin
            wz_tb_top.u_dut.u_mem_if.u_rd.u_split_valid.inject_error(0, 1'b1);
            tb_note("inject", "read splitter valid flag copy 0 flipped");
            done = 1'b1;
          end
        end
        ArrayMemWriteSplit: begin
          // Copy 0 of the write splitter's flags while it holds a depth write
          if (wz_tb_top.u_dut.u_mem_if.u_wr.split_ctl.valid && !wz_tb_top.u_dut.u_mem_if.u_wr.split_id[AXI_ID_W-1]) begin
            // Bits 0 and 1 of the scene land on the first and half flags
            wz_tb_top.u_dut.u_mem_if.u_wr.u_split_ctl.inject_error(0, 8'(mask[3:0]) << 4);
            tb_note("inject", $sformatf("write splitter flags copy 0 flipped, mask %0h", 8'(mask[3:0]) << 4));
            done = 1'b1;
          end
        end
        ArrayMemWriteOrder: begin
          // Copy 0 of the head write-order record of a depth write, in its requester and ID bits
          if (wz_tb_top.u_dut.u_mem_if.u_wr.order_out_valid && wz_tb_top.u_dut.u_mem_if.u_wr.order_out.client == '0) begin
            wz_tb_top.u_dut.u_mem_if.u_wr.u_order_fifo.inject_error(48'(mask[15:0]) << 8);
            tb_note("inject", $sformatf("write order record copy 0 flipped at the head, mask %0h", mask[15:0] << 8));
            done = 1'b1;
          end
        end
        ArrayMemReadInfo: begin
          // The victim's depth read entry in the read address table, flipped after it is written
          if (wz_tb_top.u_dut.u_mem_if.u_rd.info_write &&
              wz_tb_top.u_dut.u_mem_if.u_rd.addr_out_vote.obj == OBJ_DEPTH &&
              32'(wz_tb_top.u_dut.u_mem_if.u_rd.addr_out_vote.surface) == spec.surface &&
              32'(wz_tb_top.u_dut.u_mem_if.u_rd.addr_out_vote.tile_x) == spec.tile_x &&
              32'(wz_tb_top.u_dut.u_mem_if.u_rd.addr_out_vote.tile_y) == spec.tile_y) begin
            addr = {wz_tb_top.u_dut.u_mem_if.u_rd.addr_out_vote.id, wz_tb_top.u_dut.u_mem_if.u_rd.addr_out_slot_vote};
            done = 1'b1;
            @(negedge clk);
            wz_tb_top.u_dut.u_mem_if.u_rd.u_info_ram.inject_error(addr, mask[63:0]);
            tb_note("inject", $sformatf("read address table entry %0d flipped after write, mask %0h", addr, mask[63:0]));
          end
        end
        ArrayMemRequest: begin
          if (memreq_valid && !memreq_seen && 32'(memreq.surface) == spec.surface && 32'(memreq.tile_x) == spec.tile_x &&
              32'(memreq.tile_y) == spec.tile_y) begin
            wz_tb_top.u_dut.u_mem_if.u_rd.u_arb.inject_error(0, 0, mask[$bits(wz_mem_req_t)-1:0]);
            tb_note("inject", $sformatf("depth-cache read request register flipped, mask %0h",
                                        mask[$bits(wz_mem_req_t)-1:0]));
            done = 1'b1;
          end
        end
        ArrayDrawState: begin
          flip_draw_state(spec.draw_idx, draw_func_mask(spec));
          tb_note("inject", $sformatf("draw-state entry %0d copy 0 compare function flipped", spec.draw_idx));
          done = 1'b1;
        end
        ArrayEncoder: begin
          // A single error lands in the first beat, a double in every beat, of the slot that fills
          // after the write-back engine hands over the victim's last lines. Other tiles can be in
          // the encoder at the same time, so the first slot to fill is not taken blindly.
          int entry;
          entry = wz_tb_top.u_dut.u_depth_cache.u_tags.entry_of_key(
              {2'(spec.surface), 12'(spec.tile_x), 12'(spec.tile_y)});
          for (int k = 0; k < EncSlots && !done && enc_victim_sent; k++) begin
            if (enc_full[k] && !enc_full_seen[k]) begin
              bank = k;
              done = 1'b1;
            end
          end
          enc_full_seen = enc_full;
          if (entry >= 0 && wz_tb_top.u_dut.u_depth_cache.u_evict.evict_codec_enc_valid &&
              wz_tb_top.u_dut.u_depth_cache.u_evict.codec_evict_enc_ready &&
              wz_tb_top.u_dut.u_depth_cache.u_evict.evict_codec_enc_lines.last &&
              32'(wz_tb_top.u_dut.u_depth_cache.u_evict.feed_entry) == entry) begin
            enc_victim_sent = 1'b1;
          end
          if (done) begin
            enc_victim_sent = 1'b0;
            for (int row = 0; row < (spec.bit_high >= 0 ? (10 * wz_tb_top.MSAA_MAX + 3) / 4 : 1); row++) flip_encoder(bank, row, mask);
            tb_note("inject", $sformatf("encoder slot %0d flipped after its last input beat", bank));
            while (!enc_read[bank]) @(negedge clk);
          end
        end
        ArrayEncoderField: begin
          if (field_write) begin
            addr = field_waddr;
            done = 1'b1;
            @(negedge clk);
            wz_tb_top.u_dut.u_depth_cache.u_codec.u_enc.u_out.u_side.u_ram.inject_error(addr, mask);
            tb_note("inject", $sformatf("encoder field buffer row %0d flipped after write", addr));
            while (!(field_read && field_raddr == addr)) @(negedge clk);
          end
        end
        ArrayDecoder: begin
          if (dec_write) begin
            addr = dec_waddr;
            done = 1'b1;
            @(negedge clk);
            wz_tb_top.u_dut.u_depth_cache.u_codec.u_dec.u_buf.u_ram.inject_error(addr, mask);
            tb_note("inject", $sformatf("decoder block buffer row %0d flipped after write", addr));
            while (!(dec_read && dec_raddr == addr)) @(negedge clk);
          end
        end
        ArrayWriteBuffer: begin
          if (wbuf_valid && !wbuf_held && wbuf_id < DepthIds) begin
            wz_tb_top.u_dut.u_mem_if.u_wr.u_wbuf.u_w_fifo.inject_error(mask);
            tb_note("inject", $sformatf("write-buffer head beat of ID %0d flipped", wbuf_id));
            done = 1'b1;

            // Detection is the decode of the corrupted beat as it leaves
            while (!wbuf_pop) @(negedge clk);
          end
        end
        default: begin
          for (int l = 0; l < LANES && !done; l++) begin
            if (hazard_checked[l]) begin
              wz_tb_top.u_dut.u_order_tracker.u_hazard.inject_error(hazard_idx[l]);
              tb_note("inject", $sformatf("hazard-table entry %0d parity flipped at its check", hazard_idx[l]));
              done = 1'b1;
            end
          end
        end
      endcase
    end
    tb_note("inject", "corrupted word read or checked");
    finished++;
    if (spec.cause != 0) begin
      detect_cycles.push_back(cycle);
      fault_trigger(spec.cause, '0, 1'b1);
    end
  endtask

  // Injections run one after another in scene order, each on the first access of its array after
  // its arming point and after the flip of the one before it
  bit specs_loaded = 1'b0;

  initial begin
    enc_full_seen = '1;
    @(posedge clk);
    load_specs();
    if (together_specs.size() > TogetherMax) begin
      tb_error("inject", $sformatf("%0d injections armed together, more than %0d", together_specs.size(), TogetherMax));
    end
    specs_loaded = 1'b1;
    foreach (specs[i]) run_spec(specs[i]);
  end

  // Injections of a group share one arming count and run in processes of their own, so each takes
  // the first access of its array after that count, in the same cycles as the others. Each process
  // is a static block, because Verilator shares an argument captured by a fork between processes.
  for (genvar g = 0; g < TogetherMax; g++) begin : g_together
    initial begin
      wait (specs_loaded);
      if (g < together_specs.size()) run_spec(together_specs[g]);
    end
  end

  // An injection whose access never came would otherwise pass unnoticed, because its process
  // simply waits past the end of the scene
  function automatic void check_finished();
    int unsigned armed;
    armed = specs.size() + together_specs.size();
    if (finished != armed) begin
      tb_error("inject", $sformatf("%0d of %0d injections never reached their access", armed - finished, armed));
    end
  endfunction

  // ===========================================================================
  // Fault timing
  // ===========================================================================

  // The count starts at the read that returns the bad word, which is no later than detection. Every
  // detection has its own deadline. The surface, draw index, tile and address of each record are
  // compared where the fault FIFO is read, in check_faults of the top level.
  always @(posedge clk) begin
    if (detect_cycles.size() != 0 && wz_tb_top.irq) begin
      foreach (detect_cycles[k]) begin
        tb_note("inject", $sformatf("interrupt %0d cycles after the corrupted read", cycle - detect_cycles[k]));
      end
      detect_cycles.delete();
    end else begin
      // Detections of injections armed together arrive in any order
      for (int k = detect_cycles.size() - 1; k >= 0; k--) begin
        if (cycle - detect_cycles[k] > FaultDeadline) begin
          tb_error("inject", $sformatf(
                   "no interrupt within %0d cycles of the corrupted read at cycle %0d", FaultDeadline, detect_cycles[k]));
          detect_cycles.delete(k);
        end
      end
    end
  end

endmodule
