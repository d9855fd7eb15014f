# Builds, lint, tests and model checks. Team tool command lines are in tools/.

TOP      := hal_top
DESIGN_F := rtl/hal_top.f
MACROS_F := rtl/macros.f
JOBS     ?= $(shell nproc)

include tools/tools.mk

.PHONY: lint lint-verilator lint-slang test elab mutants formal coverage coverage-merge model clean

# CI steps write their wall time, CPU time and exit status to build/steps.
# Under make -j they run side by side, and their scripts draw every parallel
# job from make's job server (dv/job_slots.py), so that all steps together
# keep to -j. The CPU time is the user and system time of the step's ended
# child processes, as the shell's times builtin gives it; times must write to
# a file, because in a pipe it would run in a subshell without those children.
STEPS_DIR := build/steps
step = @mkdir -p $(STEPS_DIR); start=$$(date +%s); echo '$(2)'; $(2); status=$$?; \
	times > $(STEPS_DIR)/$(1).times; \
	cpu=$$(awk 'END { split($$1, u, /[ms]/); split($$2, s, /[ms]/); \
		printf "%.0f", u[1] * 60 + u[2] + s[1] * 60 + s[2] }' $(STEPS_DIR)/$(1).times); \
	echo "$(1): $$(( $$(date +%s) - start )) s wall, $$cpu s CPU, exit status $$status" \
		> $(STEPS_DIR)/$(1).txt; \
	exit $$status

lint:
	$(call step,lint,$(MAKE) --no-print-directory lint-verilator lint-slang)

lint-verilator:
	verilator --lint-only -Wall --top-module $(TOP) rtl/lint/verilator.vlt -f $(MACROS_F) -f $(DESIGN_F)

lint-slang:
	slang -Werror -f rtl/lint/slang.f --top $(TOP) -f $(MACROS_F) -f $(DESIGN_F)

test:
	$(call step,test,python3 dv/run_tests.py --jobs $(JOBS))

# synthesis lint: latches, loops, undriven and multiply driven nets
elab:
	$(call step,elab,$(ELAB))

# deliberate one-line faults in copies of the units whose own tests pass
mutants:
	$(call step,mutants,python3 dv/mutants/run.py --enabled --jobs $(JOBS))

# bounded and unbounded proofs of the small blocks
formal:
	$(call step,formal,python3 formal/run_formal.py --jobs $(JOBS))

# line, branch and cover-group coverage from the Verilator runs of make test;
# tests without data from the current build are run first. In one call with
# test, the merge waits for the test runs, also after a failed one, and runs
# no test again: a test without data there is one that failed.
WITH_TEST := $(filter test,$(MAKECMDGOALS))

coverage: $(if $(WITH_TEST),test .WAIT) coverage-merge

coverage-merge:
	$(call step,coverage,python3 dv/coverage/run.py --jobs $(JOBS)$(if $(WITH_TEST), --no-run))

# protocol models and their fault variants, outside CI
model:
	$(MAKE) -C model

clean:
	rm -rf build
