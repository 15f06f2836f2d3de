rtl/codec/wz_codec_chk.sv
