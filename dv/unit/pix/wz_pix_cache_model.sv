// =============================================================================
// wz_pix_cache_model.sv : Depth-cache line port model with interlock
// =============================================================================

module wz_pix_cache_model
  import wz_pkg::*;
#(
    parameter int unsigned ENTRIES = 4
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  int unsigned                                    ready_percent,
    input  int unsigned                                    foreign_percent,
    input  logic            [LANES-1:0]                    rd_valid,
    input  wz_line_rd_req_t [LANES-1:0]                    rd_req,
    output logic            [LANES-1:0]                    rd_ready,
    output logic            [LANES-1:0]                    rsp_valid,
    output wz_line_rd_rsp_t [LANES-1:0]                    rsp,
    input  logic            [LANES-1:0]                    wr_valid,
    input  wz_line_wr_req_t [LANES-1:0]                    wr_req,
    output logic            [LANES-1:0]                    wr_ready,
    input  logic            [LANES-1:0]                    unpin_valid,
    input  logic            [LANES-1:0][CACHE_ENTRY_W-1:0] unpin_entry
);

  localparam int unsigned DcRdLat = 3;
  localparam int unsigned Lines = 2 * 32;

  // Line store per entry: lines 0..31 depth plane, 32..63 stencil plane
  logic            [LINE_W-1:0]            line_data    [ENTRIES] [Lines];
  // 0 free, 1 held by the unit under test, 2 held by another requester
  int                                      line_lock    [ENTRIES] [Lines];
  // Copy of the locks as they stood before the clock edge, for the ready outputs
  int                                      lock_view    [ENTRIES] [Lines];
  int                                      foreign_left [ENTRIES] [Lines];
  int                                      unpins       [ENTRIES];
  // Quads holding each entry, counted up by the testbench as the tag stage pins them
  int                                      pins         [ENTRIES];
  bit                                      count_pins;
  int                                      last_unpins;
  int                                      errors;
  int                                      reads;
  int                                      locked_reads;
  int                                      writes;
  int                                      refusals;
  // Every read of this entry returns an uncorrectable line
  int                                      poison_entry;
  // Cycles that the bank of odd depth lines refuses a write before granting it
  int                                      odd_line_hold;
  // Most cycles that any line write is refused, drawn for each write
  int                                      line_hold_max;
  int                                      held_writes;
  int                                      hold_wait    [LANES];
  int                                      hold_target  [LANES];
  // Lines that a quad handed to the unit changes, set by the testbench and cleared by a write
  bit                                      owed         [ENTRIES] [Lines];

  logic            [ LANES-1:0]            ready_roll;
  logic            [ LANES-1:0]            write_roll;
  logic            [ DcRdLat:1][LANES-1:0] pipe_valid;
  wz_line_rd_rsp_t [ DcRdLat:1][LANES-1:0] pipe_rsp;

  function automatic int line_index(input wz_line_addr_t addr);
    return (addr.stencil_plane ? 32 : 0) + int'(addr.line);
  endfunction

  function automatic bit entry_ok(input wz_line_addr_t addr);
    return addr.cache_entry < ENTRIES;
  endfunction

  function automatic bit write_held(input int port);
    return wr_valid[port] && (hold_wait[port] < hold_target[port]
        || (!wr_req[port].addr.stencil_plane && wr_req[port].addr.line[0] && hold_wait[port] < odd_line_hold));
  endfunction

  always_comb begin
    for (int port = 0; port < LANES; port++) begin
      rd_ready[port] = 1'b0;
      if (rst_n && rd_valid[port] && ready_roll[port] && entry_ok(rd_req[port].addr)) begin
        rd_ready[port] = lock_view[rd_req[port].addr.cache_entry][line_index(rd_req[port].addr)] == 0;
      end
      // the two ports never take the same line in one cycle
      if (port == 1 && rd_ready[0] && rd_valid[1] && rd_req[1].addr == rd_req[0].addr) begin
        rd_ready[port] = 1'b0;
      end
      wr_ready[port] = rst_n && write_roll[port] && !write_held(port);
    end
  end

  assign rsp_valid = pipe_valid[DcRdLat];
  assign rsp       = pipe_rsp[DcRdLat];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_valid <= '0;
      ready_roll <= '0;
      write_roll <= '0;
      for (int entry = 0; entry < ENTRIES; entry++) begin
        pins[entry] = 0;
        for (int line = 0; line < Lines; line++) begin
          owed[entry][line]         = 0;
          line_lock[entry][line]    = 0;
          foreign_left[entry][line] = 0;
          lock_view[entry][line] <= 0;
        end
      end
      for (int port = 0; port < LANES; port++) begin
        hold_wait[port]   <= 0;
        hold_target[port] <= 0;
      end
    end else begin
      for (int port = 0; port < LANES; port++) begin
        ready_roll[port] <= ($urandom_range(0, 99) < ready_percent);
        write_roll[port] <= ($urandom_range(0, 99) < ready_percent);
      end

      // Bank hold of odd depth lines, and of any line for a drawn number of cycles
      for (int port = 0; port < LANES; port++) begin
        if (write_held(port)) begin
          hold_wait[port] <= hold_wait[port] + 1;
          held_writes++;
        end else if (wr_valid[port] && wr_ready[port]) begin
          hold_wait[port] <= 0;
          if (line_hold_max != 0) hold_target[port] <= $urandom_range(0, line_hold_max);
        end
      end

      // Unpins ahead of the writes of the same cycle, so that every write must still find a
      // pin on its entry. An entry without pins can be evicted in the next cycle, which a
      // line of it that the unit still holds would then be written into.
      for (int port = 0; port < LANES; port++) begin
        if (unpin_valid[port]) begin
          if (unpin_entry[port] < ENTRIES) begin
            unpins[unpin_entry[port]]++;
            pins[unpin_entry[port]]--;
            if (count_pins && pins[unpin_entry[port]] < 0) begin
              $error("unpin of entry %0d, which no quad pins", unpin_entry[port]);
              errors++;
            end else if (count_pins && pins[unpin_entry[port]] == 0) begin
              last_unpins++;
              for (int line = 0; line < Lines; line++) begin
                if (line_lock[unpin_entry[port]][line] == 1) begin
                  $error("last unpin of entry %0d while line %0d is still held", unpin_entry[port], line);
                  errors++;
                end else if (owed[unpin_entry[port]][line]) begin
                  $error("last unpin of entry %0d before line %0d was written", unpin_entry[port], line);
                  errors++;
                end
              end
            end
          end else begin
            $error("unpin of entry %0d", unpin_entry[port]);
            errors++;
          end
        end
      end

      // Writes: only the holder writes, always a full line with unlock
      for (int port = 0; port < LANES; port++) begin
        if (wr_valid[port] && wr_ready[port]) begin
          int line;
          line = line_index(wr_req[port].addr);
          writes++;
          if (!entry_ok(wr_req[port].addr) || line_lock[wr_req[port].addr.cache_entry][line] != 1) begin
            $error("write to a line not held: entry %0d line %0d", wr_req[port].addr.cache_entry, line);
            errors++;
          end else begin
            if (count_pins && pins[wr_req[port].addr.cache_entry] <= 0) begin
              $error("write of line %0d into entry %0d, which no quad pins", line, wr_req[port].addr.cache_entry);
              errors++;
            end
            line_data[wr_req[port].addr.cache_entry][line] = wr_req[port].data;
            owed[wr_req[port].addr.cache_entry][line]      = 0;
            if (wr_req[port].unlock) line_lock[wr_req[port].addr.cache_entry][line] = 0;
          end
        end
      end

      // Reads
      pipe_valid[1] <= '0;
      for (int port = 0; port < LANES; port++) begin
        if (rd_valid[port] && !rd_ready[port]) refusals++;
        if (rd_valid[port] && rd_ready[port]) begin
          int line;
          line = line_index(rd_req[port].addr);
          reads++;
          pipe_valid[1][port]        <= 1'b1;
          pipe_rsp[1][port].data     <= line_data[rd_req[port].addr.cache_entry][line];
          pipe_rsp[1][port].poisoned <= (int'(rd_req[port].addr.cache_entry) == poison_entry);
          if (rd_req[port].lock) begin
            locked_reads++;
            line_lock[rd_req[port].addr.cache_entry][line] = 1;
          end
        end
      end
      for (int stage = 2; stage <= DcRdLat; stage++) begin
        pipe_valid[stage] <= pipe_valid[stage-1];
        pipe_rsp[stage]   <= pipe_rsp[stage-1];
      end

      // Another requester takes free lines now and then and gives them back unchanged
      for (int entry = 0; entry < ENTRIES; entry++) begin
        for (int line = 0; line < Lines; line++) begin
          if (line_lock[entry][line] == 2) begin
            foreign_left[entry][line]--;
            if (foreign_left[entry][line] <= 0) line_lock[entry][line] = 0;
          end
        end
      end
      if ($urandom_range(0, 99) < foreign_percent) begin
        int entry;
        int line;
        entry = $urandom_range(0, ENTRIES - 1);
        line  = $urandom_range(0, Lines - 1);
        if (line_lock[entry][line] == 0) begin
          line_lock[entry][line]    = 2;
          foreign_left[entry][line] = $urandom_range(1, 12);
        end
      end

      for (int entry = 0; entry < ENTRIES; entry++) begin
        for (int line = 0; line < Lines; line++) begin
          lock_view[entry][line] <= line_lock[entry][line];
        end
      end

    end
  end

  // Lines held by the unit under test
  function automatic int held_lines();
    int count;
    count = 0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      for (int line = 0; line < Lines; line++) begin
        if (line_lock[entry][line] == 1) count++;
      end
    end
    return count;
  endfunction

  task automatic clear_locks();
    for (int entry = 0; entry < ENTRIES; entry++) begin
      for (int line = 0; line < Lines; line++) begin
        owed[entry][line]      = 0;
        line_lock[entry][line] = 0;
        lock_view[entry][line] = 0;
      end
    end
  endtask

  initial begin
    errors = 0;
    reads = 0;
    locked_reads = 0;
    writes = 0;
    refusals = 0;
    poison_entry = -1;
    odd_line_hold = 0;
    line_hold_max = 0;
    count_pins = 0;
    held_writes = 0;
    last_unpins = 0;
    for (int entry = 0; entry < ENTRIES; entry++) unpins[entry] = 0;
  end

endmodule
