# =============================================================================
# wz_order_hazard.sby : Hazard table order and release proof, k-induction
# =============================================================================

[tasks]
prove

[options]
prove: mode prove
prove: depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang --top wz_order_formal wz_pkg.sv wz_hazard_table.sv wz_order_formal.sv
prep -top wz_order_formal

[files]
../../rtl/wz_pkg.sv
../../rtl/order/wz_hazard_table.sv
wz_order_formal.sv
