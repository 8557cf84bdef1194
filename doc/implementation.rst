Implementation
==============

This section gives the implementation targets of the design on the ASAP7 platform, how
``make synth`` measures them, and what it measured. ``make synth`` is not part of CI.

Targets
-------

These are the specification's implementation targets:

1. Every RF-control unit synthesizes to **under 40,000 standard cells**: the requirements'
   condition for laying the smallest configuration out unit by unit. RF-control whole under
   **40,000 cells plus its macros** is the aim, so that it lays out whole.
2. Baseband-DFE whole synthesizes on the development machine **within 16 GB of memory**.
3. **Positive setup slack at 500 MHz** (the link and AXI clocks; APB and sideband at 100 MHz)
   at the ASAP7 slow corner before placement, for both configurations.
4. The flow accepts both configurations **without overriding its memory limit** (no plain
   memory over 4,096 bits).

The area of the adapter's packer and unpacker slot structure is measured here; its rebuild
comes with the new FDI item format.

Flow
----

``make synth`` runs, for each configuration (``SYNTH_CONFIGS``, default ``RFCTL BBDFE``):

* The stock OpenROAD-flow-scripts synthesis on platform ``asap7`` with ``syn/config.mk`` (one
  file for both configurations, ``DNB_CONFIG`` selects one) and ``syn/dnb_d2d.sdc``: the slang
  front end, ``SYNTH_ARGS = -noabc`` (the flow's ABC mapping still runs after ``dfflibmap``),
  the slow corner ``WC`` with the corners ``WC BC``, no adder map, the twelve macros the RAM
  wrappers can choose in ``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS``, the flow's default
  memory limit, and the hierarchy kept (``SYNTH_HIERARCHICAL = 1``, each unit's module kept
  whole), so a unit's figures are its own modules, synthesized in place between its
  neighbours' registers. The run is wrapped in ``/usr/bin/time -v`` for its peak memory.
* OpenSTA (``syn/sta.tcl``) on the synthesized netlist with the SS libraries (regular VT) and
  the macros' Liberty files, the project's SDC, no wire parasitics and ideal clocks. Paths from
  the reset ports and reset synchronizers are left out, as resets are not yet buffered before
  placement; every other path is timed, the crossings by the SDC's bounds (see the integration
  section, "Timing constraints").
* ``syn/report.py``: per configuration and per unit, cells, standard-cell and macro area
  (um2), flops, macros, worst setup slack per clock and for the bounded crossings, and the
  run's peak memory. It fails on a missing report, section or clock.

A unit cannot be synthesized alone or beside black-box neighbours: the units' ports are
SystemVerilog interfaces, which the slang front end accepts neither on a top module nor on a
black box. The units are therefore measured inside the whole design.

Storage
-------

Every array that synthesis would keep as a memory sits in a RAM wrapper (``dnb_tech_ram_1p``,
``dnb_tech_ram_2p``, ``dnb_tech_ram_2p_2clk``), whose rule (common cells section, "Storage
rule") puts it in macros above 4,096 bits and where macros take less area than flops. In
particular:

* The protocol crossings between the AXI and link clocks are ``dnb_async_fifo`` over the
  two-clock register files, with a registered read and a two-item read-ahead stage, so one
  item per cycle passes and the first item takes the same cycles as with the flop storage it
  replaces. Depth 16 covers the pointer round trip (common cells section).
* The receive pools are banked by configuration: the power of two at or above both the slots
  written per cycle and the slots of one beat (16 banks of 32 slots at Baseband-DFE, 4 banks of
  16 slots at RF-control), each bank a register-file grid.
* The retry buffer at RF-control (16 x 544) takes three 64 x 256 macros.

Measured
--------

RF-control, ``make synth SYNTH_CONFIGS=RFCTL`` (the whole design, every unit in place), run
before the storage rule's correction in ``dnb_tech_pkg``: the transmit bridge's 8 x 289
write buffer was still kept as flops then, so its figure is high by that array. Cells
count standard cells and macros (the Macros column gives the macros among them); areas in
um2; slack in ps at the slow corner before placement, the worst setup slack of the paths
ending in the unit, per clock (a dash: no path of that clock ends there); "crossing" is the
group of crossing paths bounded in the SDC.

=========  =======  ============  =========  ======  ======  =====  =====  =====  =====  ========
Unit       Cells    Std cell um2  Macro um2  Flops   Macros  lclk   aclk   pclk   sbclk  crossing
=========  =======  ============  =========  ======  ======  =====  =====  =====  =====  ========
Whole      250,444  33,739        11,720     38,111  90      645    837    3,856  6,875  1,527
u_adapter  77,716   9,914         4,550      8,514   3       706    -      -      -      -
u_ltsm     2,040    276           0          301     0       957    -      -      -      -
u_phy      30,043   4,376         0          4,979   0       1,008  -      -      -      -
u_prot_rx  47,286   5,852         4,450      6,450   54      1,201  1,037  -      -      1,612
u_tracker  16,563   2,179         0          2,566   0       -      837    -      -      -
u_prot_tx  52,622   7,695         2,720      10,834  33      1,105  1,008  -      -      1,714
u_regs     5,204    797           0          1,028   0       645    -      6,736  -      1,527
u_sb_ctrl  18,948   2,643         0          3,431   0       1,114  -      -      6,877  1,721
=========  =======  ============  =========  ======  ======  =====  =====  =====  =====  ========

The run took 30 minutes and 0.9 GB at its peak on the shared development machine. Paths
between clocks outside the SDC's crossing bounds: none (``syn/sta.tcl`` counts them). The
macros: 54 in the receive bridge (three crossing FIFOs of 6 x ``fakeregfile_32x46``, three
pools of 4 banks x 3), 33 in the transmit bridge (crossing FIFOs, write buffer, data and
descriptor FIFOs), 3 x ``fakeram7_64x256`` for the retry buffer. No path is below +300 ps: the
worst are +645 ps (link clock, in the register block) and +706 ps (link clock, in the adapter).
The packer and unpacker are inside the adapter's 77,716 cells; their own share is not split
out, as the flow flattens modules within a unit.

Baseband-DFE, ``make synth SYNTH_CONFIGS=BBDFE``: the flow accepts the design under its
default memory limit (its memory check after coarse synthesis reports 164 inferred memories,
the largest 2,306 bits, against the 4,096-bit limit). The run was stopped after 18 minutes,
during fine synthesis, at a peak of 0.7 GB, to leave the machine to the RF-control run: its
coarse synthesis took six to seven times RF-control's, so the whole run takes several hours
here. Baseband-DFE has no cell, area or slack figures yet.

Against the targets
-------------------

1. Missed. RF-control units under 40,000 standard cells: the LTSM (2,040), register file
   (5,204), tracker (16,563), sideband controller (18,948) and PHY (30,043) meet it; the
   receive bridge (47,286), the transmit bridge (52,622) and the adapter (77,716) do not.
   RF-control whole is 250,444 cells plus 90 macros against the 40,000 aim. Two attempts:
   first the storage went into the register-file and RAM macros (crossing FIFOs, receive
   pools, write buffer, descriptor FIFOs, retry buffer; before that the flow refused the
   design under its memory limit), for which ``make synth`` measured 255,240 cells whole,
   52,218 in the receive bridge and 52,780 in the transmit bridge; then the receive pool's
   input register went (the unpacker's output is registered), 47,286 in the receive bridge.
   In an earlier run of the same flow that kept the common cells as modules, each crossing
   FIFO took about 3,300 cells (mostly its read-ahead stage, two registers of the 257-bit item),
   each RAM FIFO of the transmit bridge about 3,200 and each skid buffer 2,200 to 2,700; the
   adapter's largest parts were the packer (7,600 cells plus 8,700 per class slot buffer) and
   the unpacker (8,400).
2. Not measured: the Baseband-DFE whole run was stopped before the end (0.7 GB when stopped).
3. Met at RF-control (worst +645 ps at 500 MHz); not measured at Baseband-DFE.
4. Met for both configurations.
