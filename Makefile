# Ambert-QEC build and test

SHELL       := bash
.SHELLFLAGS := -o pipefail -c

ROOT   := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
empty  :=
space  := $(empty) $(empty)
comma  := ,
BUILD  ?= build
JOBS   ?= $(shell nproc 2>/dev/null || echo 2)
COMPILE_JOBS ?= $(JOBS)
PYTHON ?= python3

include $(ROOT)/tools/tools.mk

# Design
TOP             ?= amb_qec
TOP_FILELIST    ?= rtl/$(TOP).f
COMMON_FILELIST := rtl/amb_common.f
LINT_WAIVERS    := rtl/lint_waivers.vlt

# Check the whole design once it has a top, else each shared module alone
ifneq ($(wildcard $(TOP_FILELIST)),)
DESIGN_BUILDS ?= $(TOP):$(TOP_FILELIST)
else ifneq ($(wildcard $(COMMON_FILELIST)),)
COMMON_SOURCES := $(filter %.sv,$(shell sed -e 's://.*::' -e 's:#.*::' $(COMMON_FILELIST)))
DESIGN_BUILDS  ?= $(foreach module,$(filter-out %_pkg,$(basename $(notdir $(COMMON_SOURCES)))),$(module):$(COMMON_FILELIST))
endif

# Process kit
SG13G2         = $(PDK_ROOT)/ihp-sg13g2/libs.ref
STDCELL_DIR    = $(SG13G2)/sg13g2_stdcell
SRAM_DIR       = $(SG13G2)/sg13g2_sram
SLOW_CORNER   := slow_1p08V_125C
SRAM_MODELS    = $(if $(PDK_ROOT),$(wildcard $(SRAM_DIR)/verilog/*.v))
SRAM_MACROS    = $(basename $(notdir $(filter $(SRAM_DIR)/verilog/RM_IHPSG13_%,$(filter-out %behavioral%,$(SRAM_MODELS)))))
SRAM_USED      = $(sort $(shell grep -ohE 'RM_IHPSG13_[0-9A-Za-z_]+' rtl/*.sv 2>/dev/null))
TECH_LEF       = $(STDCELL_DIR)/lef/sg13g2_tech.lef
CELL_LEFS      = $(STDCELL_DIR)/lef/sg13g2_stdcell.lef $(foreach macro,$(SRAM_USED),$(SRAM_DIR)/lef/$(macro).lef)
SYNTH_LIBS     = $(STDCELL_DIR)/lib/sg13g2_stdcell_$(SLOW_CORNER).lib \
                 $(foreach macro,$(SRAM_USED),$(SRAM_DIR)/lib/$(macro)_$(SLOW_CORNER).lib)

# Tests
TEST_ROOTS     ?= dv
KNOWN_FAILURES ?= dv/known_failures.txt
MODEL_TESTS    ?= dv/model/tests
TESTS          ?=
RANDOM_STATE   ?=
COV_MIN        ?= 90
COVER_POINTS   ?= lost_round_in_buffer stuck_ancilla boundary_cluster stall_with_ff_pending \
                  reset_beside_decoding marks_applied marks_overflow
RUNNER_ALL      = $(PYTHON) dv/run_tests.py --build $(BUILD) -j $(JOBS) --compile-jobs $(COMPILE_JOBS) \
                  --known-failures $(KNOWN_FAILURES) --model-tests $(MODEL_TESTS) \
                  $(if $(RANDOM_STATE),--random-state $(RANDOM_STATE))
RUNNER          = $(RUNNER_ALL) $(if $(TESTS),--filter '$(TESTS)')
FIGURE_TESTS    = $(shell $(PYTHON) dv/figures.py --list)
VLT_COVERAGE_WAIVERS := $(ROOT)/dv/coverage_waivers.vlt

export SIM SIM_FLAGS SIM_FILELIST SIM_DEFINE SIM_TOP SIM_SEED SIM_RANDOM_STATE SIM_FAIL_REGEX
export VLT_BUILD VLT_LIGHT_BUILD VLT_FILELIST VLT_DEFINE VLT_BINARY VLT_RUN_FLAGS VLT_RANDOM_STATE \
       VLT_COVERAGE_WAIVERS

# Implementation
SYNTH_DIR       = $(BUILD)/synth
SYNTH_SDC      ?= syn/$(TOP).sdc
PNR_CONFIG     ?= syn/config.mk
PNR_SDC        ?= syn/amb_qec.sdc
PNR_CHECK      ?= syn/check_layout.py
PNR_ABSTRACT_CHECK ?= syn/check_abstract.tcl
PNR_BLOCK_ABSTRACT ?= syn/block_abstract.py
PNR_DIR         = $(BUILD)/pnr
PNR_UNITS      ?= amb_ingest amb_detect amb_synq amb_window amb_graph amb_grow amb_root amb_peel \
                  amb_mark amb_frame amb_monitor amb_regs amb_apb_bridge amb_calib
PNR_BLOCKS     ?= amb_decoder amb_decoder_z amb_qec
PNR_JOBS       ?= 2
PNR_CORES      ?= 4
PNR_EQUIV_WALL ?= 3600
PNR_ABSTRACTS  ?= amb_decoder amb_decoder_z
PNR_SYNTH      ?= yes
PNR_TIME       ?= /usr/bin/time -f '%e %M'
PNR_PERIODS    ?= core_clk=12.5 apb_clk=40
EQUIV_CLOCKS   ?= i_clk i_pclk
NETLIST         = $(SYNTH_DIR)/$(TOP).v
SYNTH_SUMMARY   = $(SYNTH_DIR)/summary.txt
SYNTH_UNITS_DIR = $(SYNTH_DIR)/units
SYNTH_UNITS    ?= u_ingest u_detect_x u_detect_z u_synq u_window \
                  u_decoder_x u_decoder_x.u_graph u_decoder_x.u_grow u_decoder_x.u_root u_decoder_x.u_peel \
                  u_decoder_z u_decoder_z.u_graph u_decoder_z.u_grow u_decoder_z.u_root u_decoder_z.u_peel \
                  u_calib u_frame u_monitor u_regs u_apb_bridge
RTL_SOURCES     = $(addprefix $(dir $(TOP_FILELIST)),$(filter %.sv,$(shell sed -e 's://.*::' $(TOP_FILELIST) 2>/dev/null)))

# Gate-level simulation
GATESIM_DIR     = $(BUILD)/gatesim
# A clean run and the start from unknown state with correlation off, then three
# correlated runs that apply marks
GATESIM_TESTS  ?= top.clean_d3_z top.reset_from_x top.corr_random_d3 top.corr_boundary top.corr_same_node
GATESIM_JOBS   ?= 2
GATESIM_TIMEOUT ?= 14400
CELL_MODELS     = $(STDCELL_DIR)/verilog/sg13g2_stdcell.v $(STDCELL_DIR)/verilog/sg13g2_udp.v
SRAM_GATE_MODELS = $(foreach macro,$(SRAM_USED),$(SRAM_DIR)/verilog/$(macro).v) \
                   $(SRAM_DIR)/verilog/RM_IHPSG13_1P_core_behavioral_bm_bist.v \
                   $(SRAM_DIR)/verilog/RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v
MUTANTS_SCRIPT ?= mutants/run_mutants.py
MUTANTS_TABLE  ?= mutants/table.tsv
MUTANTS_ROWS   ?=
FORMAL_DIR     ?= formal
FORMAL_OPEN    ?= $(FORMAL_DIR)/open_proofs.txt
# Stop a job with a time limit this long after the limit
# Under load SymbiYosys has stayed in its loop after every task had ended at
# its time limit, with each task's status written, so make formal stops it
# and reads the statuses. A task without a status still fails the job.
FORMAL_EXIT_WAIT ?= 120

SV_FILES = $(shell find rtl dv \( -name '*.sv' -o -name '*.svh' \) -not -path 'dv/tests/fixtures/*' 2>/dev/null | sort)

.PHONY: help lint test list-tests figures elab coverage coverage-report ci-test formal mutants check-kit \
        synth gatesim equiv pnr pnr-check pnr-check-test format format-fix versions clean

help:
	@echo "make lint        Verilator and slang lint of each design build"
	@echo "make test        every registered test (TESTS=glob, RANDOM_STATE=seed, TEST_ROOTS=dirs)"
	@echo "make figures     the performance tests in full, then the table of their figures"
	@echo "make elab        synthesis read of the design: no latch, loop, undriven or multiply driven net"
	@echo "make coverage    Verilator line and branch coverage of the Verilator-capable tests, and"
	@echo "                 the cover points, also from the tests that count them in the simulator"
	@echo "make ci-test     every test once, the Verilator-capable ones in the coverage build, with"
	@echo "                 the CI forms of the long performance tests, then the coverage report"
	@echo "make formal      every formal/*.sby and formal/*/*.sby job"
	@echo "make mutants     mutation run"
	@echo "make synth       synthesis of the full design at the slow corner"
	@echo "make gatesim     top-level test and reset from unknown state on the synthesized netlist"
	@echo "make equiv       equivalence of the synthesized netlist against the RTL"
	@echo "make pnr         synthesis, place and route, checks and equivalence of each unit (PNR_UNITS=...),"
	@echo "                 then of the decoder and the instance (PNR_BLOCKS=...)"
	@echo "make pnr-check   the layout figures again from the reports"
	@echo "make pnr-check-test  the layout check's own cases, on made-up reports"
	@echo "make pnr-abstract-NAME  abstract and timing models of a routed block (PNR_ABSTRACTS get them in make pnr)"
	@echo "make pnr-equiv-NAME     the equivalence check of a routed unit or block again"
	@echo "make format      Verible format check (format-fix rewrites the files)"
	@echo "make versions    versions of the tools"
	@echo "make clean       remove $(BUILD)/"

# Lint

lint:
	@test -n "$(DESIGN_BUILDS)" || { echo "lint: no design file list ($(TOP_FILELIST) or $(COMMON_FILELIST))"; exit 1; }
	@status=0; \
	for build in $(DESIGN_BUILDS); do \
	  top=$${build%%:*}; list=$${build#*:}; \
	  echo "lint: verilator $$top"; \
	  $(VERILATOR) $(VLT_LINT_FLAGS) --top-module $$top $(LINT_WAIVERS) -F $$list || status=1; \
	  echo "lint: slang $$top"; \
	  $(SLANG) $(SLANG_FLAGS) --top $$top -F $$list || status=1; \
	done; \
	if [ $$status -ne 0 ]; then echo "lint: FAIL"; exit 1; fi; \
	echo "lint: PASS on $(words $(DESIGN_BUILDS)) design builds"

# Tests

test:
	$(RUNNER) --summary $(BUILD)/tests/summary.txt $(TEST_ROOTS)

list-tests:
	@$(RUNNER) --list $(TEST_ROOTS)

# Run the performance tests in their full form, then tabulate their figures
figures:
	@test -n "$(FIGURE_TESTS)" || { echo "figures: dv/figures.py names no test"; exit 1; }
	@status=0; \
	$(RUNNER_ALL) --filter '$(FIGURE_TESTS)' $(TEST_ROOTS) || status=1; \
	$(PYTHON) dv/figures.py --build $(BUILD) --out $(BUILD)/figures.txt || status=1; \
	exit $$status

# Elaboration

elab:
	@test -n "$(DESIGN_BUILDS)" || { echo "elab: no design file list ($(TOP_FILELIST) or $(COMMON_FILELIST))"; exit 1; }
	@status=0; \
	for build in $(DESIGN_BUILDS); do \
	  top=$${build%%:*}; list=$${build#*:}; \
	  echo "elab: $$top"; \
	  $(call ELAB_CMD,$$top,$$list) || status=1; \
	done; \
	if [ $$status -ne 0 ]; then echo "elab: FAIL"; exit 1; fi; \
	echo "elab: PASS on $(words $(DESIGN_BUILDS)) design builds"

# Coverage

# Merge the coverage data, then judge each unit, then add up the cover points of the
# coverage builds and of the tests that count them in the simulator. It continues the
# shell line of a recipe, in which status is 1 if the tests that made the data failed.
define COVERAGE_REPORT
ls $(BUILD)/coverage/dat/*.dat > /dev/null 2>&1 || { echo "coverage: no coverage data"; exit 1; }; \
$(VERILATOR_COV) --write $(BUILD)/coverage/merged.dat $(BUILD)/coverage/dat/*.dat || exit 1; \
$(VERILATOR_COV) --write-info $(BUILD)/coverage/coverage.info $(BUILD)/coverage/merged.dat || exit 1; \
$(VERILATOR_COV) --annotate $(BUILD)/coverage/annotated --annotate-min 1 \
  $(BUILD)/coverage/merged.dat > $(BUILD)/coverage/annotate.log || exit 1; \
awk -F "'" -v root=$(ROOT)/ -v min=$(COV_MIN) \
  '/^C / { file = ""; type = ""; name = ""; line = ""; column = ""; \
    fields = split($$2, pairs, "\001"); \
    for (i = 2; i <= fields; i++) { split(pairs[i], pair, "\002"); \
      if (pair[1] == "f") file = pair[2]; else if (pair[1] == "t") type = pair[2]; \
      else if (pair[1] == "o") name = pair[2]; else if (pair[1] == "l") line = pair[2]; \
      else if (pair[1] == "n") column = pair[2] } \
    if (index(file, root) == 1) file = substr(file, length(root) + 1); \
    if (file !~ /^rtl\// || (type != "line" && type != "branch")) next; \
    key = file ":" line ":" column ":" type ":" name; kind[key] = type; \
    unit = file; sub("^rtl/", "", unit); sub("\\.sv$$", "", unit); owner[key] = unit; units[unit] = 1; \
    if ($$3 + 0 > 0) hit[key] = 1; else if (!(key in hit)) hit[key] = 0 } \
  function figure(unit, type) { \
    return total[unit, type] ? sprintf("%5.1f%% %5d/%-5d", 100 * covered[unit, type] / total[unit, type], \
      covered[unit, type], total[unit, type]) : "    no points    " } \
  END { for (key in kind) { total[owner[key], kind[key]]++; covered[owner[key], kind[key]] += hit[key]; \
      total["", kind[key]]++; covered["", kind[key]] += hit[key] } \
    printf "coverage: %-20s %-19s %s\n", "unit", "line", "branch"; \
    count = 0; for (u in units) { k = ++count; \
      while (k > 1 && sorted[k - 1] > u) { sorted[k] = sorted[k - 1]; k-- } sorted[k] = u } \
    for (k = 1; k <= count; k++) { u = sorted[k]; low = ""; \
      for (t = 1; t <= 2; t++) { type = t == 1 ? "line" : "branch"; \
        if (total[u, type] && covered[u, type] < min / 100 * total[u, type]) low = "  below " min "%" } \
      printf "coverage: %-20s %s  %s%s\n", u, figure(u, "line"), figure(u, "branch"), low } \
    printf "coverage: %-20s %s  %s\n", "rtl/ overall", figure("", "line"), figure("", "branch"); \
    fail = 0; \
    for (t = 1; t <= 2; t++) { type = t == 1 ? "line" : "branch"; \
      if (!total["", type]) { print "coverage: no " type " points in rtl/"; fail = 1 } \
      else if (covered["", type] < min / 100 * total["", type]) { \
        printf "coverage: %s coverage is below %d%%\n", type, min; fail = 1 } } \
    exit fail }' $(BUILD)/coverage/merged.dat | tee $(BUILD)/coverage/summary.txt || status=1; \
$(PYTHON) dv/cover_report.py --build $(BUILD) --points "$(COVER_POINTS)" \
  | tee -a $(BUILD)/coverage/summary.txt || status=1; \
echo "coverage: annotated sources in $(BUILD)/coverage/annotated/"; \
if [ $$status -ne 0 ]; then echo "coverage: FAIL"; exit 1; fi; \
echo "coverage: PASS"
endef

coverage:
	@rm -rf $(BUILD)/coverage/dat $(BUILD)/coverage/annotated $(BUILD)/coverage/cover_sources.txt
	@status=0; $(RUNNER) --coverage $(TEST_ROOTS) || status=1; \
	$(COVERAGE_REPORT)

# Run every test once for CI. The Verilator-capable tests run only in their coverage build,
# the others in the simulator, and the long performance tests in their CI form.
ci-test:
	@rm -rf $(BUILD)/coverage/dat $(BUILD)/coverage/annotated $(BUILD)/coverage/cover_sources.txt
	@tests=0; $(RUNNER) --ci --summary $(BUILD)/tests/summary.txt $(TEST_ROOTS) || tests=1; \
	status=0; ( $(COVERAGE_REPORT) ) || tests=1; \
	exit $$tests

# Formal

formal:
	@jobs="$(wildcard $(FORMAL_DIR)/*.sby $(FORMAL_DIR)/*/*.sby)"; \
	test -n "$$jobs" || { echo "formal: no job in $(FORMAL_DIR)/"; exit 1; }; \
	mkdir -p $(BUILD)/formal; status=0; \
	for job in $$jobs; do \
	  name=$$(basename $$job .sby); log=$(BUILD)/formal/$$name.log; \
	  open=$$(awk -v n=$$name '$$1 == n { $$1 = ""; sub(/^ +/, ""); print }' $(FORMAL_OPEN) 2>/dev/null); \
	  echo "formal: $$name"; \
	  rm -rf $(BUILD)/formal/$$name $(BUILD)/formal/$${name}_*; \
	  limit=$$(awk '$$1 == "timeout" { print $$2; exit }' $$job); \
	  wall=$${limit:+timeout -k 10 $$((limit + $(FORMAL_EXIT_WAIT)))}; \
	  code=0; (cd $$(dirname $$job) && $$wall $(SBY) -f --prefix $(abspath $(BUILD))/formal/$$name $$name.sby) \
	    > $$log 2>&1 || code=$$?; \
	  stuck=""; if [ -n "$$wall" ] && { [ $$code -eq 124 ] || [ $$code -eq 137 ]; }; then stuck=yes; fi; \
	  tasks=0; undecided=0; bad=""; \
	  for config in $(BUILD)/formal/$$name/config.sby $(BUILD)/formal/$${name}_*/config.sby; do \
	    [ -f $$config ] || continue; task=$$(basename $$(dirname $$config)); tasks=$$((tasks + 1)); \
	    result=$$(cut -d ' ' -f 1 $$(dirname $$config)/status 2>/dev/null); \
	    if [ "$$result" != FAIL ] && awk '/summary: counterexample trace|Assert failed in/ && !/induction/ \
	      { found = 1 } END { exit !found }' $$(dirname $$config)/logfile.txt 2>/dev/null; then \
	      result="$${result:-no status} after a counterexample"; fi; \
	    mode=$$(awk '$$1 == "mode" { print $$2 }' $$config); \
	    depth=$$(awk '$$1 == "depth" { print $$2 }' $$config); \
	    case $$mode in \
	      prove) scope="unbounded proof" ;; \
	      bmc) scope="bounded proof to depth $${depth:-20}" ;; \
	      cover) scope="cover reached within depth $${depth:-20}" ;; \
	      *) scope="mode $$mode" ;; \
	    esac; \
	    echo "formal:   $$task: $$scope, $${result:-no status}" | tee -a $$log; \
	    case $$result in \
	      PASS) ;; \
	      UNKNOWN|TIMEOUT) undecided=$$((undecided + 1)) ;; \
	      *) bad="$${bad:+$$bad, }$$task $${result:-without status}" ;; \
	    esac; \
	  done; \
	  if [ $$tasks -eq 0 ]; then bad="no task result"; fi; \
	  if [ -z "$$bad" ] && [ -n "$$stuck" ]; then \
	    echo "formal:   $$name: SymbiYosys had not exited $(FORMAL_EXIT_WAIT) s after its time limit of $$limit s and was stopped, every task had its status" \
	      | tee -a $$log; \
	    code=$$((undecided > 0 ? 8 : 0)); \
	  fi; \
	  if [ -z "$$bad" ] && [ $$((code & ~12)) -ne 0 ]; then bad="exit code $$code"; fi; \
	  if [ -z "$$bad" ] && [ $$undecided -eq 0 ] && [ $$code -ne 0 ]; then bad="exit code $$code"; fi; \
	  if [ -n "$$bad" ]; then \
	    echo "formal: $$name FAIL ($$bad), see $$log"; tail -n 20 $$log; status=1; \
	    if [ -n "$$open" ]; then echo "formal: $$name is listed as open, which excuses only UNKNOWN or TIMEOUT"; fi; \
	  elif [ $$undecided -ne 0 ] && [ -n "$$open" ]; then echo "formal: $$name NOT PROVED, listed as open: $$open"; \
	  elif [ $$undecided -ne 0 ]; then echo "formal: $$name FAIL, undecided, see $$log"; status=1; \
	  elif [ -n "$$open" ]; then echo "formal: $$name PASS, remove it from $(FORMAL_OPEN)"; \
	  else echo "formal: $$name PASS"; fi; \
	done; \
	if [ $$status -ne 0 ]; then echo "formal: FAIL"; exit 1; fi; \
	echo "formal: PASS"

# Mutation

mutants:
	@test -f $(MUTANTS_SCRIPT) || { echo "mutants: $(MUTANTS_SCRIPT) is missing"; exit 1; }
	@test -f $(MUTANTS_TABLE) || { echo "mutants: $(MUTANTS_TABLE) is missing"; exit 1; }
	@if [ -z "$(MUTANTS_ROWS)" ]; then \
	  rows=$$(awk -F '\t' '/^#/ { next } $$1 == "id" { for (i = 1; i <= NF; i++) if ($$i == "ci") column = i; next } \
	    column && $$column == "yes" { count++ } END { print count + 0 }' $(MUTANTS_TABLE)); \
	  echo "mutants: $$rows rows of $(MUTANTS_TABLE) are marked ci=yes"; \
	  if [ $$rows -eq 0 ]; then echo "mutants: FAIL, no row is marked for CI, so nothing was run"; exit 1; fi; \
	fi
	MUTANTS_BUILD=$(or $(MUTANTS_BUILD),$(BUILD)/mutants) JOBS=$(JOBS) $(PYTHON) $(MUTANTS_SCRIPT)

# Implementation

check-kit:
	@test -n "$(PDK_ROOT)" -a -d "$(SG13G2)" || { echo "PDK_ROOT must name the folder that holds ihp-sg13g2"; exit 1; }

# Take the netlist and the timing verdict from a flat build, and count the
# units in a second build that keeps the modules as groups of cells
synth: check-kit
	@test -f $(TOP_FILELIST) || { echo "synth: $(TOP_FILELIST) is missing"; exit 1; }
	@test -f $(SYNTH_SDC) || { echo "synth: $(SYNTH_SDC) is missing"; exit 1; }
	@mkdir -p $(SYNTH_DIR)
	@rm -f $(SYNTH_SUMMARY)
	SYNTH_TOP=$(TOP) SYNTH_FILELIST=$(TOP_FILELIST) SYNTH_DIR=$(SYNTH_DIR) SYNTH_THREADS=$(SYNTH_THREADS) \
	SYNTH_LIBS='$(SYNTH_LIBS)' SYNTH_LEF=$(TECH_LEF) SYNTH_CELL_LEFS='$(CELL_LEFS)' SYNTH_SDC=$(SYNTH_SDC) \
	SYNTH_GROUPING=flat $(SYNTH_CMD) 2>&1 | tee $(SYNTH_DIR)/synth.log
	@if [ -n "$(strip $(SYNTH_UNITS))" ]; then \
	  rm -rf $(SYNTH_UNITS_DIR); mkdir -p $(SYNTH_UNITS_DIR); \
	  echo "synth: grouped build for the unit figures, log in $(SYNTH_UNITS_DIR)/synth.log"; \
	  SYNTH_TOP=$(TOP) SYNTH_FILELIST=$(TOP_FILELIST) SYNTH_DIR=$(SYNTH_UNITS_DIR) SYNTH_THREADS=$(SYNTH_THREADS) \
	  SYNTH_LIBS='$(SYNTH_LIBS)' SYNTH_LEF=$(TECH_LEF) SYNTH_CELL_LEFS='$(CELL_LEFS)' SYNTH_SDC=$(SYNTH_SDC) \
	  SYNTH_GROUPING=modules $(SYNTH_UNITS_CMD) > $(SYNTH_UNITS_DIR)/synth.log 2>&1 \
	    || { echo "synth: FAIL, the grouped build failed"; exit 1; }; \
	fi
	@$(SYNTH_SUMMARY_CMD)

# Synthesize again only when the netlist is older than its sources
gatesim: check-kit
	@stale=$$(find $(TOP_FILELIST) $(RTL_SOURCES) $(SYNTH_SDC) $(SYNTH_SCRIPT) -newer $(NETLIST) 2>/dev/null | head -n 1); \
	if [ ! -f $(NETLIST) ] || [ ! -f $(SYNTH_SUMMARY) ] || [ -n "$$stale" ]; then \
	  echo "gatesim: synthesizing, $${stale:+$$stale is newer than the netlist}$${stale:-no netlist or summary}"; \
	  $(MAKE) --no-print-directory synth || { echo "gatesim: FAIL, synthesis failed"; exit 1; }; \
	else \
	  echo "gatesim: reusing $(NETLIST)"; \
	fi
	@mkdir -p $(GATESIM_DIR)
	@status=0; \
	for file in $(NETLIST) $(CELL_MODELS) $(SRAM_GATE_MODELS); do \
	  test -s $$file || { echo "gatesim: $$file is missing"; status=1; }; \
	done; \
	if [ $$status -ne 0 ]; then echo "gatesim: FAIL"; exit 1; fi; \
	{ echo $(abspath $(NETLIST)); for file in $(CELL_MODELS) $(SRAM_GATE_MODELS); do echo "-v $$file"; done; } \
	  > $(GATESIM_DIR)/netlist.f
	@echo "gatesim: $(GATESIM_TESTS) on $(NETLIST) with the kit's cell and SRAM models"
	@rm -f $(GATESIM_DIR)/summary.txt; status=0; start=$$(date +%s); \
	SIM_FLAGS='$(SIM_FLAGS) $(GATESIM_FLAGS)' $(PYTHON) dv/run_tests.py --build $(GATESIM_DIR) \
	  -j $(GATESIM_JOBS) --known-failures /dev/null --timeout $(GATESIM_TIMEOUT) \
	  --replace-filelist $(TOP_FILELIST)=$(GATESIM_DIR)/netlist.f \
	  --filter '$(subst $(space),$(comma),$(strip $(GATESIM_TESTS)))' --summary $(GATESIM_DIR)/summary.txt \
	  dv || status=1; \
	expected="$(words $(GATESIM_TESTS)) passed, 0 failed"; \
	found=$$(cat $(GATESIM_DIR)/summary.txt 2>/dev/null); \
	echo "gatesim: $${found:-no summary} in $$(( $$(date +%s) - start )) s, logs in $(GATESIM_DIR)/tests/"; \
	if [ $$status -ne 0 ] || [ "$$found" != "$$expected" ]; then echo "gatesim: FAIL"; exit 1; fi; \
	echo "gatesim: PASS"

equiv: synth
	$(EQUIV_HOOK) $(TOP) $(TOP_FILELIST) $(SYNTH_DIR)/$(TOP).v $(SYNTH_DIR)/stages $(BUILD)/equiv/synth \
	  $(EQUIV_CLOCKS) -- $(SYNTH_LIBS)

# Layout from one configuration and SDC

# Lay out the units in parallel, then each whole block alone
pnr: check-kit
	@test -f $(PNR_CONFIG) || { echo "pnr: $(PNR_CONFIG) is missing"; exit 1; }
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME must name the OpenROAD flow scripts"; exit 1; }
	@test -n "$(strip $(PNR_UNITS) $(PNR_BLOCKS))" || { echo "pnr: PNR_UNITS and PNR_BLOCKS name nothing"; exit 1; }
	@echo "pnr: $(words $(PNR_UNITS)) units, $(PNR_JOBS) at a time: $(PNR_UNITS)"
	@echo "pnr: $(words $(PNR_BLOCKS)) whole blocks, one at a time: $(PNR_BLOCKS)"
	@status=0; \
	$(if $(strip $(PNR_UNITS)),$(MAKE) --no-print-directory -k -j $(PNR_JOBS) $(addprefix pnr-,$(PNR_UNITS)) || status=1;) \
	$(if $(strip $(PNR_BLOCKS)),$(MAKE) --no-print-directory -k -j 1 $(addprefix pnr-,$(PNR_BLOCKS)) || status=1;) \
	$(MAKE) --no-print-directory pnr-check || status=1; \
	exit $$status

pnr-check:
	@mkdir -p $(PNR_DIR)
	$(PYTHON) $(PNR_CHECK) $(addprefix --period ,$(PNR_PERIODS)) \
	  $(addprefix --abstract ,$(filter $(PNR_ABSTRACTS),$(PNR_UNITS) $(PNR_BLOCKS))) \
	  $(foreach name,$(PNR_UNITS) $(PNR_BLOCKS),$(call pnr_macro_checks,$(name))) \
	  $(foreach name,$(PNR_UNITS) $(PNR_BLOCKS),$(call pnr_folder,$(name))) | tee $(PNR_DIR)/summary.txt

pnr-check-test:
	$(PYTHON) syn/test_check_layout.py

# Place blocks laid out apart into the instance as hard macros
# Each entry names an instance and the cell of its abstract. The cell's own run
# lies in PNR_DIR under the cell's name, or in the folder that
# PNR_FOLDER_<cell> names. Set PNR_MACROS_amb_qec empty to lay the instance out
# flat.
PNR_MACROS_amb_qec ?= u_decoder_x=amb_decoder u_decoder_z=amb_decoder_z
PNR_PLATFORM       := ihp-sg13g2
pnr_folder        = $(or $(PNR_FOLDER_$(1)),$(abspath $(PNR_DIR)/$(1)))
pnr_macro_cells   = $(foreach pair,$(PNR_MACROS_$(1)),$(word 2,$(subst =, ,$(pair))))
pnr_macro_results = $(foreach cell,$(call pnr_macro_cells,$(1)),$(call pnr_folder,$(cell))/results/$(PNR_PLATFORM)/$(cell)/base)
pnr_macro_checks  = $(foreach pair,$(PNR_MACROS_$(1)),\
  --macro $(word 1,$(subst =, ,$(pair)))=$(call pnr_folder,$(word 2,$(subst =, ,$(pair)))))

# Prove the instance from its two resets
# With the decoders as boxes, the check of the routed instance found no
# relation between the registers from any power-up state and asked for the
# reset, so the instance is proved from it, and its verdict says so.
PNR_EQUIV_RESET_amb_qec ?= i_rst_n=0 i_presetn=0
EQUIV_RESET_GIVEN := $(EQUIV_RESET)
pnr-%: export EQUIV_RESET = $(or $(PNR_EQUIV_RESET_$*),$(EQUIV_RESET_GIVEN))

pnr-%: export SYNTH_MACRO_CELLS = $(PNR_MACROS_$*)
pnr-%: export EQUIV_MACRO_CELLS = $(PNR_MACROS_$*)
pnr-%: PNR_SYNTH_LIBS = $(SYNTH_LIBS) $(join $(addsuffix /,$(call pnr_macro_results,$*)),$(addsuffix _slow.lib,$(call pnr_macro_cells,$*)))

# Synthesize, lay out, prove and check one unit or block
pnr-%: SYNTH_DIR = $(PNR_DIR)/$*/synth

# Keep the root table's registers by name, also in the blocks that hold it.
# Synthesis merges and drops enough of them otherwise that the equivalence
# check cannot pair the registers and ends without an answer.
PNR_KEEP_REGISTERS ?= amb_root amb_decoder amb_decoder_z amb_qec
pnr-%: export SYNTH_REGISTERS = $(if $(filter $*,$(PNR_KEEP_REGISTERS)),keep,free)

# Name the units inside each block, for its paths between units
PNR_PARTS_amb_decoder = u_graph u_grow u_root u_peel
PNR_PARTS_amb_decoder_z = $(PNR_PARTS_amb_decoder)
PNR_PARTS_amb_qec     = $(SYNTH_UNITS)
pnr-%: export SIGNOFF_UNITS = $(PNR_PARTS_$*)
pnr-%: export EQUIV_WALL_S = $(PNR_EQUIV_WALL)
pnr-%: export EQUIV_THREADS = $(PNR_CORES)

# Lay out the Z decoder as a block of its own name
# The instance holds the two decoders as two hard macros, so the Z type needs a
# module name apart from the X type's amb_decoder. Its netlist is amb_decoder
# with the Z parameter, renamed, and it is proved against that RTL.
PNR_MODULE_amb_decoder_z     = amb_decoder
PNR_PARAMETERS_amb_decoder_z = TYPE=amb_pkg::TYPE_Z
pnr-%: PNR_MODULE = $(or $(PNR_MODULE_$*),$*)
pnr-%: export SYNTH_NAME = $*
pnr-%: export SYNTH_PARAMETERS = $(PNR_PARAMETERS_$*)
pnr-%: export EQUIV_NETLIST_TOP = $*
pnr-%: export EQUIV_PARAMETERS = $(PNR_PARAMETERS_$*)

pnr-%: check-kit
	@unit=$*; dir=$(abspath $(PNR_DIR)/$*); netlist=$$dir/synth/$$unit.v; \
	filelist=$(abspath $(TOP_FILELIST)); \
	for model in $(filter-out $(SYNTH_LIBS),$(PNR_SYNTH_LIBS)); do \
	  test -f $$model || { echo "pnr: $$unit: the macro model $$model is missing"; exit 1; }; done; \
	if [ "$(PNR_SYNTH)" = no ] && [ -f $$netlist ]; then \
	  echo "pnr: $$unit: laying out again from $$netlist"; \
	  find $$dir -mindepth 1 -maxdepth 1 -not -name synth -not -name synth.log -not -name time_synth.txt \
	    -exec rm -rf {} +; \
	else \
	  rm -rf $$dir; mkdir -p $$dir/synth; \
	  echo "pnr: $$unit: synthesis, log in $$dir/synth.log"; \
	  SYNTH_TOP=$(PNR_MODULE) SYNTH_FILELIST=$$filelist SYNTH_DIR=$$dir/synth SYNTH_THREADS=$(PNR_CORES) \
	  SYNTH_LIBS='$(PNR_SYNTH_LIBS)' SYNTH_LEF=$(TECH_LEF) SYNTH_CELL_LEFS='$(CELL_LEFS)' SYNTH_SDC=$(PNR_SDC) \
	    $(PNR_TIME) -o $$dir/time_synth.txt $(SYNTH_CMD) > $$dir/synth.log 2>&1 \
	    || echo "pnr: $$unit: synthesis failed"; \
	fi; \
	$(foreach cell,$(call pnr_macro_cells,$*),\
	  $(PYTHON) $(PNR_BLOCK_ABSTRACT) $(call pnr_folder,$(cell))/results/$(PNR_PLATFORM)/$(cell)/base/$(cell).lef \
	    $$dir/abstracts/$(cell).lef || { echo "pnr: $$unit: no abstract of $(cell)"; exit 1; };) \
	if [ -f $$netlist ]; then \
	  echo "pnr: $$unit: layout, log in $$dir/flow.log"; \
	  (cd $$dir && MAKEFLAGS= $(PNR_TIME) -o $$dir/time_layout.txt $(PNR_FLOW) \
	    DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) TOP=$$unit NUM_CORES=$(PNR_CORES) \
	    MACRO_BLOCKS='$(call pnr_macro_cells,$*)' MACRO_BLOCK_RESULTS='$(call pnr_macro_results,$*)' \
	    MACRO_BLOCK_LEFS="$(foreach cell,$(call pnr_macro_cells,$*),$$dir/abstracts/$(cell).lef)" \
	    SYNTH_NETLIST_FILES=$$netlist) > $$dir/flow.log 2>&1 \
	    || echo "pnr: $$unit: layout failed"; \
	fi; \
	$(if $(filter $*,$(PNR_ABSTRACTS)),$(MAKE) --no-print-directory pnr-abstract-$$unit || true;) \
	$(MAKE) --no-print-directory pnr-equiv-$$unit || true; \
	$(PYTHON) $(PNR_CHECK) $(addprefix --period ,$(PNR_PERIODS)) \
	  $(if $(filter $*,$(PNR_ABSTRACTS)),--abstract $*) $(call pnr_macro_checks,$*) $$dir | tee $$dir/check.txt

# Prove a routed netlist equal to its RTL
# The more specific pattern sets the variables that pnr-% would take from the
# longer stem.
pnr-equiv-%: export EQUIV_RESET = $(or $(PNR_EQUIV_RESET_$*),$(EQUIV_RESET_GIVEN))
pnr-equiv-%: export EQUIV_MACRO_CELLS = $(PNR_MACROS_$*)
pnr-equiv-%: PNR_SYNTH_LIBS = $(SYNTH_LIBS) $(join $(addsuffix /,$(call pnr_macro_results,$*)),$(addsuffix _slow.lib,$(call pnr_macro_cells,$*)))
pnr-equiv-%: export EQUIV_WALL_S = $(PNR_EQUIV_WALL)
pnr-equiv-%: export EQUIV_THREADS = $(PNR_CORES)
pnr-equiv-%: PNR_MODULE = $(or $(PNR_MODULE_$*),$*)
pnr-equiv-%: export EQUIV_NETLIST_TOP = $*
pnr-equiv-%: export EQUIV_PARAMETERS = $(PNR_PARAMETERS_$*)

pnr-equiv-%: check-kit
	@unit=$*; dir=$(abspath $(PNR_DIR)/$*); netlist=$$dir/synth/$$unit.v; \
	filelist=$(abspath $(TOP_FILELIST)); \
	routed=$$(find $$dir/results -name 6_final.v 2>/dev/null | head -n 1); \
	if [ -z "$$routed" ]; then echo "pnr: $$unit: no routed netlist in $$dir"; exit 1; fi; \
	clocks=; for clock in $(EQUIV_CLOCKS); do \
	  grep -qE "^\s*input\s+$$clock\s*;" $$netlist && clocks="$$clocks $$clock"; done; \
	echo "pnr: $$unit: equivalence of the routed netlist, clocks$$clocks, log in $$dir/equiv.log"; \
	$(PNR_TIME) -o $$dir/time_equiv.txt $(EQUIV_HOOK) $(PNR_MODULE) $$filelist $$routed $$dir/synth/stages \
	  $$dir/equiv $$clocks -- $(PNR_SYNTH_LIBS) > $$dir/equiv.log 2>&1

# Write the abstract and timing models of a routed block
# The flow's own abstract step reads the final layout and its parasitics. The
# check then times the port paths of the routed block and of a wrapper around
# the models at each corner, for check_layout.py to compare.
pnr-abstract-%: ABSTRACT_FLOW = $(PNR_FLOW) DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) TOP=$* \
  NUM_CORES=$(PNR_CORES) SYNTH_NETLIST_FILES=$(abspath $(PNR_DIR)/$*/synth/$*.v)

pnr-abstract-%: check-kit
	@unit=$*; dir=$(abspath $(PNR_DIR)/$*); \
	if [ -z "$$(find $$dir/results -name 6_final.odb 2>/dev/null)" ]; then \
	  echo "pnr: $$unit: no routed layout in $$dir for the abstract"; exit 1; fi; \
	echo "pnr: $$unit: abstract and timing models, log in $$dir/abstract.log"; \
	cd $$dir && MAKEFLAGS= $(PNR_TIME) -o $$dir/time_abstract.txt sh -c '$(ABSTRACT_FLOW) do-generate_abstract \
	  && ABSTRACT_CHECK_SIDE=block $(ABSTRACT_FLOW) run RUN_SCRIPT=$(abspath $(PNR_ABSTRACT_CHECK)) \
	    RUN_LOG_NAME_STEM=check_abstract_block \
	  && ABSTRACT_CHECK_SIDE=model $(ABSTRACT_FLOW) run RUN_SCRIPT=$(abspath $(PNR_ABSTRACT_CHECK)) \
	    RUN_LOG_NAME_STEM=check_abstract_model' > $$dir/abstract.log 2>&1 \
	  || { echo "pnr: $$unit: abstract failed"; exit 1; }

# Format

format:
	@test -n "$(SV_FILES)" || { echo "format: no SystemVerilog file in rtl/ or dv/"; exit 1; }
	@mkdir -p $(BUILD); status=0; \
	for file in $(SV_FILES); do \
	  if ! $(VERIBLE_FORMAT) $(VERIBLE_FLAGS) $$file > $(BUILD)/format.sv; then \
	    echo "$$file: cannot be formatted"; status=1; \
	  elif ! cmp -s $(BUILD)/format.sv $$file; then \
	    echo "$$file: needs formatting"; status=1; \
	  fi; \
	done; \
	if [ $$status -ne 0 ]; then echo "format: FAIL, run make format-fix"; exit 1; fi; \
	echo "format: PASS on $(words $(SV_FILES)) files"

format-fix:
	$(VERIBLE_FORMAT) $(VERIBLE_FLAGS) --inplace $(SV_FILES)

versions:
	@$(SIM_VERSION)
	@$(SYNTH_VERSION)
	@$(PNR_VERSION)
	@$(EQUIV_VERSION)
	@$(VERILATOR) --version
	@$(SLANG) --version
	@$(VERIBLE_FORMAT) --version | head -n 1
	@$(SBY) --version
	@$(PYTHON) --version

clean:
	rm -rf $(BUILD)
