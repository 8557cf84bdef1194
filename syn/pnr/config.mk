# OpenROAD-flow-scripts settings for laying out one unit of RF-control alone (make pnr), from
# its synthesis top dnb_<unit>_syn_top (rtl/<unit folder>) and syn/pnr/dnb_unit.sdc:
#   make -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=syn/pnr/config.mk DNB_ROOT=<repo> \
#        DNB_UNIT=<unit> finish
# RF-control whole is past 40,000 cells, so the requirements' layout goes unit by unit from
# this one file and one SDC; a unit is flat inside its layout.
DNB_ROOT   ?= $(CURDIR)
DNB_UNIT   ?= ltsm
DNB_CONFIG ?= RFCTL
export DNB_UNIT

export PLATFORM         = asap7
export DESIGN_NAME      = dnb_$(DNB_UNIT)_syn_top
export DESIGN_NICKNAME  = dnb_$(DNB_UNIT)
export FLOW_VARIANT     = $(DNB_CONFIG)
export WORK_HOME       ?= $(DNB_ROOT)/build/pnr

# Sources: the synthesizable file list, expanded one level of -f, then the unit's top.
DNB_TOP_FILE = $(shell cd $(DNB_ROOT) && grep '/dnb_$(DNB_UNIT)_syn_top.sv' syn/pnr/syn_tops.f)
export VERILOG_FILES = $(shell cd $(DNB_ROOT) && \
  for f in $$(sed -n 's#^-f ##p' rtl/dnb_rtl.f); do \
    grep -v -e '^//' -e '^\s*$$' $$f | sed 's#^#$(DNB_ROOT)/#'; \
  done) $(DNB_ROOT)/$(DNB_TOP_FILE)
export VERILOG_TOP_PARAMS = CONFIG {"$(DNB_CONFIG)"}
export SDC_FILE = $(DNB_ROOT)/syn/pnr/dnb_unit.sdc
# Every unit has a 500 MHz clock: the mapping's target (the SDC's periods are per unit).
export ABC_CLOCK_PERIOD_IN_PS = 2000

# Front end, mapping and corners, as the platform notes of this flow version require.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     =
export CORNER             = WC
export CORNERS            = WC BC
export WC_LIB_FILES       = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES       = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO   = 2 2

# Every macro the RAM wrappers can choose (dnb_tech_pkg's tables), as in syn/config.mk.
DNB_MACROS = fakeram7_64x256 fakeram7_256x256 fakeram7_128x64 fakeram7_256x32 \
  fakeram7_256x34 fakeram7_2048x39 fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 \
  fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach m,$(DNB_MACROS),$(FLOW_HOME)/platforms/asap7/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(DNB_MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(m).lib)

# Floorplan and placement. PNR_UTIL and PNR_DENSITY override them for a unit's second
# attempt (make pnr passes them through).
PNR_UTIL    ?= 40
PNR_DENSITY ?= 0.55
export CORE_UTILIZATION = $(PNR_UTIL)
export PLACE_DENSITY    = $(PNR_DENSITY)
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
