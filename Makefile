# Builds, lint, tests and model checks. Team tool command lines are in tools/.

TOP      := hal_top
DESIGN_F := rtl/hal_top.f
MACROS_F := rtl/macros.f
JOBS     ?= $(shell nproc)

include tools/tools.mk

.PHONY: lint lint-verilator lint-slang test elab mutants formal coverage model clean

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

# deliberate one-line faults in copies of the units whose own tests pass
mutants:
	python3 dv/mutants/run.py --enabled

# bounded and unbounded proofs of the small blocks
formal:
	python3 formal/run_formal.py

# line, branch and cover-group coverage from the Verilator runs of make test;
# tests without data from the current build are run first
coverage:
	python3 dv/coverage/run.py --jobs $(JOBS)

# protocol models and their fault variants, outside CI
model:
	$(MAKE) -C model

clean:
	rm -rf build
