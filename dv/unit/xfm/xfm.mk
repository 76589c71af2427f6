# Transform unit testbench

BUILD ?= build
VERILATOR ?= verilator
XFM_SEED ?= 1
XFM_BUILD := $(BUILD)/xfm
XFM_MODEL_DIR := dv/model

XFM_RTL := \
	rtl/pkg/gve_pkg.sv \
	rtl/common/gve_fifo.sv \
	rtl/common/gve_ram_sp.sv \
	rtl/xfm/gve_xfm_coef_pkg.sv \
	rtl/xfm/gve_xfm_pkg.sv \
	rtl/xfm/gve_xfm_resid.sv \
	rtl/xfm/gve_xfm_line.sv \
	rtl/xfm/gve_xfm_mac.sv \
	rtl/xfm/gve_xfm_tpose.sv \
	rtl/xfm/gve_xfm_quant.sv \
	rtl/xfm/gve_xfm_scan.sv \
	rtl/xfm/gve_xfm.sv

XFM_DPI_PKG ?= $(XFM_MODEL_DIR)/gve_dpi_pkg.sv
XFM_MODEL_C ?= $(abspath $(filter-out %/gve_cli.c,$(wildcard $(XFM_MODEL_DIR)/*.c)))
XFM_TB := dv/unit/xfm/tb_gve_xfm.sv

.PHONY: unit-xfm

unit-xfm:
	@mkdir -p $(XFM_BUILD)
	@test -f $(XFM_DPI_PKG) || { echo "FAIL xfm: missing $(XFM_DPI_PKG)"; exit 1; }
	@echo "xfm: building the testbench in $(XFM_BUILD)"
	@$(VERILATOR) --binary --timing --assert -j $(BUILD_JOBS) --x-assign unique --x-initial unique $(COVERAGE_FLAGS) \
		-Wno-fatal --Mdir $(XFM_BUILD) -o sim_xfm --top-module tb_gve_xfm \
		-CFLAGS "-O1 -I$(abspath $(XFM_MODEL_DIR))" -LDFLAGS -lm \
		-f rtl/sim_macros.f $(XFM_RTL) $(XFM_DPI_PKG) $(XFM_TB) $(XFM_MODEL_C) \
		> $(XFM_BUILD)/build.log 2>&1 \
		|| { tail -40 $(XFM_BUILD)/build.log; echo "FAIL xfm: build"; exit 1; }
	@echo "xfm: running with seed $(XFM_SEED)"
	@$(XFM_BUILD)/sim_xfm +seed=$(XFM_SEED) +verilator+seed+$(XFM_SEED) +verilator+rand+reset+2 \
		$(call coverage_file,unit_xfm) | tee $(XFM_BUILD)/run.log
	@grep -q "^PASS xfm" $(XFM_BUILD)/run.log

# Level scan testbench, which holds the sender on each group in turn
XFM_SCAN_BUILD := $(BUILD)/xfm_scan
XFM_SCAN_RTL := rtl/pkg/gve_pkg.sv rtl/common/gve_fifo.sv rtl/xfm/gve_xfm_coef_pkg.sv rtl/xfm/gve_xfm_pkg.sv \
	rtl/xfm/gve_xfm_scan.sv

.PHONY: unit-xfm-scan

unit-xfm-scan:
	@mkdir -p $(XFM_SCAN_BUILD)
	@echo "xfm_scan: building the testbench in $(XFM_SCAN_BUILD)"
	@$(VERILATOR) $(SIM_FLAGS) --Mdir $(XFM_SCAN_BUILD) -o sim --top-module tb_gve_xfm_scan \
		-f rtl/sim_macros.f $(XFM_SCAN_RTL) dv/unit/xfm/tb_gve_xfm_scan.sv \
		> $(XFM_SCAN_BUILD)/build.log 2>&1 \
		|| { tail -40 $(XFM_SCAN_BUILD)/build.log; echo "FAIL xfm_scan: build"; exit 1; }
	@echo "xfm_scan: running with seed $(XFM_SEED)"
	@$(XFM_SCAN_BUILD)/sim +seed=$(XFM_SEED) +verilator+seed+$(XFM_SEED) +verilator+rand+reset+2 \
		$(call coverage_file,unit_xfm_scan) | tee $(XFM_SCAN_BUILD)/run.log
	@grep -q "^PASS xfm_scan" $(XFM_SCAN_BUILD)/run.log
