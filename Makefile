# Danube-D2D build: lint, test and elab run in CI; perf runs the main scenario and prints the
# measured figures against the specification's targets.
SHELL := /bin/bash
CONFIGS := BBDFE RFCTL
BUILD ?= build
SV_FILES := $(shell git ls-files '*.sv' '*.svh' 2>/dev/null)
VERIBLE_FLAGS := --column_limit=100 --indentation_spaces=2
export TMPDIR := /tmp

.PHONY: all lint lint-verilator lint-slang lint-format lint-sw test elab perf clean

all: lint test elab

lint: lint-verilator lint-slang lint-format lint-sw

lint-verilator:
	@for c in $(CONFIGS); do \
	  echo "verilator lint: dnb_d2d_top CONFIG=$$c"; \
	  verilator --lint-only -Wall --timing lint/verilator_waivers.vlt \
	    -f rtl/dnb_rtl.f -f dv/chk/dnb_chk.f --top-module dnb_d2d_top -GCONFIG=\"$$c\" || exit 1; \
	done

lint-slang:
	@for c in $(CONFIGS); do \
	  echo "slang lint: dnb_d2d_top CONFIG=$$c"; \
	  slang --quiet -f rtl/dnb_rtl.f -f dv/chk/dnb_chk.f --top dnb_d2d_top -G CONFIG=\"$$c\" \
	    || exit 1; \
	done

# --verify only reports the files that would change (with --inplace it takes many files and
# still writes nothing).
lint-format:
	@echo "verible format check: $(words $(SV_FILES)) files"
	@verible-verilog-format --verify --inplace $(VERIBLE_FLAGS) $(SV_FILES)

# The register header and driver compile cleanly (they are not run here).
lint-sw:
	@echo "gcc syntax check: sw/dnb_drv.c"
	@gcc -std=c99 -Wall -Wextra -Werror -fsyntax-only sw/dnb_drv.c

test:
	@dv/bin/run_tests.sh

# elab reads the synthesis view (SYNTHESIS defined: RAMs above 4,096 bits become the ASAP7
# macros, whose simulation models in dv/models/tech stand in for them here), with the
# hierarchy kept as the physical flow keeps it, so that an interface signal driven by two
# units shows as a driver conflict (an error here).
elab:
	@for c in $(CONFIGS); do \
	  echo "yosys elab: dnb_d2d_top CONFIG=$$c"; \
	  mkdir -p $(BUILD)/elab; \
	  yosys -q -l $(BUILD)/elab/$$c.log -e "Driver-driver conflict" -p "read_slang \
	    --keep-hierarchy -D SYNTHESIS -f rtl/dnb_rtl.f \
	    $(wildcard dv/models/tech/*.sv) --top dnb_d2d_top -G CONFIG=\"$$c\"; \
	    hierarchy -check -top dnb_d2d_top; proc; flatten; \
	    opt_clean; check -assert -noinit; \
	    select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr" \
	    || { echo "elab failed for $$c (see $(BUILD)/elab/$$c.log)"; exit 1; }; \
	done

perf:
	@RUNS_ONLY=perf dv/bin/run_tests.sh top_e2e_bb

clean:
	rm -rf $(BUILD)
