rtl/codec/wz_codec_chk.sv
rtl/codec/wz_codec_enc_in_chk.sv
rtl/codec/wz_codec_enc_chk.sv
rtl/codec/wz_codec_dec_chk.sv
