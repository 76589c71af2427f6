# Inverse path unit test

INV_BUILD := $(BUILD)/inv
INV_MODEL_PKG ?= dv/model/gve_dpi_pkg.sv
INV_MODEL_NAMES := gve_dpi gve_xfm gve_cabac gve_intra gve_syntax gve_decide gve_encoder gve_decoder gve_frame
INV_MODEL_C ?= $(addprefix dv/model/,$(addsuffix .c,$(INV_MODEL_NAMES)))
INV_MODEL_INC ?= $(CURDIR)/dv/model
INV_SEED ?= 1

INV_RTL := \
	rtl/pkg/gve_pkg.sv \
	rtl/xfm/gve_xfm_coef_pkg.sv \
	rtl/inv/gve_inv_pkg.sv \
	rtl/common/gve_fifo.sv \
	rtl/common/gve_skid.sv \
	rtl/common/gve_ram_sp.sv \
	rtl/macros/gve_fakeram_model.sv \
	rtl/macros/fakeram_64x20.sv \
	rtl/inv/gve_inv_fill.sv \
	rtl/inv/gve_inv_sched.sv \
	rtl/inv/gve_inv_front.sv \
	rtl/inv/gve_inv_dp.sv \
	rtl/inv/gve_inv_tbuf.sv \
	rtl/inv/gve_inv_rob.sv \
	rtl/inv/gve_inv_recon.sv \
	rtl/inv/gve_inv.sv

INV_SOURCES := $(INV_RTL) $(INV_MODEL_PKG) dv/unit/inv/tb_gve_inv.sv

INV_CC ?= cc
INV_MODEL_LIB := $(INV_BUILD)/model/libgve_inv_model.a
INV_MODEL_OBJS := $(patsubst %.c,$(INV_BUILD)/model/%.o,$(notdir $(INV_MODEL_C)))

# Compile the reference model as C, apart from the C++ of the simulator
$(INV_BUILD)/model/%.o: $(INV_MODEL_C)
	@mkdir -p $(INV_BUILD)/model
	@$(INV_CC) -O2 -std=c11 -I$(INV_MODEL_INC) -c $(filter %/$*.c,$(INV_MODEL_C)) -o $@

$(INV_MODEL_LIB): $(INV_MODEL_OBJS)
	@rm -f $@
	@ar rcs $@ $^

.PHONY: unit-inv lint-inv

$(INV_BUILD)/sim/sim: $(INV_SOURCES) $(INV_MODEL_LIB)
	@mkdir -p $(INV_BUILD)/sim
	@echo "unit-inv: building"
	@$(VERILATOR) --binary --timing --assert -j $(BUILD_JOBS) $(COVERAGE_FLAGS) -Wno-fatal --Mdir $(INV_BUILD)/sim -o sim \
		--top-module tb_gve_inv $(INV_SOURCES) $(abspath $(INV_MODEL_LIB)) -LDFLAGS -lm \
		> $(INV_BUILD)/sim/build.log 2>&1 \
		|| { cat $(INV_BUILD)/sim/build.log; echo "FAIL unit-inv: build"; exit 1; }

unit-inv: $(INV_BUILD)/sim/sim
	@echo "unit-inv: running"
	@$(INV_BUILD)/sim/sim +seed=$(INV_SEED) +verilator+seed+$(INV_SEED) +verilator+rand+reset+2 \
		$(call coverage_file,unit_inv)

# Lint of the unit alone
lint-inv:
	@$(VERILATOR) --lint-only -Wall $(LINT_WAIVERS) --top-module gve_inv $(INV_RTL) && echo "PASS lint-inv: verilator"
	@$(SLANG) --top gve_inv $(INV_RTL) && echo "PASS lint-inv: slang"
