# Scheduler testbench

BUILD ?= build/sched
JOBS  ?= 2

# Coverage build (COVERAGE=1); the runner puts each run's data in SFR_COVERAGE_DIR
COVERAGE ?=
SIM   := $(BUILD)/sim/Vtb_sched
TURNS := $(BUILD)/turns/Vtb_sched_turns
SRCS  := rtl/sfr_pkg.sv \
         rtl/common/sfr_fifo.sv \
         rtl/sched/sfr_sched_dwrr.sv \
         rtl/sched/sfr_sched_bucket.sv \
         rtl/sched/sfr_sched_head.sv \
         rtl/sched/sfr_sched_range.sv \
         rtl/sched/sfr_sched_stats.sv \
         rtl/sched/sfr_sched.sv \
         dv/checkers/sfr_sched_checker.sv \
         dv/checkers/sfr_sched_dwrr_checker.sv \
         dv/checkers/sfr_sched_stats_checker.sv
TURN_SRCS := rtl/sfr_pkg.sv \
             rtl/sched/sfr_sched_dwrr.sv \
             rtl/sched/sfr_sched_bucket.sv \
             dv/checkers/sfr_sched_dwrr_checker.sv \
             dv/sched/tb_sched_turns.sv

.PHONY: test build

build: $(SIM) $(TURNS)

$(SIM): $(SRCS) dv/sched/tb_sched.sv dv/sched/sched.mk
	@echo "sched: building testbench"
	@mkdir -p $(BUILD)/sim
	@verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j $(JOBS) $(if $(COVERAGE),--coverage-line --coverage-user) \
	  -Mdir $(BUILD)/sim --top-module tb_sched -o Vtb_sched syn/lint.vlt $(SRCS) dv/sched/tb_sched.sv \
	  > $(BUILD)/build.log 2>&1 || (tail -30 $(BUILD)/build.log; exit 1)

$(TURNS): $(TURN_SRCS) dv/sched/sched.mk
	@echo "sched: building turn testbench"
	@mkdir -p $(BUILD)/turns
	@verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j $(JOBS) $(if $(COVERAGE),--coverage-line --coverage-user) \
	  -Mdir $(BUILD)/turns --top-module tb_sched_turns -o Vtb_sched_turns syn/lint.vlt $(TURN_SRCS) \
	  > $(BUILD)/turns_build.log 2>&1 || (tail -30 $(BUILD)/turns_build.log; exit 1)

test: $(SIM) $(TURNS)
	@python3 dv/sched/run_sched.py --sim $(SIM) --turns $(TURNS) --build $(BUILD)
