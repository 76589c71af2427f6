# Register unit testbench

REGS_BUILD := $(BUILD)/regs
REGS_SEED ?= 1

REGS_RTL := \
	rtl/pkg/gve_pkg.sv \
	rtl/pkg/gve_job_pkg.sv \
	rtl/common/gve_fifo.sv \
	rtl/regs/gve_regs_pkg.sv \
	rtl/regs/gve_regs_queue.sv \
	rtl/regs/gve_regs.sv

REGS_TB := dv/unit/regs/tb_gve_regs.sv

REGS_CHECKS := \
	dv/formal/gve_check_pick.sv \
	dv/formal/gve_order_check.sv \
	dv/formal/gve_fifo_bind.sv \
	dv/formal/gve_regs_queue_check.sv \
	dv/formal/gve_regs_queue_bind.sv

.PHONY: unit-regs unit-regs-push-range

$(REGS_BUILD)/sim: $(REGS_RTL) $(REGS_CHECKS) $(REGS_TB) $(MACRO_LIST)
	@mkdir -p $(REGS_BUILD)
	@echo "unit-regs: building"
	@$(VERILATOR) $(SIM_FLAGS) --Mdir $(REGS_BUILD) -o sim --top-module tb_gve_regs \
		-f $(MACRO_LIST) $(REGS_RTL) $(REGS_CHECKS) $(REGS_TB) > $(REGS_BUILD)/build.log 2>&1 \
		|| { tail -n 40 $(REGS_BUILD)/build.log; echo "FAIL unit-regs: build"; exit 1; }

unit-regs: $(REGS_BUILD)/sim
	@echo "unit-regs: running (seed $(REGS_SEED))"
	@$(REGS_BUILD)/sim +seed=$(REGS_SEED) +verilator+seed+$(REGS_SEED) +verilator+rand+reset+2 \
		$(call coverage_file,unit_regs) | tee $(REGS_BUILD)/run.log
	@grep -q "^PASS tb_gve_regs" $(REGS_BUILD)/run.log

unit-regs-push-range: $(REGS_BUILD)/sim
	@echo "unit-regs-push-range: running (seed $(REGS_SEED))"
	@$(REGS_BUILD)/sim +seed=$(REGS_SEED) +oversize +verilator+seed+$(REGS_SEED) +verilator+rand+reset+2 \
		$(call coverage_file,unit_regs_push_range) | tee $(REGS_BUILD)/run_push_range.log
	@grep -q "^PASS tb_gve_regs" $(REGS_BUILD)/run_push_range.log
