# Silverfish-RSP build and test

BUILD      ?= build
TOP        := sfr_top
FILELIST   := rtl/sfr_top.f
PYTHON     ?= python3
JOBS       ?= 4

# Shipped builds: full size, and the reduced build used for place and route
BUILD_FULL    :=
BUILD_REDUCED := -GNUM_HEADS=2 -GRANGE_FFT_SIZE=256

VERILATOR_LINT := verilator --lint-only -Wall --top-module $(TOP) syn/lint.vlt -f $(FILELIST)

.PHONY: all ci lint test elab pipeline mutants model formal synth synth-reduced clean

all: ci

ci: lint test elab mutants

lint:
	@echo "lint: verilator full build"
	@$(VERILATOR_LINT) $(BUILD_FULL)
	@echo "lint: verilator reduced build"
	@$(VERILATOR_LINT) syn/lint_reduced.vlt $(BUILD_REDUCED)
	@echo "lint: slang full build"
	@slang --quiet -f $(FILELIST) --top $(TOP)
	@echo "lint: slang reduced build"
	@slang --quiet -f $(FILELIST) --top $(TOP) -G NUM_HEADS=2 -G RANGE_FFT_SIZE=256
	@echo "lint: passed"

test:
	@$(PYTHON) dv/run_tests.py --build $(BUILD) --jobs $(JOBS)

elab:
	@mkdir -p $(BUILD)/elab
	@TMPDIR=/tmp yosys -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys
	@echo "elab: passed"

# Pipeline rules on the elaborated design: multiplies, RAM-to-RAM paths, flop arrays
pipeline:
	@mkdir -p $(BUILD)/pipeline
	@TMPDIR=/tmp SFR_CHECK_REPORT=$(abspath $(BUILD))/pipeline/report.txt \
	  yosys -q -l $(BUILD)/pipeline/yosys.log -y syn/check_pipeline.py

# Every mutant of dv/mutants/mutants.tsv against its test
mutants:
	@$(PYTHON) dv/mutants/run.py --jobs $(JOBS) --build $(abspath $(BUILD))/mutants

model:
	@$(MAKE) --no-print-directory -C formal/murphi

# Firewall proofs of the memory fabric (SymbiYosys), not part of ci
formal:
	@mkdir -p $(BUILD)/formal
	@echo "formal: firewall of one request port, unbounded"
	@cd formal/fabric && sby -f -d $(abspath $(BUILD))/formal/port fabric.sby port > /dev/null \
	  && echo "formal: port proved" || (echo "formal: port not proved, see $(BUILD)/formal/port"; exit 1)
	@echo "formal: firewall of the whole fabric on the AXI port, bounded to 10 cycles from reset"
	@cd formal/fabric && sby -f -d $(abspath $(BUILD))/formal/fabric fabric.sby fabric > /dev/null \
	  && echo "formal: fabric passed to depth 10" || (echo "formal: fabric failed, see $(BUILD)/formal/fabric"; exit 1)
	@echo "formal: passed"

synth:
	@$(PYTHON) syn/run_synth.py --build $(BUILD)/synth --config full --jobs $(JOBS)

synth-reduced:
	@$(PYTHON) syn/run_synth.py --build $(BUILD)/synth --config reduced --jobs $(JOBS)

clean:
	rm -rf $(BUILD)
