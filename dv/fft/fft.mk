# FFT core and range pipeline testbenches
#
#   make -f dv/fft/fft.mk test BUILD=build/fft

SHELL   := /bin/bash
BUILD   ?= build/fft
PYTHON  ?= python3
JOBS    ?= 2
SEEDS   ?= 1 2

# Coverage build (COVERAGE=1), each run's data in SFR_COVERAGE_DIR
COVERAGE ?=
COVERAGE_RUN = $(if $(SFR_COVERAGE_DIR),+verilator+coverage+file+$(SFR_COVERAGE_DIR)/unit_fft_seed$$seed.dat)

# Testbenches drive reset from the clock process and use blocking
# assignments in their monitors, so those two warnings are off for them only
TB_FLAGS := --quiet --binary --timing --assert -Wall -Wno-SYNCASYNCNET -Wno-BLKSEQ \
            --x-assign unique --x-initial unique -j $(JOBS) $(if $(COVERAGE),--coverage-line --coverage-user) \
            -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" syn/lint.vlt

CORE_FILES  := rtl/sfr_pkg.sv rtl/common/sfr_ram_array.sv rtl/common/sfr_ram_1r1w.sv rtl/common/sfr_ram_ecc_tap.sv rtl/common/sfr_ram_ecc_merge.sv $(shell cat rtl/fft/sfr_fft.f)
RANGE_FILES := $(CORE_FILES) rtl/range/sfr_range_pipe.sv rtl/range/sfr_range.sv
CHECKERS    := dv/checkers/sfr_fft_checker.sv dv/checkers/sfr_range_pipe_checker.sv \
               dv/checkers/sfr_ram_ecc_tap_checker.sv

BENCH_BIN := $(BUILD)/obj_bench/sfr_fft_bench
BENCH_SRC := dv/fft/sfr_fft_tb.sv dv/fft/sfr_range_tb.sv dv/fft/sfr_fft_bench.sv

.PHONY: test vectors lint-sizes clean

test: vectors $(BENCH_BIN)
	@set -eo pipefail; for seed in $(SEEDS); do \
	  echo "fft test: core and range testbenches, seed $$seed"; \
	  $(BENCH_BIN) +build=$(BUILD) +verilator+rand+reset+2 +verilator+seed+$$seed +verilator+quiet $(COVERAGE_RUN) \
	    | tee $(BUILD)/bench_seed$$seed.log; \
	  grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(BUILD)/bench_seed$$seed.log | tail -n 1 \
	    | grep -Eq '^[1-9][0-9]* passed, 0 failed$$'; \
	done
	@echo "fft test: NumPy comparison of the core outputs"
	@$(PYTHON) dv/fft/fft_vectors.py check $(BUILD)
	@echo "fft test: range SQNR"
	@$(PYTHON) dv/fft/range_vectors.py check $(BUILD)
	@echo "fft test: passed"

vectors:
	@mkdir -p $(BUILD)
	@$(PYTHON) dv/fft/fft_vectors.py gen $(BUILD)
	@$(PYTHON) dv/fft/range_vectors.py gen $(BUILD)

$(BENCH_BIN): dv/fft/tb.vlt $(RANGE_FILES) $(CHECKERS) $(BENCH_SRC)
	@echo "fft test: building the testbench"
	@verilator $(TB_FLAGS) -Mdir $(BUILD)/obj_bench --top-module sfr_fft_bench $^ -o sfr_fft_bench

# Lint the core at the sizes the other engines use
lint-sizes:
	@set -e; for size in 10 9 6 4 3; do \
	  echo "fft lint: MAX_LOG2 $$size"; \
	  verilator --quiet --lint-only -Wall --top-module sfr_fft -GMAX_LOG2=$$size syn/lint.vlt dv/fft/tb.vlt $(CORE_FILES); \
	  slang --quiet $(CORE_FILES) --top sfr_fft -G MAX_LOG2=$$size; \
	done

clean:
	rm -rf $(BUILD)
