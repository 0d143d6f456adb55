# Ingest interference testbench

BUILD ?= build/ingest
JOBS  ?= 2

# Coverage build (COVERAGE=1); the runner puts each run's data in SFR_COVERAGE_DIR
COVERAGE ?=
SIM   := $(BUILD)/sim/Vtb_ingest
# The reduced build's range size, for the window table's banks
SIM_REDUCED := $(BUILD)/sim_reduced/Vtb_ingest
SRCS  := rtl/sfr_pkg.sv \
         rtl/common/sfr_ram_array.sv \
         rtl/common/sfr_ram_1r1w.sv \
         rtl/common/sfr_ram_ecc_tap.sv \
         rtl/common/sfr_ram_ecc_merge.sv \
         rtl/ingest/sfr_ingest_pkg.sv \
         rtl/ingest/sfr_ingest_frame.sv \
         rtl/ingest/sfr_ingest_accum.sv \
         rtl/ingest/sfr_ingest_meta.sv \
         rtl/ingest/sfr_ingest_window.sv \
         rtl/ingest/sfr_ingest_head.sv \
         rtl/ingest/sfr_ingest_taper_rom.sv \
         rtl/ingest/sfr_ingest_pipe.sv \
         rtl/ingest/sfr_ingest.sv \
         dv/checkers/sfr_ingest_checker.sv \
         dv/checkers/sfr_ingest_head_checker.sv \
         dv/checkers/sfr_ingest_meta_checker.sv \
         dv/checkers/sfr_ingest_accum_checker.sv \
         dv/checkers/sfr_ingest_pipe_checker.sv \
         dv/checkers/sfr_ingest_window_checker.sv \
         dv/ingest/tb_ingest.sv

.PHONY: test build

VERILATE = verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j $(JOBS) \
  $(if $(COVERAGE),--coverage-line --coverage-user) --top-module tb_ingest -o Vtb_ingest syn/lint.vlt

build: $(SIM) $(SIM_REDUCED)

$(SIM): $(SRCS) dv/ingest/ingest.mk
	@echo "ingest: building testbench"
	@mkdir -p $(BUILD)/sim
	@$(VERILATE) -Mdir $(BUILD)/sim $(SRCS) \
	  > $(BUILD)/build.log 2>&1 || (tail -30 $(BUILD)/build.log; exit 1)

$(SIM_REDUCED): $(SRCS) dv/ingest/ingest.mk
	@echo "ingest: building testbench at RANGE_FFT_SIZE 256"
	@mkdir -p $(BUILD)/sim_reduced
	@$(VERILATE) -GRANGE_FFT_SIZE=256 -Mdir $(BUILD)/sim_reduced $(SRCS) \
	  > $(BUILD)/build_reduced.log 2>&1 || (tail -30 $(BUILD)/build_reduced.log; exit 1)

test: $(SIM) $(SIM_REDUCED)
	@python3 dv/ingest/run_ingest.py --sim $(SIM) --sim-reduced $(SIM_REDUCED) --build $(BUILD)
