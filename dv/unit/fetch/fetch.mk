# Candidate path unit test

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
	rtl/fetch/gve_fetch_cand.sv

FETCH_SOURCES := $(FETCH_RTL) dv/unit/fetch/tb_gve_fetch_cand.sv

.PHONY: unit-fetch

$(FETCH_BUILD)/sim/sim: $(FETCH_SOURCES) $(MACRO_LIST)
	@mkdir -p $(FETCH_BUILD)/sim
	@echo "unit-fetch: building"
	@$(VERILATOR) $(SIM_FLAGS) --Mdir $(FETCH_BUILD)/sim -o sim --top-module tb_gve_fetch_cand \
		-f $(MACRO_LIST) $(FETCH_SOURCES) > $(FETCH_BUILD)/sim/build.log 2>&1 \
		|| { tail -n 40 $(FETCH_BUILD)/sim/build.log; echo "FAIL unit-fetch: build"; exit 1; }

unit-fetch: $(FETCH_BUILD)/sim/sim
	@echo "unit-fetch: running (seed $(FETCH_SEED))"
	@$(FETCH_BUILD)/sim/sim +seed=$(FETCH_SEED) +verilator+seed+$(FETCH_SEED) +verilator+rand+reset+2 \
		| tee $(FETCH_BUILD)/run.log
	@grep -q "^PASS tb_gve_fetch_cand" $(FETCH_BUILD)/run.log
