# Top-level testbench targets

TB_DIR := dv/tb
TB_BUILD := $(BUILD)/tb
TB_CASES := $(BUILD)/cases
TB_SEED ?= 1
# Extra plusargs of the simulator, for example +cycle_report_size
TB_PLUSARGS ?=
TB_DECISION ?= full
TB_MODEL_LIB ?= $(BUILD)/model/libgvemodel.a
TB_RTL ?= -f rtl/sim_macros.f -f rtl/gve_top.f
TB_RTL_DEPS ?= $(shell find rtl -name '*.sv' -o -name '*.f' 2>/dev/null)
TB_VERILATOR ?= verilator
# Optimize the per-cycle code only. The rest runs once, at -O0.
TB_OPTIMIZE ?= -O2
# Group the generated C++ into a fixed number of files, whatever the compile
# jobs, so that a mutant's build finds the unchanged groups in the compiler cache
TB_OUTPUT_GROUPS ?= 8

TB_SOURCES := \
	$(TB_DIR)/gve_tb_apb_if.sv \
	$(TB_DIR)/gve_tb_axi_if.sv \
	$(TB_DIR)/gve_tb_cand_if.sv \
	$(TB_DIR)/gve_tb_pkg.sv \
	$(TB_DIR)/gve_tb_top.sv
TB_C_SOURCES := $(CURDIR)/$(TB_DIR)/gve_tb_dpi.c $(CURDIR)/$(TB_DIR)/gve_tb_full_dpi.c $(CURDIR)/$(TB_DIR)/gve_tb_inter_dpi.c \
	$(CURDIR)/$(TB_DIR)/gve_tb_cover_dpi.c $(CURDIR)/$(TB_DIR)/gve_tb_stop_dpi.c
TB_DEPS := $(TB_SOURCES) $(wildcard $(TB_DIR)/*.svh) $(TB_C_SOURCES) dv/model/gve_model.h dv/coverage/testbench.vlt

# Read the early stop nets only where gve_dec has them
TB_STOP_DEFINE := $(if $(shell grep -ls 'quad_stop_skipped' rtl/dec/*.sv),+define+GVE_TB_QUAD_STOP)

TB_FLAGS := $(TB_STOP_DEFINE) --binary --timing --assert --x-assign unique --x-initial unique -j $(BUILD_JOBS) $(TB_COVERAGE_FLAGS) \
	--timescale 1ns/1ps --output-groups $(TB_OUTPUT_GROUPS) \
	--top-module gve_tb_top -I$(TB_DIR) -CFLAGS "-I$(CURDIR)/dv/model" \
	-MAKEFLAGS OPT_FAST=$(TB_OPTIMIZE) -MAKEFLAGS OPT_GLOBAL=$(TB_OPTIMIZE) -MAKEFLAGS OPT_SLOW=-O0

# Tests, each printing PASS or FAIL; the top_two_instances tests run on the two-instance build
TB_TESTS := top_intra_dc8 top_partial_ctu top_reset_first_cycle top_reset_mid_traffic top_two_instances \
	top_ring_full top_abort_mid_frame top_axi_error_read top_axi_error_write \
	top_coder_rate top_carry_chain top_reset_mid_read top_reset_mid_write
TB_TESTS += top_full_decision top_cycles_qp_sweep top_slow_fetch_preselect top_slice_start_reset \
	top_bank_snapshot_check top_regen_cost_check
TB_TESTS += top_inter_basic top_inter_decision top_inter_latency_sweep top_inter_stream_timing \
	top_inter_regen_quadrant top_cycles_inter top_cycles_inter_motion top_queued_packet_held \
	top_abort_during_hold top_reset_mid_packet top_malformed_packet
TB_TESTS += top_two_instances_inter top_ring_full_inter
TB_TESTS += top_presel_slow_two top_abort_repeat_two
TB_TESTS += top_intra32_modes top_carry_chain_mid top_abort_owed_beats top_abort_owed_response
TB_TESTS += top_stop_quadrant top_stop_many_inter32 top_stop_equal_cost top_stop_abort top_flat_intra
TB_TESTS += top_job_gap top_random_traffic top_push_at_reset_edge top_intra_candidate_rule top_plane_wrap
TB_TARGETS := $(subst _,-,$(TB_TESTS))

.PHONY: tb-build tb-cases $(TB_TARGETS)

tb-cases: $(TB_CASES)/done

$(TB_CASES)/done: dv/tests/cases/gen_cases.sh
	@dv/tests/cases/gen_cases.sh $(TB_CASES)
	@touch $@

# Search the model for an input with a long carry-resolved 0xFF run
TB_CARRY_SEARCH := $(BUILD)/search/gve_carry_search

$(TB_CARRY_SEARCH): dv/tests/cases/gve_carry_search.c dv/model/gve_model.h $(TB_MODEL_LIB)
	@mkdir -p $(dir $@)
	@$(MODEL_CC) $(MODEL_CFLAGS) -Idv/model $< $(TB_MODEL_LIB) -lm -o $@

$(TB_CASES)/carry_64x64.txt: $(TB_CARRY_SEARCH)
	@mkdir -p $(TB_CASES)
	@$(TB_CARRY_SEARCH) $(TB_CASES)

top-carry-chain: $(TB_CASES)/carry_64x64.txt

# The same search for a run of 16 to 31 bytes, from 24 zeroed bytes
$(TB_CASES)/carry_mid_64x64.txt: $(TB_CARRY_SEARCH)
	@mkdir -p $(TB_CASES)
	@$(TB_CARRY_SEARCH) $(TB_CASES) carry_mid 24 16 31

top-carry-chain-mid: $(TB_CASES)/carry_mid_64x64.txt

tb-build: $(TB_BUILD)/one/sim $(TB_BUILD)/two/sim

# Build the testbench with one or two instances of gve_top. A build takes the
# lock of its testbench and checks the target again inside it, so that tests
# started side by side build it once, and the mutant copies pass the lock of
# make test, so that a mutant's one-instance build never runs beside the one
# of make test. The two testbenches have locks of their own and can build side
# by side.
TB_BUILD_LOCK ?= $(TB_BUILD)/build.lock

ifeq ($(TB_LOCKED),)
$(TB_BUILD)/one/sim $(TB_BUILD)/two/sim: $(TB_BUILD)/%/sim: $(TB_DEPS) $(TB_RTL_DEPS) $(TB_MODEL_LIB)
	@mkdir -p $(dir $(TB_BUILD_LOCK))
	@flock $(TB_BUILD_LOCK)$(if $(filter two,$*),.two) $(MAKE) -s --no-print-directory TB_LOCKED=1 $@
else
$(TB_BUILD)/one/sim $(TB_BUILD)/two/sim: $(TB_BUILD)/%/sim: $(TB_DEPS) $(TB_RTL_DEPS) $(TB_MODEL_LIB)
	@mkdir -p $(TB_BUILD)/$*
	@echo "tb: building the $* instance testbench"
	@$(TB_VERILATOR) $(TB_FLAGS) -GINSTANCES=$(if $(filter two,$*),2,1) --Mdir $(TB_BUILD)/$* -o sim \
		$(TB_RTL) $(TB_SOURCES) $(TB_C_SOURCES) -LDFLAGS "$(abspath $(TB_MODEL_LIB)) -lm" \
		> $(TB_BUILD)/$*/build.log 2>&1 \
		|| { tail -n 40 $(TB_BUILD)/$*/build.log; echo "FAIL tb build ($*): see $(TB_BUILD)/$*/build.log"; exit 1; }
endif

# Give the regeneration cost check a seed apart from top_full_decision
top-regen-cost-check: TB_SEED = 5

# Run one test; the simulator prints PASS or FAIL, and anything else is a failure
TB_TWO_TARGETS := top-two-instances top-two-instances-inter top-presel-slow-two top-abort-repeat-two
$(filter-out $(TB_TWO_TARGETS),$(TB_TARGETS)): $(TB_BUILD)/one/sim
$(TB_TWO_TARGETS): $(TB_BUILD)/two/sim

$(TB_TARGETS): top-%: $(TB_CASES)/done
	@test=top_$(subst -,_,$*); \
	sim=$(TB_BUILD)/$(if $(filter $(TB_TWO_TARGETS),$@),two,one)/sim; \
	log=$(TB_BUILD)/$$test.log; \
	echo "$$test: running (seed $(TB_SEED), log $$log)"; \
	( $$sim +test=$$test +cases=$(TB_CASES) +decision=$(TB_DECISION) \
	    +verilator+seed+$(TB_SEED) +verilator+rand+reset+2 $(call tb_coverage_file,$$test) $(TB_PLUSARGS); echo "simulator exit $$?" ) 2>&1 | tee $$log; \
	if grep -q "^PASS $$test$$" $$log && grep -q "^simulator exit 0$$" $$log; then exit 0; fi; \
	grep -q "^FAIL $$test" $$log || echo "FAIL $$test: no result line"; \
	exit 1

# Seed sweep outside make test: every test of SWEEP_TESTS at every seed of
# SWEEP_SEEDS on one build, SWEEP_JOBS runs at a time. top_sweep draws its
# picture size, crop, QPs, frame types, slices and timing from the seed.
SWEEP_TESTS ?= top_sweep top_partial_ctu top_inter_decision top_inter_stream_timing top_inter_regen_quadrant \
	top_regen_cost_check top_stop_quadrant top_stop_many_inter32 top_stop_equal_cost top_stop_abort \
	top_abort_mid_frame top_abort_during_hold top_axi_error_read top_axi_error_write top_reset_mid_traffic \
	top_reset_mid_read top_reset_mid_write top_reset_mid_packet
SWEEP_SEEDS ?= $(shell seq 2 11)
SWEEP_JOBS ?= 2
SWEEP_PLUSARGS ?= $(TB_PLUSARGS)
SWEEP_TIMEOUT ?= 3600
SWEEP_LOGS ?= $(BUILD)/sweep
SWEEP_TWO := $(filter $(TB_TWO_TARGETS),$(subst _,-,$(SWEEP_TESTS)))
SWEEP_UNKNOWN := $(filter-out $(TB_TESTS) top_sweep,$(SWEEP_TESTS))
ifneq ($(filter sweep,$(MAKECMDGOALS)),)
ifneq ($(SWEEP_UNKNOWN),)
$(error sweep: no such test: $(SWEEP_UNKNOWN))
endif
endif

.PHONY: sweep
sweep: $(TB_BUILD)/one/sim $(if $(SWEEP_TWO),$(TB_BUILD)/two/sim) $(TB_CASES)/done
	@BUILD=$(BUILD) SWEEP_TESTS="$(strip $(SWEEP_TESTS))" SWEEP_SEEDS="$(strip $(SWEEP_SEEDS))" SWEEP_JOBS=$(SWEEP_JOBS) \
		SWEEP_PLUSARGS="$(SWEEP_PLUSARGS)" SWEEP_TIMEOUT=$(SWEEP_TIMEOUT) SWEEP_LOGS=$(SWEEP_LOGS) TB_DECISION=$(TB_DECISION) \
		SWEEP_TWO_TESTS="$(subst -,_,$(SWEEP_TWO))" dv/scripts/sweep.sh
