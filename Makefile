# Danube-D2D build: lint, core, elab, test and formal run in CI (regress and mutants outside
# it); perf runs the main scenario and prints the measured figures against the specification's
# targets.
SHELL := /bin/bash
CONFIGS := BBDFE RFCTL
BUILD ?= build
SV_FILES := $(shell git ls-files '*.sv' '*.svh' 2>/dev/null)
VERIBLE_FLAGS := --column_limit=100 --indentation_spaces=2
export TMPDIR := /tmp

.PHONY: all lint lint-verilator lint-slang lint-format lint-sw lint-regs lint-syn-tops regs \
  test regress elab perf core clean formal mutants coverage

all: lint test elab

lint: lint-verilator lint-slang lint-format lint-sw lint-regs lint-syn-tops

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

# The units' synthesis tops for make pnr (syn/pnr/syn_tops.f), each linted by both front ends
# in both configurations (lint/verilator_syn_tops.vlt: a top leaves the interface signals
# outside its unit's modports unused).
SYN_TOPS := $(basename $(notdir $(shell grep -v '^//' syn/pnr/syn_tops.f 2>/dev/null)))
lint-syn-tops:
	@for t in $(SYN_TOPS); do for c in $(CONFIGS); do \
	  echo "lint: $$t CONFIG=$$c"; \
	  verilator --lint-only -Wall --timing lint/verilator_waivers.vlt lint/verilator_syn_tops.vlt \
	    -f rtl/dnb_rtl.f -f syn/pnr/syn_tops.f --top-module $$t -GCONFIG=\"$$c\" || exit 1; \
	  slang --quiet -f rtl/dnb_rtl.f -f syn/pnr/syn_tops.f --top $$t -G CONFIG=\"$$c\" || exit 1; \
	done; done

# --verify only reports the files that would change (with --inplace it takes many files and
# still writes nothing).
lint-format:
	@echo "verible format check: $(words $(SV_FILES)) files"
	@verible-verilog-format --verify --inplace $(VERIBLE_FLAGS) $(SV_FILES)

# The register header and driver compile cleanly (they are not run here).
lint-sw:
	@echo "gcc syntax check: sw/dnb_drv.c"
	@gcc -std=c11 -Wall -Wextra -Werror -fsyntax-only sw/dnb_drv.c

# Register map: rtl/regs/dnb_regs.rdl is the source; PeakRDL generates the C header, one
# IP-XACT description per configuration (CAP0, CAP1 and CTRL.RATE_CAP reset values differ) and
# the RTL's constant package rtl/regs/dnb_regs_map_pkg.sv (offsets, field positions and reset
# values, through the project's exporter rtl/regs/peakrdl_sv_fields.py, which
# rtl/regs/peakrdl.toml loads). The header and the package carry Baseband-DFE's reset values of
# those fields. make regs rewrites the
# committed files; lint-regs regenerates them in the build folder and fails on a difference.
RDL := rtl/regs/dnb_regs.rdl
RDL_BBDFE := -P CFG_NUM_MODULES=2 -P CFG_LANES=64 -P CFG_SPARES=4 -P CFG_MAX_RATE=2 \
  -P CFG_FORMATS=7 -P CFG_LANE_WORD_BITS=16 -P CFG_RETRY_DEPTH=64 -P CFG_OUTSTANDING=64 \
  -P CFG_CREDIT_SLOTS=512 -P CFG_DESKEW_LOG2=4
RDL_RFCTL := -P CFG_NUM_MODULES=1 -P CFG_LANES=16 -P CFG_SPARES=2 -P CFG_MAX_RATE=1 \
  -P CFG_FORMATS=3 -P CFG_LANE_WORD_BITS=8 -P CFG_RETRY_DEPTH=16 -P CFG_OUTSTANDING=8 \
  -P CFG_CREDIT_SLOTS=128 -P CFG_DESKEW_LOG2=3
IPXACT_FLAGS := --vendor danube-d2d --library dnb --name dnb_regs --version 1.0

define gen_regs
	peakrdl c-header $(RDL) $(RDL_BBDFE) -o $(1)/dnb_regs.h
	peakrdl ip-xact $(RDL) $(RDL_BBDFE) $(IPXACT_FLAGS) -o $(2)/dnb_regs_bbdfe.xml
	peakrdl ip-xact $(RDL) $(RDL_RFCTL) $(IPXACT_FLAGS) -o $(2)/dnb_regs_rfctl.xml
	PYTHONDONTWRITEBYTECODE=1 peakrdl --peakrdl-cfg rtl/regs/peakrdl.toml sv-fields $(RDL) \
	  $(RDL_BBDFE) --package dnb_regs_map_pkg -o $(2)/dnb_regs_map_pkg.sv
endef

regs:
	$(call gen_regs,sw,rtl/regs)

lint-regs:
	@echo "peakrdl: generated register files up to date"
	@rm -rf $(BUILD)/regs && mkdir -p $(BUILD)/regs
	@$(call gen_regs,$(BUILD)/regs,$(BUILD)/regs)
	@diff -q $(BUILD)/regs/dnb_regs.h sw/dnb_regs.h
	@diff -q $(BUILD)/regs/dnb_regs_bbdfe.xml rtl/regs/dnb_regs_bbdfe.xml
	@diff -q $(BUILD)/regs/dnb_regs_rfctl.xml rtl/regs/dnb_regs_rfctl.xml
	@diff -q $(BUILD)/regs/dnb_regs_map_pkg.sv rtl/regs/dnb_regs_map_pkg.sv

# test: the CI regression, the runs and seeds each test.cfg lists for it (TEST_RUNS,
# TEST_SEEDS); regress: every run with every seed of SEEDS and REGRESS_SEEDS, then coverage and
# the mutants (also after a failed step; any failing fails the target). Both print each
# folder's build and run CPU seconds and their total (dv/tests/README.md).
test:
	@TIER=test dv/bin/run_tests.sh

regress:
	@rc=0; TIER=regress dv/bin/run_tests.sh || rc=1; \
	  $(MAKE) --no-print-directory coverage || rc=1; \
	  $(MAKE) --no-print-directory mutants || rc=1; exit $$rc

# coverage: make test's runs (TIER=test) built again with COVERAGE=1 in their own folder
# (dv/bin/run_test.sh then builds with --coverage-line --coverage-expr --coverage-user and
# every run writes its own data file), then dv/coverage/report.py merges those files with
# verilator_coverage: the table per rtl unit folder (lines, branches, expressions), the
# exclusions of dv/coverage/exclusions.txt, the cover points of dv/coverage/cover_points.txt.
# It fails when a run that passed has no data file (a known-issue run that ended on $stop
# writes none and is counted apart), a unit is below the floor, or a listed cover point was
# not reached. Not in CI: the instrumented builds do not fit a two-core machine's CI time
# beside make test (README). COV_TESTS=<folder> reports on an instrumented suite run already
# there, without running it.
COV_DIR := $(abspath $(BUILD))/cov_tests
coverage:
	@rc=0; if [ -z "$(COV_TESTS)" ]; then \
	  COVERAGE=1 TIER=test BUILD_DIR=$(COV_DIR) dv/bin/run_tests.sh || rc=1; \
	  fi; \
	  python3 dv/coverage/report.py $(or $(COV_TESTS),$(COV_DIR)) $(abspath $(BUILD))/coverage \
	    || rc=1; exit $$rc

# FuseSoC core: its file list must be rtl/dnb_rtl.f expanded in order; then the core is
# listed and linted through FuseSoC (Verilator, RF-control).
core:
	@echo "fusesoc: dnb_d2d.core file list against rtl/dnb_rtl.f"
	@python3 -c 'import sys; \
	  ex = lambda f: sum([ex(l[3:].strip()) if l.startswith("-f ") else [l] for l in \
	    [x.split("//")[0].strip() for x in open(f)] if l and not l.startswith("+")], []); \
	  core = [l.strip()[2:] for l in open("dnb_d2d.core") if l.strip().startswith("- rtl/")]; \
	  sys.exit(0 if core == ex("rtl/dnb_rtl.f") else "dnb_d2d.core lists other files than rtl/dnb_rtl.f")'
	@fusesoc --cores-root . core-info danube:ip:dnb_d2d
	@fusesoc --cores-root . run --build-root $(BUILD)/fusesoc --target lint_rfctl danube:ip:dnb_d2d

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

# formal: the SymbiYosys proofs of dv/formal, one line per proof and "N proved, N not proved";
# an undecided, failed or timed-out proof fails the target.
formal:
	@BUILD_DIR=$(abspath $(BUILD))/formal dv/formal/run.sh

# mutants: each row of dv/mutants/mutants.tsv (a deliberate one-line test bug) applied to a
# copy of the tree and run against its test; one line per row and the count line. Fails on an
# unlisted survivor, a row that does not build or is undecided, or fewer than 30 rows present.
mutants:
	@BUILD_DIR=$(abspath $(BUILD))/mutants dv/mutants/run.sh

clean:
	rm -rf $(BUILD)

# synth (not in CI): the stock OpenROAD flow's synthesis on ASAP7 from syn/config.mk and the
# project's SDC, whole design with its hierarchy kept, then OpenSTA at the slow corner before
# placement (syn/sta.tcl), then syn/report.py prints the table per configuration and unit.
# SYNTH_CONFIGS picks the configurations; each run's peak memory is in its time.log.
FLOW_HOME ?= /opt/orfs/flow
SYNTH_CONFIGS ?= RFCTL BBDFE
SYNTH_DIR := $(abspath $(BUILD))/synth
# Slow corner: the platform's SS standard-cell libraries (regular VT) and the macros.
SYNTH_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_LIBS := $(foreach g,AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz,\
  $(SYNTH_LIB_DIR)/asap7sc7p5t_$(g)) $(wildcard $(SYNTH_LIB_DIR)/fakeram7_*.lib) \
  $(wildcard $(SYNTH_LIB_DIR)/fakeregfile_*.lib)

.PHONY: synth
synth:
	@for c in $(SYNTH_CONFIGS); do \
	  d=$(SYNTH_DIR)/logs/asap7/dnb_d2d/$$c; mkdir -p $$d; echo "synth: CONFIG=$$c"; \
	  /usr/bin/time -v -o $$d/time.log $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	    DESIGN_CONFIG=$(CURDIR)/syn/config.mk DNB_ROOT=$(CURDIR) WORK_HOME=$(SYNTH_DIR) \
	    DNB_CONFIG=$$c synth > $$d/flow.log 2>&1 \
	    || { echo "synth failed for $$c (see $$d/flow.log)"; exit 1; }; \
	  DNB_RESULTS=$(SYNTH_DIR)/results/asap7/dnb_d2d/$$c DNB_SDC=syn/dnb_d2d.sdc \
	    DNB_LIBS="$(SYNTH_LIBS)" sta -no_init -exit syn/sta.tcl > $$d/sta.log 2>&1 \
	    || { echo "sta failed for $$c (see $$d/sta.log)"; exit 1; }; \
	done
	@python3 syn/report.py $(SYNTH_DIR) $(SYNTH_CONFIGS)

# pnr (not in CI): the stock OpenROAD flow lays out RF-control unit by unit (the whole design
# is past 40,000 cells), each from its synthesis top (syn/pnr/syn_tops.f, kept beside
# each unit) with syn/pnr/config.mk and syn/pnr/dnb_unit.sdc, to the final
# report; then syn/pnr/corners.tcl times the routed unit per corner and syn/pnr/report.py
# prints the table. PNR_UNITS picks the units; each run's time and peak memory are in its
# time.log. A unit whose flow fails is reported and fails the target after the others ran.
PNR_UNITS ?= ltsm regs sb_ctrl prot_tracker prot_tx phy
PNR_DIR := $(abspath $(BUILD))/pnr
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk DNB_ROOT=$(CURDIR) WORK_HOME=$(PNR_DIR)

.PHONY: pnr
pnr:
	@bad=0; for u in $(PNR_UNITS); do \
	  d=$(PNR_DIR)/logs/asap7/dnb_$$u/RFCTL; mkdir -p $$d; echo "pnr: $$u"; \
	  /usr/bin/time -v -o $$d/time.log $(PNR_FLOW) DNB_UNIT=$$u finish > $$d/flow.log 2>&1 \
	    || { echo "pnr failed for $$u (see $$d/flow.log)"; bad=1; continue; }; \
	  $(PNR_FLOW) DNB_UNIT=$$u RUN_SCRIPT=$(CURDIR)/syn/pnr/corners.tcl \
	    RUN_LOG_NAME_STEM=corners run > /dev/null 2>&1 \
	    || { echo "corner timing failed for $$u (see $$d/corners.log)"; bad=1; }; \
	done; python3 syn/pnr/report.py $(PNR_DIR) $(PNR_UNITS) && exit $$bad

# netlist-test (not in CI): RF-control's synthesized netlist of the whole design (make synth
# SYNTH_CONFIGS=RFCTL; NETLIST names another) with the platform's standard-cell models.
# 1. Icarus, from X: dv/netlist/tb_netlist_reset.sv, every control output known after reset
#    (the platform's *RVT*.v models and empty.v; macro models driving X after a cycle without
#    a read).
# 2. Verilator: tb_top_e2e with the netlist in place of the RTL top (dv/netlist/dnb_d2d_top.sv,
#    the RTL top's header around the netlist), one run of the mixed
#    test (NETLIST_ARGS), with the platform's combinational models, its flow's dff.v and the
#    project's models of the other sequential cells it uses (dv/netlist, dv/models/tech); the
#    macro models hold their read data while not read, as the integration section requires of
#    the macros (NETLIST_VDEFS=+define+DNB_MACRO_X_UNREAD drives X instead).
NETLIST ?= $(SYNTH_DIR)/results/asap7/dnb_d2d/RFCTL/1_2_yosys.v
NL_DIR := $(abspath $(BUILD))/netlist
NL_CELLS := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
NL_MACROS := $(wildcard dv/models/tech/fake*.sv)
NETLIST_ARGS ?= +test=mixed +bursts=12 +seed=1
NETLIST_VDEFS ?=

.PHONY: netlist-test netlist-reset netlist-e2e
netlist-test: netlist-reset netlist-e2e

$(NL_DIR)/dnb_d2d_top_netlist.v: $(NETLIST)
	@mkdir -p $(NL_DIR)
	@sed 's/^module dnb_d2d_top(/module dnb_d2d_top_netlist(/' $< > $@
	@grep -q '^module dnb_d2d_top_netlist(' $@ || { echo "netlist-test: no dnb_d2d_top in $<"; \
	  rm -f $@; exit 1; }

netlist-reset: $(NL_DIR)/dnb_d2d_top_netlist.v
	@echo "netlist-test: Icarus, RF-control netlist from X"
	@iverilog -g2012 -DDNB_MACRO_X_UNREAD -o $(NL_DIR)/reset.vvp -s tb_netlist_reset \
	  $(wildcard $(NL_CELLS)/*RVT*.v) $(NL_CELLS)/empty.v $(NL_MACROS) $< \
	  dv/netlist/tb_netlist_reset.sv > $(NL_DIR)/reset_build.log 2>&1 \
	  || { cat $(NL_DIR)/reset_build.log; exit 1; }
	@! grep -i "warning: port" $(NL_DIR)/reset_build.log
	@vvp -n $(NL_DIR)/reset.vvp > $(NL_DIR)/reset.log 2>&1; tail -3 $(NL_DIR)/reset.log
	@grep -q "^TEST PASSED" $(NL_DIR)/reset.log && ! grep -q "TEST FAILED" $(NL_DIR)/reset.log

netlist-e2e: $(NL_DIR)/dnb_d2d_top_netlist.v
	@echo "netlist-test: Verilator, tb_top_e2e with the RF-control netlist"
	@{ echo "-f rtl/pkg/pkg.f"; echo "-f rtl/if/if.f"; echo "-f dv/common/dnb_dv.f"; \
	  echo "-f dv/agents/axi/axi_agents.f"; echo "-f dv/models/fe/dnb_fe.f"; \
	  for f in AO INVBUF OA SIMPLE; do ls $(NL_CELLS)/asap7sc7p5t_$${f}_RVT_*.v; done; \
	  echo "$(NL_CELLS)/dff.v"; echo "$(NL_CELLS)/empty.v"; \
	  echo "dv/models/tech/ICGx1_ASAP7_75t_R.sv"; echo "dv/netlist/DFFHQx4_ASAP7_75t_R.sv"; \
	  echo "$(NL_MACROS)" | tr ' ' '\n'; echo "$(NL_DIR)/dnb_d2d_top_netlist.v"; \
	  echo "dv/netlist/dnb_d2d_top.sv"; \
	  grep -v -e '^//' -e 'dnb_env_bind.sv' dv/env/env.f; } > $(NL_DIR)/files.f
	@/usr/bin/time -v -o $(NL_DIR)/e2e_build.time verilator --binary --timing --assert \
	  -j $(or $(VERILATOR_JOBS),2) -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN \
	  --x-assign unique --x-initial unique -Irtl/pkg -Irtl/if --top-module tb_top_e2e -GCONFIG=\"RFCTL\" \
	  $(NETLIST_VDEFS) -Mdir $(NL_DIR)/obj -f $(NL_DIR)/files.f > $(NL_DIR)/e2e_build.log 2>&1 \
	  || { tail -30 $(NL_DIR)/e2e_build.log; exit 1; }
	@/usr/bin/time -v -o $(NL_DIR)/e2e_run.time $(NL_DIR)/obj/Vtb_top_e2e +verilator+rand+reset+2 \
	  +verilator+seed+1 $(NETLIST_ARGS) > $(NL_DIR)/e2e.log 2>&1; tail -5 $(NL_DIR)/e2e.log
	@grep -q "TEST PASSED" $(NL_DIR)/e2e.log && ! grep -q -e "TEST FAILED" -e "%Error" \
	  $(NL_DIR)/e2e.log
