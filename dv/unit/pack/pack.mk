# Packer unit test

PACK_BUILD := $(BUILD)/pack
PACK_SEED ?= 1

PACK_RTL := \
	rtl/pkg/gve_pkg.sv \
	rtl/pkg/gve_job_pkg.sv \
	rtl/common/gve_fifo.sv \
	rtl/pack/gve_pack_pkg.sv \
	rtl/pack/gve_pack_stream.sv \
	rtl/pack/gve_pack_bursts.sv \
	rtl/pack/gve_pack_recon.sv \
	rtl/pack/gve_pack_axi.sv \
	rtl/pack/gve_pack.sv

PACK_CHECKS := \
	dv/formal/gve_check_pick.sv \
	dv/formal/gve_order_check.sv \
	dv/formal/gve_fifo_bind.sv \
	dv/formal/gve_pack_axi_check.sv \
	dv/formal/gve_pack_axi_bind.sv

PACK_SOURCES := $(PACK_RTL) $(PACK_CHECKS) dv/unit/pack/tb_gve_pack.sv

.PHONY: unit-pack

$(PACK_BUILD)/sim: $(PACK_SOURCES) $(MACRO_LIST)
	@mkdir -p $(PACK_BUILD)
	@echo "unit-pack: building"
	@$(VERILATOR) $(SIM_FLAGS) --Mdir $(PACK_BUILD) -o sim --top-module tb_gve_pack \
		-f $(MACRO_LIST) $(PACK_SOURCES) > $(PACK_BUILD)/build.log 2>&1 \
		|| { tail -n 40 $(PACK_BUILD)/build.log; echo "FAIL unit-pack: build"; exit 1; }

unit-pack: $(PACK_BUILD)/sim
	@echo "unit-pack: running (seed $(PACK_SEED))"
	@$(PACK_BUILD)/sim +seed=$(PACK_SEED) +verilator+seed+$(PACK_SEED) +verilator+rand+reset+2 \
		$(call coverage_file,unit_pack) | tee $(PACK_BUILD)/run.log
	@grep -q "^PASS tb_gve_pack" $(PACK_BUILD)/run.log
