# Build, lint and test entry points. Build products go to BUILD.
BUILD ?= build
SEEDS ?= 1 2 3
JOBS ?= 4

RTL_F := rtl/chn_acl.f
SIM_F := rtl/sim_models.f
VERILATOR := verilator
VFLAGS := --binary --timing --assert -O2 -Wall -Wno-fatal -j $(JOBS)
export TMPDIR := /tmp

MODEL_SRC := dv/model/chn_ref_parse_pkg.sv dv/model/chn_frame_pkg.sv dv/model/chn_pcap_pkg.sv
EXT_RTL := rtl/chn_acl_pkg.sv rtl/chn_ext_pkg.sv rtl/chn_ext_ip_header.sv \
	rtl/chn_ext_walk_step.sv rtl/chn_key_extract.sv
EXT_TB := dv/tb/ext/chn_ext_cases_pkg.sv dv/tb/ext/chn_ext_tb_pkg.sv \
	dv/tb/ext/chn_ext_if.sv dv/tb/ext/chn_ext_tb.sv
ENG_RTL := rtl/chn_acl_pkg.sv rtl/chn_eng_pkg.sv $(filter-out rtl/chn_eng_pkg.sv,$(wildcard rtl/chn_eng_*.sv)) \
	rtl/chn_update_engine.sv
ENG_TB := dv/tb/eng/chn_eng_tb_if.sv dv/tb/eng/chn_eng_model_pkg.sv dv/tb/eng/chn_eng_tb_pkg.sv \
	dv/tb/eng/chn_eng_tests_pkg.sv dv/tb/eng/chn_eng_tb.sv
TOP_TB := dv/tb/top/chn_tb_defs_pkg.sv dv/tb/top/chn_tb_if.sv dv/tb/top/chn_tb_pkg.sv \
	dv/tb/top/chn_tb_top.sv
TOP_DEPS := $(shell cat $(RTL_F)) rtl/sim_models/fakeregfile_128x64.sv $(wildcard dv/checkers/*.sv) \
	$(MODEL_SRC) $(TOP_TB) $(wildcard dv/tb/top/*.svh)
# top-level tests as tables_rows_entries:name:seed
TOP_SIZE := 16_128_64
# parameter range: both ends of every parameter, the cross corners and eight tables
RANGE_SIZES := 4_32_16 16_256_64 4_256_64 16_32_16 8_128_64
RANGE_TESTS := random_lookup:1 counters:1 reset_midtraffic:1 kick_invariants:1
TOP_TESTS ?= $(addprefix $(TOP_SIZE):,six_rule:1 six_rule:2 random_lookup:1 random_lookup:2 \
	random_lookup:3 random_lookup:4 random_lookup:5 commit_midflight:1 commit_midflight:2 \
	commit_midflight:3 latency:1 latency:2 throughput:1 mapped_v4:1 ovf_not_duplicate:1 \
	irq_status_level:1 cmd_fifo_full:1 csr_readback:1 set_tuple_reuse:1 kick_invariants:1 \
	kick_invariants:2 update_corners:1 protocol_cases:1 fill_target:1 insert_rate_target:1 \
	exc_actions:1 exc_actions:2 mutation_campaign:1 mutation_campaign:2 mutation_campaign:3 \
	mutation_campaign:4 pcap_cases:1 pcap_cases:2 insert_rate_target:2 counters:1 counters:2 \
	irq_pending:1 irq_pending:2 reset_midtraffic:1 reset_midtraffic:2) \
	16_32_64:fill_target:1 16_256_64:fill_target:1 4_32_16:elephant_kicks:1 \
	4_32_16:elephant_kicks:2 4_32_16:irq_pending:1 \
	$(foreach size,$(RANGE_SIZES),$(addprefix $(size):,$(RANGE_TESTS)))
# engine testbench sizes: tables/rows/overflow entries
ENG_SIZES ?= 4/32/16 16/128/64

.PHONY: all lint elab synth test test-ext test-eng test-top test-model test-regs test-pcap mutants \
	mutant-proofs model clean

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
	mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS) --top-module chn_ref_parse_check --Mdir $(@D) $^

$(BUILD)/ext_tb/Vchn_ext_tb: $(EXT_RTL) $(MODEL_SRC) $(EXT_TB) dv/checkers/chn_key_extract_checker.sv
	mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS) --top-module chn_ext_tb --Mdir $(@D) $^

$(BUILD)/eng_tb_%/Vchn_eng_tb: $(ENG_RTL) $(ENG_TB) dv/checkers/chn_update_engine_checker.sv
	mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS) --timescale 1ns/1ps --top-module chn_eng_tb \
	  -GNUM_TABLES=$(word 1,$(subst _, ,$*)) -GROWS_PER_WAY=$(word 2,$(subst _, ,$*)) \
	  -GOVERFLOW_ENTRIES=$(word 3,$(subst _, ,$*)) \
	  --Mdir $(@D) $^

$(BUILD)/top_tb_%/Vchn_tb_top: $(TOP_DEPS)
	mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS) --timescale 1ns/1ps --top-module chn_tb_top -Idv/tb/top \
	  -GNUM_TABLES=$(word 1,$(subst _, ,$*)) -GROWS_PER_WAY=$(word 2,$(subst _, ,$*)) \
	  -GOVERFLOW_ENTRIES=$(word 3,$(subst _, ,$*)) \
	  --Mdir $(@D) -f $(RTL_F) -f $(SIM_F) $(wildcard dv/checkers/*.sv) $(MODEL_SRC) $(TOP_TB)

# one log per size:test:seed run, so that make -j runs them side by side
.SECONDEXPANSION:
TOP_LOGS := $(foreach run,$(TOP_TESTS),$(BUILD)/top_runs/$(subst :,.,$(run)).log)

$(BUILD)/top_runs/%.log: $(BUILD)/top_tb_$$(word 1,$$(subst ., ,$$*))/Vchn_tb_top
	@mkdir -p $(@D)
	@name=$(word 2,$(subst ., ,$*)); seed=$(word 3,$(subst ., ,$*)); \
	  $< +TEST=$$name +SEED=$$seed +verilator+rand+reset+2 +verilator+seed+$$seed > $@.tmp 2>&1; \
	  status=$$?; grep -h "^TEST \|(make test)" $@.tmp; \
	  if [ $$status -ne 0 ] || ! grep -q "^TEST $$name: PASS" $@.tmp; then \
	    echo "top test $$name seed $$seed ($(word 1,$(subst ., ,$*))) failed, log $@.tmp"; exit 1; \
	  fi; mv $@.tmp $@

test-top: $(TOP_LOGS)

test-model: $(BUILD)/model_check/Vchn_ref_parse_check
	$<

test-ext: $(BUILD)/ext_tb/Vchn_ext_tb
	for seed in $(SEEDS); do $< +verilator+rand+reset+2 +verilator+seed+$$seed +SEED=$$seed || exit 1; done

ENG_BINS := $(foreach size,$(ENG_SIZES),$(BUILD)/eng_tb_$(subst /,_,$(size))/Vchn_eng_tb)

test-eng: $(ENG_BINS)
	for bin in $(ENG_BINS); do for seed in $(SEEDS); do \
	  $$bin +TEST=all +SEED=$$seed +verilator+rand+reset+2 +verilator+seed+$$seed || exit 1; \
	done; done

# REGISTER HEADER AGAINST THE PACKAGE
# Every object-like CHN_ACL_ macro of the header is printed by a C program and
# compared with the value the package gives for the same name.
REGS_DIR := $(BUILD)/regs
REGS_HEADER := include/chn_acl_regs.h

$(REGS_DIR)/Vchn_regs_dump: rtl/chn_acl_pkg.sv dv/regs/chn_regs_dump.sv
	mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS) --top-module chn_regs_dump --Mdir $(@D) $^

$(REGS_DIR)/chn_regs_dump_c: $(REGS_HEADER) dv/regs/chn_regs_dump.c
	mkdir -p $(@D)
	sed -n 's/^#define[ \t][ \t]*\(CHN_ACL_[A-Z0-9_]*\)[ \t].*/CHN_REGS_SHOW(\1)/p' $(REGS_HEADER) \
	  > $(@D)/chn_regs_list.inc
	cc -std=c99 -pedantic -Wall -Wextra -Werror -Iinclude -I$(@D) -o $@ dv/regs/chn_regs_dump.c

test-regs: $(REGS_DIR)/Vchn_regs_dump $(REGS_DIR)/chn_regs_dump_c
	$(REGS_DIR)/Vchn_regs_dump > $(REGS_DIR)/package.log
	grep '^CHN_ACL_' $(REGS_DIR)/package.log | sort > $(REGS_DIR)/package.txt
	$(REGS_DIR)/chn_regs_dump_c | sort > $(REGS_DIR)/header.txt
	test -s $(REGS_DIR)/header.txt
	diff $(REGS_DIR)/package.txt $(REGS_DIR)/header.txt
	echo "test-regs: $$(wc -l < $(REGS_DIR)/header.txt) constants agree"

test: test-regs test-model test-ext test-eng test-top test-pcap

# PCAP CASES
# The captures must come back byte for byte from their generator before tshark and the parsing
# model are compared on them.
PCAP_CASES := dv/tests/cases

$(BUILD)/pcap_dump/Vchn_pcap_dump: dv/model/chn_ref_parse_pkg.sv dv/model/chn_pcap_pkg.sv dv/tb/pcap/chn_pcap_dump.sv
	mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS) --top-module chn_pcap_dump --Mdir $(@D) $^

test-pcap: $(BUILD)/pcap_dump/Vchn_pcap_dump
	rm -rf $(BUILD)/pcap_regen
	python3 $(PCAP_CASES)/make_captures.py --out $(BUILD)/pcap_regen
	diff -rq -x make_captures.py -x __pycache__ $(PCAP_CASES) $(BUILD)/pcap_regen
	python3 scripts/tshark_check.py --cases $(PCAP_CASES) --dump $< --work $(BUILD)/pcap_check

# MUTANTS (deliberate test bugs, each applied to a copy of the RTL)
mutants:
	python3 scripts/mutants_run.py --build $(BUILD)/mutants -j $(JOBS)

# eqy proofs of the rows the table marks equivalent (outside CI, about ten minutes each)
mutant-proofs:
	python3 scripts/mutants_run.py --build $(BUILD)/mutants --prove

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
