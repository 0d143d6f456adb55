# Point output testbench, run as: make -f dv/output/output.mk test BUILD=build/output

SHELL := /bin/bash
BUILD ?= build/output
JOBS  ?= 2

# Coverage build (COVERAGE=1), each run's data in SFR_COVERAGE_DIR
COVERAGE ?=
COVERAGE_RUN = $(if $(SFR_COVERAGE_DIR),+verilator+coverage+file+$(SFR_COVERAGE_DIR)/unit_output_$$name.dat)

# Random initial state comes from --x-initial unique and +verilator+rand+reset+2
TB_FLAGS := --quiet --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
            --x-assign unique --x-initial unique -j $(JOBS) $(if $(COVERAGE),--coverage-line --coverage-user) \
            -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

OUTPUT_FILES := rtl/sfr_pkg.sv \
                $(shell grep '^rtl/common/' rtl/sfr_top.f) \
                $(shell grep '^rtl/output/' rtl/sfr_top.f)
CHECKERS     := dv/checkers/sfr_output_checker.sv dv/checkers/sfr_ram_checker.sv
TB_BIN       := $(BUILD)/obj/sfr_output_tb

# name:test:seed
TESTS := basic:basic:1 backpressure:backpressure:2 ring_full:ring_full:3 abort:abort:4 \
         errors:errors:5 stall:stall:6 reset:reset:7 ring_full_slow:ring_full_slow:3 \
         backpressure_17:backpressure:17 backpressure_19:backpressure:19 backpressure_30:backpressure:30 \
         stale_epoch:stale_epoch:8

.PHONY: test build

build: $(TB_BIN)

test: LIST = $(TESTS)

test: $(TB_BIN)
	@pass=0; fail=0; \
	for test in $(LIST); do \
	  IFS=: read -r name case seed <<< "$$test"; \
	  echo "output test: $$name (seed $$seed)"; \
	  if timeout 3600 $(TB_BIN) +test=$$case +verilator+rand+reset+2 +verilator+seed+$$seed $(COVERAGE_RUN) \
	       > $(BUILD)/$$name.log 2>&1 && grep -q "^output tb: PASS $$case" $(BUILD)/$$name.log; then \
	    pass=$$((pass + 1)); \
	  else \
	    fail=$$((fail + 1)); \
	  fi; \
	  grep -E '^output tb: (ERROR|head|PASS|FAIL|[0-9]+ )|Assertion|%Error' $(BUILD)/$$name.log | head -n 40; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	test $$fail -eq 0

$(TB_BIN): syn/lint.vlt $(OUTPUT_FILES) $(CHECKERS) dv/output/sfr_output_tb.sv dv/output/output.mk
	@mkdir -p $(BUILD)
	@echo "output test: building the testbench"
	@verilator $(TB_FLAGS) -Mdir $(BUILD)/obj --top-module sfr_output_tb syn/lint.vlt \
	  $(OUTPUT_FILES) $(CHECKERS) dv/output/sfr_output_tb.sv -o sfr_output_tb > $(BUILD)/build.log 2>&1 \
	  || (tail -40 $(BUILD)/build.log; exit 1)
