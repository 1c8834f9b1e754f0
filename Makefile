# Axial-L2C build targets (GNU make), run from the repository root.
#   make lint    Verilator -Wall and slang on each preset, Verible format check, file list check
#   make elab    Yosys reads the whole design per preset: no latch, loop, undriven or multiply
#                driven net; every output port of axl_l2c driven straight from a flop
#   make test    top-level tests of dv/tests/testlist.txt and every unit testbench of dv/unit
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

.PHONY: all lint elab test clean format check-filelist lint-format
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
	python3 dv/run_tests.py --rtl-f $(RTL_F) --dv-f $(DV_F) --testlist $(TESTLIST) \
	  --known-fail $(KNOWN_FAIL) --unit-dir $(UNIT_DIR) --build $(BUILD) \
	  --presets "$(PRESETS)" --jobs $(JOBS) --vjobs $(VJOBS) --timeout $(TIMEOUT)

clean:
	rm -rf $(BUILD)/sim $(BUILD)/unit $(BUILD)/logs $(BUILD)/elab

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
