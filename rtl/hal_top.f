+incdir+rtl/common
rtl/pkg/hal_pkg.sv
-f rtl/common.f
-f rtl/ctrl/ctrl.f
-f rtl/arb/arb.f
-f rtl/decode/decode.f
-f rtl/cq/cq.f
-f rtl/admin/admin.f
-f rtl/prp_sgl/prp_sgl.f
-f rtl/fdp/fdp.f
-f rtl/hmb/hmb.f
-f rtl/pi/pi.f
-f rtl/dma/dma.f
rtl/hal_top.sv
