rtl/order/wz_order_tracker_chk.sv
