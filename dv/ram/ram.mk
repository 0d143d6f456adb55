# RAM wrapper testbench, run as: make -f dv/ram/ram.mk test BUILD=build/ram

BUILD ?= build/ram
JOBS  ?= 2

# Coverage build (COVERAGE=1), each run's data in SFR_COVERAGE_DIR
COVERAGE ?=
COVERAGE_RUN = $(if $(SFR_COVERAGE_DIR),+verilator+coverage+file+$(SFR_COVERAGE_DIR)/unit_ram_run.dat)
ROOT  := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

SOURCES := \
  $(ROOT)/rtl/sfr_pkg.sv \
  $(ROOT)/rtl/common/sfr_ram_array.sv \
  $(ROOT)/rtl/common/sfr_ram_1r1w.sv \
  $(ROOT)/rtl/common/sfr_ram_ecc_tap.sv \
  $(ROOT)/rtl/common/sfr_ram_ecc_merge.sv \
  $(ROOT)/dv/ram/sfr_ram_tap_tb.sv \
  $(ROOT)/dv/ram/sfr_ram_tb.sv

.PHONY: test build

build: $(BUILD)/obj/Vsfr_ram_tb

$(BUILD)/obj/Vsfr_ram_tb: $(SOURCES)
	@mkdir -p $(BUILD)
	verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j $(JOBS) $(if $(COVERAGE),--coverage-line --coverage-user) \
	  --top-module sfr_ram_tb -Mdir $(BUILD)/obj $(SOURCES) > $(BUILD)/build.log 2>&1 \
	  || (tail -40 $(BUILD)/build.log; exit 1)

test: build
	@$(BUILD)/obj/Vsfr_ram_tb +verilator+rand+reset+2 +verilator+seed+1 $(COVERAGE_RUN) > $(BUILD)/run.log 2>&1; \
	status=$$?; \
	grep -E "^ram|^tap|passed|FAILED|%Error" $(BUILD)/run.log | tail -40; \
	line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(BUILD)/run.log | tail -1); \
	f=$$(echo "$$line" | sed -n 's/^[0-9]* passed, \([0-9]*\) failed$$/\1/p'); \
	p=$$(echo "$$line" | sed -n 's/^\([0-9]*\) passed, [0-9]* failed$$/\1/p'); \
	if [ $$status -ne 0 ] || [ -z "$$f" ] || [ "$$p" = "0" ]; then echo "ram: run did not finish"; exit 1; fi; \
	test $$f -eq 0
