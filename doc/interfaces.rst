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

The FDI is where the protocol layer hands messages to the adapter: per class one item per cycle
with valid/ready, and per class up to ``FLIT_SLOTS`` received slots per cycle (compacted, in
order) with no backpressure. The adapter's packer builds flits from the three classes, so the
FDI carries slots, not flits; the adapter owns the flit header, the CRC and the sequence
numbers, and the protocol layer owns message contents and credits. The protocol layer may
present an item only when it holds the class's credits for all its slots (a ``B`` header item
of the response class takes none: the receiver holds every ``B`` it can be owed in a queue
outside its pool; protocol section), so the adapter can always accept received slots. Latency is measured at this boundary: an item is "sent" in the
cycle ``tx_valid && tx_ready`` and "received" in the cycle its slots appear on ``rx_slot``.

Transmit items. Per class ``c``:

===================  ==================  =====================================================
Signal               Width               Meaning
===================  ==================  =====================================================
``tx_valid``         1                   an item is offered; it holds, with stable payload,
                                         until ``tx_ready``
``tx_ready``         1                   the adapter takes the item in this cycle
``tx_hdr``           1                   header item: one header slot in ``tx_data[127:0]``
                                         and nothing else
``tx_data``          ``AXI_DATA_BITS``   beat item (``tx_hdr`` low): one data beat of
                                         ``BEAT_SLOTS`` slots, slot ``k`` = bits
                                         ``[128k +: 128]``
``tx_lead_count``    2                   beat item only: header slots that lead the beat in
                                         the same item, 0 to ``MAX_LEAD_SLOTS`` (3)
``tx_lead``          3 x 128             those header slots, ``tx_lead[0]`` first
===================  ==================  =====================================================

An item puts its slots into the class's slot stream in order: a header item its one header
slot; a beat item its ``tx_lead_count`` lead header slots (``tx_lead[0]`` first), then the
beat's data slots. Its credit cost is its slot count: 1, or ``tx_lead_count + BEAT_SLOTS``.
Lead slots are header slots of the class like any other (typed as headers in the flit): the
header of the message whose first beat the item carries (``AW`` with its burst's first W beat,
``R`` or ``SH`` with the first beat of a group) and the beat's ``WS`` strobe slots (formats
section, protocol messages): one message header and up to two ``WS`` slots, hence
``MAX_LEAD_SLOTS`` = 3. Per class and configuration the bound is ``class_lead_slots_cfg``
(``dnb_pkg``): REQ ``1 + strb_slots`` (3 at Baseband-DFE, 2 at RF-control, protocol section),
RSP and STREAM 1; the adapter's slot buffers are sized for it and no item carries more. So a
header costs no cycle of its own when its first beat is ready with it, and strobes never do.

Header items and beat items with ``tx_lead_count`` zero are the complete item set of earlier
revisions: a unit that only sends them ties ``tx_lead_count`` to zero and stays valid, and a
message may always be sent as header items followed by beat items: the slots in the flits are
the same either way.

Receive. Per class: ``rx_count`` slots this cycle, compacted in class order to ``rx_slot[0 ..
rx_count-1]``, with ``rx_hdr`` marking header slots; the receiver rebuilds items from the marks
(a header slot, or ``BEAT_SLOTS`` data slots in order), whichever way they were sent.

Credits: ``cred_released`` (protocol layer to adapter) and ``cred_partner`` (adapter to protocol
layer), cumulative freed-slot counts per class modulo 4096 (formats section, credits);
``link_up`` (adapter to protocol layer), high while the logical link holds.

RDI (raw boundary)
------------------

One RDI chunk (``RDI_BYTES``) per transfer. Transmit is valid/ready with the PHY's ready
following the front end's lane cadence and the link width: an offered chunk stays offered,
unchanged, until it is taken while the PHY is in ``RDI_ACTIVE`` (the adapter holds a flush for
a retrain or PM entry until then); out of ``RDI_ACTIVE`` the PHY takes no chunk and the
adapter withdraws it, and the retry engine's replay after the retrain resends its flits.
``tx_slot`` (PHY to adapter) marks a transfer slot: the cycle in which an offered chunk starts
(its first lane word goes out); a slot with ``tx_valid`` low passes empty. With one lane word
per chunk every ``tx_ready`` cycle is a slot; at half width or on a link of fewer modules a
chunk spans several lane words, ``tx_slot`` comes in the first and ``tx_ready`` in the last.
The PHY makes both from its own registers and the LTSM's, never from ``tx_valid``, so no
combinational path runs from the adapter's transmit side through the PHY and back.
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
