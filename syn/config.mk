# OpenROAD-flow-scripts settings for dnb_d2d_top on ASAP7, for both shipped configurations,
# from one file. Used by `make synth` (see the Makefile):
#   make -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=syn/config.mk DNB_ROOT=<repo> DNB_CONFIG=RFCTL \
#        synth
# The whole design is synthesized with its hierarchy kept, so each unit's figures are read
# from its own modules, timed in place between its neighbours' registers. (A unit cannot be
# synthesized alone or beside black-box neighbours: the units' ports are SystemVerilog
# interfaces, which the slang front end takes neither on a top module nor on a black box.)
DNB_ROOT   ?= $(CURDIR)
DNB_CONFIG ?= RFCTL

export PLATFORM         = asap7
export DESIGN_NAME      = dnb_d2d_top
export DESIGN_NICKNAME  = dnb_d2d
export FLOW_VARIANT     = $(DNB_CONFIG)
export WORK_HOME       ?= $(DNB_ROOT)/build/synth

# Sources: the synthesizable file list, expanded one level of -f, paths from the repository
# root.
export VERILOG_FILES = $(shell cd $(DNB_ROOT) && \
  for f in $$(sed -n 's#^-f ##p' rtl/dnb_rtl.f); do \
    grep -v -e '^//' -e '^\s*$$' $$f | sed 's#^#$(DNB_ROOT)/#'; \
  done)
export VERILOG_TOP_PARAMS = CONFIG {"$(DNB_CONFIG)"}
export SDC_FILE = $(DNB_ROOT)/syn/dnb_d2d.sdc

# Front end and mapping, as the platform notes of this flow version require.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     =
export CORNER             = WC
export CORNERS            = WC BC
export WC_LIB_FILES       = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES       = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO   = 2 2

# Keep the hierarchy through synthesis: flat Baseband-DFE units exceed the machine's memory
# (a flat 1,025-bit bridge took 17 GB), and the units' figures are read per module.
export SYNTH_HIERARCHICAL = 1

# With DNB_KEEP_ADAPTER=1 (make synth SYNTH_CONFIGS=RFCTL DNB_KEEP_ADAPTER=1) the adapter's
# submodules are kept as well, so its figures are read per submodule. The boundaries stop
# optimization across the submodules (more cells, slower paths: implementation section), so
# the unit figures come from the default run.
DNB_KEEP_ADAPTER ?= 0
DNB_ADAPTER_SUBS = flit_packer:u_adapter.u_packer retry_tx:u_adapter.u_retry_tx \
  tx_gearbox:u_adapter.u_tx_gearbox rx_gearbox:u_adapter.u_rx_gearbox \
  crc_check:u_adapter.u_crc_chk retry_rx:u_adapter.u_retry_rx \
  flit_unpacker:u_adapter.u_unpacker lsm:u_adapter.u_lsm crc_gen:u_adapter.u_retry_tx.u_crc_gen \
  retry_buf:u_adapter.u_retry_tx.u_retry_buf \
  $(foreach c,0 1 2,slot_buffer:u_adapter.u_packer.g_class[$(c)].u_slot_buffer)
DNB_ADAPTER_KEEP = $(if $(filter 1,$(DNB_KEEP_ADAPTER)),$(DNB_ADAPTER_SUBS))

# The units keep their own modules (the flow flattens small modules), so their figures are
# read per unit; the front end names each module after its instance path.
DNB_UNIT_KEEP = prot_tx:u_prot_tx prot_rx:u_prot_rx prot_tracker:u_tracker adapter:u_adapter \
  phy:u_phy phy_tx:u_phy.u_tx phy_rx:u_phy.u_rx ltsm:u_ltsm sb_ctrl:u_sb_ctrl regs:u_regs
export SYNTH_KEEP_MODULES = $(foreach u,$(DNB_UNIT_KEEP) $(DNB_ADAPTER_KEEP),\
  dnb_$(word 1,$(subst :, ,$(u)))$$dnb_d2d_top.$(word 2,$(subst :, ,$(u))))

# Every macro the RAM wrappers can choose (dnb_tech_pkg's tables).
DNB_MACROS = fakeram7_64x256 fakeram7_256x256 fakeram7_128x64 fakeram7_256x32 \
  fakeram7_256x34 fakeram7_2048x39 fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 \
  fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach m,$(DNB_MACROS),$(FLOW_HOME)/platforms/asap7/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(DNB_MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(m).lib)

# Floorplan settings for a later layout step (synthesis does not use them).
export CORE_UTILIZATION = 40
export PLACE_DENSITY    = 0.50
