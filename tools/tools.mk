# team tools: simulator and synthesis lint

TEAM_TOOLS := gatesyn laypnr poppy eqcheck

ELAB = python3 tools/elab_check.py $(TOP) $(DESIGN_F) $(MACROS_F) build/elab

.PHONY: tools-check
tools-check:
	@for tool in $(TEAM_TOOLS); do \
	  command -v $$tool > /dev/null || { echo "missing tool: $$tool, it is part of the machine image"; exit 1; }; \
	done

include tools/synth.mk
include tools/pnr.mk
