# layout of each unit: gatesyn --orfs, the stock flow with laypnr, eqcheck (outside CI)

PNR_CONFIG ?= syn/config.mk
PNR_DIR    ?= build/pnr
PNR_CORES  ?= 3
PNR_JOBS   ?= 2
PNR_TIMEOUT ?= 14400
PNR_EQ_BUDGET ?= 7200
PNR_TARGET ?= pnr-units
# longest runs first
PNR_UNITS  ?= hal_prp_sgl hal_tag_ctx hal_qstate hal_dma hal_be_port hal_cq hal_features \
              hal_admin hal_msix hal_sq_fetch hal_fdp hal_hmb hal_pi hal_arb hal_ctrl hal_decode \
              hal_power

.PHONY: pnr pnr-units pnr-report gate-test

# the table is written also when a unit fails
pnr:
	@status=0; \
	$(MAKE) pnr-units PNR_TARGET=pnr || status=1; \
	$(MAKE) pnr-report || status=1; \
	test $$status -eq 0
	$(MAKE) gate-test

pnr-units:
	python3 tools/pnr.py --out $(PNR_DIR) --config $(PNR_CONFIG) --cores $(PNR_CORES) \
	  --jobs $(PNR_JOBS) --timeout $(PNR_TIMEOUT) \
	  --eq-budget $(PNR_EQ_BUDGET) --target "$(PNR_TARGET)" $(PNR_UNITS)

# one table of every unit's run, checked against the RTL of this tree
pnr-report:
	python3 tools/pnr_table.py --out $(PNR_DIR) --config $(PNR_CONFIG) $(PNR_UNITS)

# the synthesized top in poppy, from make synth's netlist
gate-test:
	python3 tools/gate_test.py --netlist $(SYNTH_DIR)/top/$(TOP)/$(TOP).v --macros $(MACROS_F) \
	  --out build/gate
