# Gate-level simulation of the synthesized gve_top

GLS_DIR := dv/gls
GLS_BUILD := $(BUILD)/gls
GLS_NETLIST ?= $(abspath $(BUILD))/syn/gve_top/results/asap7/gve_top/base/1_2_yosys.v
GLS_CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_SEED ?= 1
# Compile the netlist's C++ without optimization, because -O1 takes many times
# as long on the generated code of the cells
GLS_OPTIMIZE ?= -O0
# Compile jobs of the netlist build
GLS_JOBS ?= 4
GLS_CLIP ?= +clip=testsrc2 +width=72 +height=40 +qp=22
# The P picture is coded at the intra picture's QP plus 5
GLS_INTER_CLIP ?= +clip=scroll +width=72 +height=40 +qp=27

# Combinational cells of the platform, with its empty physical cells
GLS_LOGIC_CELLS := $(addprefix $(GLS_CELL_DIR)/,asap7sc7p5t_AO_RVT_TT_201020.v asap7sc7p5t_OA_RVT_TT_201020.v \
	asap7sc7p5t_INVBUF_RVT_TT_201020.v asap7sc7p5t_SIMPLE_RVT_TT_201020.v empty.v)

# Flip-flops: the platform's UDP models in Icarus, its Verilator models with
# the cells they lack in Verilator
GLS_ICARUS_CELLS := $(GLS_LOGIC_CELLS) $(GLS_CELL_DIR)/asap7sc7p5t_SEQ_RVT_TT_220101.v
GLS_VERILATOR_CELLS := $(GLS_LOGIC_CELLS) $(GLS_CELL_DIR)/dff.v $(GLS_DIR)/gve_gls_cells.v

GLS_MACROS := $(shell sed -e 's://.*$$::' rtl/sim_macros.f)
GLS_TB_SOURCES := $(filter-out %/gve_tb_top.sv,$(TB_SOURCES)) $(GLS_DIR)/gve_gls_top.sv
GLS_PACKAGES := rtl/pkg/gve_pkg.sv rtl/pkg/gve_job_pkg.sv

# Kept units of the netlist, smallest first
GLS_UNITS := bin cabac regs pack nbr fetch dec inv rate xfm intra
GLS_SPLIT := $(GLS_BUILD)/split
GLS_LIBS := $(GLS_BUILD)/lib

GLS_VERILATOR_FLAGS := --timing --assert --x-assign unique --x-initial unique -j $(GLS_JOBS) \
	--timescale 1ns/1ps -I$(TB_DIR) -Irtl/pkg $(GLS_DIR)/gls_waivers.vlt
GLS_UNIT_LIBS := $(foreach unit,$(GLS_UNITS),$(GLS_LIBS)/$(unit)/libgls_$(unit).a)

.PHONY: gls gls-netlist gls-xcheck gls-top gls-rtl

gls: gls-xcheck gls-top

gls-netlist:
	@test -f $(GLS_NETLIST) || { echo "FAIL gls: no netlist at $(GLS_NETLIST)"; \
		echo "  run make synth SYN_TOP=gve_top, or copy its 1_2_yosys.v there"; exit 1; }
	@echo "gls: netlist $(GLS_NETLIST), $$(grep -c '_ASAP7_75t_R ' $(GLS_NETLIST)) cells," \
		"$$(grep -c '^module \\gve_[a-z]*\$$gve_top\.u_[a-z]* ' $(GLS_NETLIST)) of 11 units kept as modules"

# Leave reset from unknown state in Icarus
gls-xcheck: gls-netlist
	@mkdir -p $(GLS_BUILD)/xcheck
	@echo "gls-xcheck: compiling in Icarus, log in $(GLS_BUILD)/xcheck"
	@/usr/bin/time -f "gls-xcheck: build took %e s, %M KB peak" -o $(GLS_BUILD)/xcheck/build.time \
		iverilog -g2012 -o $(GLS_BUILD)/xcheck/sim.vvp -s gve_gls_xcheck $(GLS_DIR)/gve_gls_xcheck.sv \
		$(GLS_NETLIST) $(GLS_ICARUS_CELLS) $(GLS_MACROS) > $(GLS_BUILD)/xcheck/build.log 2>&1 \
		|| { grep -v 'sorry: ifnone' $(GLS_BUILD)/xcheck/build.log | tail -20; echo "FAIL gls_xcheck: build"; exit 1; }
	@cat $(GLS_BUILD)/xcheck/build.time
	@echo "gls-xcheck: running"
	@( /usr/bin/time -f "gls-xcheck: run took %e s, %M KB peak" vvp -n $(GLS_BUILD)/xcheck/sim.vvp; \
	  echo "simulator exit $$?" ) 2>&1 | tee $(GLS_BUILD)/xcheck/run.log
	@grep -q "^PASS gls_xcheck$$" $(GLS_BUILD)/xcheck/run.log && grep -q "^simulator exit 0$$" $(GLS_BUILD)/xcheck/run.log \
		|| { grep -q "^FAIL gls_xcheck" $(GLS_BUILD)/xcheck/run.log || echo "FAIL gls_xcheck: no result line"; exit 1; }

# Split the netlist into gve_top and one file per unit
$(GLS_SPLIT)/done: $(GLS_NETLIST) $(GLS_DIR)/gls_split.py
	@$(PYTHON) $(GLS_DIR)/gls_split.py $(GLS_NETLIST) $(GLS_SPLIT) $(GLS_UNITS)
	@touch $@

# Verilate and compile each unit into a library of its own, one at a time
# A single Verilator run over the whole netlist, flat or hierarchical, parses
# every cell at once and ran the machine out of memory.
$(GLS_LIBS)/%.a: $(GLS_SPLIT)/done $(GLS_VERILATOR_CELLS) $(GLS_MACROS) $(GLS_DIR)/gls_waivers.vlt
	@mkdir -p $(@D)
	@unit=$(patsubst libgls_%,%,$(basename $(@F))); \
	echo "gls-top: building unit $$unit, log in $(@D)/build.log"; \
	OBJCACHE= /usr/bin/time -f "gls-top: unit $$unit took %e s, %M KB peak" -o $(@D)/build.time \
	  $(TB_VERILATOR) --cc --build $(GLS_VERILATOR_FLAGS) --top-module gls_$$unit --lib-create gls_$$unit \
	  --Mdir $(@D) -CFLAGS "$(GLS_OPTIMIZE) -fPIC" --output-split 20000 --output-split-cfuncs 2000 \
	  $(GLS_PACKAGES) $(GLS_MACROS) $(GLS_SPLIT)/$$unit.v $(GLS_VERILATOR_CELLS) > $(@D)/build.log 2>&1 \
	  || { tail -n 40 $(@D)/build.log; echo "FAIL gls_top: build of unit $$unit"; exit 1; }; \
	cat $(@D)/build.time

# Keep the unit builds in sequence, even under make -j
$(foreach index,$(wordlist 2,$(words $(GLS_UNITS)),$(shell seq $(words $(GLS_UNITS)))),\
$(eval $(word $(index),$(GLS_UNIT_LIBS)): | $(word $(shell expr $(index) - 1),$(GLS_UNIT_LIBS))))

# The picture testbench on the netlist in Verilator, the units linked in
# The cells are read again for any that gve_top keeps outside its units.
$(GLS_BUILD)/top/sim: $(GLS_UNIT_LIBS) $(GLS_TB_SOURCES) $(TB_DEPS) $(TB_MODEL_LIB) $(GLS_DIR)/gls_top_waivers.vlt
	@mkdir -p $(GLS_BUILD)/top
	@echo "gls-top: building the netlist testbench in Verilator, log in $(GLS_BUILD)/top/build.log"
	@/usr/bin/time -f "gls-top: testbench took %e s, %M KB peak" $(TB_VERILATOR) --binary \
		$(GLS_VERILATOR_FLAGS) $(GLS_DIR)/gls_top_waivers.vlt --top-module gve_gls_top --Mdir $(GLS_BUILD)/top -o sim -CFLAGS "$(GLS_OPTIMIZE) -I$(CURDIR)/dv/model" \
		$(GLS_PACKAGES) $(GLS_MACROS) $(GLS_SPLIT)/top.v $(GLS_VERILATOR_CELLS) \
		$(foreach unit,$(GLS_UNITS),$(GLS_LIBS)/$(unit)/gls_$(unit).sv) $(GLS_TB_SOURCES) $(TB_C_SOURCES) \
		-LDFLAGS "$(abspath $(GLS_UNIT_LIBS)) $(abspath $(TB_MODEL_LIB)) -lm" > $(GLS_BUILD)/top/build.log 2>&1 \
		|| { tail -n 40 $(GLS_BUILD)/top/build.log; echo "FAIL gls_top: build"; exit 1; }
	@tail -n 1 $(GLS_BUILD)/top/build.log

# Run one test on a testbench build: the simulator, the test, its clip and
# the log, each test in a subshell of its own
gls_run = ( log=$(4); echo "$(2): running (seed $(GLS_SEED), log $$log)"; \
	( /usr/bin/time -f "$(2): run took %e s, %M KB peak" $(1) +test=$(2) \
	    +cases=$(TB_CASES) $(3) +verilator+seed+$(GLS_SEED) +verilator+rand+reset+2; \
	  echo "simulator exit $$?" ) 2>&1 | tee $$log; \
	if grep -q "^PASS $(2)$$" $$log && grep -q "^simulator exit 0$$" $$log; then exit 0; fi; \
	grep -q "^FAIL $(2)" $$log || echo "FAIL $(2): no result line"; \
	exit 1 )

# Run the intra and the inter test, both to the end
gls_tests = status=0; \
	$(call gls_run,$(1),gls_intra,$(GLS_CLIP),$(2)/gls_intra$(3).log) || status=1; \
	$(call gls_run,$(1),gls_inter,$(GLS_INTER_CLIP),$(2)/gls_inter$(3).log) || status=1; \
	exit $$status

gls-top: gls-netlist $(GLS_BUILD)/top/sim $(TB_CASES)/done
	@$(call gls_tests,$(GLS_BUILD)/top/sim,$(GLS_BUILD),_seed$(GLS_SEED))

# The netlist testbench on the RTL of gve_top, which checks the testbench
# and its seed without a netlist
$(GLS_BUILD)/rtl/sim: $(GLS_TB_SOURCES) $(TB_DEPS) $(TB_RTL_DEPS) $(TB_MODEL_LIB)
	@mkdir -p $(@D)
	@echo "gls-rtl: building the netlist testbench on the RTL, log in $(@D)/build.log"
	@$(TB_VERILATOR) --binary --timing --assert --x-assign unique --x-initial unique -j $(BUILD_JOBS) \
		--timescale 1ns/1ps -I$(TB_DIR) --top-module gve_gls_top --Mdir $(@D) -o sim \
		-CFLAGS "-I$(CURDIR)/dv/model" -MAKEFLAGS OPT_FAST=$(TB_OPTIMIZE) -MAKEFLAGS OPT_SLOW=-O0 \
		$(TB_RTL) $(GLS_TB_SOURCES) $(TB_C_SOURCES) -LDFLAGS "$(abspath $(TB_MODEL_LIB)) -lm" \
		> $(@D)/build.log 2>&1 \
		|| { tail -n 40 $(@D)/build.log; echo "FAIL gls_rtl: build"; exit 1; }

gls-rtl: $(GLS_BUILD)/rtl/sim $(TB_CASES)/done
	@$(call gls_tests,$(GLS_BUILD)/rtl/sim,$(GLS_BUILD)/rtl,_seed$(GLS_SEED))
