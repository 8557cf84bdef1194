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
* The RX bridge's request and stream handlers drive ``m_axi`` AR and W and ``m_axis`` from
  one-entry output registers (``dnb_reg_slice``, on gated clocks) whose ready follows the
  port's ready, with the crossing FIFO's stage as the buffer in front; the response handler's
  B and R keep their skid buffers, since their take feeds the tracker's completion in the same
  cycle.
* The retry buffer at RF-control (16 x 544) takes three 64 x 256 macros.

Measured
--------

RF-control, ``make synth SYNTH_CONFIGS=RFCTL`` (the whole design, every unit in place). Cells
count standard cells and macros (the Macros column gives the macros among them); areas in
um2; slack in ps at the slow corner before placement, the worst setup slack of the paths
ending in the unit, per clock (a dash: no path of that clock ends there); "crossing" is the
group of crossing paths bounded in the SDC.

=========  =======  ============  =========  ======  ======  =====  =====  =====  =====  ========
Unit       Cells    Std cell um2  Macro um2  Flops   Macros  lclk   aclk   pclk   sbclk  crossing
=========  =======  ============  =========  ======  ======  =====  =====  =====  =====  ========
Whole      297,423  39,745        14,110     43,123  119     458    453    3,856  6,875  1,358
u_adapter  95,121   12,434        4,550      10,243  3       458    -      -      -      -
u_ltsm     2,582    348           0          380     0       822    -      -      -      1,358
u_phy      29,790   4,332         0          4,964   0       850    -      -      -      1,358
u_prot_rx  66,848   8,217         5,190      8,752   63      977    846    -      -      1,500
u_tracker  21,160   2,745         0          3,126   0       -      453    -      -      -
u_prot_tx  27,286   4,747         4,200      8,367   51      890    812    -      -      1,788
u_regs     5,315    793           0          1,033   0       736    -      6,736  -      1,530
u_sb_ctrl  19,482   2,695         0          3,432   0       1,026  -      -      6,877  1,743
=========  =======  ============  =========  ======  ======  =====  =====  =====  =====  ========

These figures are of the design with the beat items that carry their header and strobe
slots (wider crossing FIFOs in both bridges, the transmit bridge's W stage register), the
rebuilt slot buffers, unpacker compaction and TX gearbox shifter, the per-lane error counters
and the protocol reset. The run took 1.1 GB at its peak; paths between clocks outside the
SDC's crossing bounds: none. Every clock is positive; the worst paths are +453 ps (AXI clock,
in the tracker) and +458 ps (link clock, in the adapter). Against the previous revision's run
(below), the adapter fell from 118,657 to 95,121 cells, while the receive bridge grew from
52,577 to 66,848 and the transmit bridge from 42,251 to 57,095 (the lead slots in their
crossing FIFOs and stages, and the W stage). The transmit bridge's row is of a later run of
the same target, after its storage was rebuilt (transmit bridge by submodule, below): it fell
from 57,095 to 27,286 cells (8,367 flops and clock gates, 51 macros; +890 ps link clock,
+812 ps AXI clock, +1,788 ps crossing). That run, with the other units as in the first run
except for the common cells, gave 239,672 cells whole (117 macros, 40,438 flops), worst
+459 ps (link clock, adapter) and +542 ps (AXI clock, tracker), no path between clocks
outside the crossing bounds, 1.0 GB peak; the other units fell with the common cells'
enables (receive bridge 50,910, sideband controller 14,185, PHY 27,532).

The previous revision's run, before those changes:

=========  =======  ============  =========  ======  ======  =====  =====  =====  =====  ========
Unit       Cells    Std cell um2  Macro um2  Flops   Macros  lclk   aclk   pclk   sbclk  crossing
=========  =======  ============  =========  ======  ======  =====  =====  =====  =====  ========
Whole      290,321  37,214        12,210     37,693  96      528    674    3,856  6,876  1,358
u_adapter  118,657  14,124        4,550      10,241  3       528    -      -      -      -
u_ltsm     2,631    352           0          380     0       941    -      -      -      1,358
u_phy      28,657   4,128         0          4,670   0       944    -      -      -      1,358
u_prot_rx  52,577   6,473         4,450      7,004   54      1,002  1,068  -      -      1,520
u_tracker  21,160   2,745         0          3,126   0       -      796    -      -      -
u_prot_tx  42,251   5,935         3,210      7,799   39      973    674    -      -      1,741
u_regs     5,210    786           0          1,033   0       588    -      6,736  -      1,499
u_sb_ctrl  19,155   2,666         0          3,432   0       1,066  -      -      6,877  1,721
=========  =======  ============  =========  ======  ======  =====  =====  =====  =====  ========

The run took 1.0 GB at its peak. Paths between clocks outside the SDC's crossing bounds: none
(``syn/sta.tcl`` counts them). The macros: 54 in the receive bridge (three crossing FIFOs of
6 x ``fakeregfile_32x46``, three pools of 4 banks x 3), 39 in the transmit bridge (crossing
FIFOs, write buffer, data and descriptor FIFOs), 3 x ``fakeram7_64x256`` for the retry buffer.
No path is below +300 ps: the worst are +528 ps (link clock, in the adapter), +588 ps (link
clock, in the register block) and +674 ps (AXI clock, in the transmit bridge). The packer and
unpacker are inside the adapter's 118,657 cells; their own share is not split out, as the
flow flattens modules within a unit. These figures are of the design with the sequence
number in the CRC, the exact PDS framing, the credit and destination rules, the 128-slot
RF-control pools and the registered tracker allocation; before those changes (and with the
storage already in macros) the same run gave 238,722 cells whole, 78,082 in the adapter,
47,286 in the receive bridge and 40,470 in the transmit bridge.

RF-control adapter by submodule, ``make synth SYNTH_CONFIGS=RFCTL DNB_KEEP_ADAPTER=1`` on
commit 5a6a734 (before the slot-structure rebuild; the same keep list was set in
``syn/config.mk`` for that run): cells (flops among them).

==============================  =======  ======
Submodule                       Cells    Flops
==============================  =======  ======
Adapter                         121,037  10,767
Packer, with its slot buffers   76,064   4,617
Slot buffer REQ                 22,328   1,304
Slot buffer RSP                 22,328   1,304
Slot buffer STREAM              24,182   1,304
Retry TX, with CRC generator    9,105    1,299
CRC generator                   6,115    1,194
TX gearbox                      13,860   1,226
RX gearbox                      8,218    687
CRC check                       3,843    580
Unpacker                        8,306    2,194
Retry RX                        723      65
LSM                             880      97
==============================  =======  ======

That run gave 292,272 cells whole and a worst link-clock slack of -23 ps in the adapter (a
control path from the LSM's stop through the FDI ready, a slot buffer's occupancy, the
allocation and the take back into the occupancy), against 290,321 cells and +528 ps in the
default run above: the kept submodule boundaries cost about 2,400 cells and 550 ps. The slot
buffers were 69,000 of the adapter's 121,000 cells: every view slot selected among all ring
entries and the item's slots, every ring entry among the item's slots. They are now built in
banks with a log-depth rotator (adapter section), the unpacker's compaction is a log-depth
network, and the TX gearbox's landing shifter covers only the fills a flit can land at; the
adapter tests show the same results, and a co-simulation of the old and new slot buffer and
unpacker on random inputs (400,000 and 200,000 cycles, both configurations) found no output
difference. The rebuilt adapter is the 95,121 cells of the first table (run on the whole
design, submodules not kept).

RF-control transmit bridge by submodule, ``make synth SYNTH_CONFIGS=RFCTL`` on commit 23a65b4
with the bridge's submodules added to the keep list for that run (``syn/config.mk`` unchanged
in the repository): cells (flops among them). The kept boundaries make the bridge 63,846 cells
against 57,095 in the default run.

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

Most of these cells were registers of the whole item width that hold a word for a cycle or
two, and the enable multiplexer of each of their bits (the library has no enable flop). The
bridge now has: RAM FIFOs whose RAM read register (which keeps its word until the next read)
is one output entry, beside one holding register, instead of a direct register and a
two-entry stage; a one-entry W stage; one-entry R and stream input registers, whose ready is
from registers only (the group's full flag and descriptor count); request items with
``1 + strb_slots`` lead slots (two at RF-control) instead of three; and every wide datapath
register on ``dnb_tech_reg_en`` (the gate's output registers, the request fields kept for the
header, and, in the common cells, the words of ``dnb_sync_fifo``'s flop array, its direct
register and ``dnb_skid_buffer``'s two registers, which the other units' FIFOs and skid
buffers use as well). Latency and throughput are unchanged: the protocol tests (their
throughput and latency measurements included), ``top_e2e_rf`` and ``top_domain_reset_rf``
pass unchanged. With these changes the bridge is the 27,286 cells of the first table (default
run, submodules not kept).

RF-control receive bridge by submodule, ``make synth SYNTH_CONFIGS=RFCTL`` on commit 23a65b4
with the bridge's pools, crossing FIFOs and class handlers added to the keep list on the
command line (the form of ``syn/config.mk``; not kept in the default run), before the
output-stage changes below: cells (flops and macros among them), worst slack in ps.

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

The kept boundaries cost cells here as in the adapter's run (72,210 against the 66,848 of the
default run on the same design). The pools were more than half of the bridge: each holds
its output stage (two flop registers of the item), each bank's write selector (one of the
received slots per bank) and the read selectors that rotate the banks' words into the
item's lead and data positions. Each crossing FIFO held two flop registers of its item in
its read-ahead stage. Since then the pools' output stage is the banks' own read registers,
the crossing FIFOs' stage is the register files' read register and one skid register on a
gated clock, and the request and stream handlers' AXI outputs are one-entry output
registers (storage section); the default run of that design:

=========  =======  ============  =========  ======  ======  =====  =====  =====  =====  ========
Unit       Cells    Std cell um2  Macro um2  Flops   Macros  lclk   aclk   pclk   sbclk  crossing
=========  =======  ============  =========  ======  ======  =====  =====  =====  =====  ========
Whole      254,798  34,217        14,110     37,469  119     509    516    3,856  6,876  1,358
u_prot_rx  41,032   4,882         5,190      4,754   63      999    764    -      -      1,524
=========  =======  ============  =========  ======  ======  =====  =====  =====  =====  ========

The receive bridge fell from 66,848 cells (default run, table above) to 41,032, of which 63
are macros: 40,969 standard cells, still above the target. Its worst paths are +999 ps (link
clock) and +764 ps (AXI clock). The same run measured the transmit bridge at 47,080 cells and
the sideband controller at 16,993, which use the same crossing FIFO; the other units are those
of the revision the run was made on, not the first table's. Peak memory 0.9 GB; paths between
clocks outside the SDC's crossing bounds: none. The pools' bank write and read selectors and
boundary flops are now most of the bridge; carrying only the header fields the handlers use
through the crossing FIFOs (the response class reads 19 of a header slot's 128 bits) would
drop selectors and macros, and is not built.

The same keep run on commit 23a65b4 (the rebuilt slot structures; the design of the first
table): adapter 100,935 cells (10,769 flops), 303,513 whole, worst link-clock slack -51 ps in
the packer (a path across the kept slot-buffer boundary; +458 ps in the default run):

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

The adapter then took the datapath enables and narrower storage (adapter section): its wide
datapath registers are ``dnb_tech_reg_en`` (flops on a gated clock in synthesis, no
multiplexer per bit); the RSP and STREAM slot buffers hold 6 slots instead of 10 (their items
carry one lead slot at most), and the rotator of each slot buffer also places the class's
slots at their start slot in the flit (the packer's placement shifters are gone); the TX
gearbox accumulator holds ``RDI_BYTES + flit + min(RDI_BYTES, flit)`` bytes (100 at
RF-control instead of 152); the RX gearbox collects chunks in a ring of whole-chunk rows read
through a row rotator (no shifter on the write side); the unpacker takes its stage-1 slots
from the CRC check's flit register and registers the flit's slots in stage 2 with the
compaction after that register. ``make synth SYNTH_CONFIGS=RFCTL`` (default run, submodules
not kept) gave:

=========  =======  ============  =========  ======  ======  =====  =====  =====  =====  ========
Unit       Cells    Std cell um2  Macro um2  Flops   Macros  lclk   aclk   pclk   sbclk  crossing
=========  =======  ============  =========  ======  ======  =====  =====  =====  =====  ========
Whole      265,982  35,862        14,110     40,792  119     303    601    3,856  6,875  1,358
u_adapter  64,744   8,612         4,550      7,912   3       303    -      -      -      -
u_ltsm     2,582    348           0          380     0       822    -      -      -      1,358
u_phy      29,991   4,358         0          4,964   0       967    -      -      -      1,358
u_prot_rx  65,995   8,174         5,190      8,752   63      1,027  952    -      -      1,520
u_tracker  21,160   2,745         0          3,126   0       -      601    -      -      -
u_prot_tx  56,902   8,159         4,370      11,181  53      869    767    -      -      1,754
u_regs     5,315    793           0          1,033   0       739    -      6,736  -      1,530
u_sb_ctrl  19,263   2,665         0          3,432   0       1,013  -      -      6,877  1,743
=========  =======  ============  =========  ======  ======  =====  =====  =====  =====  ========

The run took 1.0 GB at its peak; paths between clocks outside the SDC's crossing bounds: none.
The adapter fell from 95,121 to 64,744 cells (10,243 to 7,912 flops); the other units' RTL is
unchanged (their small differences are the flow's). The adapter's worst link-clock path is
+303 ps, the worst in the design (+458 ps before), still above +300 ps. The adapter's
submodule figures of this design were not measured (no ``DNB_KEEP_ADAPTER=1`` run on it).

Baseband-DFE, ``make synth SYNTH_CONFIGS=BBDFE``: the flow accepts the design under its
default memory limit (its memory check after coarse synthesis reports 164 inferred memories,
the largest 2,306 bits, against the 4,096-bit limit). Two runs were stopped before the end:
one after 18 minutes, during fine synthesis, at 0.7 GB, and one (on the revision before the
beat items with header and strobe slots) after 50 minutes, during technology mapping of the
adapter, at 3.8 GB, when the machine's memory ran short of the tests running beside it. The
whole run takes several hours here. Baseband-DFE has no cell, area or slack figures yet.

Against the targets
-------------------

1. Missed. RF-control units under 40,000 standard cells: the LTSM (2,582), register block
   (5,315), sideband controller (19,482), tracker (21,160), PHY (29,790) and, after its
   storage was rebuilt, the transmit bridge (27,286, from 57,095) meet it; the receive bridge
   (66,848; 41,032 in the later run of the receive bridge by submodule above, 40,969 of them
   standard cells) and the adapter (95,121) do not.
   RF-control whole is 297,423 cells, 119 of them macros, against the 40,000 aim. Attempts
   at the storage: first it went into the register-file and RAM macros (crossing FIFOs,
   receive pools, data and descriptor FIFOs, retry buffer; before that the flow refused the
   design under its memory limit), for which ``make synth`` measured 255,240 cells whole,
   52,218 in the receive bridge and 52,780 in the transmit bridge; then the receive pool's
   input register went (the unpacker's output is registered) and the transmit bridge's
   8 x 289 write buffer went into macros as the storage rule says: 47,286 and 40,470. The
   adapter grew (78,082 to 118,657) with the sequence-number, framing, credit and
   destination logic, and the rebuilt slot buffers, compaction and gearbox shifter took it
   to 95,121. The bridges grew with the lead slots of the beat items (52,577 to 66,848 and
   42,251 to 57,095): their crossing FIFOs' read-ahead and output stages are flops of the
   whole item width.
   In an earlier run of the same flow that kept the common cells as modules, each crossing
   FIFO took about 3,300 cells (mostly its read-ahead stage, two registers of the 257-bit item),
   each RAM FIFO of the transmit bridge about 3,200 and each skid buffer 2,200 to 2,700; the
   adapter's largest parts were the packer (7,600 cells plus 8,700 per class slot buffer) and
   the unpacker (8,400).
2. Not measured: the Baseband-DFE whole runs were stopped before the end (3.8 GB at the
   latest stop).
3. Met at RF-control (worst +453 ps, AXI clock, at 500 MHz); not measured at Baseband-DFE.
4. Met for both configurations.
