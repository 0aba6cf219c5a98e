# Clematis-dToF build, lint and test flow

.DEFAULT_GOAL := all

include tools/tools.mk

BUILDS_ALL := default ch1 ch4 ch32 spads4 spads12 win8 zones1 zones3 rows1 ch21z3
BUILDS ?= $(BUILDS_ALL)
SIMS ?= sim verilator
CI_SIMS ?= sim
TESTS ?=
TEST_LIST ?= dv/tests.txt
KNOWN_LIST ?= dv/known_failures.txt
COVER_DIRS ?= dv/top
SEED ?= 0
TIMEOUT ?= 3600
TIME_CMD ?= /usr/bin/time
FORMAL_TIMEOUT ?= 3600
JOBS ?= $(shell nproc)
BUILD_CORES ?= 4
COVER_MIN ?= 90
OUT := build

# Synthesis targets
-include tools/synth.mk
-include tools/pnr.mk

RTL_LIST := rtl/clm_rtl.f
RTL_FILES := $(wildcard rtl/*.sv rtl/macros/*.sv)
MACRO_MODULES := $(basename $(notdir $(wildcard rtl/macros/*.sv)))
SV_FILES := $(sort $(shell find rtl dv -name '*.sv' -o -name '*.svh'))
FORMAL_ROOT ?= dv/formal
SBY_FILES := $(sort $(wildcard $(FORMAL_ROOT)/*/*.sby))
FORMAL_TARGETS := $(patsubst $(FORMAL_ROOT)/%.sby,formal-%,$(SBY_FILES))
# make -j starts the proofs in this order, so the slowest ones of the last
# CI run are placed first to keep them off the end of a two-core run
FORMAL_FIRST := $(addprefix formal-,clm_bloom/clm_bloom_handover_r2 \
  clm_bloom/clm_bloom_handover_r1 clm_fhist_incr/clm_fhist_flash \
  clm_bloom/clm_bloom_marks clm_dma_proof/clm_dma_proof \
  clm_peak_bound/clm_peak_bound_zones3 clm_spatial/clm_spatial_confirm \
  clm_tap_timing/clm_tap_timing clm_peak_bound/clm_peak_bound_zones2 \
  clm_fhist_incr/clm_fhist_incr clm_bloom/clm_bloom_marks_induct)
FORMAL_ORDER := $(filter $(FORMAL_TARGETS),$(FORMAL_FIRST)) \
  $(filter-out $(FORMAL_FIRST),$(FORMAL_TARGETS))
LINT_WAIVERS := rtl/clm_lint.vlt

# Verilator, for the test runner
# A DPI source is compiled as C first, because Verilator would take it as C++.
# The generated C++ is built in four units for each core that the runner
# gives the build ({build_jobs}), because with one unit a core the unit that
# holds the largest files finished long after the others. The unit
# testbenches are compiled at -O0, which took a third of the compiler time
# of -Os, and their runs last seconds. The statistics unit testbench took
# over 13 minutes of one core to compile at -O1, against about two minutes
# at -O0. The top-level testbench is compiled at -O1, because its runs at
# -O0 took 1.7 to 2.8 times as long and each build serves many runs.
# Without module inlining and with loops of more than 32 passes kept as
# loops, the generated code of the top-level testbench is 40 MB instead of
# 57 MB. The testbench's loops over every pixel were unrolled at each
# inlined call site. Keeping every loop of more than 20 statements cut the
# build further but made top_line's run take 15.2 s of CPU instead of 9.0 s,
# because the coincidence unit's loops were kept too.
# ccache, where it is installed, keeps Verilator's own library from being
# compiled again for every build.
VLT_ROOT := $(shell verilator --getenv VERILATOR_ROOT 2>/dev/null)
VLT_OPT ?= -O0
VLT_SIZE ?= -fno-inline --unroll-count 32
VLT_TOP_OPT ?= -O1
VLT_FAST_TOPS ?= tb_top
VLT_CACHE := $(shell command -v ccache 2>/dev/null)
export CCACHE_DIR ?= $(abspath $(OUT))/ccache
VLT_DPI := { test -z '{dpi}' || cc -c -O2 -fPIC -I$(VLT_ROOT)/include/vltstd \
  -o {dpi_obj} {dpi}; }
VLT_COMPILE := $(VLT_DPI) && verilator --binary --assert --timing -Wno-fatal \
  -Werror-USERERROR -Werror-USERFATAL $(VLT_SIZE) \
  --x-assign unique --x-initial unique --timescale 1ns/1ps \
  --build-jobs {build_jobs} --output-groups {build_units} \
  -MAKEFLAGS "OPT_FAST=$$(echo ' $(VLT_FAST_TOPS) ' | grep -q ' {top} ' && echo '$(VLT_TOP_OPT)' || echo '$(VLT_OPT)') \
  OPT_SLOW=-O0 $(if $(VLT_CACHE),OBJCACHE=$(VLT_CACHE))" \
  {files} {dpi_obj} --top-module {top} -Mdir {obj} -o sim
export CLM_SIM_verilator_COMPILE := $(VLT_COMPILE)
export CLM_SIM_verilator_RUN := {obj}/sim +verilator+rand+reset+2 \
  +verilator+seed+{seed} {plusargs}
export CLM_SIM_coverage_COMPILE := $(VLT_COMPILE) --coverage-line --coverage-user \
  dv/cover/clm_cover.vlt
export CLM_SIM_coverage_RUN := {obj}/sim +verilator+rand+reset+2 \
  +verilator+seed+{seed} +verilator+coverage+file+{work}/coverage.dat \
  {plusargs}

RUN_TESTS := python3 dv/run_tests.py --jobs $(JOBS) --build-cores $(BUILD_CORES) \
  --seed $(SEED) --timeout $(TIMEOUT) \
  --list $(TEST_LIST) --known $(KNOWN_LIST) \
  $(if $(TESTS),--tests '$(TESTS)') $(if $(BUILDS),--builds '$(BUILDS)') \
  $(if $(KEEP),--keep) $(if $(CI_FORM),--ci-form)

.PHONY: all ci ci-stages ci-test lint elab test regress model-test model-bias formal
.PHONY: mutants coverage clean lint-files lint-format lint-refused
.PHONY: $(FORMAL_TARGETS)

all: lint elab

# Stages of CI, run side by side. The test runner and the planted-fault
# runner take tokens of make's job server for their parallel jobs, so the
# stages share the cores that make -j gives, and the long builds and runs
# start first. Each stage is timed, and its wall and CPU seconds are printed
# at the end.
CI_STAGES := ci-test formal mutants lint elab model-test

# The test summary is printed last, because CI reads its closing line
ci:
	@rm -rf $(OUT)/ci
	@mkdir -p $(OUT)/ci
	@status=0; \
	$(TIME_CMD) -f '%e %U %S' -o $(OUT)/ci/all.time \
	  $(MAKE) -k --output-sync=target ci-stages || status=1; \
	printf '%-12s %9s %9s\n' stage 'wall s' 'CPU s'; \
	for stage in $(CI_STAGES) all; do \
	  tail -1 $(OUT)/ci/$$stage.time 2>/dev/null \
	    | awk -v stage=$$stage 'NF == 3 { printf "%-12s %9.0f %9.0f\n", stage, $$1, $$2 + $$3; found = 1 } \
	        END { if (!found) { printf "%-12s no time recorded\n", stage; exit 1 } }' || status=1; \
	done; \
	if [ -f $(OUT)/ci/test.log ]; then \
	  cat $(OUT)/ci/test.log; \
	else \
	  echo "test: no result"; echo "0 passed, 1 failed"; status=1; \
	fi; \
	exit $$status

ci-stages: $(addprefix ci-timed-,$(CI_STAGES))

ci-timed-%:
	@$(TIME_CMD) -f '%e %U %S' -o $(OUT)/ci/$*.time $(MAKE) --no-print-directory $*

# Every test runs in the simulator in each build of its CI column, but for
# the top-level tests whose column names default:verilator. Those run in the
# default build in Verilator's coverage build instead, and the coverage
# figures are taken from their runs.
ci-test:
	@mkdir -p $(OUT)/ci
	@status=0; \
	$(RUN_TESTS) --sims '$(SIMS)' --ci --ci-sims '$(CI_SIMS)' \
	  $(if $(filter verilator,$(SIMS)),--cover 'default:$(COVER_DIRS)') \
	  --out $(OUT)/test > $(OUT)/ci/test.log 2>&1 \
	  && echo "ci-test: $$(tail -1 $(OUT)/ci/test.log)" \
	  || { echo "ci-test: $$(tail -1 $(OUT)/ci/test.log), listed at the end"; status=1; }; \
	$(if $(filter verilator,$(SIMS)),$(call cover_report,$(OUT)/test/verilator/default,$(OUT)/ci) || status=1;) \
	exit $$status

# Lint
lint: lint-files lint-format lint-refused $(addprefix lint-verilator-,$(BUILDS)) \
  $(addprefix lint-slang-,$(BUILDS))

# Every RTL source must be named in the file list, and every entry must exist
lint-files:
	@status=0; \
	for file in $(RTL_FILES); do \
	  grep -qx "$$file" $(RTL_LIST) || { echo "$$file is missing from $(RTL_LIST)"; status=1; }; \
	done; \
	for file in $$(grep -v '^\s*$$' $(RTL_LIST)); do \
	  test -f "$$file" || { echo "$(RTL_LIST) names $$file, which does not exist"; status=1; }; \
	done; \
	test $$status = 0 && echo "lint-files: ok"; exit $$status

lint-format:
	@status=0; \
	for file in $(SV_FILES); do \
	  verible-verilog-format --verify "$$file" >/dev/null 2>&1 || { echo "$$file needs formatting"; status=1; }; \
	done; \
	test $$status = 0 && echo "lint-format: ok"; exit $$status

# A build outside the supported ranges must stop at elaboration with its reason
lint-refused:
	@mkdir -p $(OUT)/lint
	@if slang --top clm_top -DCLM_NUM_CH=32 -DCLM_ZONES=3 -f $(RTL_LIST) \
	  > $(OUT)/lint/slang_refused.log 2>&1; then \
	  echo "lint-refused: FAILED, 32 channels with three zones elaborated"; exit 1; \
	elif grep -q 'NUM_CH x ZONES is 96, above 64' $(OUT)/lint/slang_refused.log; then \
	  echo "lint-refused: ok"; \
	else \
	  echo "lint-refused: FAILED, no refusal message, see $(OUT)/lint/slang_refused.log"; exit 1; \
	fi
	@if slang --top clm_top -DCLM_NUM_CH=24 -DCLM_ZONES=3 -f $(RTL_LIST) \
	  > $(OUT)/lint/slang_refused_ch24.log 2>&1; then \
	  echo "lint-refused: FAILED, 24 channels with three zones elaborated"; exit 1; \
	elif grep -q 'NUM_CH x ZONES is 72, above 64' $(OUT)/lint/slang_refused_ch24.log; then \
	  echo "lint-refused: ok (24 channels, three zones)"; \
	else \
	  echo "lint-refused: FAILED, no refusal message, see $(OUT)/lint/slang_refused_ch24.log"; exit 1; \
	fi
	@if slang --top clm_top -DCLM_ROWS=5 -f $(RTL_LIST) \
	  > $(OUT)/lint/slang_refused_rows.log 2>&1; then \
	  echo "lint-refused: FAILED, five rows elaborated"; exit 1; \
	elif grep -q 'ROWS is 5, and a build takes 1 to 4' $(OUT)/lint/slang_refused_rows.log; then \
	  echo "lint-refused: ok (rows)"; \
	else \
	  echo "lint-refused: FAILED, no refusal message, see $(OUT)/lint/slang_refused_rows.log"; exit 1; \
	fi

lint-verilator-%: rtl/build_%.f
	@mkdir -p $(OUT)/lint
	@verilator --lint-only -Wall --top-module clm_top $(LINT_WAIVERS) -f $< \
	  > $(OUT)/lint/verilator_$*.log 2>&1 \
	  && echo "$@: ok" \
	  || { grep -E '^%(Warning|Error)' $(OUT)/lint/verilator_$*.log | sort | uniq | head -40; \
	       echo "$@: FAILED, see $(OUT)/lint/verilator_$*.log"; exit 1; }

lint-slang-%: rtl/build_%.f
	@mkdir -p $(OUT)/lint
	@slang --top clm_top -Werror -f $< > $(OUT)/lint/slang_$*.log 2>&1 \
	  && echo "$@: ok" \
	  || { grep -E 'error|warning' $(OUT)/lint/slang_$*.log | head -40; \
	       echo "$@: FAILED, see $(OUT)/lint/slang_$*.log"; exit 1; }

# Synthesis lint of the whole design in every build
elab: $(addprefix elab-,$(BUILDS))

elab-%: rtl/build_%.f
	@mkdir -p $(OUT)/elab
	@$(call elab_cmd,$(MACRO_MODULES),$<) > $(OUT)/elab/$*.log 2>&1 \
	  && echo "$@: ok ($$(grep -c '^Warning' $(OUT)/elab/$*.log) warnings, see $(OUT)/elab/$*.log)" \
	  || { grep -iE 'error|warning' $(OUT)/elab/$*.log | head -40; \
	       echo "$@: FAILED, see $(OUT)/elab/$*.log"; exit 1; }

# Simulation in both simulators, from dv/tests.txt
test:
	@$(RUN_TESTS) --sims '$(SIMS)' --out $(OUT)/test

# Every test in every build and simulator at the seeds of its regression
# column, outside CI. The testbench builds are shared by the seeds.
regress:
	@$(RUN_TESTS) --sims '$(SIMS)' --regress --out $(OUT)/regress

# Self-checks of the reference models against cases worked out by hand
model-test:
	@python3 dv/model/test_model.py

# Range bias of the pileup correction with spatial coincidence, from a
# synthetic scene in the reference model on fixed seeds
model-bias:
	@python3 dv/model/spatial_bias.py

# Proofs, each in its own work folder; one that does not end in PASS fails
formal: $(FORMAL_ORDER)
	@test -n "$(SBY_FILES)" || { echo "formal: no proof found in $(FORMAL_ROOT)"; exit 1; }

$(FORMAL_TARGETS): formal-%: $(FORMAL_ROOT)/%.sby
	@work=$(CURDIR)/$(OUT)/formal/$(subst /,_,$*); \
	mkdir -p $(OUT)/formal; \
	( cd $(dir $<) && timeout $(FORMAL_TIMEOUT) sby -f -d $$work $(notdir $<) ) \
	  > $$work.log 2>&1; \
	if [ $$? = 0 ] && grep -q '^PASS' $$work/status 2>/dev/null; then \
	  echo "PASS  $<"; \
	else \
	  echo "FAIL  $< (see $$work.log)"; exit 1; \
	fi

# Planted faults of the proofs, each in a copy of the RTL, after a baseline run
# of every check on the unchanged RTL. Not part of ci, because of its run time.
# The deepest checks took up to 20 minutes on a loaded machine.
FAULT_TIMEOUT ?= 2400
.PHONY: formal-faults
formal-faults:
	@python3 dv/formal/faults/run.py --jobs 2 --timeout $(FAULT_TIMEOUT) \
	  --work $(OUT)/formal_faults

# Planted faults, each in a copy of the tree, against the tests named in its row
mutants:
	@python3 dv/mutants/run.py --jobs $(if $(filter 1 2 3,$(JOBS)),$(JOBS),4) \
	  $(if $(MUTANT_UNITS),--units '$(MUTANT_UNITS)')

# Line and branch coverage of the top-level tests, default build, and the
# cover points of dv/cover. A figure under the floor or a missed cover point
# fails the target.
coverage:
	@rm -rf $(OUT)/coverage
	@status=0; \
	python3 dv/run_tests.py --jobs $(JOBS) --build-cores $(BUILD_CORES) \
	  --seed $(SEED) --timeout $(TIMEOUT) \
	  --list $(TEST_LIST) --known $(KNOWN_LIST) --dirs '$(COVER_DIRS)' \
	  $(if $(TESTS),--tests '$(TESTS)') $(if $(CI_FORM),--ci-form) \
	  --builds default --sims coverage --out $(OUT)/coverage \
	  || { echo "coverage: some runs failed, and the figures include them"; status=1; }; \
	$(call cover_report,$(OUT)/coverage,$(OUT)/coverage) || status=1; \
	exit $$status

# cover_report: coverage.dat files found under $(1), report written to $(2).
# A figure below the floor or a missed cover point fails, and the missed
# lines and cover points are still listed.
cover_report = { \
	cover_status=0; \
	data=$$(find $(1) -name coverage.dat); \
	if [ -z "$$data" ]; then \
	  echo "coverage: no coverage.dat under $(1)"; cover_status=1; \
	else \
	  verilator_coverage --write-info $(2)/merged.info $$data || cover_status=1; \
	  awk -F'[:,]' -v least=$(COVER_MIN) \
	    '/^SF:/ { rtl = ($$2 ~ /(^|\/)rtl\//) } \
	     rtl && /^DA:/ { lines++; if ($$3 > 0) lines_hit++ } \
	     rtl && /^BRDA:/ { branches++; if ($$5 != "-" && $$5 > 0) branches_hit++ } \
	     END { if (!lines || !branches) { print "coverage: no RTL line or branch recorded"; exit 1 } \
	           line_pct = 100 * lines_hit / lines; branch_pct = 100 * branches_hit / branches; \
	           printf "line coverage %.1f%% (%d of %d)\n", line_pct, lines_hit, lines; \
	           printf "branch coverage %.1f%% (%d of %d)\n", branch_pct, branches_hit, branches; \
	           if (line_pct < least || branch_pct < least) { printf "coverage: below %d%%\n", least; exit 1 } }' \
	    $(2)/merged.info || cover_status=1; \
	  awk -F'[:,]' \
	    '/^SF:/ { file = $$2; rtl = (file ~ /(^|\/)rtl\//) } \
	     rtl && /^DA:/ && $$3 == 0 { print file ":" $$2 ": line not run" } \
	     rtl && /^BRDA:/ && ($$5 == "-" || $$5 == 0) { print file ":" $$2 ": branch " $$4 " not taken" }' \
	    $(2)/merged.info > $(2)/missed.txt || cover_status=1; \
	  echo "missed RTL lines and branches are listed in $(2)/missed.txt"; \
	  python3 dv/cover/cover_report.py $$data > $(2)/cover_points.txt || cover_status=1; \
	  cat $(2)/cover_points.txt; \
	  grep -q '^cover points hit [0-9]* of [0-9]*, missed 0$$' $(2)/cover_points.txt \
	    || { echo "coverage: a cover point was missed or none was counted"; cover_status=1; }; \
	fi; \
	test $$cover_status = 0; }

clean:
	rm -rf $(OUT)
