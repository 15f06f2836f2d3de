// =============================================================================
// wz_dc_tb_mem.sv : Memory model for the depth cache testbench
// =============================================================================

// Read data returns beat by beat with a random latency per request and a random
// choice among the ids that are due, so ids reorder and each id stays in order.
// Contents never written read as a hash of the address.
module wz_dc_tb_mem
  import wz_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input int unsigned ready_pct,
    input int unsigned latency_max,
    input int unsigned error_pct,
    input int unsigned wresp_latency,
    input int unsigned wresp_error_pct,

    input  logic          cache_mem_rd_valid,
    output logic          mem_cache_rd_ready,
    input  wz_mem_req_t   cache_mem_rd_req,
    output logic          mem_cache_rdata_valid,
    output wz_mem_rdata_t mem_cache_rdata,
    input  logic          cache_mem_wr_valid,
    output logic          mem_cache_wr_ready,
    input  wz_mem_req_t   cache_mem_wr_req,
    input  logic          cache_mem_wdata_valid,
    output logic          mem_cache_wdata_ready,
    input  wz_mem_wdata_t cache_mem_wdata,
    output logic          mem_cache_wresp_valid,
    output wz_mem_wresp_t mem_cache_wresp,

    output int unsigned mem_errors,
    output int unsigned mem_reads,
    output int unsigned mem_writes,
    output int unsigned writes_outstanding_max,
    output int unsigned beats_dropped
);

  typedef struct {
    wz_mem_req_t req;
    longint      due;
    int unsigned next;
    logic        error;
  } read_t;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    longint              due;
    wz_mem_req_t         req;
  } resp_t;

  logic            [AXI_DATA_W-1:0] mem           [longint];
  read_t                            reads         [ $];
  wz_mem_req_t                      writes        [ $];
  int unsigned                      write_beat;
  resp_t                            resps         [ $];
  logic                             fill_error    [64];
  longint                           cycle;
  longint unsigned                  rng;
  bit                               trace;

  // Error-injected tiles, keyed by surface and tile
  int unsigned                      error_tiles   [longint];
  int unsigned                      wb_error_tiles[longint];
  int unsigned                      writes_by_tile[longint];

  function automatic int unsigned rand32();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 7);
    rng = rng ^ (rng << 17);
    return rng[31:0];
  endfunction

  function automatic longint beat_key(input logic [1:0] surface, input logic [1:0] obj, input logic [11:0] tile_x,
                                      input logic [11:0] tile_y, input int unsigned beat);
    return longint'({surface, obj, tile_x, tile_y, 6'(beat)});
  endfunction

  function automatic logic [AXI_DATA_W-1:0] read_beat(input logic [1:0] surface, input logic [1:0] obj,
                                                      input logic [11:0] tile_x, input logic [11:0] tile_y,
                                                      input int unsigned beat);
    longint key;
    logic [AXI_DATA_W-1:0] value;
    longint unsigned mix;
    key = beat_key(surface, obj, tile_x, tile_y, beat);
    if (mem.exists(key)) begin
      return mem[key];
    end
    mix = longint'(key) * 64'h9E37_79B9_7F4A_7C15 + 64'h1234_5678;
    for (int unsigned i = 0; i < AXI_DATA_W / 64; i++) begin
      mix = mix ^ (mix >> 29);
      mix = mix * 64'hBF58_476D_1CE4_E5B9;
      value[i*64+:64] = mix;
    end
    return value;
  endfunction

  function automatic longint tile_key(input logic [1:0] surface, input logic [11:0] tile_x, input logic [11:0] tile_y);
    return longint'({surface, tile_x, tile_y});
  endfunction

  initial begin
    int unsigned seed_value;
    if (!$value$plusargs("seed=%d", seed_value)) begin
      seed_value = 1;
    end
    cycle = 0;
    trace = $test$plusargs("memtrace");
    rng = 64'h9E37_79B9_0000_0001 ^ (64'(seed_value) << 20);
    mem_errors = 0;
    mem_reads = 0;
    mem_writes = 0;
    writes_outstanding_max = 0;
    beats_dropped = 0;
  end

  // A write is pending from its request until its response has been delivered
  function automatic bit write_pending(input wz_mem_req_t rd);
    foreach (writes[i]) begin
      if (writes[i].surface == rd.surface && writes[i].obj == rd.obj && writes[i].tile_x == rd.tile_x &&
          writes[i].tile_y == rd.tile_y) begin
        return 1'b1;
      end
    end
    foreach (resps[i]) begin
      if (resps[i].req.surface == rd.surface && resps[i].req.obj == rd.obj && resps[i].req.tile_x == rd.tile_x &&
          resps[i].req.tile_y == rd.tile_y) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads.delete();
      for (int i = 0; i < 64; i++) begin
        fill_error[i] = 1'b0;
      end
      writes.delete();
      resps.delete();
      write_beat = 0;
      mem_cache_rd_ready    <= 1'b0;
      mem_cache_wr_ready    <= 1'b0;
      mem_cache_wdata_ready <= 1'b0;
      mem_cache_rdata_valid <= 1'b0;
      mem_cache_wresp_valid <= 1'b0;
    end else begin
      int unsigned due_ids[$];
      cycle++;

      // Read requests
      if (cache_mem_rd_valid && mem_cache_rd_ready) begin
        read_t r;
        r.req  = cache_mem_rd_req;
        r.due  = cycle + longint'(2 + rand32() % latency_max);
        r.next = 0;
        if (cache_mem_rd_req.obj == OBJ_DEPTH) begin
          fill_error[cache_mem_rd_req.id] = (rand32() % 100) < error_pct;
        end
        r.error = fill_error[cache_mem_rd_req.id];
        // This model stands in for the memory interface, which logs the fault record of a failed read
        if (r.error) begin
          error_tiles[tile_key(r.req.surface, r.req.tile_x, r.req.tile_y)] = 1;
          wz_dc_tb_pkg::lost[tile_key(r.req.surface, r.req.tile_x, r.req.tile_y)] = 1;
        end
        if (write_pending(cache_mem_rd_req)) begin
          $error("mem: read of tile (%0d,%0d,%0d) obj %0d overtakes its pending write", cache_mem_rd_req.surface,
                 cache_mem_rd_req.tile_x, cache_mem_rd_req.tile_y, cache_mem_rd_req.obj);
          mem_errors++;
        end
        if (cache_mem_rd_req.beats == '0 || cache_mem_rd_req.first_beat != '0) begin
          $error("mem: read request with %0d beats from beat %0d", cache_mem_rd_req.beats, cache_mem_rd_req.first_beat);
          mem_errors++;
        end
        reads.push_back(r);
        if (trace) begin
          $display("[%0d] mem: read id %0d obj %0d tile (%0d,%0d,%0d) beats %0d", cycle, cache_mem_rd_req.id,
                   cache_mem_rd_req.obj, cache_mem_rd_req.surface, cache_mem_rd_req.tile_x, cache_mem_rd_req.tile_y,
                   cache_mem_rd_req.beats);
        end
        mem_reads++;
      end

      // One beat per cycle from a random due id
      // The oldest request of each id is a candidate once due
      due_ids.delete();
      begin
        bit seen[64];
        for (int i = 0; i < 64; i++) begin
          seen[i] = 1'b0;
        end
        foreach (reads[i]) begin
          if (!seen[reads[i].req.id]) begin
            seen[reads[i].req.id] = 1'b1;
            if (reads[i].due <= cycle) begin
              due_ids.push_back(i);
            end
          end
        end
      end
      mem_cache_rdata_valid <= 1'b0;
      if (due_ids.size() != 0) begin
        int unsigned id;
        int unsigned index;
        read_t r;
        index = due_ids[rand32()%due_ids.size()];
        r     = reads[index];
        id    = int'(r.req.id);
        mem_cache_rdata_valid <= 1'b1;
        mem_cache_rdata.id    <= AXI_ID_W'(id);
        mem_cache_rdata.beat  <= MEM_BEAT_IDX_W'(r.next);
        mem_cache_rdata.data  <= read_beat(r.req.surface, r.req.obj, r.req.tile_x, r.req.tile_y, r.next);
        mem_cache_rdata.error <= r.error;
        if (trace) begin
          $display("[%0d] mem: beat id %0d index %0d", cycle, id, r.next);
        end
        r.next++;
        if (r.next == int'(r.req.beats)) begin
          reads.delete(index);
        end else begin
          reads[index] = r;
        end
      end

      // Write requests and data
      if (cache_mem_wr_valid && mem_cache_wr_ready) begin
        foreach (writes[i]) begin
          if (writes[i].id == cache_mem_wr_req.id) begin
            $error("mem: write id %0d reused while its write is pending", cache_mem_wr_req.id);
            mem_errors++;
          end
        end
        foreach (resps[i]) begin
          if (resps[i].id == cache_mem_wr_req.id) begin
            $error("mem: write id %0d reused before its response", cache_mem_wr_req.id);
            mem_errors++;
          end
        end
        writes.push_back(cache_mem_wr_req);
        mem_writes++;
        if (writes_by_tile.exists(
                tile_key(cache_mem_wr_req.surface, cache_mem_wr_req.tile_x, cache_mem_wr_req.tile_y)
            )) begin
          writes_by_tile[tile_key(cache_mem_wr_req.surface, cache_mem_wr_req.tile_x, cache_mem_wr_req.tile_y)]++;
        end else begin
          writes_by_tile[tile_key(cache_mem_wr_req.surface, cache_mem_wr_req.tile_x, cache_mem_wr_req.tile_y)] = 1;
        end
      end
      if (writes.size() + resps.size() > writes_outstanding_max) begin
        writes_outstanding_max = writes.size() + resps.size();
      end
      if (cache_mem_wdata_valid && mem_cache_wdata_ready) begin
        if (writes.size() == 0) begin
          $error("mem: write data without a request");
          mem_errors++;
        end else begin
          wz_mem_req_t w;
          w = writes[0];
          // A beat with no strobe set is dropped, as the cache does for bad write-back data
          if (cache_mem_wdata.strb == '1) begin
            mem[beat_key(w.surface, w.obj, w.tile_x, w.tile_y, int'(w.first_beat)+write_beat)] = cache_mem_wdata.data;
          end else if (cache_mem_wdata.strb == '0) begin
            beats_dropped++;
          end else begin
            $error("mem: partial write strobes");
            mem_errors++;
          end
          write_beat++;
          if (cache_mem_wdata.last != (write_beat == int'(w.beats))) begin
            $error("mem: last flag at beat %0d of %0d", write_beat, w.beats);
            mem_errors++;
          end
          if (write_beat == int'(w.beats)) begin
            resp_t r;
            r.id  = w.id;
            r.req = w;
            r.due = cycle + longint'(wresp_latency + 1 + rand32() % latency_max);
            resps.push_back(r);
            void'(writes.pop_front());
            write_beat = 0;
          end
        end
      end

      // Write responses in any order once due
      mem_cache_wresp_valid <= 1'b0;
      if (resps.size() != 0) begin
        int unsigned pick;
        pick = rand32() % resps.size();
        if (resps[pick].due <= cycle) begin
          mem_cache_wresp_valid <= 1'b1;
          mem_cache_wresp.id    <= resps[pick].id;
          mem_cache_wresp.error <= 1'b0;
          // A failed write loses the tile image, and this model stands in for the fault record
          if ((rand32() % 100) < wresp_error_pct) begin
            mem_cache_wresp.error <= 1'b1;
            wb_error_tiles[tile_key(resps[pick].req.surface, resps[pick].req.tile_x, resps[pick].req.tile_y)] = 1;
            wz_dc_tb_pkg::lost[tile_key(resps[pick].req.surface, resps[pick].req.tile_x, resps[pick].req.tile_y)] = 1;
          end
          resps.delete(pick);
        end
      end

      mem_cache_rd_ready    <= (rand32() % 100) < ready_pct;
      mem_cache_wr_ready    <= (rand32() % 100) < ready_pct;
      mem_cache_wdata_ready <= (rand32() % 100) < ready_pct;
    end
  end

  function automatic int unsigned pending();
    int unsigned count;
    count = writes.size() + resps.size() + reads.size();
    return count;
  endfunction

endmodule
