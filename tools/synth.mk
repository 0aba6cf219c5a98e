# Synthesis and setup at the ASAP7 slow corner (RVT, SS, 0.63 V, 100 C), then
# hold at the fast corner (RVT, FF, 0.77 V, 25 C)
#   make synth         clm_top at SYNTH_BUILD
#   make synth-full    clm_top at SYNTH_FULL_BUILD (default, or rows1 for
#                      the one-row build)
#   make synth-units   each unit alone at the default build

SYNTH_BUILD ?= ch4
SYNTH_FULL_BUILD ?= default
SYNTH_UNITS ?= clm_chan clm_rng clm_out clm_bloom clm_regs clm_seq clm_dma clm_stat
SYNTH_THREADS ?= 2
SYNTH_SDC ?= syn/clm_top.sdc
SYNTH_OUT = $(or $(OUT),build)/synth

ASAP7_DIR ?= $(FLOW_HOME)/platforms/asap7
SYNTH_LIB_DIR = $(ASAP7_DIR)/lib/NLDM

# The macros' files go last, because the first file sets the time unit
# (ps) and the fakeram files are in ns.
SYNTH_CELL_LIBS = \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
SYNTH_MACRO_LIBS = \
  $(SYNTH_LIB_DIR)/fakeram7_128x64.lib \
  $(SYNTH_LIB_DIR)/fakeregfile_128x64.lib
SYNTH_LIBS = $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)
SYNTH_HOLD_LIBS = \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_AO_RVT_FF_nldm_211120.lib.gz \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_FF_nldm_220122.lib.gz \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_OA_RVT_FF_nldm_211120.lib.gz \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_SEQ_RVT_FF_nldm_220123.lib \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_FF_nldm_211120.lib.gz \
  $(SYNTH_MACRO_LIBS)

.PHONY: synth synth-full synth-units

synth: synth-run-clm_top-$(SYNTH_BUILD)

synth-full: synth-run-clm_top-$(SYNTH_FULL_BUILD)

# Every unit is run, also after one fails, and the summaries are repeated
# at the end
synth-units:
	@status=0; \
	for unit in $(SYNTH_UNITS); do \
	  $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) \
	    synth-run-$$unit-default || status=1; \
	done; \
	for unit in $(SYNTH_UNITS); do \
	  cat $(SYNTH_OUT)/$$unit-default/summary.txt 2>/dev/null \
	    || { echo "$$unit (default): FAILED, no summary"; status=1; }; \
	done; \
	exit $$status

# synth-run-TOP-BUILD
synth-run-%:
	@for lib in $(SYNTH_LIBS) $(SYNTH_HOLD_LIBS); do \
	  test -f $$lib || { echo "synth: Liberty file $$lib is missing"; exit 1; }; \
	done
	@SYNTH_THREADS=$(SYNTH_THREADS) HOLD_LIBS='$(SYNTH_HOLD_LIBS)' tools/synth_run.sh \
	  $(word 1,$(subst -, ,$*)) $(word 2,$(subst -, ,$*)) \
	  $(SYNTH_OUT)/$* $(SYNTH_SDC) $(SYNTH_LIBS)
