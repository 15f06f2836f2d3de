// =============================================================================
// wz_index_decode.sv : Index to one-hot select in 3-bit fields
// =============================================================================

// The index is decoded once per field, so that each output costs one AND per field
// rather than a full index compare.
module wz_index_decode #(
    parameter int unsigned INDEX_W = 8,
    parameter int unsigned OUTPUTS = 256
) (
    input  logic               decode_valid,
    input  logic [INDEX_W-1:0] decode_index,
    output logic [OUTPUTS-1:0] decode_select
);

  localparam int unsigned Fields = (INDEX_W + 2) / 3;

  logic [Fields-1:0][7:0] field_hot;

  always_comb begin
    for (int f = 0; f < Fields; f++) begin
      field_hot[f] = '0;
      field_hot[f][3'(decode_index>>(3*f))] = 1'b1;
    end
  end

  // The output number is taken as an unsigned vector, because a size cast of the
  // signed loop index would make field values 4 to 7 negative selects
  always_comb begin
    for (int o = 0; o < OUTPUTS; o++) begin
      logic [INDEX_W-1:0] position;
      position         = o[INDEX_W-1:0];
      decode_select[o] = decode_valid;
      for (int f = 0; f < Fields; f++) begin
        decode_select[o] = decode_select[o] && field_hot[f][3'(position>>(3*f))];
      end
    end
  end

endmodule
