rtl/admin/hal_admin_fw_if.sv
rtl/admin/hal_admin_cfg.sv
rtl/admin/hal_admin_evt.sv
rtl/admin/hal_admin_mbx.sv
rtl/admin/hal_admin_move.sv
rtl/admin/hal_admin_cmd.sv
rtl/admin/hal_admin.sv
rtl/admin/hal_features_apst.sv
rtl/admin/hal_features_ivc.sv
rtl/admin/hal_features_device.sv
rtl/admin/hal_features_store.sv
rtl/admin/hal_features.sv
rtl/admin/hal_power_thermal.sv
rtl/admin/hal_power.sv
