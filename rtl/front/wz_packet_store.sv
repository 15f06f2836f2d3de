// =============================================================================
// wz_packet_store.sv : Packet store with free list and SECDED
// =============================================================================

// Entries are protected by SECDED per 64-bit word: a single-bit error is corrected on
// read, a double-bit error is flagged on store_rd_double. The forward window holds the
// same coded words as the RAM.
module wz_packet_store
  import wz_pkg::*;
#(
    parameter int unsigned QUADS_IN_FLIGHT = QUADS_IN_FLIGHT_DEFAULT
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              store_alloc_valid,
    output logic            [STORE_IDX_W-1:0] store_alloc_idx,
    output logic                              store_alloc_ready,
    input  wz_store_entry_t                   store_alloc_data,
    input  logic                              store_rd_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // high index bits are zero below 512 entries
    input  logic            [STORE_IDX_W-1:0] store_rd_idx,
    /* verilator lint_on UNUSEDSIGNAL */
    output wz_store_entry_t                   store_rd_data,
    output logic                              store_rd_single,
    output logic                              store_rd_double,
    output logic                              store_fwd_valid,
    output wz_store_entry_t                   store_fwd_data,
    input  logic                              store_free_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // high index bits are zero below 512 entries
    input  logic            [STORE_IDX_W-1:0] store_free_idx
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned Entries = QUADS_IN_FLIGHT;
  localparam int unsigned IdxW = $clog2(Entries);
  localparam int unsigned EntryW = $bits(wz_store_entry_t);
  localparam int unsigned WordW = 64;
  localparam int unsigned Words = (EntryW + WordW - 1) / WordW;

  // Store indices are wider than the store in the smaller builds, where the upper bits stay zero
  logic unused_rd_idx_bits;
  assign unused_rd_idx_bits = ^store_rd_idx;
  localparam int unsigned PadW = Words * WordW;
  localparam int unsigned CheckW = secded_check_w(WordW);
  localparam int unsigned RamW = EntryW + Words * CheckW;

  typedef struct packed {
    logic [Words-1:0][CheckW-1:0] check;
    logic [EntryW-1:0]            data;
  } store_word_t;

  // ===========================================================================
  // Free list
  // ===========================================================================

  // Indices are handed out from a counter until each has been used once, so the
  // free list needs no fill after reset. The split and a HiZ cull can both free an
  // entry in one cycle, so each has its own list, each deep enough for every entry.
  logic [  IdxW:0] fresh_count_q;
  logic            fresh_left;
  logic            free_out_valid;
  logic [IdxW-1:0] free_out_idx;
  logic            cull_out_valid;
  logic [IdxW-1:0] cull_out_idx;
  logic [IdxW-1:0] alloc_idx;
  logic            free_pop;
  logic            cull_pop;
  /* verilator lint_off UNUSED */  // observed by the checker only
  logic            free_in_ready;
  logic [  IdxW:0] free_count;
  logic            cull_in_ready;
  logic [  IdxW:0] cull_count;
  /* verilator lint_on UNUSED */

  assign fresh_left = (fresh_count_q < (IdxW + 1)'(Entries));
  assign free_pop   = store_alloc_valid && !fresh_left && free_out_valid;
  assign cull_pop   = store_alloc_valid && !fresh_left && !free_out_valid;

  always_comb begin
    if (fresh_left) begin
      alloc_idx = fresh_count_q[IdxW-1:0];
    end else if (free_out_valid) begin
      alloc_idx = free_out_idx;
    end else begin
      alloc_idx = cull_out_idx;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_count_q <= '0;
    end else if (store_alloc_valid && fresh_left) begin
      fresh_count_q <= fresh_count_q + 1'b1;
    end
  end

  wz_fifo_ram #(
      .WIDTH(IdxW),
      .DEPTH(Entries)
  ) u_free_list (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (store_rd_valid),
      .fifo_in_ready (free_in_ready),
      .fifo_in_data  (store_rd_idx[IdxW-1:0]),
      .fifo_out_valid(free_out_valid),
      .fifo_out_ready(free_pop),
      .fifo_out_data (free_out_idx),
      .fifo_count    (free_count)
  );

  wz_fifo_ram #(
      .WIDTH(IdxW),
      .DEPTH(Entries)
  ) u_cull_list (
      .clk           (clk),
      .rst_n         (rst_n),
      .fifo_in_valid (store_free_valid),
      .fifo_in_ready (cull_in_ready),
      .fifo_in_data  (store_free_idx[IdxW-1:0]),
      .fifo_out_valid(cull_out_valid),
      .fifo_out_ready(cull_pop),
      .fifo_out_data (cull_out_idx),
      .fifo_count    (cull_count)
  );

  assign store_alloc_idx   = STORE_IDX_W'(alloc_idx);
  assign store_alloc_ready = fresh_left || free_out_valid || cull_out_valid;

  // ===========================================================================
  // Entry RAM
  // ===========================================================================

  logic        [PadW-1:0] write_padded;
  store_word_t            write_word;
  store_word_t            read_word;
  logic        [RamW-1:0] read_raw;

  assign write_padded    = PadW'(store_alloc_data);
  assign write_word.data = store_alloc_data;

  wz_secded_words_enc #(
      .WORDS (Words),
      .WORD_W(WordW)
  ) u_encode (
      .enc_data (write_padded),
      .enc_check(write_word.check)
  );

  // The entry is written a cycle after its allocation, so that the index reaches the
  // descriptor without driving the address pins of every macro. It is read no earlier
  // than the data stage, many cycles later.
  logic              ram_write_q;
  logic [  IdxW-1:0] ram_waddr_q;
  store_word_t       ram_wdata_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_write_q <= 1'b0;
    end else begin
      ram_write_q <= store_alloc_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (store_alloc_valid) begin
      ram_waddr_q <= alloc_idx;
      ram_wdata_q <= write_word;
    end
  end

  wz_ram_1r1w #(
      .DEPTH(Entries),
      .WIDTH(RamW)
  ) u_ram (
      .clk      (clk),
      .ram_write(ram_write_q),
      .ram_waddr(ram_waddr_q),
      .ram_wdata(ram_wdata_q),
      .ram_read (store_rd_valid),
      .ram_raddr(store_rd_idx[IdxW-1:0]),
      .ram_rdata(read_raw)
  );

  assign read_word = read_raw;

  // ===========================================================================
  // Forward window
  // ===========================================================================

  // The newest entries are also held in flops, so a read of one of them returns its data
  // a cycle early on store_fwd_data. The newest match wins, because an index that was
  // freed and allocated again can still sit in an older place. A window word with a
  // single-bit error is corrected and counted. One that cannot be corrected is not
  // forwarded, so the read completes from the RAM copy a cycle later, and the window's
  // error is counted as corrected when that copy decodes. An error in the RAM copy of a
  // forwarded read is counted as corrected, because the window's copy was used.
  localparam int unsigned FwdDepth = 4;

  logic        [FwdDepth-1:0]           fwd_valid_q;
  logic        [FwdDepth-1:0][IdxW-1:0] fwd_idx_q;
  store_word_t [FwdDepth-1:0]           fwd_word_q;
  logic                                 fwd_hit;
  store_word_t                          fwd_pick;
  logic        [    PadW-1:0]           fwd_padded;
  /* verilator lint_off UNUSEDSIGNAL */  // padding of the last word
  logic        [    PadW-1:0]           fwd_fixed;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [   Words-1:0]           fwd_single;
  logic        [   Words-1:0]           fwd_double;
  logic                                 fwd_drop;
  logic                                 fwd_single_q;
  logic                                 fwd_drop_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_valid_q <= '0;
    end else if (store_alloc_valid) begin
      fwd_valid_q <= {fwd_valid_q[FwdDepth-2:0], 1'b1};
    end
  end

  always_ff @(posedge clk) begin
    if (store_alloc_valid) begin
      fwd_idx_q  <= {fwd_idx_q[FwdDepth-2:0], alloc_idx};
      fwd_word_q <= {fwd_word_q[FwdDepth-2:0], write_word};
    end
  end

  always_comb begin
    fwd_hit  = 1'b0;
    fwd_pick = fwd_word_q[0];
    for (int place = FwdDepth - 1; place >= 0; place--) begin
      if (fwd_valid_q[place] && fwd_idx_q[place] == store_rd_idx[IdxW-1:0]) begin
        fwd_hit  = 1'b1;
        fwd_pick = fwd_word_q[place];
      end
    end
  end

  assign fwd_padded = PadW'(fwd_pick.data);

  wz_secded_words_dec #(
      .WORDS (Words),
      .WORD_W(WordW)
  ) u_fwd_decode (
      .dec_data      (fwd_padded),
      .dec_check     (fwd_pick.check),
      .dec_data_fixed(fwd_fixed),
      .dec_single    (fwd_single),
      .dec_double    (fwd_double)
  );

  assign fwd_drop = fwd_hit && (|fwd_double);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_fwd_valid <= 1'b0;
      fwd_single_q    <= 1'b0;
      fwd_drop_q      <= 1'b0;
    end else begin
      store_fwd_valid <= store_rd_valid && fwd_hit && !fwd_drop;
      fwd_single_q    <= store_rd_valid && fwd_hit && !fwd_drop && (|fwd_single);
      fwd_drop_q      <= store_rd_valid && fwd_drop;
    end
  end

  always_ff @(posedge clk) begin
    if (store_rd_valid && fwd_hit) begin
      store_fwd_data <= fwd_fixed[EntryW-1:0];
    end
  end

  // ===========================================================================
  // Decode stage
  // ===========================================================================

  logic             read_valid_q;
  logic [ PadW-1:0] read_padded;
  /* verilator lint_off UNUSEDSIGNAL */  // padding of the last word
  logic [ PadW-1:0] read_fixed;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [Words-1:0] word_single;
  logic [Words-1:0] word_double;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= store_rd_valid;
    end
  end

  assign read_padded = PadW'(read_word.data);

  wz_secded_words_dec #(
      .WORDS (Words),
      .WORD_W(WordW)
  ) u_decode (
      .dec_data      (read_padded),
      .dec_check     (read_word.check),
      .dec_data_fixed(read_fixed),
      .dec_single    (word_single),
      .dec_double    (word_double)
  );

  always_ff @(posedge clk) begin
    if (read_valid_q) begin
      store_rd_data <= read_fixed[EntryW-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_rd_single <= 1'b0;
      store_rd_double <= 1'b0;
    end else begin
      store_rd_single <= read_valid_q && (store_fwd_valid ? (fwd_single_q || (|word_single) || (|word_double)) :
          ((|word_single) || (fwd_drop_q && !(|word_double))));
      store_rd_double <= read_valid_q && !store_fwd_valid && (|word_double);
    end
  end

`ifndef SYNTHESIS

  // Testbench access by hierarchical call: bit k of the mask flips bit k of the coded word
  // in the newest window place that holds the entry. Returns 0 if no place holds it.
  function automatic logic inject_window_error(input logic [IdxW-1:0] idx, input logic [RamW-1:0] flip_mask);
    for (int place = 0; place < FwdDepth; place++) begin
      if (fwd_valid_q[place] && fwd_idx_q[place] == idx) begin
        fwd_word_q[place] = fwd_word_q[place] ^ flip_mask;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic logic window_hit();
    return fwd_hit;
  endfunction

`endif

endmodule
