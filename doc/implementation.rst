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

The adapter's slot structures (the packer's slot buffers and the unpacker's compaction) are
built from log-depth rotators and compaction networks (adapter section); their figures are
measured per submodule below.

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
  run's peak memory; also a row for each module kept below a unit (``u_phy/u_rx``, and with
  ``DNB_KEEP_ADAPTER=1`` the adapter's submodules). It fails on a missing report, section or
  clock.

``make synth SYNTH_CONFIGS=RFCTL DNB_KEEP_ADAPTER=1`` keeps the adapter's submodules as well
(packer, the three slot buffers, retry transmitter with its CRC generator and retry buffer, the
gearboxes, CRC check, retry receiver, unpacker, LSM), so the adapter is read per submodule.
The extra boundaries stop optimization across those modules: on the same design the adapter
measured more cells and a slower worst path that way than in the default run (below), so the
unit figures are those of the default run.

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
  replaces. The stage is the register files' own read register, which holds its item until
  the next read, and one skid register of the item width on a gated clock
  (``dnb_tech_reg_en``), so an item is held in flops only once. Depth 16 covers the pointer
  round trip (common cells section).
* The receive pools are banked by configuration: the power of two at or above both the slots
  written per cycle and the slots of one beat (16 banks of 32 slots at Baseband-DFE, 4 banks of
  32 slots at RF-control), each bank a register-file grid. The banks' read registers are the
  pool's output register (protocol section, RX bridge), so a pool holds no item in flops.
* The RX bridge's request and stream handlers drive ``m_axi`` W and ``m_axis`` from
  one-entry output registers (``dnb_reg_slice``, on gated clocks) whose ready follows the
  port's ready, with the crossing FIFO's stage as the buffer in front, and ``m_axi`` AR from a
  queue of ``OUTSTANDING`` entries, as AW (protocol section, RX bridge); the response handler's
  B and R keep their skid buffers, since their take feeds the tracker's completion in the same
  cycle.
* The retry buffer at RF-control (16 x 544) takes three 64 x 256 macros, 18% of their bits; a
  geometry that the flit fills (128-bit words, several per flit) would need the retry
  transmitter to write and read a flit over several cycles, and is not built.

Measured
--------

RF-control, ``make synth SYNTH_CONFIGS=RFCTL`` (the whole design, every unit in place) on the
design as described in this specification. Cells count standard cells and macros (the Macros
column gives the macros among them); Flops excludes the clock gates, which have their own
column; areas in um2; slack in ps at the slow corner before placement, the worst setup slack
of the paths ending in the unit, per clock (a dash: no path of that clock ends there);
"crossing" is the group of crossing paths bounded in the SDC.

=========  =======  ============  =========  ======  ======  ======  =====  =====  =====  =====  ========
Unit       Cells    Std cell um2  Macro um2  Flops   Macros  Clock   lclk   aclk   pclk   sbclk  crossing
                                                             gates
=========  =======  ============  =========  ======  ======  ======  =====  =====  =====  =====  ========
Whole      197,061  27,571        13,940     32,276  117     288     402    510    3,856  6,875  1,358
u_adapter  66,027   8,787         4,550      7,875   3       37      402    -      -      -      -
u_ltsm     2,582    348           0          380     0       0       810    -      -      -      1,358
u_phy      27,476   4,138         0          4,907   0       152     936    -      -      -      1,358
u_prot_rx  37,747   4,611         5,190      4,742   63      26      1,036  917    -      -      1,533
u_tracker  21,160   2,745         0          3,126   0       0       -      510    -      -      -
u_prot_tx  22,595   3,977         4,200      7,007   51      59      841    758    -      -      1,786
u_regs     5,247    786           0          1,033   0       0       646    -      6,736  -      1,531
u_sb_ctrl  14,197   2,173         0          3,194   0       14      1,016  -      -      6,877  1,742
=========  =======  ============  =========  ======  ======  ======  =====  =====  =====  =====  ========

The run took 0.9 GB at its peak; paths between clocks outside the SDC's crossing bounds: none.
Every clock is positive and no path is below +300 ps: the worst are +402 ps (link clock, in
the adapter; this run's path was not traced: in a run of the adapter changes alone the
adapter's worst path, then +303 ps, went from the link state manager's state through the
packer's ready, the transmit bridge's item select, the allocation and the slot buffer's
rotation to the packer's flit register) and +510 ps (AXI clock, in the tracker). The PHY's row includes its transmit
(6,040 cells) and receive (21,409) halves. Two runs of the same design differ by a few
hundred cells (the adapter measured 65,397 in a run on the revision before the register slice
became a common cell, same logic).

Against the previous revision's run (297,423 cells whole, 119 macros, 43,123 flops; adapter
95,121, receive bridge 66,848, transmit bridge 57,095, sideband controller 19,482, worst
+453 ps), three changes took 100,362 cells out:

* Datapath registers with a load enable are ``dnb_tech_reg_en`` (common cells section):
  plain flops on a gated clock in synthesis, since the ASAP7 library has no enable flop and an
  enable otherwise costs a multiplexer per bit. The 288 clock gates replace those multiplexers
  in the adapter, both bridges and the common FIFOs and skid buffers.
* Storage held once: the crossing FIFOs' read-ahead stage is the register file's own read
  register and one skid register (it was two flop registers of the item width); the receive
  pool's output register is its banks' read registers; the transmit bridge's RAM FIFOs use the
  RAM's read register as their output entry beside one holding register; the W stage, the R
  and stream inputs of the transmit bridge and the AR, W and stream outputs of the receive
  bridge are one-entry register slices (``dnb_reg_slice``) instead of skid buffers, each with
  its timing reason in the protocol section; the transmit bridge's request items carry
  ``1 + strb_slots`` lead slots (two at RF-control, three before).
* Adapter structure (adapter section): RSP and STREAM slot buffers of 6 slots at RF-control
  (their items carry one lead slot at most), the packer's placement done by each slot
  buffer's rotator, a TX gearbox accumulator of a chunk, a flit and the smaller of the two
  (100 bytes at RF-control instead of 152), an RX gearbox ring of whole-chunk rows read through
  a row rotator, and the unpacker's compaction after its stage-2 register.

The adapter alone at RF-control, from its synthesis top ``dnb_adapter_syn_top`` with the
stock flow's synthesis step (``make -f $FLOW_HOME/Makefile DESIGN_CONFIG=syn/pnr/config.mk
DNB_UNIT=adapter synth``: flat, the unit's SDC, ``synth_stat`` of the run), standard cells and
macros:

========================================================  ======  =====  ======  ======
Revision                                                  Cells   Flops  Clock   um2
                                                                         gates
========================================================  ======  =====  ======  ======
Slot buffers, flit per cycle, registered-ready stage      63,872  8,700  37      13,315
Flit register filled over cycles (``dnb_flit_fill``)      44,170  7,649  24      11,092
The same and the unpacker's direct select (this design)   42,958  7,653  24      11,018
========================================================  ======  =====  ======  ======

Each count includes the retry buffer's 3 macros, the area their 4,550 um2. The first row is
the revision before the RF-control datapath of the adapter section (packer and arbiter:
"Datapath over several cycles"; unpacker: direct select at 4 slots per flit); the whole
design's rows above are of an earlier revision. No timing was read from these runs. The
adapter stays over the specification's 40,000 cells per unit (target 1, below).

Breakdowns before these changes, ``make synth SYNTH_CONFIGS=RFCTL`` on commit 23a65b4 with a
unit's submodules added to the keep list for that run (``DNB_KEEP_ADAPTER=1`` for the adapter;
for the bridges the keep list was set in a copy of ``syn/config.mk``, as the flow drops the
``$`` of the module names given on the command line). Kept boundaries stop optimization
across them, so each unit measures more cells this way than in the default run (adapter
100,935 against 95,121; transmit bridge 63,846 against 57,095; receive bridge 72,210 against
66,848); the adapter's worst link-clock path was -51 ps across a kept slot-buffer boundary
(+458 ps in the default run). Cells, flops (and for the receive bridge macros and slack):

==============================  =======  ======
Submodule                       Cells    Flops
==============================  =======  ======
Adapter                         100,935  10,769
Packer, with its slot buffers   56,244   4,617
Slot buffer REQ                 15,263   1,304
Slot buffer RSP                 17,737   1,304
Slot buffer STREAM              15,460   1,304
Retry TX, with CRC generator    9,168    1,299
CRC generator                   6,120    1,194
TX gearbox                      13,461   1,226
RX gearbox                      7,824    687
CRC check                       3,854    580
Unpacker                        8,729    2,193
Retry RX                        736      65
LSM                             882      100
==============================  =======  ======

=====================================  =======  ======
Submodule                              Cells    Flops
=====================================  =======  ======
Transmit bridge                        63,846   11,597
Request class (``u_axi``)              15,314   2,811
Write-data buffer (RAM FIFO)           5,149    885
W stage (skid buffer)                  2,534    584
AW, AR skid buffers (each)             748      172
AW, AR header FIFOs (each)             1,145    261
Strobe information FIFO                1,464    273
Response class (``u_rsp``)             10,782   1,880
R skid buffer                          2,284    526
R data FIFO (RAM FIFO)                 4,608    789
R descriptor FIFO                      1,996    362
Stream class (``u_stream``)            13,330   2,289
Stream skid buffer                     2,657    612
Stream data FIFO (RAM FIFO)            4,608    789
Stream descriptor FIFO                 1,781    282
Credit gate (``u_gate``)               24,390   4,611
Crossing FIFO REQ                      8,019    1,337
Crossing FIFO RSP, STREAM (each)       4,910    825
=====================================  =======  ======

==============================  =======  ======  ======  =====  =====
Submodule                       Cells    Flops   Macros  lclk   aclk
==============================  =======  ======  ======  =====  =====
Receive bridge                  72,210   9,610   66      1,019  795
Pool REQ                        14,923   1,465   12      1,019  -
Pool RSP                        11,742   1,076   12      1,070  -
Pool STREAM                     11,728   1,076   12      1,072  -
Crossing FIFO REQ (515 bits)    6,466    1,081   12      1,353  971
Crossing FIFO RSP (386 bits)    4,825    823     9       1,333  848
Crossing FIFO STREAM (386)      4,825    823     9       1,334  795
Request handler                 8,515    1,604   0       -      965
Response handler                2,748    588     0       -      920
Stream handler                  6,127    989     0       -      1,008
==============================  =======  ======  ======  =====  =====

In the bridges most of those cells were registers of the whole item width that hold a word
for a cycle or two, and the enable multiplexer of each of their bits; in the receive bridge
the pools now take most of it (each bank's write selector and the read selectors that rotate
the banks' words into the item's lead and data positions). The adapter's breakdown of the
design in the first table was not measured (no ``DNB_KEEP_ADAPTER=1`` run on it); by its
structure the three slot buffers and the packer's allocation are still about half of it.

Baseband-DFE, ``make synth SYNTH_CONFIGS=BBDFE`` on commit 62b762e (2 hours 4 minutes with
other work on the machine, 4.1 GB at its peak): the flow's memory check after coarse
synthesis reports 5 inferred memories, the largest 448 bits, against the 4,096-bit limit.

=========  =========  ============  =========  =======  ======  =====  =====  =====  =====  ========
Unit       Cells      Std cell um2  Macro um2  Flops    Macros  lclk   aclk   pclk   sbclk  crossing
=========  =========  ============  =========  =======  ======  =====  =====  =====  =====  ========
Whole      1,153,921  156,592       47,182     152,061  389     253    8      3,854  6,875  1,610
u_adapter  412,106    51,841        12,100     33,756   8       253    -      -      -      -
u_ltsm     8,659      1,202         0          1,393    0       806    -      -      -      -
u_phy      397,638    60,024        0          70,749   0       702    -      -      -      -
u_prot_rx  204,520    23,158        19,647     16,136   230     414    650    -      -      1,610
u_tracker  52,409     6,760         0          6,821    0       -      437    -      -      -
u_prot_tx  59,658     10,683        15,435     18,938   151     819    8      -      -      1,657
u_regs     5,420      813           0          1,027    0       484    -      6,734  -      1,831
u_sb_ctrl  13,472     2,106         0          3,228    0       989    -      -      6,877  1,743
=========  =========  ============  =========  =======  ======  =====  =====  =====  =====  ========

Paths between clocks outside the SDC's crossing bounds: none. Every clock is positive before
placement. The link clock's worst path (+253 ps) runs from the LSM's link-up flag through the
transmit bridge's valid gate into the packer's allocation and flit register. The AXI clock's
(+8 ps) is in the transmit bridge, at a crossing FIFO's write pointer; two earlier runs of the
same bridge RTL (before the RDI's ``tx_slot``) gave +98 ps with the unit mapped to 60,081
cells, so the figure moves with the flow's mapping of the unchanged unit. The PHY's row
includes its receive half (318,426 cells, 61,674 flops: deskew storage of 138 lanes, logical
PHY section) and transmit half (79,186). Two structures keep the wide selects off the link
clock's critical paths here: the units take the trained format, width and fold through
registered copies of their own (``dnb_replica_reg``: adapter and logical PHY sections), and
the PHY's ``tx_ready`` and ``tx_slot`` come from registers only (interfaces section, RDI), so
no link-clock path runs from the adapter through the PHY and back: the flow maps each kept
unit alone and times a unit's inputs from the clock edge, which such a path would defeat.

The tracker alone, on the revision before and on the revision after the ID lookup and read
records of the protocol section ("ID remap and tracker": the tag table compared at load in
place of the ID maps, per-tag registers for the oldest and next read): the stock flow's
synthesis of its synthesis top (``make -f $FLOW_HOME/Makefile DESIGN_CONFIG=syn/pnr/config.mk
DNB_UNIT=prot_tracker synth``, ``DNB_CONFIG=BBDFE`` for Baseband-DFE), timed by OpenSTA at the
slow corner before placement on that netlist with ``syn/pnr/dnb_unit.sdc`` and the Liberty files
of ``make synth``, the reset port false (as ``syn/sta.tcl``). Cells and flops as the flow's
synthesis report counts them; worst setup slack in ps of the paths into flops, from flops to
outputs, and from inputs to outputs (the two 30% port delays leave 800 ps).

============  ======  ======  ======  ==========  =========  ==========
Tracker       Cells   Flops   Area    Into flops  To ports   Port to
                              um2                            port
============  ======  ======  ======  ==========  =========  ==========
RFCTL before  20,822  3,137   2,720   +552        +472       +480
RFCTL after   5,388   696     701     +747        +817       +464
BBDFE before  67,087  9,590   8,721   +191        +251       +233
BBDFE after   49,964  6,545   6,431   +451        +592       +351
============  ======  ======  ======  ==========  =========  ==========

Before, the worst paths were the chained lookups from ``rd_beat_tag`` (head record, its next
record, that record's beats) into the head's beat count (Baseband-DFE) and the ID map's
lookup to ``rd_alloc_done`` (RF-control). After, the worst is the read beat's ID lookup from
``rd_beat_tag`` to ``rd_beat_id`` (one multiplexer over ``OUTSTANDING`` tags, from port to
port), +464 ps at RF-control (before, +480 ps on the same input's ``rd_beat_last``; the tag
input now also drives the head registers' selects) and +351 ps at Baseband-DFE. The whole design has not been synthesized on this
revision (the tables above are of earlier ones).

Layout
------

The requirements ask that a release passes ``make pnr``: the stock OpenROAD flow lays out the
smallest shipped configuration, RF-control, whole or, past 40,000 cells, unit by unit from one
configuration and SDC, to every net routed, no router DRC violation and no negative setup or
hold slack at the slow and fast corners (ASAP7 ``WC`` and ``BC``), at the design's clocks and
with delays on all ports. RF-control whole is past 40,000 cells (above), so ``make pnr`` lays
it out unit by unit (``PNR_UNITS``, default the six units under 40,000 cells: ``ltsm``,
``regs``, ``sb_ctrl``, ``prot_tracker``, ``prot_tx``, ``phy``). ``make pnr`` is not part of CI.

* Synthesis tops: the slang front end takes SystemVerilog interfaces neither on a top module
  nor on a black box, so each unit has a synthesis top ``dnb_<unit>_syn_top`` beside it
  (``rtl/<unit folder>/``, listed in ``syn/pnr/syn_tops.f``, not in the product's file list)
  with flat ports, one per signal of each of the unit's interface ports in its modport's
  direction, named ``<port>_<signal>``, the interfaces instantiated inside, and the unit under
  its ``dnb_d2d_top`` instance name (so the SDC's crossing patterns match the same cells).
  They are kept with their units (a change of a unit's ports or interfaces is made in its top
  too; a short script drafted their first version and was not kept); ``make lint`` lints each
  with Verilator and slang in both configurations.
* ``syn/pnr/config.mk``: one file, the unit chosen by ``DNB_UNIT``; the same front end,
  corners, macros and mapping settings as ``syn/config.mk``, the unit flat (no kept
  hierarchy), the mapping clock period 2,000 ps (every unit has a 500 MHz clock), core
  utilization 40% and placement density 0.55 (``PNR_UTIL`` and ``PNR_DENSITY`` override
  them), through clock tree synthesis, global and detailed routing to the flow's final report.
* ``syn/pnr/dnb_unit.sdc``: the unit's clocks at the design's periods (link and AXI 2,000 ps,
  APB and sideband 10,000 ps); every other port has an input or output delay of at most 30%
  and at least 0 ps of its clock's period, as at the top level (the ports of a unit's second
  clock domain are listed by name in the file, all others belong to the first); the top
  level's crossing bounds (integration section, "Timing constraints"), found by the same
  register names, on the paths from another clock only. A unit holds no reset synchronizer:
  its reset ports are synchronous and timed. There is no other exception.
* ``syn/pnr/corners.tcl`` on the routed unit (the final database, the parasitics the flow
  extracted with OpenRCX, propagated clocks): per corner the worst and total negative setup
  slack and the worst hold slack; the endpoints violating setup or hold over both corners;
  and a routing check, every signal net of two or more pins with a routed wire.
* ``syn/pnr/report.py``: the table below. It fails on a missing report or field, a corner
  line it cannot read, a negative slack, a DRC violation or an unrouted net.

Results of ``make pnr`` on commit 545510f, whose SDC gives every port a minimum delay of 0 ps
beside the 30% maximum and bounds crossings only on paths from another clock (integration
section, timing constraints), on a shared machine:

  ====  =====  ======  ====  ======  ======  =======  ======  ======  =======  ====  ===  ========  ======
  Unit  Cells  Macros  um2   Util    WNS WC  TNS WC   Hold    WNS BC  TNS BC   Hold  DRC  Unrouted  Memory
                                                      WC                       BC
  ====  =====  ======  ====  ======  ======  =======  ======  ======  =======  ====  ===  ========  ======
  regs  6,823  0       910   46%     +509    0        +26     +666    0        +4    0    0         4.7 GB
  ====  =====  ======  ====  ======  ======  =======  ======  ======  =======  ====  ===  ========  ======

  Slacks in ps; no endpoint violates setup or hold; 6,586 signal nets, all routed; 787 hold
  buffers at the ports' 0 ps minimum input delays. The run's first detailed routing was ended
  by the kernel's out-of-memory killer under the machine's other load and resumed.
* ``ltsm``: stops at clock tree synthesis. With inputs that may change at the clock edge and a
  clock tree of about 115 ps insertion delay, 289 endpoints fed from input ports miss hold by
  up to 131 ps; the flow's hold repair inserted 642 buffers and stopped at its buffer limit
  (``RSZ-0060``) with -71 ps left. On the earlier SDC (one delay per port, 30%, so no hold
  check at the ports) it passed: setup +244 / +526 ps and hold +91 / +45 ps (WC / BC). The 0 ps
  minimum does not credit the neighbouring unit, whose flops sit on the same clock tree.
* ``sb_ctrl``: through clock tree synthesis with 2,779 hold buffers (521 endpoints), no setup
  violation; its detailed routing was stopped unfinished (182 violations left at 30%).
* ``prot_tracker``, ``prot_tx``, ``phy``: not run on this SDC.
* ``adapter`` (65,554 cells) and ``prot_rx`` (43,437 cells at the last ``make synth``): not laid
  out. Both are past 40,000 cells, so the requirements' unit-by-unit layout does not apply to
  them (implementation target 1, below); the adapter would also take about 18 GB at the tool
  notes' figure of 60,000 cells, more than the development machine has free beside a
  synthesis.

The netlist test (``make netlist-test``) has not passed as a whole. The whole-design synthesis
of RF-control it needs (``make synth SYNTH_CONFIGS=RFCTL`` on commit 91d8c1b, the revision
before this one's RTL changes) took 1 hour 54 minutes under the machine's load and gave the
figures of the README (203,672 cells, 117 macros; every clock positive before placement).
Step (1) below on that netlist: the first run checked the LAST flags as control outputs and
failed on them (``s_axi_rlast``, ``m_axi_wlast`` and ``m_axis_tlast`` stay X while their
valid is low: they are payload, held in data registers without reset); with the integration
section's rule (a LAST flag is payload, qualified by its valid; the bench checks it known
whenever its valid is 1) it passes: 29 control output bits known for 2,000 link cycles after
reset (Icarus run by hand with the target's command, ``TEST PASSED``). Step (2), the Verilator
build, was not run. No netlist of this revision's RTL was simulated.
``make netlist-test`` runs, on that netlist: (1) Icarus from X
(``dv/netlist/tb_netlist_reset.sv``): the platform's ``*RVT*.v`` cell models and ``empty.v``,
the macro models driving X after a cycle without a read, all inputs known, the four resets
held for 16 APB cycles and released, then for 2,000 link cycles every control output of the
top level known: ``s_axi_awready``, ``s_axi_wready``, ``s_axi_bvalid``, ``s_axi_arready``,
``s_axi_rvalid``, ``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_bready``, ``m_axi_arvalid``,
``m_axi_rready``, ``s_axis_tready``, ``m_axis_tvalid``, ``pready``, ``pslverr``, ``irq_o``, ``fe_tx_word_valid_o``, ``fe_tx_en_o``,
``fe_rx_clk_trk_o``, ``fe_rate_o``, ``fe_tx_eq_o``, ``fe_rx_eq_o``, ``fe_sb_tx_valid_o``, and
``s_axi_rlast``, ``m_axi_wlast`` and ``m_axis_tlast`` whenever their valid is 1; (2)
Verilator: ``tb_top_e2e`` with the netlist in place of the RTL top (``dv/netlist/dnb_d2d_top.sv``
has the RTL top's ports around the netlist and rebuilds the bench's probes from the kept unit
ports), the mixed test (training, AXI writes and reads and stream traffic in both directions
against the reference model), the macro models holding their read data as the integration
section requires of the macros (the design has no hold registers unless built with
``DNB_RAM_READ_HOLD``; with macro models that drive X when not read the same mixed run fails
on the RTL, integration section, "RAM macros").

Against the targets
-------------------

1. Missed for the adapter and the receive bridge; met for every other unit. ``make synth`` at
   RF-control on 62b762e: LTSM 2,801, register block 5,284, tracker 6,389, sideband
   controller 13,539, transmit bridge 23,897 and PHY 27,541 standard cells are under 40,000;
   the receive bridge (43,583, 63 of them macros) and the adapter (43,922, 3 macros) are over.
   RF-control whole is 166,995 cells, 117 of them macros, against the 40,000 aim, so it cannot
   be laid out whole; the adapter and the receive bridge cannot be laid out as units either
   under the requirements' condition. Attempts on the adapter: its slot buffers rebuilt with
   banks and a log-depth rotator, the unpacker's compaction as a log-depth network and the
   gearbox shifter narrowed (118,657 to 95,121 cells); then the enables on gated clocks and
   the structure changes above (95,121 to 66,027). Then the packer that fills its flit over
   several cycles at RF-control, without slot buffers, rotators or the registered-ready stage,
   and the unpacker's direct select: the adapter alone from its synthesis top went from 63,872
   to 42,958 cells (table above), still over 40,000: missed. Beside the packer's item FIFOs and
   fill datapath, the rest is the flit-wide pipeline (the retry transmitter's stage-1 and output
   registers with the CRC generator, the CRC check's register, both gearboxes' accumulators and
   shifters, the unpacker's two stages), each built for one 68-byte flit per cycle while the
   RDI carries 16 bytes; working those at chunk granularity is not done.
2. Met: ``make synth`` at Baseband-DFE on 62b762e peaked at 4.1 GB.
3. Met at RF-control (``make synth`` on 62b762e: worst +498 ps, AXI clock, at 500 MHz) and at
   Baseband-DFE on the same commit (worst +8 ps, AXI clock, in the transmit bridge; link
   clock +253 ps), before placement; Baseband-DFE is not placed or routed.
4. Met for both configurations.
