-f dv/unit/prp_sgl/tb.f
dv/mutants/tests/tb_prp_sgl_abort_bound.sv
