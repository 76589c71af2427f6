# Pre-selection core testbench

PRESEL_BUILD := $(BUILD)/presel
PRESEL_SEED ?= 1
PRESEL_MODEL_DIR := dv/model
PRESEL_MODEL_C := $(abspath $(filter-out %/gve_cli.c %/gve_dpi.c %/gve_decide.c,$(wildcard $(PRESEL_MODEL_DIR)/*.c)))

PRESEL_RTL := \
	rtl/pkg/gve_pkg.sv \
	rtl/pkg/gve_job_pkg.sv \
	rtl/common/gve_fifo.sv \
	rtl/fetch/gve_fetch_pkg.sv \
	rtl/nbr/gve_nbr_pkg.sv \
	rtl/intra/gve_intra_pkg.sv \
	rtl/intra/gve_intra_presel_pkg.sv \
	rtl/intra/gve_intra_presel_line.sv \
	rtl/intra/gve_intra_window.sv \
	rtl/intra/gve_intra_presel_pred.sv \
	rtl/intra/gve_intra_presel_satd.sv \
	rtl/intra/gve_intra_presel_load.sv \
	rtl/intra/gve_intra_presel_sched.sv \
	rtl/intra/gve_intra_presel.sv

PRESEL_TB := dv/unit/presel/tb_gve_intra_presel.sv dv/unit/presel/tb_presel_dpi.c

.PHONY: unit-presel unit-presel-worst

$(PRESEL_BUILD)/sim_presel: $(PRESEL_RTL) $(PRESEL_TB) $(PRESEL_MODEL_C)
	@mkdir -p $(PRESEL_BUILD)
	@echo "presel: building the testbench in $(PRESEL_BUILD)"
	@$(VERILATOR) --binary --timing --assert -j $(BUILD_JOBS) --x-assign unique --x-initial unique $(COVERAGE_FLAGS) \
		--Mdir $(PRESEL_BUILD) -o sim_presel --top-module tb_gve_intra_presel \
		-CFLAGS "-O1 -I$(abspath $(PRESEL_MODEL_DIR))" -LDFLAGS -lm \
		-f rtl/sim_macros.f -Irtl/pkg $(PRESEL_RTL) $(abspath $(PRESEL_TB)) $(PRESEL_MODEL_C) \
		> $(PRESEL_BUILD)/build.log 2>&1 \
		|| { tail -40 $(PRESEL_BUILD)/build.log; echo "FAIL presel: build"; exit 1; }

unit-presel: $(PRESEL_BUILD)/sim_presel
	@echo "presel: running with seed $(PRESEL_SEED)"
	@$(PRESEL_BUILD)/sim_presel +seed=$(PRESEL_SEED) +verilator+seed+$(PRESEL_SEED) \
		+verilator+rand+reset+2 $(call coverage_file,unit_presel) | tee $(PRESEL_BUILD)/run.log
	@grep -q "^PASS presel" $(PRESEL_BUILD)/run.log

# The worst case of 480 SATD blocks per CTU, against the budget
unit-presel-worst: $(PRESEL_BUILD)/sim_presel
	@echo "presel: running the worst case with seed $(PRESEL_SEED)"
	@$(PRESEL_BUILD)/sim_presel +worst +seed=$(PRESEL_SEED) +verilator+seed+$(PRESEL_SEED) \
		+verilator+rand+reset+2 $(call coverage_file,unit_presel_worst) | tee $(PRESEL_BUILD)/worst.log
	@grep -q "^PASS presel" $(PRESEL_BUILD)/worst.log
