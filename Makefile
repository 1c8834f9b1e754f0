# Axial-L2C build targets (GNU make), run from the repository root.
#   make lint    Verilator -Wall and slang on each preset, Verible format check, file list check
#   make elab    Yosys reads the whole design per preset: no latch, loop, undriven or multiply
#                driven net
#   make test    top-level tests of dv/tests/testlist.txt and every unit testbench of dv/unit
#   make coverage  line and branch coverage of the RTL over make test and the longer stress seeds
#   make formal  SymbiYosys proofs of the common control blocks (dv/formal)
#   make mutants one-line RTL faults of dv/mutants/mutants.txt, each run against its test
#   make all     lint elab test
#   make format  rewrite the sources in the Verible format that `make lint` checks
SHELL       := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c

PRESETS    ?= gateway controller midpoint
TOP        := axl_l2c
RTL_F      ?= rtl/axl_l2c.f
DV_F       ?= dv/dv.f
TESTLIST   ?= dv/tests/testlist.txt
KNOWN_FAIL ?= dv/tests/known_fail.txt
UNIT_DIR   ?= dv/unit
BUILD      ?= build
JOBS       ?= $(shell nproc)
VJOBS      ?= 4
TIMEOUT    ?= 600
# 1: make test builds its simulators with line and branch coverage (make coverage reuses them)
COVERAGE   ?= 1
TESTLIST_LONG ?= dv/tests/testlist_long.txt
TEST_ARGS   = --rtl-f $(RTL_F) --dv-f $(DV_F) --known-fail $(KNOWN_FAIL) --build $(BUILD) \
              --presets "$(PRESETS)" --jobs $(JOBS) --vjobs $(VJOBS) --timeout $(TIMEOUT)

VLT           := lint/verilator.vlt
VERIBLE_FLAGS := lint/verible.flags
ELAB_SCRIPT   := syn/elab.ys
ELAB_CMDS      = read_slang -D SYNTHESIS -G Preset="$(1)" -f $(RTL_F) --top $(TOP); \
                 hierarchy -check -top $(TOP); script $(ELAB_SCRIPT); \
                 write_rtlil $(BUILD)/elab/$(1).il
# A module-level connection to a constant with x bits is an undriven net (see ELAB_SCRIPT).
UNDRIVEN_RE   := ^  connect .*[0-9]+'[01xz]*x
# Behavioral models of the ASAP7 macros: used only with AXL_ASAP7 (layout flow, netlist test).
MACRO_MODELS  := rtl/common/asap7
FORMAT_FILES   = $(shell find rtl dv -name '*.sv' -o -name '*.svh' | sort)

export TMPDIR := /tmp

.PHONY: all lint elab test coverage formal mutants clean format check-filelist lint-format
all: lint elab test

# ------------------------------------------------------------------------------------------------
# lint
# ------------------------------------------------------------------------------------------------
lint: check-filelist $(addprefix lint-verilator-,$(PRESETS)) $(addprefix lint-slang-,$(PRESETS)) \
      lint-format

lint-verilator-%:
	verilator --lint-only -Wall $(VLT) -f $(RTL_F) --top-module $(TOP) -GPreset='"$*"'

lint-slang-%:
	slang -q -Werror -f $(RTL_F) --top $(TOP) -G Preset='"$*"'

lint-format:
	@bad=0; for f in $(FORMAT_FILES); do \
	  verible-verilog-format --flagfile=$(VERIBLE_FLAGS) --verify $$f > /dev/null 2>&1 || \
	    { echo "lint-format: $$f needs formatting (make format)"; bad=1; }; \
	done; \
	[ $$bad -eq 0 ] && echo "lint-format: $(words $(FORMAT_FILES)) files formatted"

format:
	@for f in $(FORMAT_FILES); do \
	  verible-verilog-format --flagfile=$(VERIBLE_FLAGS) --inplace $$f; \
	done

# Every RTL source under rtl/ (the macro models aside) is in the file list once, and every file
# the list names exists.
check-filelist:
	@listed=$$(grep -E '\.svh?$$' $(RTL_F) | sort); \
	present=$$(find rtl -name '*.sv' -not -path '$(MACRO_MODELS)/*' | sort); \
	missing=$$(comm -13 <(echo "$$listed") <(echo "$$present")); \
	absent=$$(comm -23 <(echo "$$listed") <(echo "$$present")); \
	dup=$$(echo "$$listed" | uniq -d); \
	[ -z "$$missing" ] || echo "check-filelist: not in $(RTL_F):" $$missing; \
	[ -z "$$absent" ] || echo "check-filelist: listed in $(RTL_F) but missing:" $$absent; \
	[ -z "$$dup" ] || echo "check-filelist: listed twice in $(RTL_F):" $$dup; \
	[ -z "$$missing$$absent$$dup" ] && echo "check-filelist: $(RTL_F) matches rtl/"

# ------------------------------------------------------------------------------------------------
# elab
# ------------------------------------------------------------------------------------------------
elab: $(addprefix elab-,$(PRESETS))

elab-%:
	@mkdir -p $(BUILD)/elab
	@t0=$$(date +%s%N); \
	yosys -q -l $(BUILD)/elab/$*.log -p '$(call ELAB_CMDS,$*)' > /dev/null || \
	  { grep -E 'ERROR|Warning|error:' $(BUILD)/elab/$*.log | head -20 || true; \
	    echo "elab $*: FAILED (log $(BUILD)/elab/$*.log)"; exit 1; }; \
	undriven=$$(grep -cE "$(UNDRIVEN_RE)" $(BUILD)/elab/$*.il || true); \
	if [ "$$undriven" -ne 0 ]; then \
	  grep -m 20 -E "$(UNDRIVEN_RE)" $(BUILD)/elab/$*.il || true; \
	  echo "elab $*: FAILED, $$undriven undriven nets (connected to x) in $(BUILD)/elab/$*.il"; \
	  exit 1; \
	fi; \
	t1=$$(date +%s%N); \
	echo "elab $*: passed in $$(( (t1 - t0) / 1000000 )) ms (log $(BUILD)/elab/$*.log)"

# ------------------------------------------------------------------------------------------------
# test
# ------------------------------------------------------------------------------------------------
test:
	python3 dv/run_tests.py $(TEST_ARGS) --testlist $(TESTLIST) --unit-dir $(UNIT_DIR) \
	  $(if $(filter 1,$(COVERAGE)),--code-coverage)

clean:
	rm -rf $(BUILD)/sim $(BUILD)/unit $(BUILD)/logs $(BUILD)/elab $(BUILD)/coverage \
	  $(BUILD)/formal $(BUILD)/mutants

# ------------------------------------------------------------------------------------------------
# coverage: Verilator line and branch coverage of rtl/ over every run of make test (all presets,
# every unit testbench) and the longer stress seeds of TESTLIST_LONG, merged by verilator_coverage
# and tabulated per unit (rtl/ folder) against 90% of lines and branches, with the exclusions of
# dv/coverage/exclusions.txt; the cover goals are checked over both lists. The runs of an earlier
# make test (COVERAGE=1, the default) are taken from its logs and data files (--reuse); from a
# clean tree this target runs the test list itself. Run it after make test, not beside it.
# ------------------------------------------------------------------------------------------------
COV_DIR := $(BUILD)/coverage

coverage:
	python3 dv/run_tests.py $(TEST_ARGS) --testlist $(TESTLIST) --testlist $(TESTLIST_LONG) \
	  --unit-dir $(UNIT_DIR) --code-coverage --reuse
	@command -v verilator_coverage > /dev/null || \
	  { echo "coverage: FAILED, verilator_coverage not found"; exit 1; }
	@dats=$$(awk '!/^#/ {print $$2}' $(COV_DIR)/runs.txt); \
	missing=$$(for d in $$dats; do [ -f "$$d" ] || echo "$$d"; done); \
	[ -n "$$dats" ] && [ -z "$$missing" ] || \
	  { echo "coverage: FAILED, coverage data missing:" $$missing; exit 1; }; \
	rm -rf $(COV_DIR)/annotated; \
	verilator_coverage --write $(COV_DIR)/merged.dat --write-info $(COV_DIR)/merged.info \
	  --annotate $(COV_DIR)/annotated $$dats > $(COV_DIR)/merge.log 2>&1 || \
	  { tail -20 $(COV_DIR)/merge.log; echo "coverage: FAILED, merge failed"; exit 1; }
	python3 dv/coverage/report.py --merged $(COV_DIR)/merged.dat --runs $(COV_DIR)/runs.txt \
	  --exclusions dv/coverage/exclusions.txt --out $(COV_DIR)/report.txt

# ------------------------------------------------------------------------------------------------
# synth (not part of CI): the stock OpenROAD flow's synthesis step (Yosys, slang front end,
# ASAP7, RAM wrappers on the platform macros) on SYN_PRESET, then the flow's buffer removal and
# electrical repair and OpenSTA (in OpenROAD) at the slow corner with syn/axl_l2c.sdc. Prints
# the worst slack per path group, the worst paths, the cell and macro counts; fails when the
# flow fails or a report is missing or cannot be parsed.
# ------------------------------------------------------------------------------------------------
# SYN_TOP names a unit instead (unit by unit: the unit's default configuration, Gateway, and
# syn/axl_unit.sdc).
FLOW_HOME  ?= /opt/orfs/flow
SYN_PRESET ?= gateway
SYN_TOP    ?= $(TOP)
SYN_CORES  ?= 4
SYN_WORK    = $(abspath $(BUILD))/synth/$(if $(filter $(TOP),$(SYN_TOP)),$(SYN_PRESET),$(SYN_TOP))
SYN_SDC     = syn/$(if $(filter $(TOP),$(SYN_TOP)),axl_l2c,axl_unit).sdc
# The flow's own make, without this make's command-line variables and job server
SYN_FLOW    = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL $(MAKE) --no-print-directory \
                -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
                AXL_PRESET=$(SYN_PRESET) AXL_TOP=$(SYN_TOP) WORK_HOME=$(SYN_WORK) \
                NUM_CORES=$(SYN_CORES)

# synth-timing repeats only the timing run and the summary on the netlist of the last synthesis
# (after a change of the constraints or of syn/sta.tcl).
.PHONY: synth synth-timing
synth:
	@mkdir -p $(SYN_WORK)
	@command -v yosys > /dev/null && command -v openroad > /dev/null && \
	  [ -f $(FLOW_HOME)/Makefile ] || \
	  { echo "synth: FAILED, yosys, openroad or the flow in $(FLOW_HOME) not found"; exit 1; }
	$(SYN_FLOW) synth > $(SYN_WORK)/flow.log 2>&1 || \
	  { tail -30 $(SYN_WORK)/flow.log; echo "synth: FAILED, flow log $(SYN_WORK)/flow.log"; exit 1; }
	@$(MAKE) --no-print-directory synth-timing

synth-timing:
	@command -v openroad > /dev/null && [ -f $(FLOW_HOME)/Makefile ] || \
	  { echo "synth: FAILED, openroad or the flow in $(FLOW_HOME) not found"; exit 1; }
	@vars=$$($(SYN_FLOW) print-RESULTS_DIR print-REPORTS_DIR print-WC_LIB_FILES \
	         print-DONT_USE_CELLS); \
	res=$$(echo "$$vars" | sed -n 's/^RESULTS_DIR: //p'); \
	rep=$$(echo "$$vars" | sed -n 's/^REPORTS_DIR: //p'); \
	libs=$$(echo "$$vars" | sed -n 's/^WC_LIB_FILES: //p'); \
	dont=$$(echo "$$vars" | sed -n 's/^DONT_USE_CELLS: //p'); \
	[ -n "$$res" ] && [ -n "$$rep" ] && [ -n "$$libs" ] && [ -n "$$dont" ] || \
	  { echo "synth: FAILED, flow settings not readable"; exit 1; }; \
	[ -f $$res/1_synth.odb ] || { echo "synth: FAILED, no netlist $$res/1_synth.odb"; exit 1; }; \
	rm -f $(SYN_WORK)/sta_summary.txt $(SYN_WORK)/sta_paths.txt; \
	AXL_LIBS="$$libs" AXL_ODB=$$res/1_synth.odb AXL_DONT_USE="$$dont" AXL_SDC=$(SYN_SDC) \
	AXL_REPORT=$(SYN_WORK)/sta_summary.txt AXL_PATHS=$(SYN_WORK)/sta_paths.txt \
	  openroad -no_init -exit syn/sta.tcl > $(SYN_WORK)/sta.log 2>&1 || \
	  { tail -30 $(SYN_WORK)/sta.log; echo "synth: FAILED, timing log $(SYN_WORK)/sta.log"; \
	    exit 1; }; \
	python3 syn/synth_report.py --sta $(SYN_WORK)/sta_summary.txt --stat $$rep/synth_stat.txt \
	  --paths $(SYN_WORK)/sta_paths.txt; \
	echo "synth $(SYN_TOP) $(SYN_PRESET): reports in $(SYN_WORK) (sta_paths.txt: full worst paths)"

# ------------------------------------------------------------------------------------------------
# formal: SymbiYosys k-induction proofs of the common control cells, one task per harness of
# dv/formal (dv/formal/axl_common.sby). Every task must end with status PASS; FAIL, UNKNOWN (an
# undecided induction), ERROR (a missing solver or tool), a time-out or a missing status fails.
# ------------------------------------------------------------------------------------------------
FORMAL_SBY := dv/formal/axl_common.sby
FORMAL_DIR := $(BUILD)/formal
FORMAL_TASKS = $(shell sed -n '/^\[tasks\]/,/^\[/{/^[a-z]/p}' $(FORMAL_SBY))

formal:
	@for tool in sby yosys yosys-smtbmc yices-smt2; do \
	  command -v $$tool > /dev/null || { echo "formal: FAILED, $$tool not found"; exit 1; }; \
	done
	@rm -rf $(FORMAL_DIR); mkdir -p $(FORMAL_DIR)
	@t0=$$(date +%s); \
	timeout 1200 sby -f -j $(JOBS) --prefix $(FORMAL_DIR)/axl_common $(FORMAL_SBY) \
	  > $(FORMAL_DIR)/sby.log 2>&1 || true; \
	bad=0; n=0; \
	for t in $(FORMAL_TASKS); do \
	  n=$$((n + 1)); \
	  st=$$(cat $(FORMAL_DIR)/axl_common_$$t/status 2>/dev/null | awk '{print $$1}'); \
	  d=$$(sed -n "s/^$$t: depth //p" $(FORMAL_SBY)); \
	  if [ "$$st" = "PASS" ]; then echo "formal $$t: proved (k-induction, depth $$d)"; \
	  else echo "formal $$t: FAILED (status '$${st:-none}', log $(FORMAL_DIR)/axl_common_$$t)"; \
	    bad=1; fi; \
	done; \
	[ $$n -gt 0 ] || { echo "formal: FAILED, no task in $(FORMAL_SBY)"; exit 1; }; \
	[ $$bad -eq 0 ] || { echo "formal: FAILED (log $(FORMAL_DIR)/sby.log)"; exit 1; }; \
	echo "formal: $$n proofs passed in $$(( $$(date +%s) - t0 )) s"

# ------------------------------------------------------------------------------------------------
# mutants: the one-line RTL faults of dv/mutants/mutants.txt, each applied to a copy of rtl/ and
# dv/ under build/mutants/<id> and run against its test (dv/mutants/run_mutants.py); fails when
# a fault expected to be killed survives, builds with an error or times out, or when an old text
# is missing or not unique. MUTANT_JOBS faults run at the same time, each on two CPU slots.
# ------------------------------------------------------------------------------------------------
MUTANT_JOBS ?= $(shell echo $$(( $(JOBS) / 2 > 0 ? $(JOBS) / 2 : 1 )))

mutants:
	python3 dv/mutants/run_mutants.py --list dv/mutants/mutants.txt --build $(BUILD)/mutants \
	  --jobs $(MUTANT_JOBS) --vjobs 2 --timeout $(TIMEOUT)
