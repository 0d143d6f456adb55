# Detection testbench
#
#   make -f dv/detect/detect.mk test BUILD=build/detect

SHELL   := /bin/bash
BUILD   ?= build/detect
PYTHON  ?= python3
JOBS    ?= 2

# Coverage build (COVERAGE=1), each run's data in SFR_COVERAGE_DIR
COVERAGE ?=
COVERAGE_RUN = $(if $(SFR_COVERAGE_DIR),+verilator+coverage+file+$(SFR_COVERAGE_DIR)/unit_detect_$$name.dat)

# The testbench drives its stimulus from clocked processes with blocking
# assignments, so those two warnings are off for it only
TB_FLAGS := --quiet --binary --timing --assert -Wall -Wno-SYNCASYNCNET -Wno-BLKSEQ \
            --x-assign unique --x-initial unique -j $(JOBS) $(if $(COVERAGE),--coverage-line --coverage-user) \
            -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O0" syn/lint.vlt dv/detect/tb.vlt

DETECT_FILES := rtl/sfr_pkg.sv rtl/common/sfr_ram_array.sv rtl/common/sfr_ram_1r1w.sv rtl/common/sfr_ram_ecc_tap.sv rtl/common/sfr_ram_ecc_merge.sv rtl/common/sfr_fifo.sv \
                $(shell grep '^rtl/detect/' rtl/sfr_top.f)
CHECKERS     := $(wildcard dv/checkers/sfr_detect*_checker.sv) dv/checkers/sfr_ram_ecc_tap_checker.sv
TB_BIN       := $(BUILD)/obj_detect/sfr_detect_tb

# name case seed plusargs
TESTS := full:full:1:+pop_pct=60+gap_pct=10 \
         slow_pops:queue:2:+pop_pct=3+gap_pct=0 \
         free:queue:3:+pop_pct=100+gap_pct=0 \
         purge:purge:4:+pop_pct=60+gap_pct=10 \
         rate:rate:5:+pop_pct=100+gap_pct=0+rate_pct=110 \
         excess:excess:6:+pop_pct=100+gap_pct=0

.PHONY: test cases clean

test: $(TB_BIN) cases
	@pass=0; fail=0; \
	for test in $(TESTS); do \
	  IFS=: read -r name case seed args <<< "$$test"; \
	  echo "detect test: $$name (case $$case, seed $$seed)"; \
	  if timeout 3600 $(TB_BIN) +case=$(BUILD)/$$case +out=$(BUILD)/$$name.observed.txt \
	       +verilator+rand+reset+2 +verilator+seed+$$seed $${args//+/ +} $(COVERAGE_RUN) > $(BUILD)/$$name.log 2>&1 \
	     && grep -q '^detect tb: DONE' $(BUILD)/$$name.log \
	     && $(PYTHON) dv/detect/gen_detect_case.py check $(BUILD)/$$case \
	          --observed $(BUILD)/$$name.observed.txt >> $(BUILD)/$$name.log 2>&1; then \
	    pass=$$((pass + 1)); \
	  else \
	    fail=$$((fail + 1)); \
	  fi; \
	  grep -E '^detect (tb|check):|Assertion|%Error' $(BUILD)/$$name.log | head -n 30; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	test $$fail -eq 0

cases:
	@mkdir -p $(BUILD)
	@$(PYTHON) dv/detect/gen_detect_case.py full $(BUILD)/full --seed 1
	@$(PYTHON) dv/detect/gen_detect_case.py queue $(BUILD)/queue --seed 2
	@$(PYTHON) dv/detect/gen_detect_case.py purge $(BUILD)/purge --seed 4
	@$(PYTHON) dv/detect/gen_detect_case.py rate $(BUILD)/rate --seed 5
	@$(PYTHON) dv/detect/gen_detect_case.py excess $(BUILD)/excess --seed 6

$(TB_BIN): syn/lint.vlt dv/detect/tb.vlt $(DETECT_FILES) $(CHECKERS) dv/detect/sfr_detect_tb.sv
	@mkdir -p $(BUILD)
	@echo "detect test: building the testbench"
	@verilator $(TB_FLAGS) -Mdir $(BUILD)/obj_detect --top-module sfr_detect_tb $(filter-out %.vlt,$^) \
	  -o sfr_detect_tb

clean:
	rm -rf $(BUILD)/obj_detect $(BUILD)/full $(BUILD)/queue $(BUILD)/purge $(BUILD)/excess $(BUILD)/*.log $(BUILD)/*.observed.txt
