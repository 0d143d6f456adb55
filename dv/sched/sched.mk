# Scheduler testbench

BUILD ?= build/sched
SIM   := $(BUILD)/sim/Vtb_sched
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
         dv/sched/tb_sched.sv

.PHONY: test build

build: $(SIM)

$(SIM): $(SRCS) dv/sched/sched.mk
	@echo "sched: building testbench"
	@mkdir -p $(BUILD)/sim
	@verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 2 \
	  -Mdir $(BUILD)/sim --top-module tb_sched -o Vtb_sched syn/lint.vlt $(SRCS) \
	  > $(BUILD)/build.log 2>&1 || (tail -30 $(BUILD)/build.log; exit 1)

test: $(SIM)
	@python3 dv/sched/run_sched.py --sim $(SIM) --build $(BUILD)
