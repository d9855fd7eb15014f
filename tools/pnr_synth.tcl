# gatesyn settings for the layout flow, read through SYNTH_GATESYN_TCL
set_reset_inputs rst_ni
set_design_rules -same_polarity
