# Builds, lint, tests and model checks. Team tool command lines are in tools/.

TOP      := hal_top
DESIGN_F := rtl/hal_top.f
MACROS_F := rtl/macros.f
JOBS     ?= $(shell nproc)
MODELS   := $(wildcard model/*.m)

include tools/tools.mk

.PHONY: lint lint-verilator lint-slang test elab model clean

lint: lint-verilator lint-slang

lint-verilator:
	verilator --lint-only -Wall --top-module $(TOP) rtl/lint/verilator.vlt -f $(MACROS_F) -f $(DESIGN_F)

lint-slang:
	slang -Werror -f rtl/lint/slang.f --top $(TOP) -f $(MACROS_F) -f $(DESIGN_F)

test:
	python3 dv/run_tests.py --jobs $(JOBS)

# synthesis lint: latches, loops, undriven and multiply driven nets
elab:
	$(ELAB)

# each Murphi model must finish within five minutes without an error
model:
	@command -v rumur > /dev/null || { echo "model: rumur is not installed"; exit 1; }
	@test -n "$(MODELS)" || { echo "model: no model/*.m found"; exit 1; }
	@mkdir -p build/model
	@status=0; for source in $(MODELS); do \
	  name=build/model/$$(basename $$source .m); \
	  echo "model: $$source"; \
	  if rumur --output $$name.c $$source && cc -O2 -mcx16 -o $$name $$name.c -lpthread \
	     && timeout 300 $$name > $$name.log 2>&1 && grep -q "No error found" $$name.log; then \
	    echo "model: PASS $$source"; \
	  else \
	    echo "model: FAIL $$source, see $$name.log"; status=1; \
	  fi; \
	done; exit $$status

clean:
	rm -rf build
