rtl/ctrl/hal_ctrl_fn.sv
rtl/ctrl/hal_ctrl.sv
rtl/ctrl/hal_qstate.sv
