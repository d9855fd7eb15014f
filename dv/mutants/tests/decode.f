-f rtl/common.f
-f rtl/macros.f
rtl/pkg/hal_pkg.sv
-f rtl/decode/decode.f
dv/mutants/tests/tb_decode_reset.sv
