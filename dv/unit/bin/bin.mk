# Binarizer unit testbench

BIN_BUILD := $(BUILD)/bin
BIN_SEED ?= 1
BIN_MODEL_LIB ?= $(BUILD)/model/libgvemodel.a

BIN_RTL := \
	rtl/pkg/gve_pkg.sv \
	rtl/common/gve_fifo.sv \
	rtl/common/gve_skid.sv \
	rtl/bin/gve_bin_pkg.sv \
	rtl/bin/gve_bin_group.sv \
	rtl/bin/gve_bin.sv

BIN_TB := dv/unit/bin/tb_gve_bin.sv
BIN_DPI := dv/unit/bin/tb_gve_bin_dpi.c
BIN_DPI_HEADER := dv/unit/common/tb_gve_draw.h

.PHONY: unit-bin

$(BIN_BUILD)/sim: $(BIN_RTL) $(BIN_TB) $(BIN_DPI) $(BIN_DPI_HEADER) $(BIN_MODEL_LIB) $(MACRO_LIST)
	@mkdir -p $(BIN_BUILD)
	@echo "unit-bin: building"
	@$(VERILATOR) $(SIM_FLAGS) --Mdir $(BIN_BUILD) -o sim --top-module tb_gve_bin \
		-CFLAGS "-O1 -I$(CURDIR)/dv/model -I$(CURDIR)/dv/unit/common" -f $(MACRO_LIST) $(BIN_RTL) $(BIN_TB) $(CURDIR)/$(BIN_DPI) \
		-LDFLAGS "$(abspath $(BIN_MODEL_LIB)) -lm" > $(BIN_BUILD)/build.log 2>&1 \
		|| { tail -n 40 $(BIN_BUILD)/build.log; echo "FAIL unit-bin: build"; exit 1; }

unit-bin: $(BIN_BUILD)/sim
	@echo "unit-bin: running (seed $(BIN_SEED))"
	@$(BIN_BUILD)/sim +seed=$(BIN_SEED) +verilator+seed+$(BIN_SEED) +verilator+rand+reset+2 \
		$(call coverage_file,unit_bin) | tee $(BIN_BUILD)/run.log
	@grep -q "^PASS tb_gve_bin" $(BIN_BUILD)/run.log
