# Danube-D2D build: lint, test and elab run in CI; perf prints the measured figures; synth runs
# Yosys on one configuration through the ASAP7 flow's synthesis step.
SHELL := /bin/bash
CONFIGS := BBDFE RFCTL
BUILD ?= build
SV_FILES := $(shell git ls-files '*.sv' '*.svh' 2>/dev/null)
VERIBLE_FLAGS := --column_limit=100 --indentation_spaces=2
export TMPDIR := /tmp

.PHONY: all lint lint-verilator lint-slang lint-format test elab perf synth clean

all: lint test elab

lint: lint-verilator lint-slang lint-format

lint-verilator:
	@for c in $(CONFIGS); do \
	  echo "verilator lint: dnb_d2d_top CONFIG=$$c"; \
	  verilator --lint-only -Wall --timing lint/verilator_waivers.vlt \
	    -f rtl/dnb_rtl.f -f rtl/dnb_chk.f --top-module dnb_d2d_top -GCONFIG=\"$$c\" || exit 1; \
	done

lint-slang:
	@for c in $(CONFIGS); do \
	  echo "slang lint: dnb_d2d_top CONFIG=$$c"; \
	  slang --quiet -f rtl/dnb_rtl.f -f rtl/dnb_chk.f --top dnb_d2d_top -G CONFIG=\"$$c\" \
	    || exit 1; \
	done

lint-format:
	@echo "verible format check: $(words $(SV_FILES)) files"
	@verible-verilog-format --verify $(VERIBLE_FLAGS) $(SV_FILES)

test:
	@dv/bin/run_tests.sh

elab:
	@for c in $(CONFIGS); do \
	  echo "yosys elab: dnb_d2d_top CONFIG=$$c"; \
	  mkdir -p $(BUILD)/elab; \
	  yosys -q -l $(BUILD)/elab/$$c.log -p "read_slang -f rtl/dnb_rtl.f --top dnb_d2d_top \
	    -G CONFIG=\"$$c\"; hierarchy -check -top dnb_d2d_top; proc; flatten; opt_clean; \
	    check -assert -noinit; select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr" \
	    || { echo "elab failed for $$c (see $(BUILD)/elab/$$c.log)"; exit 1; }; \
	done

perf:
	@dv/bin/run_tests.sh top_perf

synth:
	@syn/run_synth.sh

clean:
	rm -rf $(BUILD)
