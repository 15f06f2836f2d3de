// =============================================================================
// wz_tb_raster.sv : Rasterizer packet driver with random gaps
// =============================================================================

module wz_tb_raster
  import wz_pkg::*;
  import wz_tb_pkg::*;
(
    input  logic           clk,
    input  logic           rst_n,
    output logic           valid,
    input  logic           ready,
    output wz_raster_pkt_t pkt
);

  typedef struct {
    wz_raster_pkt_t pkt;
    int unsigned    gap;
    bit             probe;
  } entry_t;

  entry_t          queue            [$];
  int unsigned     gap_percent = 20;
  int unsigned     gap_cycles;
  bit              hold_in_reset;
  bit              paused;
  bit              current_probe;
  longint unsigned accepted;
  longint unsigned tags_accepted;
  longint unsigned stall_cycles;

  initial begin
    void'($value$plusargs("rast_gap=%d", gap_percent));
    valid = 1'b0;
    pkt   = '0;
  end

  function automatic void push(input wz_raster_pkt_t packet, input bit probe = 0);
    queue.push_back('{pkt: packet, gap: 0, probe: probe});
  endfunction

  function automatic void push_gap(input int unsigned cycles);
    queue.push_back('{pkt: '0, gap: cycles, probe: 0});
  endfunction

  // Sets the waiting packets aside and offers one packet alone, then puts them back in front
  entry_t held[$];

  function automatic void offer_alone(input wz_raster_pkt_t packet);
    held = queue;
    queue.delete();
    queue.push_back('{pkt: packet, gap: 0, probe: 0});
    paused = 1'b0;
  endfunction

  function automatic void restore_held();
    paused = 1'b1;
    for (int i = held.size() - 1; i >= 0; i--) queue.push_front(held[i]);
    held.delete();
  endfunction

  function automatic bit empty();
    return queue.size() == 0 && !valid;
  endfunction

  function automatic void flush();
    queue.delete();
  endfunction

  // Tags a packet takes if HiZ culls nothing: one per covered quad, one per query, clear or fence
  function automatic int unsigned packet_tags(input wz_raster_pkt_t packet);
    int unsigned count;
    count = 0;
    if (packet.is_event) begin
      return int'(packet.event_pkt.code inside {EVT_QUERY_BEGIN, EVT_QUERY_END, EVT_FAST_CLEAR, EVT_FENCE});
    end
    for (int quad = 0; quad < 16; quad++) count += int'(packet.tile.coverage[32*quad+:32] != '0);
    return count;
  endfunction

  function automatic int unsigned popcount(input logic [TILE_COV_W-1:0] coverage);
    int unsigned count;
    count = 0;
    foreach (coverage[i]) count += int'(coverage[i]);
    return count;
  endfunction

  // Present the next packet; valid stays up until ready
  always @(posedge clk) begin
    if (!rst_n && !hold_in_reset) begin
      valid <= 1'b0;
      pkt   <= '0;
      gap_cycles = 0;
    end else begin
      step();
    end
  end

  task automatic step();
    if (valid && !ready && rst_n) stall_cycles++;
    if (valid && ready) begin
      accepted++;
      tags_accepted += 64'(packet_tags(pkt));
      if (measuring && !pkt.is_event) begin
        if (!measure_started) begin
          measure_started      = 1'b1;
          measure_first_accept = cycle;
        end
        measure_samples += 64'(popcount(pkt.tile.coverage));
      end
      if (current_probe) begin
        probe_accept_cycle = cycle;
        probe_accepted     = 1'b1;
      end
      valid <= 1'b0;
      pkt   <= '0;
    end
    if (!valid || ready) begin
      if (gap_cycles != 0) begin
        gap_cycles--;
      end else if (queue.size() != 0 && queue[0].gap != 0) begin
        gap_cycles = queue[0].gap - 1;
        void'(queue.pop_front());
      end else if (queue.size() != 0 && !paused && (hold_in_reset || !chance(gap_percent))) begin
        entry_t next;
        next = queue.pop_front();
        valid <= 1'b1;
        pkt   <= next.pkt;
        current_probe = next.probe;
      end
    end
  endtask

  a_no_ready_in_reset :
  assert property (@(posedge clk) reset_checks_on && !rst_n |-> !ready)
  else $error("raster: ready asserted in reset");

endmodule
