rtl/pi/hal_pi_pkg.sv
rtl/pi/hal_pi_guard.sv
rtl/pi/hal_pi_table.sv
rtl/pi/hal_pi_h2d.sv
rtl/pi/hal_pi_d2h.sv
rtl/pi/hal_pi.sv
