# one clock for every port and unit, 360 MHz
set clock_period 2778

# Synthesis and the layout flow both name the design in DESIGN_NAME. hal_top
# and each unit are told apart by it.
if {![info exists ::env(DESIGN_NAME)]} {
  error "constraints: DESIGN_NAME is not set"
}
set design $::env(DESIGN_NAME)

# The layout flow reads this file once more after the clock tree, with
# ::hal_port_reference naming the clock pin of a register of the unit (see
# port_reference.tcl). The port delays are then set again, counted from the
# clock at that pin, and the clock is left as the tree made it.
set port_reference {}
if {[info exists ::hal_port_reference]} {
  set port_reference [list -reference_pin $::hal_port_reference]
} else {
  create_clock -name clk_i -period $clock_period [get_ports clk_i]
}

# ports of hal_top, as the interface specification states them
set external_input_max [expr {0.3 * $clock_period}]
set external_input_min 0
set external_output_max [expr {0.3 * $clock_period}]
set external_output_min 0

# An input from another unit may change this early before the clock reaches
# the unit's registers, for the skew that hal_top's tree leaves between two
# units.
set unit_skew 50

# unit ports wired to ports of hal_top
set external_ports {
  hal_ctrl    {s_bar_* pcie_bme_i flr_i flr_done_o}
  hal_sq_fetch {pcie_bme_i}
  hal_cq      {pcie_bme_i}
  hal_msix    {pcie_bme_i pcie_msix_en_i pcie_msix_fmask_i}
  hal_admin   {s_fw_* fw_irq_o}
  hal_power   {pm_req_o pm_ps_o pm_ack_i temp_valid_i temp_kelvin_i}
  hal_fdp     {ruh_valid_i ruh_ready_o ruh_i}
  hal_hmb     {hmb_*}
  hal_prp_sgl {pcie_bme_i credit_valid_i credit_count_i}
  hal_be_port {pcie_bme_i be_cmd_* be_cpl_* be_wr_t* be_rd_t*}
  hal_dma     {pcie_bme_i m_host_*}
}

# Every connection between two units has one split time, given as a share of
# the period. The sending unit must deliver its output by the split and the
# receiving unit starts its input there, so the two together never take more
# than one period. A path through a unit from an input to an output must fit
# between the splits of the two. Connections not listed split at 30%.
set default_split 0.3
set connections {
  0.55 {hal_admin apst_wr_data_o hal_features apst_wr_data_i}
  0.45 {hal_admin apst_wr_valid_o hal_features apst_wr_valid_i}
  0.10 {hal_admin cpl_valid_o hal_tag_ctx adm_cpl_valid_i}
  0.10 {hal_admin move_req_o hal_prp_sgl move_req_i}
  0.10 {hal_admin move_req_valid_o hal_prp_sgl move_req_valid_i}
  0.10 {hal_admin ps_nonop_o hal_power ps_nonop_i}
  0.10 {hal_arb pick_o hal_sq_fetch pick_i}
  0.10 {hal_arb pick_valid_o hal_sq_fetch pick_valid_i hal_power pick_held_i}
  0.60 {hal_be_port ctx_rd_tag_o hal_tag_ctx be_ctx_rd_tag_i}
  0.50 {hal_be_port ctx_rd_valid_o hal_tag_ctx be_ctx_rd_valid_i}
  0.50 {hal_be_port data_err_valid_o hal_tag_ctx be_data_err_valid_i}
  0.45 {hal_be_port data_inc_valid_o hal_tag_ctx data_inc_valid_i}
  0.35 {hal_be_port fdp_cpl_ready_o hal_fdp cpl_ready_i}
  0.35 {hal_be_port fdp_rd_ready_o hal_fdp rd_ready_i}
  0.15 {hal_be_port wr_beat_ready_o hal_pi h2d_ready_i}
  0.45 {hal_cq cpl_ready_o hal_tag_ctx cpl_ready_i}
  0.65 {hal_cq ctx_rd_tag_o hal_tag_ctx cpl_ctx_rd_tag_i}
  0.55 {hal_cq ctx_rd_valid_o hal_tag_ctx cpl_ctx_rd_valid_i}
  0.50 {hal_cq wr_beat_o hal_msix wr_beat_o hal_hmb wr_beat_o hal_prp_sgl d2h_wr_beat_o hal_prp_sgl adm_wr_beat_o hal_dma wr_beat_i}
  0.15 {hal_cq wr_beat_valid_o hal_msix wr_beat_valid_o hal_hmb wr_beat_valid_o hal_prp_sgl d2h_wr_beat_valid_o hal_prp_sgl adm_wr_beat_valid_o hal_dma wr_beat_valid_i}
  0.24 {hal_cq wr_req_o hal_msix wr_req_o hal_hmb wr_req_o hal_prp_sgl d2h_wr_req_o hal_prp_sgl adm_wr_req_o hal_dma wr_req_i}
  0.26 {hal_cq wr_req_valid_o hal_msix wr_req_valid_o hal_hmb wr_req_valid_o hal_prp_sgl d2h_wr_req_valid_o hal_prp_sgl adm_wr_req_valid_o hal_dma wr_req_valid_i}
  0.40 {hal_ctrl aq_cfg_o hal_qstate aq_cfg_i hal_features enable_fn_i}
  0.35 {hal_ctrl aq_cfg_valid_o hal_qstate aq_cfg_valid_i hal_features enable_valid_i}
  0.10 {hal_ctrl evt_valid_o hal_qstate evt_valid_o hal_msix evt_valid_o hal_features evt_valid_o hal_power evt_valid_o hal_fdp evt_valid_o hal_hmb evt_valid_o hal_admin evt_valid_i}
  0.12 {hal_ctrl fn_quiesce_o hal_sq_fetch fn_quiesce_i hal_cq fn_quiesce_i hal_msix fn_quiesce_i hal_admin fn_quiesce_i hal_hmb reset_i hal_prp_sgl fn_quiesce_i hal_be_port fn_quiesce_i hal_dma fn_quiesce_i}
  0.05 {hal_ctrl msix_req_o hal_msix bar_req_i}
  0.10 {hal_decode cpl_valid_o hal_tag_ctx dec_cpl_valid_i}
  0.10 {hal_decode disp_valid_o hal_be_port dec_disp_valid_i}
  0.25 {hal_dma rd_beat_o hal_sq_fetch rd_beat_i hal_hmb rd_beat_i hal_prp_sgl walk_rd_beat_i hal_prp_sgl h2d_rd_beat_i hal_prp_sgl adm_rd_beat_i}
  0.10 {hal_dma rd_beat_valid_o hal_sq_fetch rd_beat_valid_i hal_hmb rd_beat_valid_i hal_prp_sgl walk_rd_beat_valid_i hal_prp_sgl h2d_rd_beat_valid_i hal_prp_sgl adm_rd_beat_valid_i}
  0.50 {hal_dma rd_req_ready_o hal_sq_fetch rd_req_ready_i hal_hmb rd_req_ready_i hal_prp_sgl walk_rd_req_ready_i hal_prp_sgl h2d_rd_req_ready_i hal_prp_sgl adm_rd_req_ready_i}
  0.20 {hal_dma wr_beat_ready_o hal_cq wr_beat_ready_i hal_msix wr_beat_ready_i hal_hmb wr_beat_ready_i hal_prp_sgl d2h_wr_beat_ready_i hal_prp_sgl adm_wr_beat_ready_i}
  0.55 {hal_dma wr_req_ready_o hal_cq wr_req_ready_i hal_msix wr_req_ready_i hal_hmb wr_req_ready_i hal_prp_sgl d2h_wr_req_ready_i hal_prp_sgl adm_wr_req_ready_i}
  0.45 {hal_dma wr_rsp_o hal_cq wr_rsp_i hal_msix wr_rsp_i hal_hmb wr_rsp_i hal_prp_sgl d2h_wr_rsp_i hal_prp_sgl adm_wr_rsp_i}
  0.40 {hal_dma wr_rsp_valid_o hal_cq wr_rsp_valid_i hal_msix wr_rsp_valid_i hal_hmb wr_rsp_valid_i hal_prp_sgl d2h_wr_rsp_valid_i hal_prp_sgl adm_wr_rsp_valid_i}
  0.10 {hal_fdp cpl_valid_o hal_be_port fdp_cpl_valid_i}
  0.10 {hal_fdp rd_valid_o hal_be_port fdp_rd_valid_i}
  0.10 {hal_features apst_rd_data_o hal_admin apst_rd_data_i}
  0.10 {hal_pi d2h_o hal_prp_sgl rd_beat_i}
  0.40 {hal_pi d2h_ready_o hal_be_port rd_beat_ready_i}
  0.10 {hal_pi d2h_valid_o hal_prp_sgl rd_beat_valid_i}
  0.20 {hal_prp_sgl buf_rd_row_o hal_admin buf_rd_row_i}
  0.45 {hal_prp_sgl buf_wr_data_o hal_admin buf_wr_data_i}
  0.20 {hal_prp_sgl buf_wr_row_o hal_admin buf_wr_row_i}
  0.35 {hal_prp_sgl buf_wr_valid_o hal_admin buf_wr_valid_i}
  0.35 {hal_prp_sgl d2h_ctx_rd_valid_o hal_tag_ctx d2h_ctx_rd_valid_i}
  0.10 {hal_prp_sgl disp_valid_o hal_be_port walk_disp_valid_i}
  0.45 {hal_prp_sgl h2d_done_valid_o hal_pi h2d_done_valid_i}
  0.10 {hal_prp_sgl meta_wr_ready_o hal_pi meta_wr_ready_i}
  0.10 {hal_prp_sgl walk_cpl_valid_o hal_tag_ctx walk_cpl_valid_i}
  0.55 {hal_prp_sgl walk_ctx_rd_tag_o hal_tag_ctx walk_ctx_rd_tag_i}
  0.35 {hal_prp_sgl walk_ctx_rd_valid_o hal_tag_ctx walk_ctx_rd_valid_i}
  0.45 {hal_qstate arb_rd_state_o hal_arb sq_rd_state_i}
  0.45 {hal_qstate qop_ready_o hal_admin qop_ready_i}
  0.10 {hal_qstate sq_ready_o hal_arb sq_ready_i}
  0.40 {hal_qstate sqhd_rd_head_o hal_cq sqhd_rd_head_i}
  0.10 {hal_sq_fetch pick_ready_o hal_arb pick_ready_i}
  0.60 {hal_sq_fetch rd_beat_ready_o hal_hmb rd_beat_ready_o hal_prp_sgl walk_rd_beat_ready_o hal_prp_sgl h2d_rd_beat_ready_o hal_prp_sgl adm_rd_beat_ready_o hal_dma rd_beat_ready_i}
  0.40 {hal_sq_fetch rd_req_o hal_hmb rd_req_o hal_prp_sgl walk_rd_req_o hal_prp_sgl h2d_rd_req_o hal_prp_sgl adm_rd_req_o hal_dma rd_req_i}
  0.10 {hal_sq_fetch sqe_valid_o hal_decode sqe_valid_i}
  0.20 {hal_tag_ctx cpl_ctx_o hal_cq ctx_i}
  0.15 {hal_tag_ctx cpl_o hal_cq cpl_i}
  0.10 {hal_tag_ctx cpl_valid_o hal_cq cpl_valid_i}
  0.15 {hal_tag_ctx tag_valid_o hal_decode tag_valid_i}
}
set splits {}
foreach {share ends} $connections {
  foreach {unit port} $ends {
    dict set splits $unit $port $share
  }
}

if {$design eq "hal_top"} {
  set data_inputs {}
  foreach port [all_inputs -no_clocks] {
    if {[get_name $port] ne "rst_ni"} {
      lappend data_inputs $port
    }
  }
  set_input_delay -clock clk_i -max $external_input_max $data_inputs
  set_input_delay -clock clk_i -min $external_input_min $data_inputs
  set_output_delay -clock clk_i -max $external_output_max [all_outputs]
  set_output_delay -clock clk_i -min $external_output_min [all_outputs]

  # The reset pin is asynchronous and reaches only the two registers of the
  # reset synchronizer, whose output is the timed reset of every unit.
  set_false_path -from [get_ports rst_ni]
} else {
  # unit ports by kind: wired to hal_top's ports, or their split
  set external {}
  if {[dict exists $external_ports $design]} {
    foreach port [get_ports -quiet [dict get $external_ports $design]] {
      dict set external [get_name $port] 1
    }
  }
  set unit_splits {}
  if {[dict exists $splits $design]} {
    set unit_splits [dict get $splits $design]
  }
  set inputs {}
  set outputs {}
  foreach port [concat [all_inputs -no_clocks] [all_outputs]] {
    set name [get_name $port]
    regsub {\[[0-9]+\]$} $name {} bus
    if {[dict exists $external $name]} {
      set kind external
    } elseif {[dict exists $unit_splits $bus]} {
      set kind [dict get $unit_splits $bus]
    } else {
      set kind $default_split
    }
    if {[get_property $port direction] eq "input"} {
      dict lappend inputs $kind $port
    } else {
      dict lappend outputs $kind $port
    }
  }

  # The reset of a unit is the output of the last register of the reset
  # synchronizer in hal_top, on the same clock tree as every other sender,
  # so it is timed as a unit input, with recovery and removal at every
  # asynchronous clear and set pin.
  set ::sta_recovery_removal_checks_enabled 1

  # Every delay counts from clk_i: before the clock tree from the ideal
  # clock, after it from the clock at the reference register.
  dict for {kind ports} $inputs {
    if {$kind eq "external"} {
      set max $external_input_max
      set min $external_input_min
    } else {
      set max [expr {$kind * $clock_period}]
      set min [expr {-$unit_skew}]
    }
    set_input_delay -clock clk_i -max $max {*}$port_reference $ports
    set_input_delay -clock clk_i -min $min -add_delay {*}$port_reference $ports
  }
  dict for {kind ports} $outputs {
    if {$kind eq "external"} {
      set max $external_output_max
    } else {
      set max [expr {(1 - $kind) * $clock_period}]
    }
    set_output_delay -clock clk_i -max $max {*}$port_reference $ports
    set_output_delay -clock clk_i -min $external_output_min -add_delay {*}$port_reference $ports
  }
}
