# Memory fabric testbench, run as: make -f dv/fabric/fabric.mk test BUILD=build/fabric

BUILD  ?= build/fabric
SEEDS  ?= 1 2 3 4
CYCLES ?= 60000
JOBS   ?= 2

# Coverage build (COVERAGE=1), each run's data in SFR_COVERAGE_DIR
COVERAGE ?=
COVERAGE_RUN = $(if $(SFR_COVERAGE_DIR),+verilator+coverage+file+$(SFR_COVERAGE_DIR)/unit_fabric_seed$$seed.dat)
ROOT   := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

SOURCES := \
  $(ROOT)/rtl/sfr_pkg.sv \
  $(ROOT)/rtl/common/sfr_fifo.sv \
  $(ROOT)/rtl/fabric/sfr_fabric_skid.sv \
  $(ROOT)/rtl/fabric/sfr_fabric_order.sv \
  $(ROOT)/rtl/fabric/sfr_fabric_cap.sv \
  $(ROOT)/rtl/fabric/sfr_fabric_room.sv \
  $(ROOT)/rtl/fabric/sfr_fabric_bucket.sv \
  $(ROOT)/rtl/fabric/sfr_fabric_credit.sv \
  $(ROOT)/rtl/fabric/sfr_fabric_local.sv \
  $(ROOT)/rtl/fabric/sfr_fabric_port.sv \
  $(ROOT)/rtl/fabric/sfr_fabric_wr_arb.sv \
  $(ROOT)/rtl/fabric/sfr_fabric_wdata.sv \
  $(ROOT)/rtl/fabric/sfr_fabric_resp_dir.sv \
  $(ROOT)/rtl/fabric/sfr_fabric_resp.sv \
  $(ROOT)/rtl/fabric/sfr_fabric.sv \
  $(ROOT)/rtl/sched/sfr_sched_bucket.sv \
  $(ROOT)/dv/checkers/sfr_fabric_checker.sv \
  $(ROOT)/dv/checkers/sfr_fabric_wr_arb_checker.sv \
  $(ROOT)/dv/checkers/sfr_fabric_port_checker.sv \
  $(ROOT)/dv/checkers/sfr_fabric_share_checker.sv \
  $(ROOT)/dv/tb/sfr_tb_axi_mem.sv

.PHONY: test build

build: $(BUILD)/obj/Vtb_fabric $(BUILD)/late/Vtb_fabric_late

$(BUILD)/obj/Vtb_fabric: $(SOURCES) $(ROOT)/dv/fabric/tb_fabric.sv
	@mkdir -p $(BUILD)
	verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j $(JOBS) $(if $(COVERAGE),--coverage-line --coverage-user) \
	  --top-module tb_fabric -Mdir $(BUILD)/obj $(SOURCES) $(ROOT)/dv/fabric/tb_fabric.sv > $(BUILD)/build.log 2>&1 \
	  || (tail -40 $(BUILD)/build.log; exit 1)

# Directed cases of the per-head caps and the response limit
$(BUILD)/late/Vtb_fabric_late: $(SOURCES) $(ROOT)/dv/fabric/tb_fabric_late.sv
	@mkdir -p $(BUILD)
	verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j $(JOBS) $(if $(COVERAGE),--coverage-line --coverage-user) \
	  --top-module tb_fabric_late -Mdir $(BUILD)/late $(SOURCES) $(ROOT)/dv/fabric/tb_fabric_late.sv > $(BUILD)/build_late.log 2>&1 \
	  || (tail -40 $(BUILD)/build_late.log; exit 1)

test: build
	@pass=0; fail=0; \
	for seed in $(SEEDS); do \
	  echo "fabric: seed $$seed"; \
	  $(BUILD)/obj/Vtb_fabric +verilator+rand+reset+2 +verilator+seed+$$seed +seed=$$seed \
	    +cycles=$(CYCLES) +write_share_min=256 $(COVERAGE_RUN) > $(BUILD)/seed$$seed.log 2>&1; \
	  status=$$?; \
	  grep -E "^(end of run|before reset|outstanding|cube|Write arbiter|completed|FAILED|ERROR|%Error|.*passed)" $(BUILD)/seed$$seed.log | tail -16; \
	  line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(BUILD)/seed$$seed.log | tail -1); \
	  p=$$(echo "$$line" | sed -n 's/^\([0-9]*\) passed, \([0-9]*\) failed$$/\1/p'); \
	  f=$$(echo "$$line" | sed -n 's/^\([0-9]*\) passed, \([0-9]*\) failed$$/\2/p'); \
	  if [ $$status -ne 0 ] || [ -z "$$p" ]; then p=0; f=1; echo "fabric: seed $$seed did not finish"; fi; \
	  pass=$$((pass + p)); fail=$$((fail + f)); \
	done; \
	echo "fabric: caps and response limit"; \
	$(BUILD)/late/Vtb_fabric_late +verilator+rand+reset+2 $(if $(SFR_COVERAGE_DIR),+verilator+coverage+file+$(SFR_COVERAGE_DIR)/unit_fabric_late.dat) > $(BUILD)/late.log 2>&1; \
	status=$$?; \
	grep -E "^(cycle|largest|FAILED|ERROR|%Error)" $(BUILD)/late.log | tail -24; \
	line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(BUILD)/late.log | tail -1); \
	p=$$(echo "$$line" | sed -n 's/^\([0-9]*\) passed, \([0-9]*\) failed$$/\1/p'); \
	f=$$(echo "$$line" | sed -n 's/^\([0-9]*\) passed, \([0-9]*\) failed$$/\2/p'); \
	if [ $$status -ne 0 ] || [ -z "$$p" ]; then p=0; f=1; echo "fabric: directed cases did not finish"; fi; \
	pass=$$((pass + p)); fail=$$((fail + f)); \
	echo "$$pass passed, $$fail failed"; \
	test $$fail -eq 0
