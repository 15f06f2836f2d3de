// =============================================================================
// wz_parity.sv : Even parity generator
// =============================================================================

module wz_parity #(
    parameter int unsigned WIDTH = 32
) (
    input  logic [WIDTH-1:0] par_data,
    output logic             par_bit
);

  assign par_bit = ^par_data;

endmodule
