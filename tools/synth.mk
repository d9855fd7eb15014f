# synthesis and timing at the slow corner: make synth, make synth-units

FLOW_HOME      ?= /opt/orfs/flow
SYNTH_PLATFORM ?= $(FLOW_HOME)/platforms/asap7
SYNTH_LIB_DIR  := $(SYNTH_PLATFORM)/lib/NLDM
SYNTH_SDC      ?= syn/constraints.sdc
SYNTH_DIR      ?= build/synth
SYNTH_THREADS  ?= $(JOBS)
SYNTH_JOBS     ?= 4

# the platform's slow corner (WC) cells at RVT, and its dont-use list
SYNTH_CELL_LIBS := $(SYNTH_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                   $(SYNTH_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                   $(SYNTH_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                   $(SYNTH_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                   $(SYNTH_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
SYNTH_DONT_USE  := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# The RAM macros stay black boxes timed by their own Liberty files, so their
# simulation models in rtl/macros.f are not read.
SYNTH_MACROS     := $(basename $(notdir $(shell grep -v '^\#' $(MACROS_F))))
SYNTH_MACRO_LIBS := $(addprefix $(SYNTH_LIB_DIR)/,$(addsuffix .lib,$(SYNTH_MACROS)))

# unit=area, each unit read with its area's file list
SYNTH_UNITS ?= hal_ctrl=ctrl hal_qstate=ctrl hal_arb=arb hal_sq_fetch=arb \
               hal_decode=decode hal_tag_ctx=decode hal_cq=cq hal_msix=cq \
               hal_admin=admin hal_features=admin hal_power=admin \
               hal_prp_sgl=prp_sgl hal_dma=dma hal_be_port=dma hal_fdp=fdp hal_hmb=hmb \
               hal_pi=pi
SYNTH_UNIT_RUNS := $(foreach pair,$(SYNTH_UNITS),$(word 1,$(subst =, ,$(pair)))=rtl/pkg/hal_pkg.sv,rtl/common.f,rtl/$(word 2,$(subst =, ,$(pair)))/$(word 2,$(subst =, ,$(pair))).f)

SYNTH = python3 tools/synth.py --sdc $(SYNTH_SDC) --cell-libs $(SYNTH_CELL_LIBS) \
        --macro-libs $(SYNTH_MACRO_LIBS) --dont-use '$(SYNTH_DONT_USE)'

.PHONY: synth synth-units

synth:
	$(SYNTH) --out $(SYNTH_DIR)/top --threads $(SYNTH_THREADS) --jobs 1 --untimed-reset $(TOP) -- \
	  $(TOP)=$(DESIGN_F)

synth-units:
	$(SYNTH) --out $(SYNTH_DIR)/units --threads 2 --jobs $(SYNTH_JOBS) --timeout 1800 $(SYNTH_UNIT_RUNS)
