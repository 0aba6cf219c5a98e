# Commands of the team's tools, kept here so the rest of the flow names none

# Simulator
# Every run starts from a random state over the whole testbench, drawn
# from the test seed. The compile step only parses and elaborates, so a
# build error is caught once per testbench and build.
# The simulator starts several threads by default, which cost more CPU
# time than they save on these testbenches, and the test runner counts
# one core a run. Each run is held to one simulation and one build thread.
SIM_CMD := poppy sim
SIM_OPTS := --timescale 1ns/1ps --threads 1 --build-threads 1
# A fault that fails a bound assertion on every cycle is stopped at its
# tenth error, so that its log stays small
SIM_RUN_OPTS := --stop-after-errors 10
# poppy compiles a DPI source given as a file in every run, so the build
# step compiles it once into a shared library, which each run loads. That
# cut the top-level testbench's start from 3.0 to 2.8 CPU-s. The --cache
# folder was left out, because poppy wrote nothing there.
SIM_DPI_LIB = $$(test -z '{dpi}' || echo '-sv_lib {obj}/dpi')
export CLM_SIM_sim_COMPILE := { test -z '{dpi}' || cc -w -O1 -shared -fPIC \
  -o {obj}/dpi.so {dpi}; } && $(SIM_CMD) --lint-only $(SIM_OPTS) {files} --top {top} {dpi}
export CLM_SIM_sim_RUN := $(SIM_CMD) $(SIM_OPTS) $(SIM_RUN_OPTS) {files} --top {top} \
  $(SIM_DPI_LIB) --seed {seed} --two-state=random:{seed} --two-state-module {top} {plusargs}

# Synthesis lint
# The macro models are black boxes here. A missing module, a latch, a
# combinational loop, an undriven or a multiply driven net is refused.
ELAB_CMD := gatesyn lint
ELAB_OPTS := --top clm_top --rules chip --no-latches
elab_cmd = $(ELAB_CMD) $(ELAB_OPTS) $(addprefix --blackbox ,$(1)) -f $(2)

# Versions, for tools/README.rst
tool-versions:
	@poppy --version
	@gatesyn --version
	@laypnr -version
	@eqcheck --version

.PHONY: tool-versions
