Sideband controller
===================

The sideband controller (``rtl/sideband``) carries the sideband messages of three classes
between the link clock units and the front end's sideband words (packet format and message
set: formats section).

Structure
---------

* Link clock side: three transmit queues (``dnb_sb_msg_if`` dst: training from the LTSM, link
  management from the LSM, register access from the register file) and three receive queues
  (``dnb_sb_msg_if`` src, to the same units). Each receive queue is a ``dnb_sync_fifo`` of depth
  4. The receive crossing is read in every cycle it holds a message: a message whose receive
  queue is full is not written (the queue's valid is gated by its ready, so the FIFO handshake
  holds) and is dropped with the bad-packet event (``ERR_SB_PACKET``, ``CNT_SB_ERR``) instead
  of stopping the crossing, so the three classes never block each other. A unit that stops
  reading its queue loses its own messages only; the LTSM's request repeat (link training
  section) recovers a dropped training message, the link manager's and the register agent's
  timeouts theirs. The LTSM holds a head only in a resting state (the requests that end it) or
  once it has the partner's request and response of its state, so its queue fills only if the
  partner sends far more than the protocol does.
* Transmit arbitration: fixed priority training > link management > register access, one whole
  message at a time (the packet is not interleaved). A grant given while the transmit crossing
  is full is kept until that message is taken, even if a higher class becomes valid meanwhile,
  so the crossing's input holds a stable message until ready.
* Crossing: one ``dnb_async_fifo`` (depth 4, ``sb_msg_t`` wide) from ``lclk`` to ``sbclk`` for
  messages to send and one from ``sbclk`` to ``lclk`` for messages received. Resets: a reset of
  either domain, however short, resets the whole controller on both clocks through
  ``dnb_reset_handshake`` (common cells section; integration section, resets), so both sides
  of its three crossings restart together and no message or count from before the reset
  crosses after it.
* Packet engine (``sbclk``): serializes a message into 2 or 4 words with the check byte and
  at least one idle cycle after each packet; deserializes words into packets, checks the check
  byte, class, length and opcode, and drops a bad packet with a one-cycle error event
  (``ERR_SB_PACKET``, ``CNT_SB_ERR``). Bad packets are counted in ``sbclk`` (at most one every 2
  cycles); whenever no count is in flight, a count that is not zero is offered, held unchanged,
  to ``dnb_handshake_sync`` and crosses to ``lclk`` while the next bad packets count from zero; there every bad packet of a transfer and every receive queue drop gives its own
  one-cycle event, one per cycle (events of one cycle wait in a counter, none is merged). The
  counts cannot overflow: a transfer takes about 6 ``sbclk`` plus 6 ``lclk`` cycles, so at most
  about 5 bad packets wait in the 4-bit ``sbclk`` count, and the ``lclk`` side gives one event
  per cycle, faster than transfers bring them (both asserted).
  A packet cut short by an idle cycle is a length error. The sideband words have no
  backpressure: the receive engine holds one checked message, and if the next packet
  completes while that message still waits, the new packet is dropped with the same error
  event. The receive crossing is read in every ``lclk`` cycle it holds a message, so it drains
  faster than packets arrive (a packet takes at least 3 ``sbclk`` cycles); the engine's hold
  is thus emptied before the next packet completes.
* Recovery of a lost or corrupted training message is the LTSM's: it repeats its request
  every resend period (``TRAIN_RESEND``, 1,024 link cycles after reset, plus 2) while the
  partner's response is missing and answers a repeated
  request with its response again (link training section), so one lost message of a substate
  costs at most the resend period plus one exchange of that state instead of a training
  timeout. The sideband itself has no acknowledgement.
* Opcode validity per class: training opcodes with substate index up to ``LT_TRAINERROR``;
  link management 0x01..0x08; register access 0x01..0x04.

Latency: a message enters the transmit queue, crosses (about 3 ``sbclk`` cycles), is serialized
(2 or 4 ``sbclk`` cycles), travels through the front end's sideband link (test bench: a
programmable delay), is deserialized and checked (1 cycle after the last word) and crosses back
(about 3 ``lclk`` cycles plus one ``sbclk``). With the test bench's sideband delay of 4
``sbclk`` cycles a request/response exchange takes about 30 ``sbclk`` cycles, 150 link cycles.

Assertions (``dnb_sb_ctrl_chk``, ``dnb_sb_tx_engine_chk``, ``dnb_sb_rx_engine_chk``, bound by
``dnb_sb_bind``): every queue handshake (valid held with a stable message until ready) and
its class, the transmit grant one-hot and held at the crossing, each received message to
its queue or dropped only when that queue is full (the receive crossing is never stopped), a
receive queue written only when ready, receive queue occupancy within its depth, the error
counts below their limits, packet length 2 or 4 words as the header says with an idle cycle
after it, one-cycle error pulses. The common cells' checkers cover the FIFOs and the value
crossing.

======================  ===================================================================
File                    Function
======================  ===================================================================
``dnb_sb_ctrl``         unit top: arbitration, crossings, receive queues, error crossing
``dnb_sb_tx_engine``    packet serializer with the check byte
``dnb_sb_rx_engine``    packet deserializer and checker
``dnb_sb_crc8``         CRC-8 of a packet (combinational, at ``sbclk``)
======================  ===================================================================

Remote register access
----------------------

The register file's remote agent uses the ``SBC_REG`` class (registers section): a local
request sends ``RR_RD_REQ`` or ``RR_WR_REQ`` with a tag; the partner's agent performs the
access on its own register file and sends the completion. One timeout covers the send and the
wait: a completion that has not arrived ``SB_TMO.SB_TIMEOUT`` cycles after the start ends the
access with an error (``ERR_SB_TIMEOUT``, ``RR_STATUS.ERR``), and a late completion with an
old tag is dropped. A request that the ``SBC_REG`` transmit queue had not taken by then stays
offered until it is taken (``RR_STATUS.BUSY`` stays high meanwhile); an ``RR_CMD`` written
while busy is refused with ``PSLVERR`` and ``RR_STATUS.CMD_ERR``. The agent's own completions to
the partner go first on the transmit queue, except that a local request already offered and
not yet taken keeps the queue, so that an offered message never changes. Tested at the top
(``top_regs_rf/remote``): accesses both ways while training and under traffic with a retrain,
refused ``CMD`` writes, unmapped offsets, ``RR_CMD`` while busy, a timeout with the partner's
sideband receive stalled and the late completion dropped; the send timeout is tested on the
register block alone (``regs_map``). The request tag, the timeout and the pairing of
completions belong to the register file's remote agent (``dnb_regs_remote``); the sideband
controller carries the ``SBC_REG`` class in order in each direction, like the other classes.
