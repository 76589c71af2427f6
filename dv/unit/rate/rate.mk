# Rate estimator unit testbench

RATE_BUILD := $(BUILD)/rate
RATE_SEED ?= 1
RATE_MODEL_LIB ?= $(BUILD)/model/libgvemodel.a

RATE_RTL := \
	rtl/pkg/gve_pkg.sv \
	rtl/pkg/gve_job_pkg.sv \
	rtl/common/gve_fifo.sv \
	rtl/bin/gve_bin_pkg.sv \
	rtl/rate/gve_rate_pkg.sv \
	rtl/rate/gve_rate_tables_pkg.sv \
	rtl/rate/gve_rate_walk.sv \
	rtl/rate/gve_rate_lane.sv \
	rtl/rate/gve_rate_banks.sv \
	rtl/rate/gve_rate_cost.sv \
	rtl/rate/gve_rate.sv

RATE_TB := dv/unit/rate/tb_gve_rate.sv
RATE_DPI := dv/unit/rate/tb_gve_rate_dpi.c

.PHONY: unit-rate unit-rate-inter-ahead

$(RATE_BUILD)/sim: $(RATE_RTL) $(RATE_TB) $(RATE_DPI) $(RATE_MODEL_LIB) $(MACRO_LIST)
	@mkdir -p $(RATE_BUILD)
	@echo "unit-rate: building"
	@$(VERILATOR) $(SIM_FLAGS) --Mdir $(RATE_BUILD) -o sim --top-module tb_gve_rate \
		-CFLAGS "-O1 -I$(CURDIR)/dv/model" -f $(MACRO_LIST) $(RATE_RTL) $(RATE_TB) $(CURDIR)/$(RATE_DPI) \
		-LDFLAGS "$(abspath $(RATE_MODEL_LIB)) -lm" > $(RATE_BUILD)/build.log 2>&1 \
		|| { tail -n 40 $(RATE_BUILD)/build.log; echo "FAIL unit-rate: build"; exit 1; }

unit-rate: $(RATE_BUILD)/sim
	@echo "unit-rate: running (seed $(RATE_SEED))"
	@$(RATE_BUILD)/sim +seed=$(RATE_SEED) +verilator+seed+$(RATE_SEED) +verilator+rand+reset+2 \
		$(call coverage_file,unit_rate) | tee $(RATE_BUILD)/run.log
	@grep -q "^PASS tb_gve_rate" $(RATE_BUILD)/run.log

# Inter candidates of the next CU issued ahead of the current CU's chroma job
unit-rate-inter-ahead: $(RATE_BUILD)/sim
	@echo "unit-rate-inter-ahead: running (seed $(RATE_SEED))"
	@$(RATE_BUILD)/sim +seed=$(RATE_SEED) +mode=1 +verilator+seed+$(RATE_SEED) +verilator+rand+reset+2 \
		$(call coverage_file,unit_rate_inter_ahead) | tee $(RATE_BUILD)/run_inter_ahead.log
	@grep -q "^PASS tb_gve_rate" $(RATE_BUILD)/run_inter_ahead.log
