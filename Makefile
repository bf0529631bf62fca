# Build, lint and test entry points. Build products go to BUILD.
BUILD ?= build
SEEDS ?= 1 2 3
JOBS ?= 4

RTL_F := rtl/chn_acl.f
SIM_F := rtl/sim_models.f
VERILATOR := verilator
VFLAGS := --binary --timing --assert -O2 -Wall -Wno-fatal -j $(JOBS)
export TMPDIR := /tmp

MODEL_SRC := dv/model/chn_ref_parse_pkg.sv dv/model/chn_frame_pkg.sv
EXT_RTL := rtl/chn_acl_pkg.sv rtl/chn_ext_pkg.sv rtl/chn_ext_ip_header.sv \
	rtl/chn_ext_walk_step.sv rtl/chn_key_extract.sv
EXT_TB := dv/tb/ext/chn_ext_cases_pkg.sv dv/tb/ext/chn_ext_tb_pkg.sv \
	dv/tb/ext/chn_ext_if.sv dv/tb/ext/chn_ext_tb.sv
ENG_RTL := rtl/chn_acl_pkg.sv $(wildcard rtl/chn_eng_*.sv) rtl/chn_update_engine.sv
ENG_TB := dv/tb/eng/chn_eng_tb_if.sv dv/tb/eng/chn_eng_model_pkg.sv dv/tb/eng/chn_eng_tb_pkg.sv \
	dv/tb/eng/chn_eng_tests_pkg.sv dv/tb/eng/chn_eng_tb.sv
TOP_TB := dv/tb/top/chn_tb_defs_pkg.sv dv/tb/top/chn_tb_if.sv dv/tb/top/chn_tb_pkg.sv \
	dv/tb/top/chn_tb_top.sv
TOP_DEPS := $(shell cat $(RTL_F)) rtl/sim_models/fakeregfile_128x64.sv $(wildcard dv/checkers/*.sv) \
	$(MODEL_SRC) $(TOP_TB) $(wildcard dv/tb/top/*.svh)
# top-level tests as tables_rows_entries:name:seed
TOP_SIZE := 16_128_64
TOP_TESTS ?= $(addprefix $(TOP_SIZE):,six_rule:1 six_rule:2 random_lookup:1 random_lookup:2 \
	random_lookup:3 random_lookup:4 random_lookup:5 commit_midflight:1 commit_midflight:2 \
	commit_midflight:3 latency:1 latency:2 throughput:1 mapped_v4:1 ovf_not_duplicate:1 \
	irq_status_level:1 cmd_fifo_full:1 csr_readback:1 set_tuple_reuse:1 kick_invariants:1 \
	kick_invariants:2 update_corners:1 protocol_cases:1 fill_target:1 insert_rate_target:1) \
	16_32_64:fill_target:1 16_256_64:fill_target:1
# engine testbench sizes: tables/rows/overflow entries
ENG_SIZES ?= 4/32/16 16/128/64

.PHONY: all lint elab synth test test-ext test-eng test-top test-model mutants model clean

all: lint elab test

# LINT
lint:
	$(VERILATOR) --lint-only -Wall rtl/lint.vlt -f $(RTL_F) -f $(SIM_F) --top-module chn_acl_top
	slang -f $(RTL_F) rtl/sim_models/fakeregfile_128x64.sv --top chn_acl_top
	for file in $(shell cat $(RTL_F)) rtl/sim_models/*.sv; do \
	  verible-verilog-format --verify $$file || exit 1; \
	done

# ELABORATION
elab:
	mkdir -p $(BUILD)
	yosys -q -l $(BUILD)/elab.log -s syn/elab.ys

# SYNTHESIS
# Every run starts from an empty folder, because the flow does not track
# changes to its configuration or to the scripts it sources.
SYNTH_DIR := $(abspath $(BUILD))/synth
SYNTH_FLOW := $(MAKE) --no-print-directory -C $(SYNTH_DIR) -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(SYNTH_DIR)
SYNTH_RESULTS := $(SYNTH_DIR)/reports/asap7/chn_acl_top/base

synth:
	test -n "$(FLOW_HOME)"
	rm -rf $(SYNTH_DIR)
	mkdir -p $(SYNTH_DIR)
	$(SYNTH_FLOW) synth
	$(SYNTH_FLOW) run RUN_SCRIPT=$(abspath syn/chn_acl_sta.tcl) RUN_LOG_NAME_STEM=chn_timing_wc
	python3 scripts/synth_report.py --stat $(SYNTH_RESULTS)/synth_stat.txt \
	  --timing $(SYNTH_RESULTS)/chn_timing_wc.txt --output $(SYNTH_DIR)/report.txt

# TESTS
$(BUILD)/model_check/Vchn_ref_parse_check: $(MODEL_SRC) dv/tb/ext/chn_ext_cases_pkg.sv dv/tb/ext/chn_ref_parse_check.sv
	$(VERILATOR) $(VFLAGS) --top-module chn_ref_parse_check --Mdir $(@D) $^

$(BUILD)/ext_tb/Vchn_ext_tb: $(EXT_RTL) $(MODEL_SRC) $(EXT_TB) dv/checkers/chn_key_extract_checker.sv
	$(VERILATOR) $(VFLAGS) --top-module chn_ext_tb --Mdir $(@D) $^

$(BUILD)/eng_tb_%/Vchn_eng_tb: $(ENG_RTL) $(ENG_TB) dv/checkers/chn_update_engine_checker.sv
	$(VERILATOR) $(VFLAGS) --timescale 1ns/1ps --top-module chn_eng_tb \
	  -GNUM_TABLES=$(word 1,$(subst _, ,$*)) -GROWS_PER_WAY=$(word 2,$(subst _, ,$*)) \
	  -GOVERFLOW_ENTRIES=$(word 3,$(subst _, ,$*)) \
	  --Mdir $(@D) $^

$(BUILD)/top_tb_%/Vchn_tb_top: $(TOP_DEPS)
	$(VERILATOR) $(VFLAGS) --timescale 1ns/1ps --top-module chn_tb_top -Idv/tb/top \
	  -GNUM_TABLES=$(word 1,$(subst _, ,$*)) -GROWS_PER_WAY=$(word 2,$(subst _, ,$*)) \
	  -GOVERFLOW_ENTRIES=$(word 3,$(subst _, ,$*)) \
	  --Mdir $(@D) -f $(RTL_F) -f $(SIM_F) $(wildcard dv/checkers/*.sv) $(MODEL_SRC) $(TOP_TB)

# runs size:test:seed on the top-level testbench built at that size
TOP_BINS := $(sort $(foreach run,$(TOP_TESTS),$(BUILD)/top_tb_$(word 1,$(subst :, ,$(run)))/Vchn_tb_top))

test-top: $(TOP_BINS)
	for run in $(TOP_TESTS); do \
	  size=$${run%%:*}; rest=$${run#*:}; name=$${rest%%:*}; seed=$${rest##*:}; \
	  log=$(BUILD)/top_tb_$$size/$$name.$$seed.log; \
	  $(BUILD)/top_tb_$$size/Vchn_tb_top +TEST=$$name +SEED=$$seed \
	    +verilator+rand+reset+2 +verilator+seed+$$seed > $$log 2>&1; status=$$?; \
	  grep -q "^TEST $$name: PASS" $$log || status=1; \
	  grep -h "^TEST \|(make test)" $$log; \
	  if [ $$status -ne 0 ]; then echo "top test $$name seed $$seed ($$size) failed"; exit 1; fi; \
	done

test-model: $(BUILD)/model_check/Vchn_ref_parse_check
	$<

test-ext: $(BUILD)/ext_tb/Vchn_ext_tb
	for seed in $(SEEDS); do $< +verilator+rand+reset+2 +verilator+seed+$$seed +SEED=$$seed || exit 1; done

ENG_BINS := $(foreach size,$(ENG_SIZES),$(BUILD)/eng_tb_$(subst /,_,$(size))/Vchn_eng_tb)

test-eng: $(ENG_BINS)
	for bin in $(ENG_BINS); do for seed in $(SEEDS); do \
	  $$bin +TEST=all +SEED=$$seed +verilator+rand+reset+2 +verilator+seed+$$seed || exit 1; \
	done; done

test: test-model test-ext test-eng test-top

# MUTANTS (deliberate test bugs, each applied to a copy of the RTL)
mutants:
	python3 scripts/mutants_run.py --build $(BUILD)/mutants -j $(JOBS)

# UPDATE PROTOCOL MODELS (rumur, outside CI)
MODEL_THREADS ?= 4

model:
	mkdir -p $(BUILD)/model
	for name in update_msgs update_pipe; do \
	  rumur --deadlock-detection stuck --threads $(MODEL_THREADS) \
	    --output $(BUILD)/model/$$name.c model/$$name.m || exit 1; \
	  cc -O2 -mcx16 -o $(BUILD)/model/$$name $(BUILD)/model/$$name.c -lpthread || exit 1; \
	  timeout 300 $(BUILD)/model/$$name || exit 1; \
	done

clean:
	rm -rf $(BUILD)
