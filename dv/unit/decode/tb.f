-f rtl/common.f
-f rtl/macros.f
rtl/pkg/hal_pkg.sv
-f rtl/decode/decode.f
dv/unit/decode/decode_model.sv
dv/unit/decode/tb_hal_decode.sv
dv/unit/decode/tb_hal_tag_ctx.sv
