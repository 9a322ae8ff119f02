# Tool commands for the project's make targets and test runner.
# Everything that names a particular tool, or holds its options, lives here.

# Lint on a build: $(call LINT_VERILATOR_CMD,FILELIST,TOP,PARAMETERS)
LINT_VERILATOR_CMD = verilator --lint-only -Wall --timing dv/lint/verilator.vlt -f $(1) --top-module $(2) $(3)
LINT_SLANG_CMD = slang --quiet -Werror -f dv/lint/slang.f -f $(1) --top $(2) $(3)

# Synthesis front end: no latches, loops, undriven or multiply driven nets
ELAB_CMD = gatesyn lint --top $(2) --rules chip --no-latches -f $(1) $(3)

# Protocol models: $(call MODEL_GEN_CMD,MODEL,C_FILE) and so on
MODEL_GEN_CMD = rumur --output $(2) $(1)
MODEL_CC_CMD = gcc -std=gnu11 -O2 -mcx16 -o $(2) $(1) -lpthread
MODEL_TIMEOUT = 300

# Test runs. The runner fills the fields in braces: {filelist} {top} {seed}
# {dir} (the test's own folder), {build_dir} (the build folder shared by every
# test with the same build command), {compile_args} (+define+, +incdir+, -G),
# {run_args} (plusargs) and the random start state fragments.
SIM ?= main

# Main simulator: compiles and runs in one step, four-state. Its compile cache keeps one image per
# file list, top and compile options in the build folder, and compiles again whenever a source or
# include file has changed, so the tests of one testbench compile it once.
TEST_main_BUILD_CMD =
TEST_main_CACHE = $(abspath $(BUILD))/sim-cache
TEST_main_RUN_CMD = poppy sim --timescale 1ns/1ps --cache $(TEST_main_CACHE) -f {filelist} --top {top} \
  --seed {seed} {random_init_compile} {compile_args} {run_args}
TEST_main_RANDOM_INIT_COMPILE = --two-state=random:{seed} --two-state-module {module}
TEST_main_RANDOM_INIT_RUN =
TEST_main_PLAIN_INIT_RUN =
# Second line of a run's log when the simulator has started it again (README.rst)
TEST_main_RESTART_NOTE = poppy: note: starting anew
TEST_main_QUICK_BUILD =

# Verilator: the same testbenches as a binary, also used for line and branch coverage
VERILATOR_EXTRA ?=
# Every build compiles the same Verilator run-time library with the same flags, about 20 s of
# processor time at -O0, so the C++ compiles go through ccache with its store in the build folder
VERILATOR_CCACHE = $(abspath $(BUILD))/ccache
TEST_verilator_BUILD_CMD = env CCACHE_DIR=$(VERILATOR_CCACHE) CCACHE_DEPEND=1 \
  verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --timescale 1ns/1ps -j $(TEST_BUILD_JOBS) -Mdir {build_dir} -o sim -f {filelist} --top-module {top} \
  {random_init_compile} {compile_args} -MAKEFLAGS OBJCACHE=ccache $(VERILATOR_EXTRA)
TEST_verilator_RUN_CMD = {build_dir}/sim +verilator+seed+{seed} \
  +verilator+coverage+file+{dir}/coverage.dat {random_init_run} {run_args}
TEST_verilator_RANDOM_INIT_COMPILE = --x-initial unique --x-assign unique
TEST_verilator_RANDOM_INIT_RUN = +verilator+rand+reset+2
TEST_verilator_PLAIN_INIT_RUN = +verilator+rand+reset+0
# Builds of unit tests, which run for seconds: the C++ compiled without optimization
TEST_verilator_QUICK_BUILD = -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O0
# The back-to-back build compiles on every core, because its tests wait for it. Verilator would
# otherwise join its C++ into one file per build job, which leaves the other cores idle.
TEST_verilator_CASE_BUILD = --output-groups 0 --build-jobs $(shell nproc)
