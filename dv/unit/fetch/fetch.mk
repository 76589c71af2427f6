# Fetch unit tests: the candidate path and the source path

FETCH_BUILD := $(BUILD)/fetch
FETCH_SEED ?= 1

FETCH_RTL := \
	rtl/pkg/gve_pkg.sv \
	rtl/pkg/gve_job_pkg.sv \
	rtl/common/gve_fifo.sv \
	rtl/common/gve_ram_sp.sv \
	rtl/fetch/gve_fetch_pkg.sv \
	rtl/fetch/gve_fetch_cand_parse.sv \
	rtl/fetch/gve_fetch_cand_buf.sv \
	rtl/fetch/gve_fetch_cand_port.sv \
	rtl/fetch/gve_fetch_cand.sv \
	rtl/fetch/gve_fetch_walk.sv \
	rtl/fetch/gve_fetch_axi.sv \
	rtl/fetch/gve_fetch_src_buf.sv

FETCH_CHECKS := \
	dv/formal/gve_check_pick.sv \
	dv/formal/gve_order_check.sv \
	dv/formal/gve_fifo_bind.sv \
	dv/formal/gve_fetch_axi_check.sv \
	dv/formal/gve_fetch_axi_bind.sv \
	dv/formal/gve_fetch_cand_buf_check.sv \
	dv/formal/gve_fetch_cand_buf_bind.sv

FETCH_SOURCES := $(FETCH_RTL) $(FETCH_CHECKS) dv/unit/fetch/tb_gve_fetch_cand.sv dv/unit/fetch/tb_gve_fetch_src.sv

.PHONY: unit-fetch

# One build per testbench, each with its own top module
$(FETCH_BUILD)/cand/sim $(FETCH_BUILD)/src/sim: $(FETCH_BUILD)/%/sim: $(FETCH_SOURCES) $(MACRO_LIST)
	@mkdir -p $(FETCH_BUILD)/$*
	@echo "unit-fetch: building the $* testbench"
	@$(VERILATOR) $(SIM_FLAGS) --Mdir $(FETCH_BUILD)/$* -o sim --top-module tb_gve_fetch_$* \
		-f $(MACRO_LIST) $(FETCH_RTL) $(FETCH_CHECKS) dv/unit/fetch/tb_gve_fetch_$*.sv > $(FETCH_BUILD)/$*/build.log 2>&1 \
		|| { tail -n 40 $(FETCH_BUILD)/$*/build.log; echo "FAIL unit-fetch: build of the $* testbench"; exit 1; }

unit-fetch: $(FETCH_BUILD)/cand/sim $(FETCH_BUILD)/src/sim
	@echo "unit-fetch: running the candidate path (seed $(FETCH_SEED))"
	@$(FETCH_BUILD)/cand/sim +seed=$(FETCH_SEED) +verilator+seed+$(FETCH_SEED) +verilator+rand+reset+2 \
		$(call coverage_file,unit_fetch.cand) | tee $(FETCH_BUILD)/cand.log
	@echo "unit-fetch: running the source path (seed $(FETCH_SEED))"
	@$(FETCH_BUILD)/src/sim +seed=$(FETCH_SEED) +verilator+seed+$(FETCH_SEED) +verilator+rand+reset+2 \
		$(call coverage_file,unit_fetch.src) | tee $(FETCH_BUILD)/src.log
	@grep -q "^PASS tb_gve_fetch_cand" $(FETCH_BUILD)/cand.log \
		|| { echo "FAIL unit-fetch: candidate path"; exit 1; }
	@grep -q "^PASS tb_gve_fetch_src" $(FETCH_BUILD)/src.log \
		|| { echo "FAIL unit-fetch: source path"; exit 1; }
