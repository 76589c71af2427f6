# Intra core unit testbench

INTRA_BUILD := $(BUILD)/intra
INTRA_SEED ?= 1
INTRA_MODEL_LIB ?= $(BUILD)/model/libgvemodel.a

INTRA_RTL := \
	rtl/pkg/gve_pkg.sv \
	rtl/pkg/gve_job_pkg.sv \
	rtl/nbr/gve_nbr_pkg.sv \
	rtl/intra/gve_intra_pkg.sv \
	rtl/common/gve_fifo.sv \
	rtl/intra/gve_intra_line.sv \
	rtl/intra/gve_intra_window.sv \
	rtl/intra/gve_intra_pred.sv \
	rtl/intra/gve_intra_core.sv

INTRA_TB := dv/unit/intra/tb_gve_intra_core.sv
INTRA_DPI := dv/unit/intra/tb_gve_intra_dpi.c

.PHONY: unit-intra

# Build against the reference model library, then run one seed
unit-intra: $(INTRA_MODEL_LIB)
	@mkdir -p $(INTRA_BUILD)
	@echo "intra: building the testbench in $(INTRA_BUILD)"
	@$(VERILATOR) $(SIM_FLAGS) -Wno-fatal --Mdir $(INTRA_BUILD) -o sim_intra \
		--top-module tb_gve_intra_core -CFLAGS "-O1 -I$(CURDIR)/dv/model" \
		-f $(MACRO_LIST) $(INTRA_RTL) $(INTRA_TB) $(CURDIR)/$(INTRA_DPI) \
		-LDFLAGS "$(abspath $(INTRA_MODEL_LIB)) -lm" > $(INTRA_BUILD)/build.log 2>&1 \
		|| { tail -40 $(INTRA_BUILD)/build.log; echo "FAIL unit_intra: build"; exit 1; }
	@echo "intra: running with seed $(INTRA_SEED)"
	@$(INTRA_BUILD)/sim_intra +seed=$(INTRA_SEED) +verilator+seed+$(INTRA_SEED) \
		+verilator+rand+reset+2 $(call coverage_file,unit_intra) | tee $(INTRA_BUILD)/run.log
	@grep -q "^PASS unit_intra" $(INTRA_BUILD)/run.log
