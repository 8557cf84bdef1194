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
                                    ``fe_rx_clk_lock_i``
Front end, rate and EQ   ``lclk``   ``fe_rate_o``, ``fe_pll_lock_i``, ``fe_tx_eq_o``,
                                    ``fe_rx_eq_o``
Front end, sideband      ``sbclk``  ``fe_sb_tx_word_o``, ``fe_sb_tx_valid_o``,
                                    ``fe_sb_rx_word_i``, ``fe_sb_rx_valid_i``
=======================  =========  ==========================================================

Lane vectors are packed module-major: ``fe_tx_lane_o[((m*PHY_LANES + p)*W) +: W]`` is physical
lane ``p`` of module ``m``.

Resets
------

Each reset input goes through ``dnb_reset_sync`` in its own domain. Assert all four resets
together for at least 8 cycles of the slowest clock (APB or sideband, 100 MHz); the asynchronous
FIFOs between domains need both of their sides reset together. All state resets synchronously:
the clocks must run during reset.

Timing constraints
------------------

``syn/dnb_d2d.sdc`` holds the design's constraints for either configuration, in ps:

* Four clocks with literal periods: ``lclk`` 2,000 (link, 500 MHz), ``aclk`` 2,000 (AXI,
  500 MHz), ``pclk`` 10,000 (APB, 100 MHz), ``sbclk`` 10,000 (sideband, 100 MHz). The flow reads
  its mapping period from the first ``-period`` in the file, so the periods are numbers, not
  Tcl variables.
* Input and output delays of 30% of the period on every port against its own clock, leaving
  40% for the logic at the port.
* The clocks are not declared asynchronous as groups: that would make every path between them
  false, and a crossing that skipped the common cells would go unseen. Instead three kinds of
  crossing path, and only these, get a ``set_max_delay`` on their data path only (no clock
  latency or edge relation between unrelated clocks), of 2,000 ps: the shortest period of the
  design, one cycle of the faster clock at either end of every crossing (the APB and sideband
  clocks cross only to a 500 MHz clock). The SDC writes it as ``-ignore_clock_latency``,
  the form of ``-datapath_only`` that OpenSTA and OpenROAD accept (they reject
  ``-datapath_only``). Each is written with its reason in the file:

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
  (``syn/sta.tcl``) leaves out paths from the reset ports and reset synchronizers. The SDC
  itself has no such exception.
