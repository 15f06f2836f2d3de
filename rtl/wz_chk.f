-f rtl/common/wz_common_chk.f
-f rtl/ctrl/wz_ctrl_chk.f
-f rtl/front/wz_front_chk.f
-f rtl/codec/wz_codec_chk.f
-f rtl/cache/wz_cache_chk.f
-f rtl/pix/wz_pix_chk.f
-f rtl/order/wz_order_chk.f
-f rtl/ttab/wz_ttab_chk.f
-f rtl/hiz/wz_hiz_chk.f
-f rtl/mem/wz_mem_chk.f
