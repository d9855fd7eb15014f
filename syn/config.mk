# layout of one unit in the ASAP7 flow: make pnr UNIT=name

export PLATFORM    = asap7
export DESIGN_NAME ?= hal_power
export DESIGN_NICKNAME = $(DESIGN_NAME)

PROJECT_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# unit=area, each unit read with its area's file list
UNIT_AREAS := hal_power=admin hal_decode=decode hal_arb=arb hal_ctrl=ctrl \
              hal_sq_fetch=arb hal_admin=admin hal_msix=cq hal_be_port=dma \
              hal_cq=cq hal_features=admin hal_dma=dma hal_qstate=ctrl \
              hal_tag_ctx=decode hal_prp_sgl=prp_sgl hal_fdp=fdp hal_hmb=hmb \
              hal_pi=pi
UNIT_AREA  := $(word 2,$(subst =, ,$(filter $(DESIGN_NAME)=%,$(UNIT_AREAS))))
UNIT_LISTS := $(PROJECT_DIR)/rtl/common.f $(PROJECT_DIR)/rtl/$(UNIT_AREA)/$(UNIT_AREA).f

# unit=NAME:VALUE, one pair per parameter of a unit top laid out at another
# size than the package gives; the same values reach synthesis and the
# reference of the equivalence check. hal_qstate holds 64 pool queues and the
# 16 admin queues, because at its full 272 queues the detailed router ran out
# of memory.
UNIT_PARAMETERS := hal_qstate=POOL_QUEUES:64 hal_qstate=QUEUES:80
UNIT_PAIRS      := $(patsubst $(DESIGN_NAME)=%,%,$(filter $(DESIGN_NAME)=%,$(UNIT_PARAMETERS)))
export VERILOG_TOP_PARAMS = $(subst :, ,$(UNIT_PAIRS))

export VERILOG_FILES = $(PROJECT_DIR)/rtl/pkg/hal_pkg.sv \
    $(addprefix $(PROJECT_DIR)/,$(shell grep -h -v -e '^[-+#]' -e '^$$' $(UNIT_LISTS)))
export VERILOG_INCLUDE_DIRS = $(PROJECT_DIR)/rtl/common
export VERILOG_DEFINES      = -DSYNTHESIS
export SDC_FILE             = $(PROJECT_DIR)/syn/constraints.sdc

# hal_pi's guard network indexes constant GF(2) matrices, about 25 Kbit of
# them, which synthesis folds into XOR trees; raise the memory limit so that
# the flow does not refuse them as memories
ifeq ($(DESIGN_NAME),hal_pi)
  export SYNTH_MEMORY_MAX_BITS = 32768
endif

# RAM macros, kept as black boxes in synthesis
MACROS := $(basename $(notdir $(shell grep -v '^\#' $(PROJECT_DIR)/rtl/macros.f)))
export SYNTH_BLACKBOXES = $(MACROS)
export ADDITIONAL_LIBS  = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 2 2

# The macro abstracts are read from copies whose obstructions cover the whole
# macro, written under the run's folder (macro_lef.py tells why).
MACRO_LEF_SOURCE := $(or $(PLATFORM_DIR),$(FLOW_HOME)/platforms/$(PLATFORM))/lef
MACRO_LEF_COPIES := $(abspath $(or $(WORK_HOME),$(PROJECT_DIR)/build/pnr))/lef
export ADDITIONAL_LEFS := $(shell python3 $(PROJECT_DIR)/syn/macro_lef.py $(MACRO_LEF_COPIES) \
    $(foreach macro,$(MACROS),$(MACRO_LEF_SOURCE)/$(macro).lef))
ifeq ($(strip $(ADDITIONAL_LEFS)),)
  $(error the macro LEF copies were not written)
endif

# timed at the slow corner, hold also at the fast one
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# reset release
# The reset net is buffered by the repair after placement, and the timing
# repairs from the clock tree on meet recovery and removal at its ends.
# Before that, the floorplan and global placement time data pins only.
export PRE_FLOORPLAN_TCL    = $(PROJECT_DIR)/syn/data_pins.tcl
export PRE_GLOBAL_PLACE_TCL = $(PROJECT_DIR)/syn/data_pins.tcl

# ports from the reference register once the clock tree is built, and the
# timing repair of the clock tree step on them (cts_repair.tcl)
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL          = $(PROJECT_DIR)/syn/cts_repair.tcl

# hold repair again after clock tree and global route, with more buffers, and
# a check of hold on the extracted parasitics of the detailed routes, which
# repairs and routes again only where an end misses. The repairs on estimated
# wires met hold in hal_tag_ctx, yet its detailed routes missed it by a few ps
# between registers on distant branches of its clock tree.
export POST_GLOBAL_ROUTE_TCL = $(PROJECT_DIR)/syn/hold_grt.tcl
export POST_DETAIL_ROUTE_TCL = $(PROJECT_DIR)/tools/pnr_route_hold.tcl
export HOLD_REPAIR_MARGIN ?= 0

# slew and load limits
# Every limit repair keeps a share of each limit in hand, because the
# extracted detailed routes load a net more than the estimate it was repaired
# on. The same margins serve the repair after the global route hold repair
# (hold_grt.tcl) and the limit repair on the detailed routes.
export SLEW_MARGIN ?= 20
export CAP_MARGIN  ?= 20

# floorplan
# Units with many ports for their logic get a lower utilization, so that the
# die edge holds every pin on every track. hal_tag_ctx gets 25%, room between its
# register-file macros for the wires and hold buffers of its inputs, because
# at 27% and 30% the global route overflows beside them. hal_dma gets 35%
# because its write-beat inputs enter beside a column of macros, and at 40% the
# routing there overflowed.
UNIT_UTILIZATION := hal_power=20 hal_decode=30 hal_arb=40 hal_ctrl=40 \
                    hal_sq_fetch=40 hal_admin=40 hal_msix=40 hal_be_port=40 \
                    hal_cq=40 hal_features=40 hal_dma=35 hal_qstate=40 \
                    hal_tag_ctx=25 hal_prp_sgl=40 hal_fdp=40 hal_hmb=40 \
                    hal_pi=40
export CORE_UTILIZATION  ?= $(word 2,$(subst =, ,$(filter $(DESIGN_NAME)=%,$(UNIT_UTILIZATION))))
export PLACE_PINS_ARGS    = -min_distance 1 -min_distance_in_tracks
export CORE_ASPECT_RATIO  = 1
export CORE_MARGIN        = 2
export PLACE_DENSITY     ?= 0.60
