# Clematis-dToF layout on ASAP7

CLM_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
CLM_BUILD ?= ch4

export DESIGN_NAME = clm_top
export DESIGN_NICKNAME = clm_top_$(CLM_BUILD)
export PLATFORM = asap7

# Sources
# The macro models in rtl/macros are for simulation only. The macros come
# in as Liberty and LEF views.
CLM_SOURCES := $(filter-out rtl/macros/%,$(shell cat $(CLM_ROOT)/rtl/clm_rtl.f))
CLM_DEFINES := $(patsubst +define+%,%,$(filter +define+%,$(shell cat $(CLM_ROOT)/rtl/build_$(CLM_BUILD).f)))
export VERILOG_FILES = $(addprefix $(CLM_ROOT)/,$(CLM_SOURCES))
export VERILOG_DEFINES = $(addprefix -D,$(CLM_DEFINES))
export SYNTH_HDL_FRONTEND = slang
export SDC_FILE = $(CLM_ROOT)/syn/clm_top.sdc

# Macros
# The register file's abstract leaves M4 open in a 0.1 um lane along each
# long edge, right beside its supply rails. Depending on the placement, the
# router drops pin vias there, where they short to the rails. We read a
# copy whose M4 obstruction covers the whole macro, as the RAM's abstract
# does. It is written to the flow's work folder when the config is read.
CLM_PLATFORM_LEF = $(FLOW_HOME)/platforms/$(PLATFORM)/lef
CLM_REGFILE_LEF := $(shell python3 $(CLM_ROOT)/syn/cover_lef.py --layer M4 \
  $(CLM_PLATFORM_LEF)/fakeregfile_128x64.lef \
  $(abspath $(or $(WORK_HOME),.))/lef/fakeregfile_128x64.lef)
ifeq ($(CLM_REGFILE_LEF),)
  $(error the register file's covered LEF could not be written)
endif
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_128x64.lef \
                         $(CLM_REGFILE_LEF)
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_128x64.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export GDS_ALLOW_EMPTY = fake.*

# Corners
# Setup is signed off at WC and hold at BC, and both are timed at each.
# The macros have one Liberty view each, so it is given at both corners.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Hold repair
# Hold paths are repaired to 20 ps above zero (ps, the platform's time
# unit), on top of the SDC's hold uncertainty. Repaired to zero, the routed
# layout kept only a few ps at BC, because the repair works on estimated
# parasitics and the routed wires differ.
export HOLD_SLACK_MARGIN = 20

# Floorplan
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60
export MACRO_PLACE_HALO = 2 2

# Figures of the pass criteria
export POST_FINAL_REPORT_TCL = $(CLM_ROOT)/syn/final_checks.tcl
