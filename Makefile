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

# Verible formatting of every RTL file
FORMAT       := verible-verilog-format --flagfile=syn/verible_format.flags
FORMAT_FILES := $(sort $(shell find rtl -name '*.sv'))

.PHONY: all ci lint format test elab pipeline mutants model formal synth synth-reduced clean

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

# Firewall and write share proofs of the memory fabric (SymbiYosys), not part of ci
formal:
	@mkdir -p $(BUILD)/formal
	@echo "formal: firewall of one request port, unbounded"
	@cd formal/fabric && sby -f -d $(abspath $(BUILD))/formal/port fabric.sby port > /dev/null \
	  && echo "formal: port proved" || (echo "formal: port not proved, see $(BUILD)/formal/port"; exit 1)
	@echo "formal: firewall of the whole fabric on the AXI port, bounded to 10 cycles from reset"
	@cd formal/fabric && sby -f -d $(abspath $(BUILD))/formal/fabric fabric.sby fabric > /dev/null \
	  && echo "formal: fabric passed to depth 10" || (echo "formal: fabric failed, see $(BUILD)/formal/fabric"; exit 1)
	@echo "formal: cube writer's share in the write arbiter, unbounded"
	@cd formal/fabric && sby -f -d $(abspath $(BUILD))/formal/wr_arb fabric.sby wr_arb > /dev/null \
	  && echo "formal: write arbiter proved" || (echo "formal: write arbiter not proved, see $(BUILD)/formal/wr_arb"; exit 1)
	@echo "formal: passed"

synth:
	@$(PYTHON) syn/run_synth.py --build $(BUILD)/synth --config full --jobs $(JOBS)

synth-reduced:
	@$(PYTHON) syn/run_synth.py --build $(BUILD)/synth --config reduced --jobs $(JOBS)

clean:
	rm -rf $(BUILD)
