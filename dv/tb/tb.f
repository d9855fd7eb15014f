-f rtl/hal_top.f
-f rtl/macros.f
+incdir+dv/tb
+incdir+dv/tests
dv/tb/hal_tb_pkg.sv
dv/tb/hal_tb_sgl.sv
dv/tb/hal_tb_lite.sv
dv/tb/hal_tb_host_mem.sv
dv/tb/hal_tb_backend.sv
dv/tb/hal_tb_hmb_port.sv
dv/tb/hal_tb_cover.sv
dv/tb/hal_tb.sv
