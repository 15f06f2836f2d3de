// =============================================================================
// wz_secded_pkg.sv : Hsiao SECDED code matrix
// =============================================================================

package wz_secded_pkg;

  localparam int unsigned SecdedMaxCheckW = 16;

  // Data column of the parity-check matrix for one data bit. Columns are the odd-weight
  // values of weight 3 and up, taken in order of weight and then value, so every column
  // differs from the weight-1 columns of the check bits.
  function automatic logic [SecdedMaxCheckW-1:0] secded_column(input int unsigned check_w,
                                                               input int unsigned index);
    int unsigned found;
    found = 0;
    for (int unsigned weight = 3; weight <= check_w; weight += 2) begin
      for (int unsigned value = 1; value < (2 ** check_w); value++) begin
        if ($countones(value) == weight) begin
          if (found == index) begin
            return SecdedMaxCheckW'(value);
          end
          found++;
        end
      end
    end
    return '0;
  endfunction

  // Largest data width a code with check_w check bits can carry
  function automatic int unsigned secded_max_data_w(input int unsigned check_w);
    return (2 ** (check_w - 1)) - check_w;
  endfunction

endpackage
