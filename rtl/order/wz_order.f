rtl/order/wz_order_ring.sv
rtl/order/wz_hazard_table.sv
rtl/order/wz_late_slots.sv
rtl/order/wz_order_issue.sv
rtl/order/wz_order_retire.sv
rtl/order/wz_order_tracker.sv
