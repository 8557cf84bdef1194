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

``syn/dnb_d2d.sdc`` declares the four clocks (link 2.0 ns, AXI 2.0 ns, APB 10 ns, sideband
10 ns) as asynchronous groups, input and output delays on every port of each clock's group, and
no other exception: paths between the groups end in the synchronizers of the common cells.
