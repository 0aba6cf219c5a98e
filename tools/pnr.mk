# Layout of clm_top on ASAP7 at PNR_BUILD: gatesyn, then the stock
# OpenROAD-flow-scripts on laypnr, and the checks of their netlists
#   make pnr            synthesis, layout and the pass criteria
#   make netlist-test   PNR_NETLIST_TESTS on the synthesized netlist in poppy
#   make netlist-reset  the synthesized netlist from X through reset in poppy
#   make equiv          the routed netlist against the RTL in eqcheck

PNR_BUILD ?= ch4
PNR_CORES ?= $(shell nproc)
PNR_TIMEOUT ?= 5400
PNR_EQ_TIMEOUT ?= 3600
PNR_SEED ?= 1
# The spatial tests run the spatial stage with SP_MODE 1 and 2, which the
# other two leave in bypass. The blooming tests mark ghosts in line mode at
# BL_MODE 2 and in flash mode at BL_MODE 1 and 2. The restart test toggles
# EN around the last shot of counted runs.
PNR_NETLIST_TESTS ?= top_line top_flash_line top_spatial_line top_spatial_flash \
  top_bloom_retro_r1 top_bloom_flash top_line_count_restart
PNR_EXE ?= $(shell command -v laypnr)

PNR_DIR = $(abspath $(or $(OUT),build))/pnr
PNR_SYNTH_DIR = $(PNR_DIR)/synth
PNR_NETLIST = $(PNR_SYNTH_DIR)/clm_top.v
PNR_WORK = $(PNR_DIR)/flow
PNR_VARIANT = asap7/clm_top_$(PNR_BUILD)/base
PNR_RESULTS = $(PNR_WORK)/results/$(PNR_VARIANT)
PNR_REPORTS = $(PNR_WORK)/reports/$(PNR_VARIANT)
PNR_LOGS = $(PNR_WORK)/logs/$(PNR_VARIANT)
PNR_DEFINES = $(shell grep '^+define+' rtl/build_$(PNR_BUILD).f)
PNR_CELL_MODELS = $(wildcard $(ASAP7_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v)
PNR_MACRO_MODELS = $(wildcard rtl/macros/*.sv)

# A netlist simulation passes on exit 0 with TEST PASSED and no error line
PNR_SIM = poppy sim --timescale 1ns/1ps -nospecify $(PNR_DEFINES) rtl/clm_pkg.sv \
  $(PNR_NETLIST) $(PNR_CELL_MODELS) $(PNR_MACRO_MODELS)
pnr_sim_verdict = \
  if [ $$status = 0 ] && grep -q '^TEST PASSED' $(1) \
     && ! grep -qiE 'TEST FAILED|%Error|^\W*error:|assertion failed' $(1); then \
    echo "$(2): PASSED"; \
  else \
    grep -iE 'error|failed' $(1) | head -10; \
    echo "$(2): FAILED, see $(1)"; exit 1; \
  fi

.PHONY: pnr pnr-synth pnr-layout pnr-check netlist-test netlist-reset equiv

pnr: pnr-check

pnr-synth:
	@SYNTH_THREADS=$(PNR_CORES) SYNTH_STAGES=$(PNR_SYNTH_DIR)/stages \
	  HOLD_LIBS='$(SYNTH_HOLD_LIBS)' tools/synth_run.sh clm_top $(PNR_BUILD) \
	  $(PNR_SYNTH_DIR) $(SYNTH_SDC) $(SYNTH_LIBS)

# The synthesized netlist stands in for the flow's own synthesis step, and
# -o keeps make from rebuilding it. The exit code is left for pnr-check,
# which fails on a crash or a time-out.
pnr-layout: pnr-synth
	@test -n "$(PNR_EXE)" || { echo "pnr: laypnr is not on PATH"; exit 1; }
	@rm -rf $(PNR_WORK) $(PNR_DIR)/flow.status
	@mkdir -p $(PNR_RESULTS)
	@cp $(PNR_NETLIST) $(PNR_RESULTS)/1_2_yosys.v
	@cp $(SYNTH_SDC) $(PNR_RESULTS)/1_2_yosys.sdc
	@echo "pnr: layout of clm_top ($(PNR_BUILD)) on $(PNR_CORES) cores, log in $(PNR_DIR)/flow.log"
	@start=$$(date +%s); \
	env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL timeout $(PNR_TIMEOUT) \
	  make -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
	  CLM_BUILD=$(PNR_BUILD) WORK_HOME=$(PNR_WORK) OPENROAD_EXE=$(PNR_EXE) \
	  SYNTH_NETLIST_FILES=$(PNR_NETLIST) NUM_CORES=$(PNR_CORES) \
	  -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc \
	  > $(PNR_DIR)/flow.log 2>&1; \
	status=$$?; echo $$status > $(PNR_DIR)/flow.status; \
	echo "pnr: the flow exited with $$status after $$(( $$(date +%s) - start )) s"

pnr-check: pnr-layout
	@python3 syn/check_layout.py --status $(PNR_DIR)/flow.status \
	  --results $(PNR_RESULTS) --reports $(PNR_REPORTS) --logs $(PNR_LOGS)

# Every test runs, also after one fails
netlist-test: pnr-synth
	@failed=0; \
	for test in $(PNR_NETLIST_TESTS); do \
	  dir=$(PNR_DIR)/netlist-test/$$test; \
	  mkdir -p $$dir; \
	  $(PNR_SIM) +define+CLM_TB_PORTS_ONLY -f dv/top/files.f dv/top/dpi.c --top tb_top \
	    --seed $(PNR_SEED) +dir=$$dir +seed=$(PNR_SEED) +test=$$test \
	    > $$dir/run.log 2>&1; \
	  status=$$?; \
	  ( $(call pnr_sim_verdict,$$dir/run.log,netlist-test $$test $(PNR_BUILD)) ) || failed=1; \
	done; \
	exit $$failed

netlist-reset: pnr-synth
	@mkdir -p $(PNR_DIR)/netlist-reset
	@$(PNR_SIM) dv/netlist/tb_netlist_reset.sv --top tb_netlist_reset \
	  > $(PNR_DIR)/netlist-reset/run.log 2>&1; \
	status=$$?; \
	$(call pnr_sim_verdict,$(PNR_DIR)/netlist-reset/run.log,netlist-reset $(PNR_BUILD))

# The routed netlist of the last make pnr, against the RTL of the same build
equiv:
	@test -s $(PNR_RESULTS)/6_final.v || { echo "equiv: no routed netlist, run make pnr first"; exit 1; }
	@EQ_TIMEOUT=$(PNR_EQ_TIMEOUT) EQ_THREADS=$(PNR_CORES) tools/eqcheck_run.sh \
	  $(PNR_BUILD) $(PNR_RESULTS)/6_final.v $(PNR_SYNTH_DIR)/stages $(PNR_DIR)/eqcheck \
	  $(SYNTH_LIBS)
