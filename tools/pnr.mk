# layout of each unit: gatesyn --orfs, the stock flow with laypnr, eqcheck (outside CI)

PNR_CONFIG ?= syn/config.mk
PNR_DIR    ?= build/pnr
PNR_CORES  ?= 3
PNR_JOBS   ?= 2
PNR_TIMEOUT ?= 7200
PNR_EQ_BUDGET ?= 3600
PNR_UNITS  ?= hal_power hal_decode hal_arb hal_ctrl hal_msix hal_features hal_sq_fetch hal_cq \
              hal_be_port hal_qstate hal_tag_ctx hal_prp_sgl

.PHONY: pnr pnr-units gate-test

pnr: pnr-units gate-test

pnr-units:
	python3 tools/pnr.py --out $(PNR_DIR) --config $(PNR_CONFIG) --cores $(PNR_CORES) \
	  --jobs $(PNR_JOBS) --timeout $(PNR_TIMEOUT) \
	  --eq-budget $(PNR_EQ_BUDGET) $(PNR_UNITS)

# the synthesized top in poppy, from make synth's netlist
gate-test:
	python3 tools/gate_test.py --netlist $(SYNTH_DIR)/top/$(TOP)/$(TOP).v --macros $(MACROS_F) \
	  --out build/gate
