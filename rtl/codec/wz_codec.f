rtl/codec/wz_codec_pkg.sv
rtl/codec/wz_codec_buf.sv
rtl/codec/wz_codec_arrival.sv
rtl/codec/wz_codec_enc_in.sv
rtl/codec/wz_codec_enc_fit.sv
rtl/codec/wz_codec_enc_out.sv
rtl/codec/wz_codec_enc.sv
rtl/codec/wz_codec_dec.sv
rtl/codec/wz_codec.sv
