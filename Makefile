# Meander-HDLC: lint, elaboration, tests and the demonstration run.
# make lint test elab   (CI)      make sim   (30-channel case, both directions)
SHELL := /bin/bash
CFGS ?= linecard minimal
SYN_CFGS ?= minimal
JOBS ?= $(shell nproc)
BUILD := build
VFLAGS := --timescale 1ns/1ps -Wall rtl/lint/mdh.vlt
PY := python3

.PHONY: all lint elab test sim fullload synth clean
all: lint test elab

lint:
	@for c in $(CFGS); do \
	  echo "lint: verilator $$c"; \
	  verilator --lint-only $(VFLAGS) --top-module mdh_top -f rtl/mdh_$$c.f -f rtl/mdh_sva.f || exit 1; \
	  echo "lint: slang $$c"; \
	  slang --quiet --top mdh_top --timescale 1ns/1ps -Wextra -Werror -f rtl/lint/slang.f -f rtl/mdh_$$c.f -f rtl/mdh_sva.f || exit 1; \
	done

# Yosys reads the synthesis view of each configuration and fails on latches,
# loops, undriven or multiply driven nets. read_slang drives undriven signals
# with x silently, so undriven nets are also checked by Verilator -Wall above
# (UNDRIVEN) and slang's -Wunassigned-variable/-Wundriven-port here.
elab: | $(BUILD)
	@for c in $(CFGS); do \
	  echo "elab: $$c"; \
	  slang --quiet --top mdh_top -DSYNTHESIS -Wunassigned-variable -Wundriven-port -Werror -f rtl/lint/slang.f -f rtl/mdh_$$c.f || exit 1; \
	  TMPDIR=/tmp yosys -q -l $(BUILD)/elab_$$c.log -p "read_slang -DSYNTHESIS --top mdh_top -f rtl/mdh_$$c.f; \
	    hierarchy -check -top mdh_top; proc; flatten; opt_clean; \
	    select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; check -assert; stat" \
	    > /dev/null || { tail -20 $(BUILD)/elab_$$c.log; exit 1; }; \
	done

$(BUILD):
	@mkdir -p $(BUILD)

test: | $(BUILD)
	@$(PY) dv/regress.py test --configs "$(CFGS)" --jobs $(JOBS)

fullload: | $(BUILD)
	@$(PY) dv/regress.py test --configs linecard --cases "fullload fullload_1024 fullload_bunch fullload_bunch32" --top-only --jobs $(JOBS)

sim: | $(BUILD)
	@$(PY) dv/regress.py test --configs linecard --cases ref30 --top-only --jobs $(JOBS)

# Yosys onto IHP SG13G2 with the SRAM macros, then OpenROAD (buffering, STA) at the slow corner
# (needs FLOW_HOME and PDK_ROOT); outputs in build/syn_<cfg>/, not committed.
synth: | $(BUILD)
	@for c in $(SYN_CFGS); do \
	  o=$(BUILD)/syn_$$c; mkdir -p $$o; echo "synth: $$c"; \
	  MDH_CFG=$$c MDH_OUT=$$o yosys -q -l $$o/synth.log -c syn/synth.tcl > /dev/null || exit 1; \
	  MDH_CFG=$$c MDH_OUT=$$o openroad -no_init -exit syn/sta.tcl > $$o/sta.log || exit 1; \
	  grep -A3 "Chip area" $$o/synth_stat.txt; cat $$o/sta_summary.txt; \
	done

clean:
	rm -rf $(BUILD)
