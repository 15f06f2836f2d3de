// =============================================================================
// wz_tb_axi_mem.sv : AXI4 slave memory with latency and errors
// =============================================================================

module wz_tb_axi_mem
  import wz_pkg::*;
  import wz_tb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic [  AXI_ID_W-1:0] awid,
    input  logic [    ADDR_W-1:0] awaddr,
    input  logic [ AXI_LEN_W-1:0] awlen,
    input  logic [           2:0] awsize,
    input  logic [           1:0] awburst,
    input  logic                  awlock,
    input  logic [           3:0] awcache,
    input  logic [           2:0] awprot,
    input  logic [           3:0] awqos,
    input  logic                  awvalid,
    output logic                  awready,
    input  logic [AXI_DATA_W-1:0] wdata,
    input  logic [AXI_STRB_W-1:0] wstrb,
    input  logic                  wlast,
    input  logic                  wvalid,
    output logic                  wready,
    output logic [  AXI_ID_W-1:0] bid,
    output logic [           1:0] bresp,
    output logic                  bvalid,
    input  logic                  bready,
    input  logic [  AXI_ID_W-1:0] arid,
    input  logic [    ADDR_W-1:0] araddr,
    input  logic [ AXI_LEN_W-1:0] arlen,
    input  logic [           2:0] arsize,
    input  logic [           1:0] arburst,
    input  logic                  arlock,
    input  logic [           3:0] arcache,
    input  logic [           2:0] arprot,
    input  logic [           3:0] arqos,
    input  logic                  arvalid,
    output logic                  arready,
    output logic [  AXI_ID_W-1:0] rid,
    output logic [AXI_DATA_W-1:0] rdata,
    output logic [           1:0] rresp,
    output logic                  rlast,
    output logic                  rvalid,
    input  logic                  rready
);

  localparam int unsigned IDS = 1 << AXI_ID_W;
  localparam int unsigned BEAT_BYTES = AXI_DATA_W / 8;
  localparam int unsigned MAX_BEATS = 16;

  typedef logic [ADDR_W-6:0] beat_addr_t;

  typedef struct {
    logic [ADDR_W-1:0] addr;
    int unsigned       beats;
    int unsigned       sent;
    longint unsigned   ready_cycle;
  } read_t;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    logic [ADDR_W-1:0]   addr;
    int unsigned         beats;
  } write_t;

  typedef struct {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } wbeat_t;

  typedef struct {
    logic [1:0]            resp;
    longint unsigned       ready_cycle;
    beat_addr_t            first;
    int unsigned           beats;
    logic [AXI_STRB_W-1:0] strobes[MAX_BEATS];
  } bresp_t;

  typedef struct {
    beat_addr_t  first;
    int unsigned beats;
  } span_t;

  typedef struct {
    logic [ADDR_W-1:0] lo;
    logic [ADDR_W-1:0] hi;
    logic [1:0]        resp;
    bit                on_read;
    bit                on_write;
    bit                once;
    bit                spent;
  } error_range_t;

  // ===========================================================================
  // Configuration (plusargs)
  // ===========================================================================

  int unsigned                      rd_latency = 200;
  int unsigned                      rd_jitter = 40;
  int unsigned                      wr_latency = 30;
  int unsigned                      wr_jitter = 20;
  int unsigned                      ready_percent = 70;
  int unsigned                      interleave_percent = 30;
  int unsigned                      wr_spread = 0;
  int                               axi_log = 0;

  // ===========================================================================
  // State
  // ===========================================================================

  logic            [AXI_DATA_W-1:0] mem                     [beat_addr_t];
  read_t                            reads                   [        IDS] [$];
  write_t                           aw_queue                [          $];
  wbeat_t                           w_queue                 [          $];
  bresp_t                           b_queue                 [        IDS] [$];
  error_range_t                     errors                  [          $];
  span_t                            read_live               [        IDS] [$];
  int unsigned                      read_beats              [beat_addr_t];
  logic            [AXI_STRB_W-1:0] write_bytes             [beat_addr_t];
  bresp_t                           b_current;
  int                               r_current;
  int unsigned                      reads_outstanding;
  int unsigned                      writes_outstanding;
  longint unsigned                  bytes_read;
  longint unsigned                  bytes_written;
  longint unsigned                  read_bursts;
  longint unsigned                  write_bursts;
  int unsigned                      read_errors_sent;
  int unsigned                      cover_interleave;
  int unsigned                      cover_w_before_aw;
  int unsigned                      cover_reorder;
  int unsigned                      write_errors_sent;
  bit                               hiz_ids_allowed;
  logic            [    ADDR_W-1:0] reject_lo               [          $];
  logic            [    ADDR_W-1:0] reject_hi               [          $];
  longint unsigned                  depth_read_beats;
  longint unsigned                  depth_write_beats;
  longint unsigned                  ttab_lines_written;

  initial begin
    void'($value$plusargs("mem_rd_lat=%d", rd_latency));
    void'($value$plusargs("mem_rd_jitter=%d", rd_jitter));
    void'($value$plusargs("mem_wr_lat=%d", wr_latency));
    void'($value$plusargs("mem_wr_jitter=%d", wr_jitter));
    void'($value$plusargs("mem_ready=%d", ready_percent));
    void'($value$plusargs("mem_interleave=%d", interleave_percent));
    void'($value$plusargs("mem_wr_spread=%d", wr_spread));
    hiz_ids_allowed = $test$plusargs("hiz_built");
    r_current = -1;
  end

  // ===========================================================================
  // Backdoor
  // ===========================================================================

  // Unwritten memory reads as a fixed pattern of its address
  function automatic logic [AXI_DATA_W-1:0] filler(input beat_addr_t beat);
    logic [AXI_DATA_W-1:0] data;
    for (int word = 0; word < AXI_DATA_W / 32; word++) begin
      data[word*32+:32] = mix32(32'(beat) ^ 32'(word << 28) ^ 32'hF111_0000);
    end
    return data;
  endfunction

  function automatic logic [AXI_DATA_W-1:0] peek(input beat_addr_t beat);
    return mem.exists(beat) ? mem[beat] : filler(beat);
  endfunction

  function automatic void load(input string path);
    int                    fd;
    logic [    ADDR_W-6:0] beat;
    logic [AXI_DATA_W-1:0] data;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      tb_error("mem", $sformatf("cannot open %s", path));
      return;
    end
    while ($fscanf(
        fd, "%h %h", beat, data
    ) == 2) begin
      mem[beat] = data;
    end
    $fclose(fd);
  endfunction

  function automatic void dump(input string path);
    int fd;
    fd = $fopen(path, "w");
    if (fd == 0) begin
      tb_error("mem", $sformatf("cannot write %s", path));
      return;
    end
    foreach (mem[beat]) begin
      $fdisplay(fd, "%010x %064x", beat, mem[beat]);
    end
    $fclose(fd);
  endfunction

  function automatic void load_errors(input string path);
    int           fd;
    string        kind;
    string        dir;
    logic  [39:0] lo;
    logic  [39:0] hi;
    int           once;
    fd = $fopen(path, "r");
    if (fd == 0) return;
    while ($fscanf(
        fd, "%s %s %h %h %d", kind, dir, lo, hi, once
    ) == 5) begin
      if (kind == "REJECT") begin
        reject_lo.push_back(lo);
        reject_hi.push_back(hi);
        continue;
      end
      errors.push_back('{lo: lo, hi: hi, resp: (kind == "DECERR") ? AXI_RESP_DECERR : AXI_RESP_SLVERR,
                       on_read: (dir != "write"), on_write: (dir != "read"), once: once[0], spent: 1'b0});
    end
    $fclose(fd);
  endfunction

  function automatic logic [1:0] error_at(input logic [ADDR_W-1:0] addr, input bit is_read);
    foreach (errors[i]) begin
      if (addr >= errors[i].lo && addr <= errors[i].hi && (is_read ? errors[i].on_read : errors[i].on_write)
          && !errors[i].spent) begin
        return errors[i].resp;
      end
    end
    return AXI_RESP_OKAY;
  endfunction

  // A range marked once fails only the first burst that touches it
  function automatic void spend_errors(input logic [ADDR_W-1:0] first, input int unsigned beats,
                                       input bit is_read);
    logic [ADDR_W-1:0] last;
    last = first + ADDR_W'(32 * beats - 1);
    foreach (errors[i]) begin
      if (errors[i].once && first <= errors[i].hi && last >= errors[i].lo
          && (is_read ? errors[i].on_read : errors[i].on_write)) begin
        errors[i].spent = 1'b1;
      end
    end
  endfunction

  // A fill burst over a block that the decoder must reject, and the block's address
  function automatic bit rejects(input logic [ADDR_W-1:0] addr, input int unsigned beats,
                                 output logic [ADDR_W-1:0] block);
    block = '0;
    foreach (reject_lo[i]) begin
      if (addr <= reject_hi[i] && addr + ADDR_W'(32 * beats) > reject_lo[i]) begin
        block = reject_lo[i];
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit idle();
    return reads_outstanding == 0 && writes_outstanding == 0 && w_queue.size() == 0 && !bvalid && !rvalid;
  endfunction

  // ===========================================================================
  // Burst checks shared by both address channels
  // ===========================================================================

  function automatic void check_burst(input string channel, input logic [ADDR_W-1:0] addr,
                                      input logic [AXI_LEN_W-1:0] len, input logic [2:0] size,
                                      input logic [1:0] burst, input logic lock, input logic [3:0] cache,
                                      input logic [2:0] prot, input logic [3:0] qos);
    if (burst != 2'b01) $error("axi %s: burst type %0d is not INCR", channel, burst);
    if (cache != 4'b0011 || prot != 3'b000 || qos != 4'b0000) begin
      $error("axi %s: cache %b prot %b qos %b differ from the fixed values", channel, cache, prot, qos);
    end
    if (addr[4:0] != 5'd0) $error("axi %s: address %010x is not on a 32-byte boundary", channel, addr);
    if (size != 3'd5) $error("axi %s: size %0d is not the full 32-byte beat", channel, size);
    if (32'(len) >= MAX_BEATS) $error("axi %s: length %0d beats exceeds 16", channel, len + 1);
    if (lock) $error("axi %s: exclusive access", channel);
    if ((addr & 40'hFFF) + (ADDR_W'(len) + 1) * ADDR_W'(BEAT_BYTES) > 40'h1000) begin
      $error("axi %s: burst at %010x of %0d beats crosses 4 KB", channel, addr, len + 1);
    end
  endfunction

  // ===========================================================================
  // Outstanding transactions on the same bytes
  // ===========================================================================

  function automatic bit tile_table_id(input logic [AXI_ID_W-1:0] id);
    return id >= 32 && id < 48;
  endfunction

  function automatic bit half_strobe(input logic [AXI_STRB_W-1:0] strb);
    return strb == 32'h0000_FFFF || strb == 32'hFFFF_0000;
  endfunction

  function automatic void check_read_overlap(input logic [AXI_ID_W-1:0] id, input logic [ADDR_W-1:0] addr,
                                             input logic [AXI_LEN_W-1:0] len);
    beat_addr_t first;
    first = beat_addr_t'(addr >> 5);
    if (32'(id) >= 48 && !hiz_ids_allowed) begin
      $error("axi read: ID %0d belongs to HiZ, which this release does not build", id);
    end
    if (32'(id) >= 48 && len != 0) $error("axi read: HiZ ID %0d reads %0d beats, a HiZ line is one", id, len + 1);
    for (int i = 0; i <= int'(len); i++) begin
      beat_addr_t beat;
      beat = first + beat_addr_t'(i);
      if (write_bytes.exists(beat) && !(tile_table_id(id) && half_strobe(write_bytes[beat]))) begin
        $error("axi read: ID %0d reads beat %010x while a write to it is outstanding", id, {beat, 5'd0});
      end
      read_beats[beat] = read_beats.exists(beat) ? read_beats[beat] + 1 : 1;
    end
    read_live[id].push_back('{first: first, beats: 32'(len) + 1});
  endfunction

  function automatic void release_read(input logic [AXI_ID_W-1:0] id);
    span_t span;
    if (read_live[id].size() == 0) return;
    span = read_live[id].pop_front();
    for (int i = 0; i < int'(span.beats); i++) begin
      beat_addr_t beat;
      beat = span.first + beat_addr_t'(i);
      if (read_beats[beat] <= 1) read_beats.delete(beat);
      else read_beats[beat] = read_beats[beat] - 1;
    end
  endfunction

  function automatic bit record_strobe(input logic [AXI_STRB_W-1:0] strb);
    for (int record = 0; record < AXI_STRB_W / 4; record++) begin
      if (strb[4*record+:4] != 4'h0 && strb[4*record+:4] != 4'hF) return 1'b0;
    end
    return strb != '0;
  endfunction

  function automatic void check_write_beat(input logic [AXI_ID_W-1:0] id, input beat_addr_t beat,
                                           input logic [AXI_STRB_W-1:0] strb);
    if (32'(id) >= 48 && !hiz_ids_allowed) begin
      $error("axi write: ID %0d belongs to HiZ, which this release does not build", id);
    end
    // A depth beat whose data failed its check goes out with no strobe, and a HiZ line write
    // strobes only its resident records, which after a fill error is not all of them
    if (id < 32 && strb != '1 && strb != '0)
      $error("axi write: depth ID %0d writes beat %010x with strobes %08x", id, {beat, 5'd0}, strb);
    if (32'(id) >= 48 && !record_strobe(strb))
      $error("axi write: HiZ ID %0d writes beat %010x with strobes %08x", id, {beat, 5'd0}, strb);
    // IDs 44 to 47 carry the raw tiles and single HiZ records of a fast clear
    if (tile_table_id(id) && 32'(id) < 44 && !(half_strobe(strb) || strb == '1)) begin
      $error("axi write: tile-table ID %0d writes beat %010x with strobes %08x", id, {beat, 5'd0}, strb);
    end
    if (write_bytes.exists(beat) && (write_bytes[beat] & strb) != '0) begin
      $error("axi write: ID %0d writes bytes of beat %010x that another outstanding write holds", id, {
             beat, 5'd0});
    end
    if (read_beats.exists(beat) && !(tile_table_id(id) && half_strobe(strb))) begin
      $error("axi write: ID %0d writes beat %010x while a read of it is outstanding", id, {beat, 5'd0});
    end
    write_bytes[beat] = (write_bytes.exists(beat) ? write_bytes[beat] : '0) | strb;
  endfunction

  function automatic void release_write(input bresp_t response);
    for (int i = 0; i < int'(response.beats); i++) begin
      beat_addr_t beat;
      beat = response.first + beat_addr_t'(i);
      if (write_bytes.exists(beat)) begin
        write_bytes[beat] = write_bytes[beat] & ~response.strobes[i];
        if (write_bytes[beat] == '0) write_bytes.delete(beat);
      end
    end
  endfunction

  // ===========================================================================
  // Read channel
  // ===========================================================================

  function automatic bit read_ready_for(input int id);
    return reads[id].size() != 0 && reads[id][0].ready_cycle <= cycle;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arready <= 1'b0;
      rvalid <= 1'b0;
      rid <= '0;
      rdata <= '0;
      rresp <= '0;
      rlast <= 1'b0;
      foreach (reads[i]) reads[i].delete();
      foreach (read_live[i]) read_live[i].delete();
      read_beats.delete();
      reads_outstanding = 0;
      bytes_read = 0;
      r_current = -1;
    end else begin
      if (rvalid && rready) begin
        bytes_read += 64'(BEAT_BYTES);
        if (32'(rid) < 32) depth_read_beats++;
        if (rlast) release_read(rid);
      end

      // address
      if (arvalid && arready) begin
        check_burst("read", araddr, arlen, arsize, arburst, arlock, arcache, arprot, arqos);
        check_read_overlap(arid, araddr, arlen);
        if ($test$plusargs("trace_axi"))
          tb_note("mem", $sformatf("AR id %0d addr %010x len %0d", arid, araddr, arlen));
        if (axi_log != 0 && 32'(arid) < 32) $fdisplay(axi_log, "R %0d %010x %0d %0d", cycle, araddr, arlen + 1, arid);
        reads[arid].push_back('{addr: araddr, beats: 32'(arlen) + 1, sent: 0,
                              ready_cycle: cycle + 64'(rd_latency) + 64'($urandom_range(rd_jitter, 0))});
        reads_outstanding++;
        read_bursts++;
      end
      arready <= chance(ready_percent);

      // data: pick a ready ID, keep it until its last beat unless interleaving
      if (!rvalid || rready) begin
        int candidates[$];
        int pick;
        candidates.delete();
        rvalid <= 1'b0;
        if (r_current >= 0 && (!read_ready_for(r_current) || chance(interleave_percent))) begin
          if (reads[r_current].size() != 0 && reads[r_current][0].sent != 0) cover_interleave++;
          r_current = -1;
        end
        if (r_current < 0) begin
          for (int id = 0; id < IDS; id++) begin
            if (read_ready_for(id)) candidates.push_back(id);
          end
          if (candidates.size() > 1) cover_reorder++;
          if (candidates.size() != 0) r_current = candidates[$urandom_range(candidates.size()-1, 0)];
        end
        pick = r_current;
        if (pick >= 0 && chance(ready_percent + (100 - ready_percent) / 2)) begin
          read_t      burst;
          beat_addr_t beat;
          burst = reads[pick].pop_front();
          beat  = beat_addr_t'(burst.addr >> 5) + beat_addr_t'(burst.sent);
          rvalid <= 1'b1;
          rid <= AXI_ID_W'(pick);
          rresp <= error_at({beat, 5'd0}, 1'b1);
          rdata <= peek(beat);
          if ($test$plusargs("trace_axi"))
            tb_note("mem", $sformatf("R id %0d beat %010x data %h", pick, {beat, 5'd0}, peek(beat)));
          rlast <= (burst.sent + 1 == burst.beats);
          if (error_at({beat, 5'd0}, 1'b1) != AXI_RESP_OKAY) read_errors_sent++;
          burst.sent++;
          if (burst.sent == burst.beats) begin
            reads_outstanding--;
            r_current = -1;
            spend_errors(burst.addr, burst.beats, 1'b1);
          end else begin
            reads[pick].push_front(burst);
          end
        end
      end
    end
  end

  // ===========================================================================
  // Write channels
  // ===========================================================================

  function automatic void complete_writes();
    while (aw_queue.size() != 0) begin
      write_t       head;
      bresp_t       response;
      logic   [1:0] resp;
      head = aw_queue[0];
      if (w_queue.size() < head.beats) begin
        // a WLAST before the burst's end is already an error
        foreach (w_queue[i]) begin
          if (w_queue[i].last) $error("axi write: WLAST on beat %0d of a %0d-beat burst", i + 1, head.beats);
        end
        return;
      end
      resp = AXI_RESP_OKAY;
      response = '{
          resp: AXI_RESP_OKAY,
          ready_cycle: 0,
          first: beat_addr_t'(head.addr >> 5),
          beats: head.beats,
          strobes: '{default: '0}
      };
      for (int i = 0; i < head.beats; i++) begin
        beat_addr_t beat;
        wbeat_t     w;
        w    = w_queue.pop_front();
        beat = beat_addr_t'(head.addr >> 5) + beat_addr_t'(i);
        check_write_beat(head.id, beat, w.strb);
        if (32'(head.id) < 32) depth_write_beats++;
        if (tile_table_id(head.id)) ttab_lines_written += 64'(w.strb[15:0] != '0) + 64'(w.strb[31:16] != '0);
        if (i < MAX_BEATS) response.strobes[i] = w.strb;
        if (w.last != (i == head.beats - 1)) begin
          $error("axi write: WLAST=%0d on beat %0d of a %0d-beat burst at %010x", w.last, i + 1, head.beats,
                 head.addr);
        end
        if (error_at({beat, 5'd0}, 1'b0) != AXI_RESP_OKAY) begin
          resp = error_at({beat, 5'd0}, 1'b0);
        end else begin
          logic [AXI_DATA_W-1:0] data;
          data = peek(beat);
          for (int b = 0; b < AXI_STRB_W; b++) begin
            if (w.strb[b]) data[b*8+:8] = w.data[b*8+:8];
          end
          mem[beat] = data;
        end
      end
      if (resp != AXI_RESP_OKAY) write_errors_sent++;
      spend_errors(head.addr, head.beats, 1'b0);
      response.resp = resp;
      response.ready_cycle = cycle + 64'(wr_latency) + 64'($urandom_range(wr_jitter, 0));
      // Depth write-backs get a wide extra delay per burst, so that the responses of one tile's
      // bursts on different IDs come back far apart and in any order
      if (32'(head.id) < 32 && wr_spread != 0) response.ready_cycle += 64'($urandom_range(wr_spread, 0));
      b_queue[head.id].push_back(response);
      void'(aw_queue.pop_front());
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready <= 1'b0;
      bvalid <= 1'b0;
      bid <= '0;
      bresp <= '0;
      aw_queue.delete();
      w_queue.delete();
      foreach (b_queue[i]) b_queue[i].delete();
      write_bytes.delete();
      writes_outstanding = 0;
      bytes_written = 0;
    end else begin
      if (awvalid && awready) begin
        check_burst("write", awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awqos);
        aw_queue.push_back('{id: awid, addr: awaddr, beats: 32'(awlen) + 1});
        if (axi_log != 0 && 32'(awid) < 32) $fdisplay(axi_log, "W %0d %010x %0d %0d", cycle, awaddr, awlen + 1, awid);
        writes_outstanding++;
        write_bursts++;
      end
      if (wvalid && wready) begin
        if (aw_queue.size() == 0 && !(awvalid && awready)) cover_w_before_aw++;
        w_queue.push_back('{data: wdata, strb: wstrb, last: wlast});
        bytes_written += $countones(wstrb);
      end
      complete_writes();
      awready <= chance(ready_percent);
      wready  <= chance(ready_percent);

      // responses: any ID whose oldest response is due
      if (bvalid && bready) begin
        writes_outstanding--;
        release_write(b_current);
      end
      if (!bvalid || bready) begin
        int candidates[$];
        candidates.delete();
        bvalid <= 1'b0;
        for (int id = 0; id < IDS; id++) begin
          if (b_queue[id].size() != 0 && b_queue[id][0].ready_cycle <= cycle) candidates.push_back(id);
        end
        if (candidates.size() != 0 && chance(ready_percent)) begin
          int     pick;
          bresp_t response;
          pick      = candidates[$urandom_range(candidates.size()-1, 0)];
          response  = b_queue[pick].pop_front();
          b_current = response;
          if (axi_log != 0 && pick < 32) $fdisplay(axi_log, "B %0d %010x %0d %0d", cycle, {response.first, 5'd0},
                                                    response.beats, pick);
          bvalid <= 1'b1;
          bid <= AXI_ID_W'(pick);
          bresp <= response.resp;
        end
      end
    end
  end

  // ===========================================================================
  // Master-side rules
  // ===========================================================================

  property p_hold_valid(logic valid, logic ready);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid;
  endproperty

  property p_hold_payload(logic valid, logic ready, logic [511:0] payload);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> $stable(
        payload
    );
  endproperty

  a_ar_valid_held :
  assert property (p_hold_valid(arvalid, arready))
  else $error("axi: ARVALID dropped before ARREADY");
  a_aw_valid_held :
  assert property (p_hold_valid(awvalid, awready))
  else $error("axi: AWVALID dropped before AWREADY");
  a_w_valid_held :
  assert property (p_hold_valid(wvalid, wready))
  else $error("axi: WVALID dropped before WREADY");
  a_ar_stable :
  assert property (p_hold_payload(
      arvalid, arready, 512'({arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot, arqos})
  ))
  else $error("axi: AR payload changed while waiting");
  a_aw_stable :
  assert property (p_hold_payload(
      awvalid, awready, 512'({awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awqos})
  ))
  else $error("axi: AW payload changed while waiting");
  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> $stable({wdata, wstrb, wlast}))
  else $error("axi: W payload changed while waiting");

  a_no_valid_in_reset :
  assert property (@(posedge clk) reset_checks_on && !rst_n |-> !arvalid && !awvalid && !wvalid)
  else $error("axi: master valid asserted in reset");
  a_no_ready_in_reset :
  assert property (@(posedge clk) reset_checks_on && !rst_n |-> !rready && !bready)
  else $error("axi: RREADY or BREADY asserted in reset");
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {arvalid, awvalid, wvalid, rready, bready}
  ))
  else $error("axi: unknown value on a master handshake signal");
  a_ar_known :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> !$isunknown(
      {arid, araddr, arlen, arsize, arburst}
  ))
  else $error("axi: unknown AR payload");
  a_aw_known :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> !$isunknown(
      {awid, awaddr, awlen, awsize, awburst}
  ))
  else $error("axi: unknown AW payload");
  a_w_known :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid |-> !$isunknown({wstrb, wlast}))
  else $error("axi: unknown W strobe or last");

endmodule
