# Silverfish-RSP build and test

BUILD      ?= build
TOP        := sfr_top
FILELIST   := rtl/sfr_top.f
PYTHON     ?= python3
JOBS       ?= $(shell nproc)

# Shipped builds: full size, and the reduced build used for place and route
BUILD_FULL    :=
BUILD_REDUCED := -GNUM_HEADS=2 -GRANGE_FFT_SIZE=256

VERILATOR_LINT := verilator --lint-only -Wall --top-module $(TOP) syn/lint.vlt -f $(FILELIST)

# Verible formatting of every RTL file
FORMAT       := verible-verilog-format --flagfile=syn/verible_format.flags
FORMAT_FILES := $(sort $(shell find rtl -name '*.sv'))

.PHONY: all ci lint format test regress coverage elab pipeline mutants model formal formal-bridge synth \
        synth-reduced pnr gate gate-unit gate-reset clean

all: ci

# Every CI target in turn, each timed in wall-clock and CPU seconds; a failing target does not
# stop the ones after it
CI_TARGETS := lint test elab coverage formal mutants

ci:
	@command -v /usr/bin/time > /dev/null || { echo "ci: /usr/bin/time not found"; exit 1; }
	@mkdir -p $(BUILD)/ci
	@status=0; summary=""; total=0; \
	for target in $(CI_TARGETS); do \
	  start=$$(date +%s); \
	  if /usr/bin/time -f "%U %S" -o $(BUILD)/ci/$$target.time \
	      $(MAKE) --no-print-directory $$target; then result=passed; else result=FAILED; status=1; fi; \
	  seconds=$$(( $$(date +%s) - start )); \
	  cpu=$$(tail -n 1 $(BUILD)/ci/$$target.time | awk '{printf "%.0f", $$1 + $$2}'); \
	  total=$$(( total + cpu )); \
	  echo "ci: $$target $$result in $$((seconds / 60)) min $$((seconds % 60)) s, CPU $$cpu s"; \
	  summary="$$summary$$target $$result $$seconds s wall-clock $$cpu s CPU\n"; \
	done; \
	echo "ci: time of each target on $(JOBS) jobs"; printf "$$summary" | sed 's/^/ci:   /'; \
	echo "ci: $$total s of CPU time in all"; \
	exit $$status

lint:
	@echo "lint: verilator full build"
	@$(VERILATOR_LINT) $(BUILD_FULL)
	@echo "lint: verilator reduced build"
	@$(VERILATOR_LINT) syn/lint_reduced.vlt $(BUILD_REDUCED)
	@echo "lint: slang full build"
	@slang --quiet -f $(FILELIST) --top $(TOP)
	@echo "lint: slang reduced build"
	@slang --quiet -f $(FILELIST) --top $(TOP) -G NUM_HEADS=2 -G RANGE_FFT_SIZE=256
	@echo "lint: verible format check of $(words $(FORMAT_FILES)) files"
	@command -v verible-verilog-format > /dev/null || { echo "lint: verible-verilog-format not found"; exit 1; }
	@# --verify exits 0 on a file it cannot parse, so any message without a failure is an error too
	@unformatted=""; unparsed=""; \
	for file in $(FORMAT_FILES); do \
	  message=$$($(FORMAT) --verify $$file 2>&1 > /dev/null); status=$$?; \
	  if [ $$status -ne 0 ]; then unformatted="$$unformatted $$file"; \
	  elif [ -n "$$message" ]; then unparsed="$$unparsed $$file"; echo "$$message"; fi; \
	done; \
	for file in $$unparsed; do echo "lint: verible cannot check $$file"; done; \
	for file in $$unformatted; do echo "lint: not formatted: $$file"; done; \
	if [ -n "$$unformatted$$unparsed" ]; then echo "lint: run make format"; exit 1; fi
	@echo "lint: passed"

# Format the RTL in place, then follow the mutant table with dv/mutants/run.py --follow.
# A file is replaced only when its text without whitespace is unchanged.
format:
	@echo "format: verible on $(words $(FORMAT_FILES)) files"
	@mkdir -p $(BUILD)/format
	@for file in $(FORMAT_FILES); do \
	  output=$(BUILD)/format/$$(basename $$file); \
	  $(FORMAT) $$file > $$output || { echo "format: verible refused $$file"; exit 1; }; \
	  if [ "$$(tr -d ' \t\n' < $$file)" != "$$(tr -d ' \t\n' < $$output)" ]; then \
	    echo "format: verible changed more than whitespace in $$file"; exit 1; fi; \
	  cmp -s $$file $$output || cp $$output $$file; \
	done
	@echo "format: done"

# The tests run on the coverage build, so that make coverage reports from the same runs. The few
# runs that dv/run_tests.py names run on the full build without coverage.
test:
	@$(PYTHON) dv/run_tests.py --build $(BUILD) --jobs $(JOBS) --coverage

# Stress variants kept out of CI, listed in the README
regress:
	@$(PYTHON) dv/run_tests.py --build $(BUILD) --jobs $(JOBS) --regress

# Line, branch and cover-point report of the last make test, which it runs first when the
# sources have changed since
coverage:
	@$(PYTHON) dv/coverage/report.py --build $(BUILD) --jobs $(JOBS)

elab:
	@mkdir -p $(BUILD)/elab
	@TMPDIR=/tmp yosys -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys
	@echo "elab: passed"

# Pipeline rules on the elaborated design: multiplies, RAM-to-RAM paths, flop arrays
pipeline:
	@mkdir -p $(BUILD)/pipeline
	@TMPDIR=/tmp SFR_CHECK_REPORT=$(abspath $(BUILD))/pipeline/report.txt \
	  yosys -q -l $(BUILD)/pipeline/yosys.log -y syn/check_pipeline.py

# Every mutant of dv/mutants/mutants.tsv against its test on make test's builds, one per core.
# Most of a mutant's time is Verilator and its simulation, which use one core each, so a
# mutant's compile gets one job rather than a share of the cores.
MUTANT_JOBS ?= $(JOBS)

mutants:
	@$(PYTHON) dv/mutants/run.py --jobs $(MUTANT_JOBS) --build $(abspath $(BUILD))/mutants

model:
	@$(MAKE) --no-print-directory -C formal/murphi

# SymbiYosys proofs: the round robin's progress bound, the fabric's firewall and its write share.
# A proof passes only on a PASS line of its own log, so an undecided or crashed run fails, and
# the result line takes the mode and depth from the task's own options.
FORMAL_DIR := $(abspath $(BUILD))/formal

define formal_run
	@echo "formal: $(3)"
	@cd $(dir $(1)) && sby -f -d $(FORMAL_DIR)/$(2) $(notdir $(1)) $(2) > $(FORMAL_DIR)/$(2).log 2>&1; \
	  log=$(FORMAL_DIR)/$(2).log; config=$(FORMAL_DIR)/$(2)/config.sby; \
	  mode=$$(awk '$$1 == "mode" {print $$2}' $$config 2> /dev/null); \
	  depth=$$(awk '$$1 == "depth" {print $$2}' $$config 2> /dev/null); \
	  if ! grep -q "DONE (PASS, rc=0)" $$log; then \
	    tail -5 $$log; echo "formal: $(2) not proved, see $(FORMAL_DIR)/$(2)"; exit 1; \
	  elif grep -q "successful proof by k-induction" $$log; then \
	    echo "formal: $(2) proved, unbounded (k-induction depth $$depth)"; \
	  elif [ "$$mode" = prove ]; then echo "formal: $(2) proved, unbounded"; \
	  elif [ "$$mode" = cover ]; then echo "formal: $(2) passed, every cover reached within $$depth cycles"; \
	  else echo "formal: $(2) passed, bounded to depth $$depth from reset"; fi
endef

formal:
	@for tool in sby yosys-smtbmc yices-smt2 bitwuzla; do \
	  command -v $$tool > /dev/null || { echo "formal: $$tool not found"; exit 1; }; done
	@mkdir -p $(FORMAL_DIR)
	$(call formal_run,formal/sched/sched.sby,heads3,round robin progress bound with three heads)
	$(call formal_run,formal/sched/sched.sby,heads2,round robin progress bound with two heads)
	$(call formal_run,formal/sched/sched.sby,heads3_shared,round robin progress bound with three heads and the dispatch cycles charged)
	$(call formal_run,formal/sched/sched.sby,heads2_shared,round robin progress bound with two heads and the dispatch cycles charged)
	$(call formal_run,formal/sched/sched.sby,cover,round robin bounds reached exactly)
	$(call formal_run,formal/fabric/fabric.sby,port,firewall of one request port)
	$(call formal_run,formal/fabric/fabric.sby,fabric,firewall of the whole fabric on the AXI port)
	$(call formal_run,formal/fabric/fabric.sby,wr_arb,cube writer's share in the write arbiter)
	$(call formal_run,formal/fabric/fabric.sby,caps,per-head caps of the fabric's slots)
	@echo "formal: passed"

# The APB bridge under resets of both domains, kept out of make ci for its CPU time (about
# 15 minutes)
formal-bridge:
	@for tool in sby yosys-abc; do \
	  command -v $$tool > /dev/null || { echo "formal-bridge: $$tool not found"; exit 1; }; done
	@mkdir -p $(FORMAL_DIR)
	$(call formal_run,formal/apb/apb.sby,bridge,APB bridge accesses under resets of both domains)
	@echo "formal-bridge: passed"

synth:
	@$(PYTHON) syn/run_synth.py --build $(BUILD)/synth --config full --jobs $(JOBS)

synth-reduced:
	@$(PYTHON) syn/run_synth.py --build $(BUILD)/synth --config reduced --jobs $(JOBS)

# Gate-level checks of the reduced build's netlists, not in CI. A unit without a netlist in
# $(BUILD)/synth/reduced is synthesized first.
GATE_UNITS       ?= sfr_output
GATE_RESET_UNITS ?= sfr_output sfr_ctrl sfr_sched sfr_fabric sfr_cube_writer sfr_ingest sfr_detect \
                    sfr_range sfr_doppler sfr_angle
GATE_JOBS        ?= 2

gate:
	@$(PYTHON) dv/gate/run_gate.py top --build $(BUILD) --units $(GATE_UNITS) --jobs $(GATE_JOBS)

gate-unit:
	@$(PYTHON) dv/gate/run_gate.py unit --build $(BUILD) --units sfr_output --jobs $(GATE_JOBS)

gate-reset:
	@$(PYTHON) dv/gate/run_gate.py reset --build $(BUILD) --units $(GATE_RESET_UNITS) \
	  --jobs $(GATE_JOBS)

# Place and route of the reduced build with the OpenROAD flow, not in CI. Without UNIT every
# block that syn/pnr/blocks.py finds in a fresh hierarchical synthesis is laid out, two flows at
# a time. UNIT lays out one block: the unit, or with BLOCK the child instance at that path
# (u_pipe, g_head[0].u_head), and with CUT the rest of it after the listed instances under it.
UNIT  ?=
BLOCK ?=
CUT   ?=

pnr:
	@$(PYTHON) syn/pnr/run_pnr.py --build $(BUILD) --jobs $(JOBS) \
	  $(if $(UNIT),--unit $(UNIT)) $(if $(BLOCK),--block '$(BLOCK)') $(if $(CUT),--cut '$(CUT)')

clean:
	rm -rf $(BUILD)
