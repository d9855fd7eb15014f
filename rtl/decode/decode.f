rtl/decode/hal_decode_place.sv
rtl/decode/hal_decode_pi.sv
rtl/decode/hal_decode.sv
rtl/decode/hal_tag_quota.sv
rtl/decode/hal_tag_join.sv
rtl/decode/hal_tag_ctx.sv
