// =============================================================================
// wz_apb_staging.sv : Staging table written word by word over APB
// =============================================================================

module wz_apb_staging
  import wz_pkg::*;
#(
    parameter int unsigned                             ENTRIES = 4,
    parameter int unsigned                             WORDS   = 16,
    parameter int unsigned                             SLOTS   = 16,
    parameter logic        [SLOTS-1:0][APB_DATA_W-1:0] MASK    = '0
) (
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    input  logic                                                  staging_write,
    input  logic [$clog2(ENTRIES)-1:0]                            staging_entry,
    input  logic [  $clog2(SLOTS)-1:0]                            staging_word,
    input  logic [     APB_DATA_W-1:0]                            staging_wdata,
    input  logic [     APB_DATA_W-1:0]                            staging_byte_mask,
    output logic [        ENTRIES-1:0][SLOTS-1:0][APB_DATA_W-1:0] staging_words
);

  // Words past the entry's length and bits outside the mask read as zero
  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_entry
    for (genvar word = 0; word < WORDS; word++) begin : g_word
      logic [APB_DATA_W-1:0] enable;

      assign enable = staging_byte_mask & MASK[word];

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          staging_words[entry][word] <= '0;
        end else if (staging_write && staging_entry == ($clog2(
                ENTRIES
            ))'(entry) && staging_word == ($clog2(
                SLOTS
            ))'(word)) begin
          staging_words[entry][word] <= (staging_words[entry][word] & ~enable) | (staging_wdata & enable);
        end
      end
    end
    for (genvar word = WORDS; word < SLOTS; word++) begin : g_unused
      assign staging_words[entry][word] = '0;
    end
  end

endmodule
