# Angle engine testbench
#
#   make -f dv/angle/angle.mk test BUILD=build/angle

SHELL   := /bin/bash
BUILD   ?= build/angle
PYTHON  ?= python3
JOBS    ?= 2

# Coverage build (COVERAGE=1), each run's data in SFR_COVERAGE_DIR
COVERAGE ?=
COVERAGE_RUN = $(if $(SFR_COVERAGE_DIR),+verilator+coverage+file+$(SFR_COVERAGE_DIR)/unit_angle_$$name.dat)

# The testbench drives its stimulus from clocked processes with blocking
# assignments, so those two warnings are off for it only
TB_FLAGS := --quiet --binary --timing --assert -Wall -Wno-SYNCASYNCNET -Wno-BLKSEQ \
            --x-assign unique --x-initial unique -j $(JOBS) $(if $(COVERAGE),--coverage-line --coverage-user) \
            -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O0" syn/lint.vlt dv/angle/tb.vlt

ANGLE_FILES := rtl/sfr_pkg.sv rtl/common/sfr_ram_array.sv rtl/common/sfr_ram_1r1w.sv rtl/common/sfr_ram_ecc_tap.sv rtl/common/sfr_ram_ecc_merge.sv rtl/common/sfr_fifo.sv \
               $(shell cat rtl/fft/sfr_fft.f) $(shell grep '^rtl/angle/' rtl/sfr_top.f)
CHECKERS    := $(wildcard dv/checkers/sfr_angle*_checker.sv) $(wildcard dv/checkers/sfr_fft_checker.sv) \
               dv/checkers/sfr_ram_ecc_tap_checker.sv
TB_BIN      := $(BUILD)/obj_angle/sfr_angle_tb

# name case seed plusargs, the plusargs separated by colons
TESTS := throughput:throughput:1:+throughput=1 \
         reset:mixed:4:+reset_at=20 \
         mixed:mixed:2:+backpressure=1 \
         mixed_free:mixed:3:+backpressure=0 \
         abort:mixed:5:+abort_at=2500 \
         abort_sweep:sweep:6:+abort_sweep=1:+abort_head=0:+abort_slot=0

.PHONY: test cases clean

test: $(TB_BIN) cases
	@pass=0; fail=0; \
	for test in $(TESTS); do \
	  IFS=: read -r name case seed args <<< "$$test"; \
	  echo "angle test: $$name (case $$case, seed $$seed)"; \
	  if timeout 3600 $(TB_BIN) +case=$(BUILD)/$$case +verilator+rand+reset+2 +verilator+seed+$$seed \
	       $${args//:/ } $(COVERAGE_RUN) > $(BUILD)/$$name.log 2>&1 && grep -q '^angle tb: PASS' $(BUILD)/$$name.log; then \
	    pass=$$((pass + 1)); \
	  else \
	    fail=$$((fail + 1)); \
	  fi; \
	  grep -E '^angle (tb|engine):|Assertion|%Error' $(BUILD)/$$name.log | head -n 30; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	test $$fail -eq 0

cases:
	@mkdir -p $(BUILD)
	@$(PYTHON) dv/angle/gen_angle_case.py throughput $(BUILD)/throughput --seed 1
	@$(PYTHON) dv/angle/gen_angle_case.py mixed $(BUILD)/mixed --seed 2
	@$(PYTHON) dv/angle/gen_angle_case.py mixed $(BUILD)/sweep --seed 5 --cells 96

$(TB_BIN): syn/lint.vlt dv/angle/tb.vlt $(ANGLE_FILES) $(CHECKERS) dv/angle/sfr_angle_tb.sv
	@mkdir -p $(BUILD)
	@echo "angle test: building the testbench"
	@verilator $(TB_FLAGS) -Mdir $(BUILD)/obj_angle --top-module sfr_angle_tb $(filter-out %.vlt,$^) \
	  -o sfr_angle_tb

clean:
	rm -rf $(BUILD)/obj_angle $(BUILD)/throughput $(BUILD)/mixed $(BUILD)/sweep $(BUILD)/*.log
