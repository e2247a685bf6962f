# Tool command lines

# Simulator, with {fields} that the test runner fills in
SIM              := poppy sim
SIM_FLAGS        := --timescale 1ns/1ps --threads 1
SIM_FILELIST     := -F {file}
SIM_DEFINE       := -D {define}
SIM_TOP          := --top {top}
SIM_SEED         := --seed {seed}
SIM_RANDOM_STATE := --two-state=random:{seed} --two-state-module {module}
SIM_FAIL_REGEX   := ^(ERROR|FATAL|%Error|%Fatal)
SIM_VERSION      := poppy --version

# Elaboration alone, for the mutation run's build check
export SIM_ELAB  := poppy elab

# Elaboration check
ELAB             := gatesyn lint
ELAB_FLAGS       := --rules chip --no-latches
ELAB_MACRO_FLAGS  = $(addprefix --ours ,$(SRAM_MODELS)) $(addprefix --blackbox ,$(SRAM_MACROS))
ELAB_CMD          = $(ELAB) $(ELAB_FLAGS) $(ELAB_MACRO_FLAGS) --top $(1) -F $(2)

# Synthesis
SYNTH            := gatesyn
SYNTH_SCRIPT     := tools/synth.tcl
SYNTH_THREADS    ?= $(JOBS)
SYNTH_CMD         = $(SYNTH) --run-record $(SYNTH_DIR)/run.json $(SYNTH_SCRIPT)
SYNTH_UNITS_CMD   = $(SYNTH) --run-record $(SYNTH_UNITS_DIR)/run.json $(SYNTH_SCRIPT)
SYNTH_VERSION    := gatesyn --version
SYNTH_SUMMARY_CMD = $(PYTHON) tools/synth_summary.py --dir $(SYNTH_DIR) --units-dir $(SYNTH_UNITS_DIR) \
                    --top $(TOP) --lib '$(SYNTH_LIBS)' --units '$(SYNTH_UNITS)' --out $(SYNTH_SUMMARY)

# Router
PNR_EXE           = $(shell command -v laypnr)
PNR_FLOW          = $(MAKE) -f $(FLOW_HOME)/Makefile OPENROAD_EXE=$(PNR_EXE)
PNR_VERSION      := laypnr --version

# Equivalence check
EQUIV_HOOK       := tools/equiv.sh
EQUIV_VERSION    := eqcheck --version

# Verilator lint and coverage
VERILATOR        ?= verilator
VERILATOR_COV    ?= verilator_coverage
VLT_LINT_FLAGS   := --lint-only -Wall --quiet-stats --timescale 1ns/1ps

# Share the Verilator runtime, which every coverage build compiles alike, through
# the compiler cache where it is installed. Depend mode keeps a miss from running
# the preprocessor a second time.
CCACHE           := $(shell command -v ccache 2>/dev/null)
export CCACHE_DIR    = $(abspath $(BUILD))/coverage/ccache
export CCACHE_DEPEND = 1

# Compile every generated file on its own. By default Verilator joins them into
# one file per job, and the one that holds the testbench environment then
# compiles for minutes after the others are done.
VLT_BUILD        := $(VERILATOR) --binary --timing --assert --coverage-line --coverage-user \
                    --x-assign unique --x-initial unique --timescale 1ns/1ps -Wno-fatal -Wno-lint \
                    -Wno-style -j {jobs} --output-groups 0 --top-module {top} -Mdir {dir} \
                    -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OBJCACHE=$(CCACHE)
# A bench whose build outweighs its tests compiles the model's fast code at -Og
VLT_LIGHT_BUILD  := -MAKEFLAGS OPT_FAST=-Og
VLT_FILELIST     := -F {file}
VLT_DEFINE       := -D{define}
VLT_BINARY       := {dir}/V{top}
VLT_RUN_FLAGS    := +verilator+seed+{seed} +verilator+coverage+file+{coverage}
VLT_RANDOM_STATE := +verilator+rand+reset+2

# slang
SLANG            ?= slang
SLANG_FLAGS      := -Wextra -Werror --quiet

# Verible
VERIBLE_FORMAT   ?= verible-verilog-format
VERIBLE_FLAGS    := --flagfile=.verible-format --failsafe_success=false

# Formal
SBY              ?= sby

# Gate-level simulation, without timing, so the SRAM models take their
# functional view
GATESIM_FLAGS    := -nospecify -D FUNCTIONAL
