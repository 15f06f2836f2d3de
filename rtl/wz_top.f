rtl/wz_pkg.sv
-f rtl/common/wz_common.f
-f rtl/ctrl/wz_ctrl.f
-f rtl/front/wz_front.f
-f rtl/codec/wz_codec.f
-f rtl/cache/wz_cache.f
-f rtl/pix/wz_pix.f
-f rtl/order/wz_order.f
-f rtl/ttab/wz_ttab.f
-f rtl/hiz/wz_hiz.f
-f rtl/mem/wz_mem.f
rtl/wz_top.sv
