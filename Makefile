# Axial-L2C build targets (GNU make), run from the repository root.
#   make lint    Verilator -Wall and slang on each preset, Verible format check, file list check
#   make elab    Yosys reads the whole design per preset: no latch, loop, undriven or multiply
#                driven net; every output port of axl_l2c driven straight from a flop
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
OUTS_SCRIPT   := syn/elab_outputs.ys
ELAB_CMDS      = read_slang -D SYNTHESIS -G Preset="$(1)" -f $(RTL_F) --top $(TOP); \
                 hierarchy -check -top $(TOP); script $(ELAB_SCRIPT); \
                 write_rtlil $(BUILD)/elab/$(1).il
OUTS_CMDS      = read_rtlil $(BUILD)/elab/$(1).il; script $(OUTS_SCRIPT); \
                 write_rtlil $(BUILD)/elab/$(1)_outputs.il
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
	yosys -q -l $(BUILD)/elab/$*_outputs.log -p '$(call OUTS_CMDS,$*)' > /dev/null || \
	  { comb=$$(sed -nE 's|^axl_l2c/([A-Za-z0-9_]+)$$|\1|p' $(BUILD)/elab/$*_outputs.log | sort -u); \
	    [ -n "$$comb" ] || { tail -5 $(BUILD)/elab/$*_outputs.log; \
	      echo "elab $*: FAILED, registered-output check did not run"; exit 1; }; \
	    echo "elab $*: FAILED, outputs driven through combinational logic:" $$comb; exit 1; }; \
	outs=$$(grep -oE '^  wire (.* )?output [0-9]+ \\[A-Za-z0-9_]+$$' $(BUILD)/elab/$*_outputs.il | \
	        sed 's/.*\\//'); \
	ins=$$(grep -oE '^  wire (.* )?input [0-9]+ \\[A-Za-z0-9_]+$$' $(BUILD)/elab/$*_outputs.il | \
	       sed 's/.*\\//' | paste -sd'|'); \
	[ -n "$$outs" ] && [ -n "$$ins" ] || \
	  { echo "elab $*: FAILED, no ports found in $(BUILD)/elab/$*_outputs.il"; exit 1; }; \
	wired=$$(for o in $$outs; do \
	  grep -qE "^  connect .*\\\\$$o( |\\[).*\\\\($$ins)( |\\[|$$)" \
	    $(BUILD)/elab/$*_outputs.il && echo $$o; done || true); \
	[ -z "$$wired" ] || { echo "elab $*: FAILED, outputs wired to inputs:" $$wired; exit 1; }; \
	t1=$$(date +%s%N); \
	echo "elab $*: passed in $$(( (t1 - t0) / 1000000 )) ms, $$(echo $$outs | wc -w) output" \
	  "ports registered (log $(BUILD)/elab/$*.log)"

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
# clean tree this target runs the test list itself. Run it after make test, not beside it. A
# failed run or cover goal fails the target, after the merge and the table (so that the
# figures of the other runs are still reported).
# Every run writes its data file however it ends (the testbench's simulation loop), so known
# failures are merged with the code they ran; a known failure without a data file (a crash) is
# named in the report and not merged; any other missing data file fails the target.
# ------------------------------------------------------------------------------------------------
COV_DIR := $(BUILD)/coverage

coverage:
	@command -v verilator_coverage > /dev/null || \
	  { echo "coverage: FAILED, verilator_coverage not found"; exit 1; }
	@rm -f $(COV_DIR)/runs.txt; runs_ok=1; \
	python3 dv/run_tests.py $(TEST_ARGS) --testlist $(TESTLIST) --testlist $(TESTLIST_LONG) \
	  --unit-dir $(UNIT_DIR) --code-coverage --reuse || runs_ok=0; \
	[ -f $(COV_DIR)/runs.txt ] || { echo "coverage: FAILED, no run list $(COV_DIR)/runs.txt"; \
	  exit 1; }; \
	dats=$$(python3 dv/coverage/report.py --runs $(COV_DIR)/runs.txt --merge-list) || \
	  { echo "coverage: FAILED, coverage data missing"; exit 1; }; \
	rm -rf $(COV_DIR)/annotated; \
	verilator_coverage --write $(COV_DIR)/merged.dat --write-info $(COV_DIR)/merged.info \
	  --annotate $(COV_DIR)/annotated $$dats > $(COV_DIR)/merge.log 2>&1 || \
	  { tail -20 $(COV_DIR)/merge.log; echo "coverage: FAILED, merge failed"; exit 1; }; \
	report_ok=1; \
	python3 dv/coverage/report.py --merged $(COV_DIR)/merged.dat --runs $(COV_DIR)/runs.txt \
	  --exclusions dv/coverage/exclusions.txt --out $(COV_DIR)/report.txt || report_ok=0; \
	[ $$runs_ok -eq 1 ] || echo "coverage: FAILED, a run or the cover goals failed (above)"; \
	[ $$runs_ok -eq 1 ] && [ $$report_ok -eq 1 ]

# ------------------------------------------------------------------------------------------------
# synth (not part of CI): the stock OpenROAD flow's synthesis step (Yosys, slang front end,
# ASAP7, RAM wrappers on the platform macros) on SYN_PRESET, then the flow's buffer removal and
# electrical repair and OpenSTA (in OpenROAD) with syn/axl_l2c.sdc: setup at the slow corner,
# hold at the slow and the fast corner (before the layout flow's hold repair). Prints the worst
# setup slack per path group, the worst paths, the worst hold slack per corner, the cell and
# macro counts; fails when the flow fails or a report is missing or cannot be parsed.
# ------------------------------------------------------------------------------------------------
# SYN_TOP names a unit instead (unit by unit: the unit with the configuration of SYN_PRESET,
# Gateway by default, and syn/axl_unit.sdc).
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
	         print-BC_LIB_FILES print-DONT_USE_CELLS); \
	res=$$(echo "$$vars" | sed -n 's/^RESULTS_DIR: //p'); \
	rep=$$(echo "$$vars" | sed -n 's/^REPORTS_DIR: //p'); \
	libs=$$(echo "$$vars" | sed -n 's/^WC_LIB_FILES: //p'); \
	libs_bc=$$(echo "$$vars" | sed -n 's/^BC_LIB_FILES: //p'); \
	dont=$$(echo "$$vars" | sed -n 's/^DONT_USE_CELLS: //p'); \
	[ -n "$$res" ] && [ -n "$$rep" ] && [ -n "$$libs" ] && [ -n "$$libs_bc" ] && \
	  [ -n "$$dont" ] || \
	  { echo "synth: FAILED, flow settings not readable"; exit 1; }; \
	[ -f $$res/1_synth.odb ] || { echo "synth: FAILED, no netlist $$res/1_synth.odb"; exit 1; }; \
	rm -f $(SYN_WORK)/sta_summary.txt $(SYN_WORK)/sta_paths.txt; \
	AXL_LIBS="$$libs" AXL_LIBS_BC="$$libs_bc" AXL_ODB=$$res/1_synth.odb AXL_DONT_USE="$$dont" \
	AXL_SDC=$(SYN_SDC) AXL_REPORT=$(SYN_WORK)/sta_summary.txt AXL_PATHS=$(SYN_WORK)/sta_paths.txt \
	  openroad -no_init -exit syn/sta.tcl > $(SYN_WORK)/sta.log 2>&1 || \
	  { tail -30 $(SYN_WORK)/sta.log; echo "synth: FAILED, timing log $(SYN_WORK)/sta.log"; \
	    exit 1; }; \
	python3 syn/synth_report.py --sta $(SYN_WORK)/sta_summary.txt --stat $$rep/synth_stat.txt \
	  --paths $(SYN_WORK)/sta_paths.txt; \
	echo "synth $(SYN_TOP) $(SYN_PRESET): reports in $(SYN_WORK) (sta_paths.txt: full worst paths)"

# ------------------------------------------------------------------------------------------------
# pnr (not part of CI): the stock OpenROAD flow from synthesis to the final report on ASAP7, on
# PNR_PRESET (the smallest shipped configuration, Controller), with syn/config.mk. The whole top
# level is synthesized first; if it has no more than PNR_MAX_CELLS cells (the specification's
# limit) it is laid out whole with syn/axl_l2c.sdc, otherwise each unit of PNR_UNITS is
# synthesized and laid out on its own with the preset's configuration and syn/axl_unit.sdc (a
# unit instantiated more than once, as the front end per port, is laid out once). A unit of
# PNR_SPLIT (the bank) is synthesized first; above PNR_LAYOUT_MAX cells (the layout capacity of
# the specification's flow here) it is laid out as its parts, PNR_PARTS_<unit>, each alone with
# the preset's configuration and the same constraints, and the logic above them is timed after
# synthesis only.
# syn/pnr_report.py then reads the flow's reports of every layout and prints the figures; it
# fails on an unrouted net, a router DRC violation, negative setup or hold slack, a missing
# report or a line it cannot parse. make gls follows on the synthesized top level.
# ------------------------------------------------------------------------------------------------
PNR_PRESET    ?= controller
PNR_CORES     ?= $(SYN_CORES)
PNR_MAX_CELLS ?= 40000
# The units of the top level, smallest first
PNR_UNITS     ?= axl_resp_xbar axl_mem_mgr axl_err_log axl_part_ctrl_track axl_part_ctrl \
                 axl_scrubber axl_regs axl_maint_engine axl_prefetcher axl_req_xbar axl_port_fe \
                 axl_bank
PNR_LAYOUT_MAX ?= 60000
# Units laid out as their parts when above PNR_LAYOUT_MAX: the bank's front end (S0 with the
# replay queue, S1, S2, landing buffer), arrays, miss side (S3, MSHR file, eviction buffer) and
# back end (S4, response queues, status), smallest first on Controller
PNR_SPLIT      ?= axl_bank
PNR_PARTS_axl_bank ?= axl_bank_arrays axl_bank_back axl_bank_miss axl_bank_front
# shell case items "unit) parts='...';;" of the units of PNR_SPLIT
PNR_PARTS_CASE  = $(foreach u,$(PNR_SPLIT),$(u)$(rparen) parts='$(PNR_PARTS_$(u))';;)
rparen         := )
PNR_WORK       = $(abspath $(BUILD))/pnr/$(PNR_PRESET)
# The flow's own make for one layout ($(1): top module, $(2): preset), as SYN_FLOW
FLOW_RUN       = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL $(MAKE) --no-print-directory \
                   -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
                   AXL_PRESET=$(2) AXL_TOP=$(1) WORK_HOME=$(abspath $(BUILD))/pnr/$(2)/$(1) \
                   NUM_CORES=$(PNR_CORES)
PNR_FLOW       = $(call FLOW_RUN,$(1),$(PNR_PRESET))
# "name reports-dir log-dir" of one layout, from the flow's own settings
PNR_DIRS       = $(call PNR_FLOW,$(1)) print-REPORTS_DIR print-LOG_DIR | \
                   sed -n 's/^REPORTS_DIR: //p; s/^LOG_DIR: //p' | paste -sd ' '

.PHONY: pnr pnr-report
pnr:
	@command -v yosys > /dev/null && command -v openroad > /dev/null && \
	  [ -f $(FLOW_HOME)/Makefile ] || \
	  { echo "pnr: FAILED, yosys, openroad or the flow in $(FLOW_HOME) not found"; exit 1; }
	@mkdir -p $(PNR_WORK)/$(TOP)
	@echo "pnr: synthesizing $(TOP) ($(PNR_PRESET)), log $(PNR_WORK)/$(TOP)/flow_synth.log"
	@$(call PNR_FLOW,$(TOP)) synth > $(PNR_WORK)/$(TOP)/flow_synth.log 2>&1 || \
	  { tail -30 $(PNR_WORK)/$(TOP)/flow_synth.log; echo "pnr: FAILED, synthesis of $(TOP)"; \
	    exit 1; }
	@rep=$$($(call PNR_FLOW,$(TOP)) print-REPORTS_DIR | sed -n 's/^REPORTS_DIR: //p'); \
	cells=$$(python3 syn/pnr_report.py --cells $$rep/synth_stat.txt) || \
	  { echo "pnr: FAILED, no cell count in $$rep/synth_stat.txt"; exit 1; }; \
	if [ "$$cells" -le $(PNR_MAX_CELLS) ]; then tops="$(TOP)"; \
	  echo "pnr: $(TOP) has $$cells cells (limit $(PNR_MAX_CELLS)): laid out whole"; \
	else tops=""; \
	  echo "pnr: $(TOP) has $$cells cells (limit $(PNR_MAX_CELLS)): laid out unit by unit"; \
	  for u in $(PNR_UNITS); do \
	    case " $(PNR_SPLIT) " in *" $$u "*) ;; *) tops="$$tops $$u"; continue;; esac; \
	    $(MAKE) --no-print-directory pnr-split-cells PNR_ONE=$$u || exit 1; \
	    n=$$(cat $(PNR_WORK)/$$u/cells.txt); \
	    if [ "$$n" -le $(PNR_LAYOUT_MAX) ]; then tops="$$tops $$u"; \
	    else parts=""; case $$u in $(PNR_PARTS_CASE) esac; \
	      [ -n "$$parts" ] || { echo "pnr: FAILED, $$u above capacity, no PNR_PARTS_$$u"; exit 1; }; \
	      tops="$$tops $$parts"; \
	      echo "pnr: $$u has $$n cells (capacity $(PNR_LAYOUT_MAX)): laid out as $$parts"; \
	    fi; \
	  done; \
	fi; \
	echo $$tops > $(PNR_WORK)/layouts.txt; \
	for t in $$tops; do \
	  mkdir -p $(PNR_WORK)/$$t; \
	  echo "pnr: layout of $$t, log $(PNR_WORK)/$$t/flow.log ($$(date -u +%H:%M:%S) UTC)"; \
	  /usr/bin/time -f "pnr: $$t: %e s, peak memory %M KiB" -a -o $(PNR_WORK)/times.txt \
	    $(MAKE) --no-print-directory pnr-one PNR_ONE=$$t > $(PNR_WORK)/$$t/flow.log 2>&1 || \
	    { tail -30 $(PNR_WORK)/$$t/flow.log; echo "pnr: FAILED, flow on $$t"; exit 1; }; \
	  tail -1 $(PNR_WORK)/times.txt; \
	done
	@$(MAKE) --no-print-directory pnr-report
	@$(MAKE) --no-print-directory gls GLS_PRESET=$(PNR_PRESET)

# One layout (PNR_ONE), synthesis to the final report
.PHONY: pnr-one pnr-split-cells
pnr-one:
	$(call PNR_FLOW,$(PNR_ONE)) finish

# Synthesis of a unit of PNR_SPLIT (PNR_ONE) and its cell count in <work>/<unit>/cells.txt
pnr-split-cells:
	@mkdir -p $(PNR_WORK)/$(PNR_ONE)
	@echo "pnr: synthesizing $(PNR_ONE) ($(PNR_PRESET)), log $(PNR_WORK)/$(PNR_ONE)/flow_synth.log"
	@$(call PNR_FLOW,$(PNR_ONE)) synth > $(PNR_WORK)/$(PNR_ONE)/flow_synth.log 2>&1 || \
	  { tail -30 $(PNR_WORK)/$(PNR_ONE)/flow_synth.log; echo "pnr: FAILED, synthesis of $(PNR_ONE)"; \
	    exit 1; }
	@rep=$$($(call PNR_FLOW,$(PNR_ONE)) print-REPORTS_DIR | sed -n 's/^REPORTS_DIR: //p'); \
	python3 syn/pnr_report.py --cells $$rep/synth_stat.txt > $(PNR_WORK)/$(PNR_ONE)/cells.txt || \
	  { echo "pnr: FAILED, no cell count in $$rep/synth_stat.txt"; exit 1; }

# The figures of the last make pnr, again (reads the reports only)
pnr-report:
	@[ -f $(PNR_WORK)/layouts.txt ] || { echo "pnr: FAILED, no layout list (run make pnr)"; exit 1; }
	@args=""; for t in $$(cat $(PNR_WORK)/layouts.txt); do \
	  dirs=$$($(call PNR_DIRS,$$t)); \
	  [ -n "$$dirs" ] || { echo "pnr: FAILED, flow settings of $$t not readable"; exit 1; }; \
	  args="$$args --layout $$t $$dirs"; \
	done; \
	python3 syn/pnr_report.py $$args

# ------------------------------------------------------------------------------------------------
# gls (not part of CI; make pnr runs it): the synthesized netlist of GLS_PRESET (the flow's
# synthesis of the top level in the make pnr work folder, run here if it is missing), with the
# standard cells modelled by Yosys from their Liberty functions (generated into the build
# folder) and the RAM macros by rtl/common/asap7:
#   1. Icarus, four-state, from X: dv/gls/axl_gls_xcheck.sv checks that every control output
#      is known through and after reset;
#   2. the top-level testbench (Verilator) runs GLS_TEST on it, data checked by the scoreboard.
# ------------------------------------------------------------------------------------------------
GLS_PRESET   ?= $(PNR_PRESET)
GLS_TEST     ?= smoke
GLS_SEED     ?= 1
GLS_TIMEOUT  ?= 7200
GLS_WORK      = $(abspath $(BUILD))/gls/$(GLS_PRESET)
# Models of the standard cells that the Liberty-derived models leave out (the clock gate)
GLS_CELLS    := dv/gls/cells
# Requester ports, manager ports and ways of the preset, for the X check's port widths
GLS_PORTS_gateway    := 4 2 16
GLS_PORTS_controller := 2 1 4
GLS_PORTS_midpoint   := 3 1 8
GLS_SYNTH     = $(call FLOW_RUN,$(TOP),$(GLS_PRESET))

.PHONY: gls
gls:
	@command -v yosys > /dev/null && command -v verilator > /dev/null && \
	  command -v iverilog > /dev/null && command -v vvp > /dev/null || \
	  { echo "gls: FAILED, yosys, verilator or iverilog not found"; exit 1; }
	@[ -n "$(GLS_PORTS_$(GLS_PRESET))" ] || \
	  { echo "gls: FAILED, unknown preset $(GLS_PRESET)"; exit 1; }
	@mkdir -p $(GLS_WORK) $(abspath $(BUILD))/pnr/$(GLS_PRESET)/$(TOP)
	@$(GLS_SYNTH) synth > $(GLS_WORK)/flow_synth.log 2>&1 || \
	  { tail -30 $(GLS_WORK)/flow_synth.log; echo "gls: FAILED, synthesis of $(GLS_PRESET)"; \
	    exit 1; }
	@vars=$$($(GLS_SYNTH) print-RESULTS_DIR print-WC_NLDM_LIB_FILES); \
	res=$$(echo "$$vars" | sed -n 's/^RESULTS_DIR: //p'); \
	libs=$$(echo "$$vars" | sed -n 's/^WC_NLDM_LIB_FILES: //p'); \
	[ -f "$$res/1_2_yosys.v" ] && [ -n "$$libs" ] || \
	  { echo "gls: FAILED, no netlist $$res/1_2_yosys.v or no cell libraries"; exit 1; }; \
	n=$$(grep -c '^module $(TOP)(' $$res/1_2_yosys.v || true); \
	[ "$$n" -eq 1 ] || { echo "gls: FAILED, $$res/1_2_yosys.v has $$n modules $(TOP)"; exit 1; }; \
	sed 's/^module $(TOP)(/module $(TOP)_netlist(/' $$res/1_2_yosys.v > $(GLS_WORK)/netlist.v; \
	echo "gls: netlist $$res/1_2_yosys.v, $$(grep -c '_ASAP7_75t_R ' $$res/1_2_yosys.v) cells"; \
	yosys -q -l $(GLS_WORK)/cells.log \
	  -p "read_liberty -ignore_miss_func $$libs; write_verilog -noattr $(GLS_WORK)/cells.v" || \
	  { echo "gls: FAILED, cell models (log $(GLS_WORK)/cells.log)"; exit 1; }
	@echo "gls: reset X check on the netlist (Icarus), log $(GLS_WORK)/xcheck.log"
	@set -- $(GLS_PORTS_$(GLS_PRESET)); \
	iverilog -g2012 -o $(GLS_WORK)/xcheck.vvp -s axl_gls_xcheck \
	  -Paxl_gls_xcheck.NumPorts=$$1 -Paxl_gls_xcheck.NumMports=$$2 -Paxl_gls_xcheck.NumWays=$$3 \
	  $(GLS_WORK)/cells.v $(GLS_CELLS)/*.sv $(MACRO_MODELS)/*.sv $(GLS_WORK)/netlist.v \
	  dv/gls/axl_gls_xcheck.sv \
	  > $(GLS_WORK)/xcheck_build.log 2>&1 || \
	  { tail -20 $(GLS_WORK)/xcheck_build.log; echo "gls: FAILED, Icarus build"; exit 1; }; \
	if grep -E 'expects [0-9]+ bits|[Uu]nknown module|[Uu]nable to bind' \
	     $(GLS_WORK)/xcheck_build.log; then \
	  echo "gls: FAILED, port widths or modules of the netlist do not match the X check"; exit 1; \
	fi; \
	vvp -n $(GLS_WORK)/xcheck.vvp > $(GLS_WORK)/xcheck.log 2>&1 || true; \
	grep '^xcheck:' $(GLS_WORK)/xcheck.log || true; \
	grep -q '^TEST PASSED' $(GLS_WORK)/xcheck.log && ! grep -q '^TEST FAILED' $(GLS_WORK)/xcheck.log \
	  || { tail -5 $(GLS_WORK)/xcheck.log; echo "gls: FAILED, reset X check"; exit 1; }
	@{ echo "+define+AXL_NETLIST"; echo "+incdir+rtl/common"; \
	  grep -E '_pkg\.sv$$' $(RTL_F); echo "$(GLS_WORK)/cells.v"; ls $(GLS_CELLS)/*.sv; \
	  ls $(MACRO_MODELS)/*.sv; echo "$(GLS_WORK)/netlist.v"; echo "dv/gls/axl_l2c.sv"; \
	} > $(GLS_WORK)/netlist.f
	@echo "$(GLS_PRESET) $(GLS_TEST) $(GLS_SEED)" > $(GLS_WORK)/tests.txt
	@mkdir -p $(GLS_WORK)/no_units
	@echo "gls: $(GLS_TEST) on the netlist (Verilator), log folder $(GLS_WORK)/sim/logs"
	@python3 dv/run_tests.py --rtl-f $(GLS_WORK)/netlist.f --dv-f $(DV_F) \
	  --testlist $(GLS_WORK)/tests.txt --known-fail /dev/null --unit-dir $(GLS_WORK)/no_units \
	  --build $(GLS_WORK)/sim --presets $(GLS_PRESET) --jobs $(JOBS) --vjobs $(VJOBS) \
	  --timeout $(GLS_TIMEOUT) || { echo "gls: FAILED, $(GLS_TEST) on the netlist"; exit 1; }
	@echo "gls: passed ($(GLS_TEST) and the reset X check on the $(GLS_PRESET) netlist)"
# formal: SymbiYosys k-induction proofs of the common control cells, one task per harness of
# dv/formal (dv/formal/axl_common.sby). Every task must end with status PASS with at least one
# assertion in its model; FAIL, UNKNOWN (an undecided induction), ERROR (a missing solver or
# tool), a time-out, a missing status or a model without assertions fails. The same properties
# run as concurrent assertions in Verilator in the unit testbench dv/unit/formal (make test).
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
	  na=$$(grep -c 'cell .assert' $(FORMAL_DIR)/axl_common_$$t/model/design_prep.il \
	        2>/dev/null || true); \
	  if [ "$$st" = "PASS" ] && [ "$${na:-0}" -gt 0 ]; then \
	    echo "formal $$t: proved (k-induction, depth $$d, $$na assertions)"; \
	  elif [ "$$st" = "PASS" ]; then \
	    echo "formal $$t: FAILED (no assertion in the model: vacuous proof)"; bad=1; \
	  else echo "formal $$t: FAILED (status '$${st:-none}', log $(FORMAL_DIR)/axl_common_$$t)"; \
	    bad=1; fi; \
	done; \
	[ $$n -gt 0 ] || { echo "formal: FAILED, no task in $(FORMAL_SBY)"; exit 1; }; \
	[ $$bad -eq 0 ] || { echo "formal: FAILED (log $(FORMAL_DIR)/sby.log)"; exit 1; }; \
	echo "formal: $$n proofs passed in $$(( $$(date +%s) - t0 )) s"

# ------------------------------------------------------------------------------------------------
# mutants: the one-line RTL faults of dv/mutants/mutants.txt, each applied on its recorded line
# to a copy of rtl/ and dv/ under build/mutants/<id> and run against its test
# (dv/mutants/run_mutants.py); fails when a fault expected to be killed survives, builds with an
# error or times out, or when an old text is not on its recorded line or not unique in its file
# (dv/mutants/draw.sh check and next say what to do). MUTANT_JOBS faults run at the same time,
# each on two CPU slots (.ci/run runs it beside coverage). The copies are built without C++
# optimization, only the one simulator a fault's test needs (its preset, or its one unit
# testbench variant), without code coverage, through a compiler cache that they share: it
# serves the Verilator run-time library of every copy; the model itself compiles again, since
# Verilator flattens the design into the model's root class, whose header changes with the fault
# (the variables that the fault removes or adds), and every file of the model includes it.
# ------------------------------------------------------------------------------------------------
MUTANT_JOBS ?= $(shell echo $$(( $(JOBS) / 2 > 0 ? $(JOBS) / 2 : 1 )))

mutants:
	python3 dv/mutants/run_mutants.py --list dv/mutants/mutants.txt --build $(BUILD)/mutants \
	  --jobs $(MUTANT_JOBS) --vjobs 2 --timeout $(TIMEOUT)
