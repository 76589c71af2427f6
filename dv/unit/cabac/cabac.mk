# Arithmetic coder unit tests

CABAC_BUILD := $(BUILD)/cabac
CABAC_MODEL_DIR := dv/model
CABAC_MODEL_NAMES := gve_xfm gve_cabac gve_intra gve_syntax gve_decide gve_encoder gve_decoder \
	gve_frame gve_dpi
CABAC_MODEL_HEADERS := $(CABAC_MODEL_DIR)/gve_model.h $(CABAC_MODEL_DIR)/gve_internal.h
CABAC_MODEL_OBJS := $(addprefix $(CABAC_BUILD)/model/,$(addsuffix .o,$(CABAC_MODEL_NAMES)))
CABAC_MODEL_LIB := $(CABAC_BUILD)/model/libgve_cabac_model.a

CABAC_SOURCES := \
	rtl/pkg/gve_pkg.sv \
	rtl/common/gve_fifo.sv \
	rtl/cabac/gve_cabac_pkg.sv \
	rtl/cabac/gve_cabac_ctx.sv \
	rtl/cabac/gve_cabac_range.sv \
	rtl/cabac/gve_cabac_low.sv \
	rtl/cabac/gve_cabac_carry.sv \
	rtl/cabac/gve_cabac_out.sv \
	rtl/cabac/gve_cabac.sv \
	dv/formal/gve_check_pick.sv \
	dv/formal/gve_order_check.sv \
	dv/formal/gve_fifo_bind.sv \
	dv/formal/gve_cabac_range_check.sv \
	dv/formal/gve_cabac_range_bind.sv \
	$(CABAC_MODEL_DIR)/gve_dpi_pkg.sv \
	dv/unit/cabac/tb_gve_cabac.sv

# Compile the reference model as C, apart from the C++ of the simulator
$(CABAC_BUILD)/model/%.o: $(CABAC_MODEL_DIR)/%.c $(CABAC_MODEL_HEADERS)
	@mkdir -p $(CABAC_BUILD)/model
	@$(CC) -std=c11 -O2 -I$(CABAC_MODEL_DIR) -c $< -o $@

$(CABAC_MODEL_LIB): $(CABAC_MODEL_OBJS)
	@rm -f $@
	@ar rcs $@ $^

.PHONY: unit-cabac unit-cabac-ff-carry

# Build one simulator per test: $(1) name, $(2) Verilator parameters
define cabac_sim
$(CABAC_BUILD)/$(1)/sim: $(CABAC_SOURCES) $(CABAC_MODEL_LIB)
	@mkdir -p $(CABAC_BUILD)/$(1)
	@echo "$(1): building"
	@$(VERILATOR) $(SIM_FLAGS) --Mdir $(CABAC_BUILD)/$(1) -o sim --top-module tb_gve_cabac $(2) \
		$(CABAC_SOURCES) $(abspath $(CABAC_MODEL_LIB)) -LDFLAGS -lm \
		> $(CABAC_BUILD)/$(1)/build.log 2>&1 \
		|| { cat $(CABAC_BUILD)/$(1)/build.log; echo "FAIL $(1): build"; exit 1; }
endef

$(eval $(call cabac_sim,unit-cabac,-GFF_CARRY=0 -GSEED=11))
$(eval $(call cabac_sim,unit-cabac-ff-carry,-GFF_CARRY=1 -GSEED=23))

unit-cabac: $(CABAC_BUILD)/unit-cabac/sim
	@echo "unit-cabac: running"
	@$(CABAC_BUILD)/unit-cabac/sim $(SIM_RUN_FLAGS) $(call coverage_file,unit_cabac)

unit-cabac-ff-carry: $(CABAC_BUILD)/unit-cabac-ff-carry/sim
	@echo "unit-cabac-ff-carry: running"
	@$(CABAC_BUILD)/unit-cabac-ff-carry/sim $(SIM_RUN_FLAGS) $(call coverage_file,unit_cabac_ff_carry)
