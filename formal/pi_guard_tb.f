-f rtl/common.f
rtl/pkg/hal_pkg.sv
rtl/pi/hal_pi_guard.sv
formal/pi_guard_formal.sv
formal/tb_pi_guard_formal.sv
