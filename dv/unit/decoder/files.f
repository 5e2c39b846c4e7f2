rtl/pkg/cor_pkg.sv
rtl/common/cor_secded_pkg.sv
rtl/fe/cor_fe_pkg.sv
rtl/common/cor_secded39_dec.sv
rtl/id/cor_decoder.sv
rtl/id/cor_bundle_check.sv
rtl/id/cor_repair_map.sv
rtl/id/cor_steer.sv
rtl/id/cor_decode.sv
dv/unit/decoder/decoder_tb_pkg.sv
dv/unit/decoder/decode_env.sv
dv/unit/decoder/tb_decoder.sv
