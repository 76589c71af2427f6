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
RATE_TB_COMMON := dv/unit/rate/tb_gve_rate_common.svh
RATE_DPI := dv/unit/rate/tb_gve_rate_dpi.c
RATE_DPI_HEADER := dv/unit/rate/tb_gve_rate_groups.h dv/unit/common/tb_gve_draw.h

.PHONY: unit-rate unit-rate-inter-ahead

$(RATE_BUILD)/sim: $(RATE_RTL) $(RATE_TB) $(RATE_TB_COMMON) $(RATE_DPI) $(RATE_DPI_HEADER) $(RATE_MODEL_LIB) $(MACRO_LIST)
	@mkdir -p $(RATE_BUILD)
	@echo "unit-rate: building"
	@$(VERILATOR) $(SIM_FLAGS) -Idv/unit/rate --Mdir $(RATE_BUILD) -o sim --top-module tb_gve_rate \
		-CFLAGS "-O1 -I$(CURDIR)/dv/model -I$(CURDIR)/dv/unit/common" -f $(MACRO_LIST) $(RATE_RTL) $(RATE_TB) $(CURDIR)/$(RATE_DPI) \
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

# Replay lanes and banks against the model's context states
RATE_LANE_BUILD := $(BUILD)/rate_lane

RATE_LANE_RTL := \
	rtl/pkg/gve_pkg.sv \
	rtl/bin/gve_bin_pkg.sv \
	rtl/rate/gve_rate_pkg.sv \
	rtl/rate/gve_rate_walk.sv \
	rtl/rate/gve_rate_lane.sv \
	rtl/rate/gve_rate_banks.sv

RATE_LANE_TB := dv/unit/rate/tb_gve_rate_lane.sv
RATE_LANE_DPI := dv/unit/rate/tb_gve_rate_lane_dpi.c

.PHONY: unit-rate-lane

$(RATE_LANE_BUILD)/sim: $(RATE_LANE_RTL) $(RATE_LANE_TB) $(RATE_TB_COMMON) $(RATE_LANE_DPI) $(RATE_DPI_HEADER) $(RATE_MODEL_LIB) \
	$(MACRO_LIST)
	@mkdir -p $(RATE_LANE_BUILD)
	@echo "unit-rate-lane: building"
	@$(VERILATOR) $(SIM_FLAGS) -Idv/unit/rate --Mdir $(RATE_LANE_BUILD) -o sim --top-module tb_gve_rate_lane \
		-CFLAGS "-O1 -I$(CURDIR)/dv/model -I$(CURDIR)/dv/unit/common" -f $(MACRO_LIST) $(RATE_LANE_RTL) $(RATE_LANE_TB) \
		$(CURDIR)/$(RATE_LANE_DPI) -LDFLAGS "$(abspath $(RATE_MODEL_LIB)) -lm" > $(RATE_LANE_BUILD)/build.log 2>&1 \
		|| { tail -n 40 $(RATE_LANE_BUILD)/build.log; echo "FAIL unit-rate-lane: build"; exit 1; }

unit-rate-lane: $(RATE_LANE_BUILD)/sim
	@echo "unit-rate-lane: running (seed $(RATE_SEED))"
	@$(RATE_LANE_BUILD)/sim +seed=$(RATE_SEED) +verilator+seed+$(RATE_SEED) +verilator+rand+reset+2 \
		$(call coverage_file,unit_rate_lane) | tee $(RATE_LANE_BUILD)/run.log
	@grep -q "^PASS tb_gve_rate_lane" $(RATE_LANE_BUILD)/run.log
