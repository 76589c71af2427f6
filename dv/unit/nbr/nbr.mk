# Neighbor store unit test

NBR_BUILD := $(BUILD)/nbr
NBR_SEED ?= 1

NBR_RTL := \
	rtl/pkg/gve_pkg.sv \
	rtl/pkg/gve_job_pkg.sv \
	rtl/common/gve_fifo.sv \
	rtl/common/gve_skid.sv \
	rtl/common/gve_ram_sp.sv \
	rtl/nbr/gve_nbr_pkg.sv \
	rtl/nbr/gve_nbr_edge.sv \
	rtl/nbr/gve_nbr_query.sv \
	rtl/nbr/gve_nbr_recon.sv \
	rtl/nbr/gve_nbr_ref.sv \
	rtl/nbr/gve_nbr_commit.sv \
	rtl/nbr/gve_nbr_wout.sv \
	rtl/nbr/gve_nbr.sv

NBR_SOURCES := $(NBR_RTL) dv/unit/nbr/tb_gve_nbr.sv

.PHONY: unit-nbr

$(NBR_BUILD)/sim/sim: $(NBR_SOURCES) $(MACRO_LIST)
	@mkdir -p $(NBR_BUILD)/sim
	@echo "unit-nbr: building"
	@$(VERILATOR) $(SIM_FLAGS) --Mdir $(NBR_BUILD)/sim -o sim --top-module tb_gve_nbr \
		-f $(MACRO_LIST) $(NBR_SOURCES) > $(NBR_BUILD)/sim/build.log 2>&1 \
		|| { tail -n 40 $(NBR_BUILD)/sim/build.log; echo "FAIL unit-nbr: build"; exit 1; }

unit-nbr: $(NBR_BUILD)/sim/sim
	@echo "unit-nbr: running (seed $(NBR_SEED))"
	@$(NBR_BUILD)/sim/sim +seed=$(NBR_SEED) +verilator+seed+$(NBR_SEED) +verilator+rand+reset+2 \
		$(call coverage_file,unit_nbr)
