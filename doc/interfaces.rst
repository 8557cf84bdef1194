Interfaces between units
========================

Every boundary between units is a SystemVerilog interface with modports in ``rtl/if``; the
interface files' headers are part of this specification and give each signal's meaning and
handshake. Only ``dnb_d2d_top`` has flat ports.

=====================  ==========================================  ============================
Interface              Boundary                                    Modports
=====================  ==========================================  ============================
``dnb_fdi_if``         FDI: protocol layer and adapter             ``adapter``, ``tx_bridge``,
                                                                   ``rx_bridge``, ``monitor``
``dnb_rdi_if``         RDI: adapter and logical PHY                ``adapter``, ``phy``,
                                                                   ``monitor``
``dnb_flit_if``        flit stream inside the adapter; the CRC     ``src``, ``dst``, ``chk_src``,
                       check's syndrome and framing mark           ``chk_dst``, ``monitor``
``dnb_ack_if``         acks between adapter receive and transmit   ``retry_rx``, ``retry_tx``,
                                                                   ``unpacker``, ``monitor``
``dnb_rxdec_if``       retry RX decision to the unpacker           ``retry_rx``, ``unpacker``,
                                                                   ``monitor``
``dnb_trk_if``         request tracker and the two bridges         ``tracker``, ``tx_bridge``,
                                                                   ``rx_bridge``
``dnb_axi_if``         AXI4 ports                                  ``manager``, ``subordinate``,
                                                                   ``sub_req``, ``sub_rsp``,
                                                                   ``mgr_req``, ``mgr_rsp``
``dnb_axis_if``        AXI4-Stream ports                           ``src``, ``dst``, ``monitor``
``dnb_phy_ctrl_if``    LTSM and logical PHY                        ``ltsm``, ``phy``
``dnb_fe_if``          front-end lanes, rate, PLL, sideband words  ``phy``, ``ltsm``, ``sb``,
                                                                   ``fe``
``dnb_sb_msg_if``      sideband message queue (one per class and   ``src``, ``dst``, ``monitor``
                       direction)
``dnb_csr_if``         register file and units                     ``regs``, ``ltsm``,
                                                                   ``adapter``, ``phy``, ``sb``,
                                                                   ``prot``
=====================  ==========================================  ============================

FDI (flit-aware boundary)
-------------------------

The FDI is where the protocol layer hands messages to the adapter: per class, one header slot or
one data beat per cycle with valid/ready, and per class up to ``FLIT_SLOTS`` received slots per
cycle (compacted, in order) with no backpressure. The adapter's packer builds flits from the
three classes, so the FDI carries slots, not flits; the adapter owns the flit header, the CRC
and the sequence numbers, and the protocol layer owns message contents and credits. The
protocol layer may present an item only when it holds the class's credits for it, so the
adapter can always accept received slots. Latency is measured at this boundary: an item is
"sent" in the cycle ``tx_valid && tx_ready`` and "received" in the cycle its slots appear on
``rx_slot``.

RDI (raw boundary)
------------------

One RDI chunk (``RDI_BYTES``) per transfer. Transmit is valid/ready with the PHY's ready
following the front end's lane cadence and the link width: an offered chunk stays offered,
unchanged, until it is taken while the PHY is in ``RDI_ACTIVE`` (the adapter holds a flush for
a retrain or PM entry until then); out of ``RDI_ACTIVE`` the PHY takes no chunk and the
adapter withdraws it, and the retry engine's replay after the retrain resends its flits.
Receive has no backpressure. The
adapter requests link states through ``state_req`` and the PHY reports ``state_sts``; the
request-to-status rules are in the link training section.

Front end
---------

``dnb_fe_if`` is the front end's parallel interface, and the top level's flat front-end ports are
its signals (integration section). Lane words are ``LANE_WORD_BITS`` wide at every rate; the
rate changes only how often a word is taken (``tx_word_valid``) or delivered
(``rx_word_valid``). Lane-to-lane skew reaches the PHY in whole lane words: bit alignment within
a word is the front end's (its deserializer locks to the forwarded clock and the track lane).
