Integration
===========

Top level
---------

``dnb_d2d_top`` is configured by ``CONFIG``, the name of a shipped configuration (``"BBDFE"``
for Baseband-DFE, the default, or ``"RFCTL"`` for RF-control), which a tool can set from its
command line (``-GCONFIG='"RFCTL"'``); an integrator with another configuration passes a whole
``CFG`` (``dnb_cfg_pkg::dnb_cfg_t``) instead. Its ports are flat and grouped by interface.

=======================  =========  ==========================================================
Port group               Clock      Signals
=======================  =========  ==========================================================
Clocks and resets        --         ``lclk_i``/``lrst_ni`` (link), ``aclk_i``/``arst_ni``
                                    (AXI), ``pclk_i``/``prst_ni`` (APB), ``sbclk_i``/
                                    ``sbrst_ni`` (sideband); resets active low
AXI4 subordinate         ``aclk``   ``s_axi_aw*``, ``s_axi_w*``, ``s_axi_b*``, ``s_axi_ar*``,
                                    ``s_axi_r*``
AXI4 manager             ``aclk``   ``m_axi_*``, the same channels
AXI4-Stream in / out     ``aclk``   ``s_axis_t*`` / ``m_axis_t*`` (data, keep, last, dest,
                                    user, valid, ready)
APB4 completer           ``pclk``   ``paddr`` (12 bits), ``psel``, ``penable``, ``pwrite``,
                                    ``pwdata``, ``pstrb``, ``pprot``, ``prdata``, ``pready``,
                                    ``pslverr``
Interrupt                ``pclk``   ``irq_o`` (level)
Front end, mainband      ``lclk``   ``fe_tx_word_valid_o``, ``fe_tx_lane_o``, ``fe_tx_vld_o``,
                                    ``fe_tx_trk_o``, ``fe_tx_en_o``, ``fe_rx_word_valid_i``,
                                    ``fe_rx_lane_i``, ``fe_rx_vld_i``, ``fe_rx_trk_i``,
                                    ``fe_rx_clk_lock_i`` (synchronized inside),
                                    ``fe_rx_clk_trk_o`` (per module: take the receive clock
                                    from the track lane, clock repair; logical PHY section)
Front end, rate and EQ   ``lclk``   ``fe_rate_o``, ``fe_pll_lock_i``, ``fe_tx_eq_o``,
                                    ``fe_rx_eq_o`` (4 bits per module, each module's the
                                    ``EQ`` register's ``TX_EQ_PRESET`` / ``RX_EQ_PRESET``)
Front end, sideband      ``sbclk``  ``fe_sb_tx_word_o``, ``fe_sb_tx_valid_o``,
                                    ``fe_sb_rx_word_i``, ``fe_sb_rx_valid_i``
=======================  =========  ==========================================================

Lane vectors are packed module-major: ``fe_tx_lane_o[((m*PHY_LANES + p)*W) +: W]`` is physical
lane ``p`` of module ``m``.

``fe_tx_en_o[m]`` is high while module ``m``'s mainband is on (training patterns or data:
from MB_CAL to ACTIVE, in RETRAIN, and in L1 and L2 until their exchange is done; on the link
modules only). While it is low the front end drives no lane of that module and forwards no
clock on it: the partner's front end delivers no further word of that module once the words
already on the line have arrived, and drops that module's ``fe_rx_clk_lock_i``. When it rises
again the forwarded clock runs again and the partner's front end locks to it; the partner's
LTSM waits for that lock in MB_REPAIRCLK and MT_SPEEDIDLE for ``relock_time`` before it
repairs the clock (link training section), so the front end's lock time must fit in it. The
partner's receiver thus sees this die turn its mainband off (RESET, TRAINERROR, L1 and L2
after their exchanges) as a loss of the forwarded clock; the logical PHY does not report it as
a link health error in an orderly L1 or L2 entry (logical PHY section, errors and link health).
The front-end device model of the test benches (``dv/models/fe``) keeps the lock while the
transmitter is off and delivers zero words: it does not model this.

FuseSoC
-------

``dnb_d2d.core`` (``danube:ip:dnb_d2d``) lists the design files in the order of
``rtl/dnb_rtl.f`` with the parameter ``CONFIG``; its targets ``lint_bbdfe`` and ``lint_rfctl``
lint each shipped configuration with Verilator and the project's waivers. ``make core`` checks
the core's file list against ``rtl/dnb_rtl.f``, lists the core and runs ``lint_rfctl``
through FuseSoC; CI runs it.

Bring-up
--------

As ``dnb_bring_up()`` in ``sw/dnb_drv.c`` runs it (register names from ``sw/dnb_regs.h``):

1. With all four clocks running, assert the four resets together (Resets below) and release
   them. ``CTRL`` resets with ``LINK_EN`` set and the configuration's capabilities offered, so
   training starts at once with the reset values of the timers; a setting that training reads
   (``CTRL``, ``TRAIN_TMO``, ``RELOCK``, ``PATTERN``, ``TRAIN_RESEND``) must be written before
   the LTSM reaches the substate that uses it, or be followed by ``CMD.RETRAIN`` (rate, width
   and format are agreed only in a full training from reset).
2. Read ``ID``: ``0x444E4231``, else the block is not there.
3. Clear stale state: write all ones to ``INT_STATUS`` and ``ERR_CLR.CLEAR``.
4. Enable the wanted interrupts in ``INT_ENABLE``.
5. Set ``CTRL.LINK_EN`` (already set after reset) and poll ``STATUS.LINK_UP`` (a ``LINK_UP``
   event from before step 3 was cleared there). Training took about 4,000 link cycles at
   RF-control in the top-level tests (timer reset values, no faults); ``STATUS`` then shows the
   agreed rate, width, format and lane reversal, and ``LANE_FAIL`` (with ``LANE_FAIL_SEL``) the
   lanes repaired.

The test benches start AXI traffic only once both links are up; what the bridges do with
requests while the link is down is in the protocol section (link loss).

Interrupt handling
------------------

``irq_o`` is a level in the APB clock domain: the OR of ``INT_STATUS & INT_ENABLE``, 2 to 3
APB cycles after the event. A handler reads ``INT_STATUS``, writes the bits it read back to
clear them (write one to clear; an event in the same cycle as its clear is kept), and then:

* error codes (bits 1 to 13): read ``ERR_FIRST`` (code, LTSM and LSM states and a cycle stamp
  of the first error since the last clear), then write ``ERR_CLR.CLEAR``; the counters
  ``CNT_*`` give totals (``CNT_CLR.CLEAR`` zeroes them);
* ``LINK_DOWN`` (with ``LINK_DOWN_ERR`` and ``AXI_LINKLOSS`` when requests were outstanding):
  every outstanding AXI request has been answered with SLVERR, once; the link trains again by
  itself while ``CTRL.LINK_EN`` is set, except after L2, which needs ``CMD.PM_EXIT`` on either
  die;
* ``RR_DONE``: the remote access has ended; read ``RR_STATUS`` (``ERR``) and ``RR_RDATA``.

Power management: ``CMD.PM_L1`` or ``CMD.PM_L2`` on either die; entry waits until every flit is
acknowledged. In L1 ``STATUS.LINK_UP`` stays set and requests wait; ``CMD.PM_EXIT`` on either
die returns to ACTIVE. L2 takes the link down (outstanding requests get SLVERR).
``CTRL.PM_DENY`` makes a die refuse PM entry (its own requests and the partner's); a PM request
in L1 for L2 is refused: leave L1 first.
Because ``LINK_UP`` stays set in L1 and through a retrain in a CRC format, software follows PM
and retrain by the state fields of ``STATUS`` (encodings ``dnb_pkg::lsm_state_e`` and
``ltsm_state_e``), as the driver does: ``dnb_pm_enter()`` polls until the LSM state reads
``LS_L1`` (3) or ``LS_L2`` (4); ``dnb_wait_link_up()``, and with it ``dnb_pm_exit()``, until
``LINK_UP`` is set with the LSM in ``LS_ACTIVE`` (2) and the LTSM in ``ACTIVE`` (14);
``dnb_retrain()`` polls until ``CNT_RETRAIN`` has moved on from its value before the command
(the LTSM has entered RETRAIN), so that a ``dnb_wait_link_up()`` after it waits for the
retrain's end. Each call gives up after its ``max_polls`` reads.

Remote register access: as the registers section gives it (``dnb_remote_read()``,
``dnb_remote_write()``); one access at a time per die.

Resets
------

Each reset input goes through ``dnb_reset_sync`` in its own domain. At power-up assert all four
resets together for at least 8 cycles of the slowest clock (APB or sideband, 100 MHz). From
the first cycle after the release every control output of the port table is 0 or 1: the
valids and readies, ``fe_tx_en_o``, ``fe_tx_word_valid_o``, ``fe_sb_tx_valid_o``,
``fe_rx_clk_trk_o``, ``fe_rate_o``, the equalization outputs, ``pready``, ``pslverr`` and
``irq_o``. Payload outputs (data, strobes, IDs, addresses, user, keep, the LAST flags and the
lane words) are defined only while their valid is 1; their registers are datapath registers
without reset (``make netlist-test`` checks both rules on the synthesized netlist). All
state resets synchronously: the clocks must run during reset. The two dies of a link are
reset independently: a die reset alone is a link drop for its partner, whose outstanding
requests must complete with SLVERR and whose LTSM must train again with the reset die
(``top_faults_rf/partner_reset``, ``top_e2e_bb/partner_reset``; see the latter's known
issue).

The AXI domain (``arst_ni``) or the link domain (``lrst_ni``) may also be reset alone, under
traffic, for at least 8 cycles of the slower of ``aclk`` and ``lclk``:

* The protocol layer (both bridges and the tracker) is reset as a whole by either of the two:
  its ``aclk`` side takes ``arst_ni`` and ``lrst_ni`` synchronized into ``aclk``, its ``lclk``
  side ``lrst_ni`` and ``arst_ni`` synchronized into ``lclk`` (a ``dnb_reset_sync`` per
  request and domain; the two synchronized requests are ANDed). So both sides of every
  asynchronous FIFO between the bridges' ``aclk`` and ``lclk`` parts are in reset together, and
  credits, pools, the write-data buffer and the tracker restart from their reset values on both
  clocks.
* Port gate: the subordinate port's ``AWREADY``, ``WREADY`` and ``ARREADY`` and the stream
  input's ``TREADY`` are low, and their valids are not taken, while the protocol layer's
  ``aclk`` side is in reset and in the first cycle after it (the synchronized reset releases
  two to three ``aclk`` cycles after ``arst_ni``, and AXI4 lets a manager raise a valid at
  the first edge after its reset's release). A request offered then waits at the port.
* AXI domain alone: ``arst_ni`` synchronized into ``lclk`` is the adapter's protocol reset
  (``prot_reset_i``, a level). The link state manager takes the link down at once (PARAM,
  ACTIVE, L1 or RETRAIN to LINKERROR: ``link_up`` falls, ``ERR_LINK_DOWN``) and sends
  ``LM_LINKERROR`` with the code ``ERR_LINK_DOWN``; the partner goes to LINKERROR as well, its
  bridges answer every outstanding request with SLVERR and complete the bursts in flight on its
  manager port locally (protocol section, link loss), and it discards any response to a request
  from before the loss. Both PHYs are reset; the reset die's LSM requests ``RDI_REQ_RESET`` for
  as long as the protocol reset lasts, so its LTSM stays in RESET, and after the release both
  dies train again and bring the link up with a new parameter exchange, sequence numbers and
  credits from their reset values (adapter section, link state manager). The reset die's SoC
  has forgotten its own requests with its AXI reset: none of them is answered. The register
  file (link domain) and the APB side keep their state; the counters and ``INT_STATUS`` record
  the link loss.
* Link domain alone: every link-clock unit resets (adapter, logical PHY, LTSM, the sideband
  controller's link side, the register file with every register back to its reset value), and
  the protocol layer resets on both clocks as above. The partner sees a die reset (above). The
  bridges' AXI ports are reset too: requests outstanding on the subordinate port at that moment
  get no response, so an SoC that resets the link domain alone resets its AXI fabric with it, or
  lets its requests complete first. An APB access in flight across the link reset ends with
  ``PSLVERR`` (or with its answer, if that had already crossed) and is performed at most once
  (registers section; one started during the reset may also be performed and answered);
  software that sees ``PSLVERR`` after a link reset reads ``ID`` and the registers it set
  again, which are back to their reset values.
* The APB and sideband domains are reset only together with the link domain.
* Crossings under a reset of one domain alone: every crossing between two domains that can be
  reset apart restarts on both sides from a reset of either. The protocol layer's crossings
  do it by the ANDed resets above (each held at least 8 cycles of the slower of ``aclk`` and
  ``lclk``). The sideband controller's (its two asynchronous FIFOs and the bad-packet count's
  handshake crossing) do it through ``dnb_reset_handshake`` (common cells section), since a
  link-domain reset of 8 link cycles is shorter than two sideband cycles: a link-domain reset
  alone, of any length from one cycle, resets the whole controller on both clocks (queues,
  packet engines, crossings), and the link side leaves reset only after the sideband side has
  been reset with it, so neither crossing keeps a message or count from before the reset. A
  packet the engine was sending is cut (the partner counts a bad packet) and a packet being
  received is lost; the partner sees a die reset in any case (above). The APB crossing is a
  ``dnb_req_rsp_sync`` (above). The interrupt output is a level: ``INT_STATUS`` and its
  enables are link-domain registers, their reset clears the level, and ``irq_o`` follows it
  through ``dnb_tech_sync`` 2 to 3 APB cycles later; it holds no state of its own, so a reset
  too short for the APB clock to see leaves nothing stale. No other status crosses from the
  link domain to the APB domain.

``prot_domain_reset`` runs the AXI-domain case under traffic on the protocol layer with a
loopback model that stands in for the adapter's rule above.

Implementation figures
----------------------

The macros each configuration instantiates, its cell counts and its slack before placement
are in the implementation section, as ``make synth`` measured them.

RAM macros
----------

The design requires of every RAM macro behind the RAM wrappers that its read port holds the
data of the last read while it is not read (a one-port macro: while it has no access); the
asynchronous FIFOs, the protocol TX bridge's RAM FIFO and the RX bridge's receive pool read a
word once and use it over several cycles (common cells section, RAM read data). The platform
documents no such behaviour, and its register-file model drives X on the read data when the
read enable is low. For a macro library that does not hold, define ``DNB_RAM_READ_HOLD`` for
synthesis and simulation: every wrapper then puts a hold register and a multiplexer behind its
macros (one register of the RAM's width per RAM, no added latency, the multiplexer on the read
path after the macro). ``top_xram_rf`` runs the top level at RF-control with RAM models that
drive X after a cycle without a read and the hold registers on. The same mixed run without
the hold registers fails (run once as a check, not kept as a test: the TX bridge's write-data
RAM FIFO changed its output word before it was taken, 8.2 us into the run).

Timing constraints
------------------

``syn/dnb_d2d.sdc`` holds the design's constraints for either configuration, in ps:

* Four clocks with literal periods: ``lclk`` 2,000 (link, 500 MHz), ``aclk`` 2,000 (AXI,
  500 MHz), ``pclk`` 10,000 (APB, 100 MHz), ``sbclk`` 10,000 (sideband, 100 MHz). The flow reads
  its mapping period from the first ``-period`` in the file, so the periods are numbers, not
  Tcl variables.
* Input and output delays on every port against its own clock: maximum 30% of the period,
  leaving 40% for the logic at the port; minimum 0 ps, so that hold is checked at every port
  (an input may change at the clock edge, an output must hold its value until the edge).
* Reset requests are asynchronous: each reset port drives only the first flop of a reset
  synchronizer (``dnb_reset_sync``, the top level's six), and the paths into those flops are
  false. The synchronized resets are timed as ordinary paths of their clocks.
* The clocks are not declared asynchronous as groups: that would make every path between them
  false, and a crossing that skipped the common cells would go unseen. Instead three kinds of
  crossing path, and only these, get a ``set_max_delay`` on their data path only (no clock
  latency or edge relation between unrelated clocks), of 2,000 ps: the shortest period of the
  design, one cycle of the faster clock at either end of every crossing (the APB and sideband
  clocks cross only to a 500 MHz clock). The SDC writes it as ``-ignore_clock_latency``,
  the form of ``-datapath_only`` that OpenSTA and OpenROAD accept (they reject
  ``-datapath_only``). A bound covers only the paths launched by another clock than the
  crossing register's own: a path from the register's own clock (the synchronous reset of a
  synchronizer chain, the enable of a handshake's data register) is timed at that clock's
  period. Each is written with its reason in the file:

  - into the first flop (``sync_q[0]``) of every ``dnb_tech_sync``: the gray pointers of the
    asynchronous FIFOs, the reset exchange, the request, acknowledge and toggle flags of the
    handshake and pulse crossings, level signals such as link up. The bound keeps the bits of
    one gray pointer within one cycle of each other, so a synchronized pointer is at most one
    step behind;
  - FIFO storage read paths: where a two-clock RAM is kept as flops (the small sideband
    FIFOs), its read register takes a word from the write clock's flops; the FIFO reads a word
    only after its write pointer has crossed, so the word is stable, and the bound keeps the
    path within one cycle. With the register-file macros (the protocol crossings) the crossing
    is inside the macro and no path crosses;
  - handshake data: ``dnb_handshake_sync``'s destination register copies the source's held
    value at least ``STAGES`` destination cycles after it was registered.

  The constraints find the cells by their register names, so they hold for the flat and the
  hierarchical netlist. Any other path between two clocks is timed as a synchronous path and
  shows in the timing report: ``make synth`` found none at RF-control (every path from one
  clock to another ends in one of the three kinds); Baseband-DFE has not been timed (see the
  implementation section).
* Before placement resets are not yet buffered: the timing run of ``make synth``
  (``syn/sta.tcl``) leaves out paths from the reset synchronizers. The SDC itself has no such
  exception.
