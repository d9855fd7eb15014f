rtl/ctrl/hal_qstate_pkg.sv
rtl/ctrl/hal_ctrl_fn.sv
rtl/ctrl/hal_ctrl.sv
rtl/ctrl/hal_qstate_config.sv
rtl/ctrl/hal_qstate_pointer.sv
rtl/ctrl/hal_qstate_doorbell.sv
rtl/ctrl/hal_qstate.sv
