# TOOL COMMANDS
VERILATOR ?= verilator
VERILATOR_COVERAGE ?= verilator_coverage
SIM_VERILATE ?= poppy verilate
SIM_FOUR_STATE ?= poppy sim
SLANG ?= slang
SYNTH_LINT ?= gatesyn lint
PYTHON ?= python3

# Bound checkers sample resets in disable iff, which Verilator counts as a
# synchronous use of an asynchronous reset
WAIVERS = -Wno-SYNCASYNCNET

# A unit bench reads the whole package for one unit, so most package parameters
# go unused there, and plain Verilator stops on the warning
UNIT_WAIVERS = -Wno-UNUSEDPARAM

# Options shared by the simulator and plain Verilator builds
VERILATE_FLAGS = --cc --exe --build --build-jobs $(JOBS) -Wall --assert \
  --x-initial unique --x-assign unique $(WAIVERS) $(OPT_FLAGS)
OPT_FLAGS = -CFLAGS -O2

# Plain Verilator builds compile every output file on its own, with functions split,
# the evaluation code at -O1 and the setup code, which holds the coverage points, at -O0.
# At -O2 its two grouped files took over half an hour.
PLAIN_OPT_FLAGS = --output-groups 0 --output-split-cfuncs 3000 \
  -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0
RUN_FLAGS = +verilator+rand+reset+2

# COMPILER CACHE
# Both simulators' generated makefiles put OBJCACHE before the compiler. The harness
# objects that do not read the build's parameters, the Verilator run-time files and every
# object of the mutant baselines are the same in many builds. The cache is found through the
# environment, so the copies of dv/mutants share it, and paths below the root are hashed
# relative to it. The precompiled headers of plain Verilator need the pch sloppiness.
CCACHE ?= $(shell command -v ccache)
ifneq ($(CCACHE),)
export OBJCACHE ?= $(CCACHE)
export CCACHE_DIR ?= $(CURDIR)/build/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
export CCACHE_NOHASHDIR ?= true
export CCACHE_SLOPPINESS ?= pch_defines,time_macros,include_file_mtime,include_file_ctime
endif

LINT_CMD = $(VERILATOR) --lint-only -Wall --assert $(WAIVERS)
SLANG_CMD = $(SLANG) --quiet
FLOW_HOME ?= /opt/orfs/flow
ASAP7_SEQ_CELLS = $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_SEQ_RVT_TT_220101.v
ELAB_CMD = $(SYNTH_LINT) --rules chip --no-latches --blackbox dky_clock_gate \
  --ours $(ASAP7_SEQ_CELLS) \
  --ours rtl/wrappers/macros/fakeram7_256x32.sv \
  --ours rtl/wrappers/macros/fakeram7_2048x39.sv
# The concurrent assertions run in the simulator of make test. Left out of the coverage build,
# its runs take less than half the time, with the same line, branch and cover-point counts of the
# RTL (checked on three runs of the minimum build, which differed only in lines of the checkers).
COVERAGE_FLAGS = --coverage-line --coverage-user --coverage-underscore --no-assert

# Equivalence of a mutant: its unit synthesized, then checked against the unmodified unit and
# against itself, with the synthesis libraries
MUTANT_PROVE = tools/mutant_proof.sh
MUTANT_PROOF_LIBS = $(addprefix $(SYNTH_LIB_DIR)/asap7sc7p5t_,$(SYNTH_CORNER_LIBS))

# TOOLS ON THE MACHINE
# The simulators, synthesis, the equivalence checker and the proof tools come with the machine
# rather than from a package, so CI checks for each one before it starts.
CI_TOOLS = $(VERILATOR) $(VERILATOR_COVERAGE) poppy $(SLANG) gatesyn eqcheck sby yosys \
  yosys-abc yices-smt2 bitwuzla ccache g++ $(PYTHON)
.PHONY: tools-check
tools-check:
	@missing=0; \
	for tool in $(CI_TOOLS); do \
	  if path=$$(command -v $$tool); then echo "found $$tool: $$path"; \
	  else echo "missing $$tool"; missing=1; fi; \
	done; \
	exit $$missing
