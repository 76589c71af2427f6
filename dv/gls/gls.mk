# Gate-level simulation of the synthesized gve_top

GLS_DIR := dv/gls
GLS_BUILD := $(BUILD)/gls
GLS_NETLIST ?= $(abspath $(BUILD))/syn/gve_top/results/asap7/gve_top/base/1_2_yosys.v
GLS_CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_SEED ?= 1
GLS_OPTIMIZE ?= -O1
# Compile jobs of the netlist build, kept low for its memory
GLS_JOBS ?= 2
GLS_CLIP ?= +clip=testsrc2 +width=72 +height=40 +qp=22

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

GLS_VERILATOR_FLAGS := --binary --timing --assert --x-assign unique --x-initial unique -j $(GLS_JOBS) \
	--timescale 1ns/1ps --top-module gve_gls_top -I$(TB_DIR) -Irtl/pkg $(GLS_DIR)/gls_waivers.vlt \
	--hierarchical $(GLS_DIR)/gls_hier.vlt \
	-CFLAGS "$(GLS_OPTIMIZE) -I$(CURDIR)/dv/model" --output-split 20000 --output-split-cfuncs 2000

.PHONY: gls gls-netlist gls-xcheck gls-top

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
	@iverilog -g2012 -o $(GLS_BUILD)/xcheck/sim.vvp -s gve_gls_xcheck $(GLS_DIR)/gve_gls_xcheck.sv \
		$(GLS_NETLIST) $(GLS_ICARUS_CELLS) $(GLS_MACROS) > $(GLS_BUILD)/xcheck/build.log 2>&1 \
		|| { grep -v 'sorry: ifnone' $(GLS_BUILD)/xcheck/build.log | tail -20; echo "FAIL gls_xcheck: build"; exit 1; }
	@echo "gls-xcheck: running"
	@( vvp -n $(GLS_BUILD)/xcheck/sim.vvp; echo "simulator exit $$?" ) 2>&1 | tee $(GLS_BUILD)/xcheck/run.log
	@grep -q "^PASS gls_xcheck$$" $(GLS_BUILD)/xcheck/run.log && grep -q "^simulator exit 0$$" $(GLS_BUILD)/xcheck/run.log \
		|| { grep -q "^FAIL gls_xcheck" $(GLS_BUILD)/xcheck/run.log || echo "FAIL gls_xcheck: no result line"; exit 1; }

# One intra picture through the netlist in Verilator
$(GLS_BUILD)/top/sim: $(GLS_NETLIST) $(GLS_TB_SOURCES) $(TB_DEPS) $(GLS_DIR)/gve_gls_cells.v $(GLS_DIR)/gls_waivers.vlt \
		$(GLS_DIR)/gls_hier.vlt \
		$(TB_MODEL_LIB)
	@mkdir -p $(GLS_BUILD)/top
	@echo "gls-top: building the netlist testbench in Verilator, log in $(GLS_BUILD)/top/build.log"
	@/usr/bin/time -f "gls-top: build took %e s, %M KB peak" $(TB_VERILATOR) $(GLS_VERILATOR_FLAGS) \
		--Mdir $(GLS_BUILD)/top -o sim $(GLS_PACKAGES) $(GLS_MACROS) $(GLS_NETLIST) $(GLS_VERILATOR_CELLS) \
		$(GLS_TB_SOURCES) $(TB_C_SOURCES) -LDFLAGS "$(abspath $(TB_MODEL_LIB)) -lm" > $(GLS_BUILD)/top/build.log 2>&1 \
		|| { tail -n 40 $(GLS_BUILD)/top/build.log; echo "FAIL gls_intra: build"; exit 1; }
	@tail -n 1 $(GLS_BUILD)/top/build.log

gls-top: gls-netlist $(GLS_BUILD)/top/sim $(TB_CASES)/done
	@log=$(GLS_BUILD)/gls_intra.log; echo "gls_intra: running (seed $(GLS_SEED), log $$log)"; \
	( /usr/bin/time -f "gls_intra: run took %e s, %M KB peak" $(GLS_BUILD)/top/sim +test=gls_intra \
	    +cases=$(TB_CASES) $(GLS_CLIP) +verilator+seed+$(GLS_SEED) +verilator+rand+reset+2; \
	  echo "simulator exit $$?" ) 2>&1 | tee $$log; \
	if grep -q "^PASS gls_intra$$" $$log && grep -q "^simulator exit 0$$" $$log; then exit 0; fi; \
	grep -q "^FAIL gls_intra" $$log || echo "FAIL gls_intra: no result line"; \
	exit 1
