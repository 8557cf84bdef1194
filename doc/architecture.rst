Architecture
============

Overview
--------

Danube-D2D links two dies of one package through a die-to-die mainband (one to four modules of
16 or 64 data lanes, with spare lanes) and a sideband. It follows the three-layer partitioning of
the Hot Chips 2023 UCIe tutorial ("UCIe Protocol", sections "Protocol Layer", "Die-to-Die
Adapter" and "Logical Physical Layer"): a protocol layer, a die-to-die adapter and a logical
PHY, with the flit-aware boundary (FDI) between the first two and the raw boundary (RDI)
between the last two. It uses the project's own flit header layout, CRC polynomials, scrambler,
sideband message set and training substates, defined in this specification; it claims no
conformance to the open standard and links only to another copy of itself.

Block diagram::

        AXI4 sub  AXI4-S in        AXI4 mgr  AXI4-S out      APB4        irq
           |         |                ^         ^             |           ^
   aclk ---+---------+----------------+---------+-------------|-----------|----
           v         v                |         |             v           |
      +----------------------+  +----------------------+  +------------------+
      | protocol TX bridge   |  | protocol RX bridge   |  | registers, ints, |
      | ID remap, tracker,   |<-| credit release,      |  | error log (link  |
      | credit gate, W buf   |  | SLVERR on link loss  |  | clock, APB CDC)  |
      +----------------------+  +----------------------+  +------------------+
           |  FDI TX (3 classes)        ^  FDI RX (3 classes)     | control/status
   lclk ===|============================|=========================|================
           v                            |                         v
      +----------------------------------------------------------------------+
      | die-to-die adapter: flit packer + arbiter -> CRC gen -> retry engine |
      |   -> TX flit gearbox  |  RX flit gearbox -> CRC check -> unpacker    |
      |   link state manager (RESET, ACTIVE, L1, L2, RETRAIN, LINKERROR)     |
      +----------------------------------------------------------------------+
           |  RDI TX chunk                 ^  RDI RX chunk
           v                               |
      +----------------------------------------------------------------------+
      | logical PHY: striping, scrambling, lane map (reversal, spare remap,  |
      |   half width) | deskew FIFOs, descrambling, pattern compare, unmap   |
      | link training state machine (LTSM)                                   |
      +----------------------------------------------------------------------+
           |  lane words, valid, track            ^          sideband messages
           v                                      |                 |
      front end (analog, outside this block)  <-> | sideband controller (sbclk)
                                                      packet engine, queues

Units and where they sit:

=================================  ==============  ===========================================
Unit                               Layer           Folder
=================================  ==============  ===========================================
Protocol TX bridge                 protocol        ``rtl/prot_tx``
Protocol RX bridge                 protocol        ``rtl/prot_rx``
Request tracker                    protocol        ``rtl/prot_trk``
Flit packer and arbiter            adapter         ``rtl/adapter``
CRC unit                           adapter         ``rtl/adapter``
Retry engine                       adapter         ``rtl/adapter``
Flit unpacker                      adapter         ``rtl/adapter``
Link state manager (LSM)           adapter         ``rtl/adapter``
Logical PHY transmit / receive     logical PHY     ``rtl/phy``
Link training state machine        logical PHY     ``rtl/ltsm``
Sideband controller                logical PHY     ``rtl/sideband``
Registers, interrupts, error log   block           ``rtl/regs``
Top level ``dnb_d2d_top``          block           ``rtl/top``
Shared definitions                 --              ``rtl/pkg``, ``rtl/if``
Common cells, technology wrappers  --              ``rtl/common``, ``rtl/tech``
=================================  ==============  ===========================================

Clock domains and crossings
---------------------------

==========  ===========  ==================================================================
Clock       Target       Logic
==========  ===========  ==================================================================
``lclk``    500 MHz      adapter, logical PHY, LTSM, bridges' FDI side, register file
``aclk``    500 MHz      AXI4 and AXI4-Stream ports and the bridges' AXI side; asynchronous
                         to ``lclk``
``pclk``    100 MHz      APB4 port and the interrupt output
``sbclk``   100 MHz      sideband serializer words and the sideband packet engine
==========  ===========  ==================================================================

Every crossing goes through a common cell:

* ``aclk`` to ``lclk`` and back: ``dnb_async_fifo`` per FDI class and direction inside the
  bridges, and ``dnb_tech_sync`` for the level ``link_up`` status.
* ``pclk`` to ``lclk``: one ``dnb_handshake_sync`` carries each APB access (address, write
  data, write flag) to the register file, and a second one carries the read data and error
  back; the interrupt level crosses to ``pclk`` through ``dnb_tech_sync``.
* ``sbclk`` to ``lclk``: ``dnb_async_fifo`` for received packets and for packets to send.
* Resets: one active-low reset input per domain (``lrst_ni``, ``arst_ni``, ``prst_ni``,
  ``sbrst_ni``), each passed through ``dnb_reset_sync`` in its own domain. All state is reset
  synchronously. The asynchronous FIFOs need both sides reset together: the integrator asserts
  all four reset inputs together (the integration section says how long).

Reset and link bring-up
-----------------------

After reset, the LTSM stays in RESET until ``CTRL.LINK_EN`` is set (reset value 1, so a die
trains on its own after reset). Training runs SBINIT, MBINIT, MBTRAIN and LINKINIT
(link training section); then the adapter's LSM exchanges its parameters over the sideband and
both adapters enter ACTIVE (adapter section). Only then do the FDI classes carry traffic.

Parameters and configurations
-----------------------------

One source is configured by a structure parameter ``CFG`` of type ``dnb_cfg_t`` (package
``dnb_cfg_pkg``). Its fields:

========================  ============================================  ======  ========
Field                     Meaning                                       BB-DFE  RF-ctl
========================  ============================================  ======  ========
``PKG_ADVANCED``          1: 2.5D package (64-lane modules), 0: 2D      1       0
``NUM_MODULES``           modules: 1, 2 or 4                            2       1
``LANES``                 data lanes per module: 16 or 64               64      16
``SPARES``                spare lanes per module                        4       2
``MAX_RATE``              highest rate index of the ladder (below)      2       1
``LANE_WORD_BITS``        bits per lane per ``lclk`` at ``MAX_RATE``    16      8
``FDI_BYTES``             flit datapath width in bytes: 64 or 256       256     64
``AXI_DATA_BITS``         AXI4 data width                               1024    256
``AXI_ADDR_BITS``         AXI4 address width (at most 48)               48      48
``AXI_ID_BITS``           AXI4 ID width on the subordinate port         8       8
``STREAM_DATA_BITS``      AXI4-Stream data width (= AXI_DATA_BITS)      1024    256
``STREAM_DEST_BITS``      TDEST width                                   8       8
``STREAM_USER_BITS``      TUSER width per beat                          8       8
``RETRY_DEPTH``           retry buffer flits (power of two)             64      16
``OUTSTANDING``           outstanding reads and writes, each way        64      8
``DESKEW_DEPTH``          deskew FIFO words per lane (power of two)     16      8
``CREDIT_SLOTS``          RX buffer per credit class, in 16-byte slots  512     128
========================  ============================================  ======  ========

Rate ladder: index 0 is 2 GT/s, 1 is 4 GT/s, 2 is 8 GT/s, 3 is 16 GT/s. A die supports every
rate up to its ``MAX_RATE``. ``LANE_WORD_BITS`` equals 2 x (GT/s at ``MAX_RATE``) because
``lclk`` is 500 MHz: at ``MAX_RATE`` the front end takes one lane word per ``lclk``; at each
rate step below it takes one word every 2, 4, 8 cycles (``fe_tx_word_valid`` marks those
cycles, rate section of the logical PHY). 16 GT/s (``MAX_RATE`` 3, 32-bit lane words) is built
in the logical PHY and the LTSM and tested in PHY pair benches; neither shipped configuration
uses it (scope, below).

Derived values (``dnb_cfg_pkg`` functions, written out for the two configurations):

==============================  ==========================================  =======  =======
Derived value                   Formula                                     BB-DFE   RF-ctl
==============================  ==========================================  =======  =======
``PHY_LANES``                   ``LANES + SPARES`` per module               68       18
``RDI_BYTES``                   ``NUM_MODULES*LANES*LANE_WORD_BITS/8``      256      16
``LANE_WORD_BYTES``             ``LANE_WORD_BITS/8``                        2        1
``SLOT_BITS``                   16 bytes                                    128      128
``BEAT_SLOTS``                  ``AXI_DATA_BITS/128``                       8        2
``FLIT_MAX_BYTES``              256 if ``FDI_BYTES`` = 256, else 68         256      68
``FORMATS``                     Raw, 68B, and 256B if ``FDI_BYTES`` = 256   all      Raw,68B
``SEQ_BITS``                    8                                           8        8
``TAG_BITS``                    ``$clog2(OUTSTANDING + EXCL_TAGS)``         7        4
Raw lane bandwidth / direction  ``NUM_MODULES*LANES*rate/8``                128GB/s  8 GB/s
==============================  ==========================================  =======  =======

Elaboration checks (``dnb_cfg_pkg::cfg_check``, called from every unit's top and from
``dnb_d2d_top``; one ``$error`` per rule): ``NUM_MODULES`` in {1, 2, 4}; ``LANES`` in {16, 64};
``LANES`` = 64 if and only if ``PKG_ADVANCED``; ``SPARES`` at most ``LANES/8`` and at least 1;
``MAX_RATE`` 1, 2 or 3; ``LANE_WORD_BITS`` = ``4 << MAX_RATE`` (2 x GT/s, so 8, 16 or 32);
``FDI_BYTES`` in {64, 256}; ``RDI_BYTES`` a multiple of 4 and at most ``FDI_BYTES`` (with its
own message at ``MAX_RATE`` 3, where a 16-lane module alone is 64 bytes per ``lclk``: one
16-lane module on the 64-byte datapath, four 16-lane modules or one 64-lane module on the
256-byte one); ``AXI_DATA_BITS`` = ``STREAM_DATA_BITS`` in {256, 512, 1024} and
``AXI_DATA_BITS/8`` at most ``FDI_BYTES``; ``AXI_ADDR_BITS`` in 32..48; ``RETRY_DEPTH`` a power
of two from 8 to 64; ``OUTSTANDING`` a power of two from 4 to 64; ``DESKEW_DEPTH`` a power of
two from 4 to 32; ``CREDIT_SLOTS`` a power of two, at least 4 x ``BEAT_SLOTS`` + 16 and at most
2048.

The two dies of a pair use the same datapath configuration (``FDI_BYTES``, AXI and stream
widths); they may differ in ``CREDIT_SLOTS`` (each die advertises its receive pools in the
adapter's parameter exchange and the partner's credit counters start from them), in
``MAX_RATE`` and ``NUM_MODULES`` (by parameter; logical PHY section, mixed pairs) and in the
rate and width caps of ``CTRL`` (by register), and then train to the lower rate and width, on
the modules both dies have.

Scope of this release
---------------------

Out of this release, as the requirements' next-release list says: four-module aggregation with
module failover (``NUM_MODULES`` = 4 elaborates but is not tested), a latency-optimized flit
format, margin sweeps, FEC, sideband-only management and debug hub. Of 16 GT/s with 32-bit
lane words, the logical PHY and the LTSM are built (rate index 3, the cadence down to a word
per 8 cycles, mixed pairs with 16- and 8-bit partners) and tested in PHY pair benches; the
adapter and the top level have not been built or run at 16 GT/s, and no shipped configuration
uses it.
In the 68-byte format each FDI cycle carries at most one flit (64 bytes of payload), also at
Baseband-DFE: that format trades bandwidth for compatibility and has no throughput target.
