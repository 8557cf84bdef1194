Die-to-die adapter
==================

The adapter (``rtl/adapter``, top ``dnb_adapter``) sits between the FDI and the RDI. Its units:

==========================  =========================================================================
Unit                        Function
==========================  =========================================================================
``dnb_flit_packer``         weighted arbitration among the REQ, RSP and STREAM classes and credit
                            return; slot packing into 256-byte or 68-byte flits (Raw uses the same
                            layouts); partial-flit timeout; CTRL and IDLE flit requests
``dnb_retry_tx``            sequence numbers, ack fields, CTRL flits (ack, nak, replay start,
                            credits), retry buffer writes, go-back-N replay, replay timer, replay
                            counter and escalation, backpressure to the packer
``dnb_crc_gen``             CRC-32C over 252 bytes or CRC-16 over 66 bytes, pipelined
``dnb_retry_buf``           the retry buffer: ``RETRY_DEPTH`` flits of ``FLIT_MAX_BYTES`` in one
                            ``dnb_tech_ram_1p``
``dnb_tx_gearbox``          flits onto RDI chunks (back to back on 4-byte granules, PDS)
``dnb_rx_gearbox``          RDI chunks into flits (flit boundaries, PDS)
``dnb_crc_chk``             the CRC check of received flits, pipelined
``dnb_retry_rx``            expected sequence number, drop of bad flits and duplicates, ack and nak
                            generation, wait for replay start
``dnb_flit_unpacker``       header decode, stack and protocol ID check, slot demux per class with
                            compaction, credit and ack extraction
``dnb_lsm``                 link state manager
==========================  =========================================================================

Transmit path: FDI -> packer -> (``dnb_flit_if``) -> retry TX (seq, ack fields, CRC gen,
buffer write, replay mux, CTRL insert) -> (``dnb_flit_if``) -> TX gearbox -> RDI.
Receive path: RDI -> RX gearbox -> (``dnb_flit_if``) -> CRC check -> retry RX -> unpacker -> FDI.
The unpacker works alongside the CRC check: in the check's first stage it registers the slot-map
decode and per-class prefix counts, in the second the compacted slots, and its outputs are gated
by the retry RX decision made in that same cycle (deliver, drop as bad, drop as duplicate), so a
flit is on ``rx_slot`` two cycles after the RX gearbox presents it.

Flit packer and arbiter
-----------------------

Per class the packer holds a slot buffer (at most 3 beats: ``3*BEAT_SLOTS`` slots) that accepts
one FDI item per cycle (``tx_ready`` is high when the buffer has room for a whole beat). Each
cycle it may emit one flit (``FLIT_SLOTS`` = 15 slots in 256B format, 4 in 68B; Raw uses the
configuration's layout). The flit is filled class by class in an order chosen per flit by a
``dnb_wrr_arbiter`` over the classes that have slots (weights ``CTRL.ARB_WEIGHT``): the first
class gives as many slots as it has, up to the flit's size, the next class fills the rest, and so
on, so one flit may carry slots of all three classes and a message may continue in the next
flit. Slot maps mark each slot's type. A flit is emitted when it is full, or when the oldest
waiting slot has waited ``CTRL.PARTIAL_FLIT_TIMEOUT`` cycles (0: emit whatever is there every
cycle); while traffic is waiting and the retry path is ready, no cycle goes without a flit.

Credit return: in 256B format every flit carries one class's cumulative released count in its
header (rotating REQ, RSP, STREAM). A CTRL flit with all three counts is requested when a count
has changed and has not been sent for ``CTRL.CREDIT_TIMEOUT`` cycles (68B and Raw formats have
no header field, so this is their only path). The credit-return request takes part in the
weighted arbitration as a fourth requester (``ARB_WEIGHT[15:12]``). With ``CTRL.IDLE_FILL`` an
IDLE flit goes out when nothing else is ready.

Pipelining: the slot allocation is computed from the registered buffer occupancies and this
cycle's FDI items, and the slots are muxed into the flit register in the same cycle; an FDI item
that finds its class buffer empty goes straight into the flit (bypass), so an item accepted in
cycle ``t`` is in the flit register in cycle ``t+1``. The flit is presented on ``dnb_flit_if``
from that register.

Retry engine
------------

Transmit (``dnb_retry_tx``):

* DATA flits get the next sequence number (``seq`` field in 256B format; implicit in 68B), are
  written into the retry buffer at index ``seq mod RETRY_DEPTH`` in the cycle they are sent,
  and stay until acknowledged. The packer is stalled (``ready`` low) when the buffer holds
  ``RETRY_DEPTH`` unacknowledged flits, so an unacknowledged flit is never overwritten.
* Every 256B flit carries the current ack state in ``ack_kind``/``ack_seq`` (ACK with the last
  good sequence number, or NAK while a nak is due). CTRL flits are inserted for ``ack_due`` when
  no DATA flit can carry the ack (68B and Raw, or no traffic) and for ``nak_due``.
* An ack ``a`` releases every entry up to ``a``. A nak ``n`` (or the replay timer: no ack
  progress for ``CTRL.REPLAY_TIMEOUT`` cycles while flits are unacknowledged) starts a replay:
  a CTRL flit with ``replay_start`` and ``replay_seq`` = ``n+1`` (timer: oldest unacknowledged),
  then every buffered flit from there up to the newest, read from the buffer one per cycle,
  then new flits again. A nak during a replay restarts the replay from its own ``n+1``. A
  replay is counted (``CNT_REPLAY``); ``CTRL.REPLAY_MAX`` replays in a row without ack progress
  request a retrain (``ERR_REPLAY_ESC``). The buffer is one-port: during a replay no new flit is
  written, so reads and writes never collide.
* Raw format: no sequence numbers, no buffer, no CRC; flits pass through.

Receive (``dnb_retry_rx``), after the CRC check:

* It keeps the expected sequence number ``e`` (last good + 1) and a counter ``r`` for the
  sequence number of the next DATA flit to arrive. A good DATA flit with ``r`` = ``e`` (and in
  256B format ``seq`` = ``e``) is passed on, ``e`` and ``r`` advance; with ``r`` before ``e`` it
  is a duplicate from a replay and is dropped (``r`` advances).
* A bad flit (CRC), or a 256B DATA flit with ``seq`` not equal to ``r``, enters the error state:
  ``nak_due`` is raised, and every flit is dropped until a good CTRL flit with ``replay_start``
  arrives; then ``r`` = ``replay_seq`` and reception resumes. While in the error state,
  ``nak_due`` is raised again every ``CTRL.REPLAY_TIMEOUT/2`` cycles.
* Good CTRL flits go to the unpacker (credits, acks) in every state; good IDLE flits are
  dropped. ``ack_due`` rises after ``CTRL.ACK_THRESHOLD`` good DATA flits since the last ack
  sent or ``CTRL.ACK_TIMEOUT`` cycles after the first of them.
* A flit that carried an ack and was corrupted is dropped with its ack; acks are cumulative, so
  the next ack covers it.

CRC unit
--------

``dnb_crc_gen`` and ``dnb_crc_chk`` share one combinational core per polynomial built from a
constant matrix that a function computes at elaboration from the polynomial (no generated
files). At 2,016 bits each CRC bit is the XOR of about 1,000 data bits; the core is split into
two registered stages: stage 1 XOR-reduces each 128-bit slice of the flit into a 32-bit partial
CRC, stage 2 XORs the 16 partials. The checker recomputes the CRC over the covered bytes and
compares with the received field; ``bad`` is set on a mismatch. Latency: 2 cycles each, one
flit per cycle.

TX and RX gearboxes
-------------------

The TX gearbox writes each flit (68 or 256 bytes) at the current byte offset of a ring of
4-byte granules (``2*max(RDI_BYTES, FLIT_MAX_BYTES)`` bytes) and sends an RDI chunk whenever the
ring holds a whole chunk and the PHY is ready; when no flit follows and the chunk is partly
filled it inserts the PDS header and zeros (formats section). When ``RDI_BYTES`` equals the flit
size the ring reduces to a register and a chunk goes out the cycle after the flit. The RX
gearbox is the inverse: it cuts flits from consecutive chunks and restarts at the next chunk
boundary after a PDS header, and takes the first chunk after a cycle without ``rx_valid`` as the
start of a flit. The TX never leaves a gap inside a flit (a partly filled chunk is closed with a
PDS first). Before the replay-start CTRL flit of every replay the TX gearbox closes the current
chunk with a PDS and leaves one cycle without a chunk, so a receiver that lost its flit
alignment (a chunk lost to a valid-lane error) finds it again at the replay.

Link state manager
------------------

States (``dnb_pkg::lsm_state_e``):

* ``LS_RESET``: waits for the PHY's ``RDI_ACTIVE``; then ``LS_PARAM``.
* ``LS_PARAM``: sends ``LM_PARAM_REQ`` (formats offered after ``CTRL.FMT_MASK``, trained rate,
  ``CREDIT_SLOTS``); on the partner's request, answers ``LM_PARAM_RSP`` with the best common
  format (256B, 68B, Raw). A partner with a different ``CREDIT_SLOTS`` or no common format is a
  parameter mismatch (``ERR_PARAM_MISMATCH``, ``LS_LINKERROR``). Having sent and received the
  responses, it sends ``LM_ACTIVE_REQ``; on the partner's ``LM_ACTIVE_REQ`` answers
  ``LM_ACTIVE_RSP``; with both done, ``LS_ACTIVE``: sequence numbers and credits start from
  their reset values, ``link_up`` rises.
* ``LS_ACTIVE``: flits flow. The retry engine's escalation or ``CTRL.RETRAIN_REQ`` requests
  ``RDI_REQ_RETRAIN`` (to ``LS_RETRAIN``); a PHY leaving ``RDI_ACTIVE`` by itself to
  ``RDI_RETRAIN`` also gives ``LS_RETRAIN``. ``CTRL.PM_REQ`` starts PM entry.
* PM entry (L1 or L2): the packer stops taking FDI items; once the retry buffer is empty (every
  flit acknowledged) and no flit is in flight, the LSM sends ``LM_PM_REQ``; the partner, once
  its own retry buffer is empty, answers ``LM_PM_ACK`` (or ``LM_PM_NAK`` if it has PM disabled:
  ``ERR_PM_NAK``, back to ACTIVE); then both request ``RDI_REQ_L1``/``RDI_REQ_L2``. PM entry
  never starts while the retry buffer holds an unacknowledged flit.
* ``LS_L1``: ``link_up`` stays high; ``CTRL.PM_EXIT`` or the partner's exit (PHY leaves L1)
  returns through retrain to ``LS_ACTIVE``.
* ``LS_L2``: ``link_up`` falls (the link is lost, outstanding requests complete with SLVERR);
  exit is a full reset and bring-up.
* ``LS_RETRAIN``: ``link_up`` stays high, flits stop; when the PHY returns to ``RDI_ACTIVE``,
  back to ``LS_ACTIVE`` and the retry engine replays every unacknowledged flit (replay start at
  the oldest), so nothing is lost across a retrain.
* ``LS_LINKERROR``: entered on the PHY's ``RDI_LINKERROR``, a parameter mismatch or a partner's
  ``LM_LINKERROR``; ``link_up`` falls (``ERR_LINK_DOWN``), the retry buffer and credits are
  cleared, and after the PHY returns to ``RDI_RESET`` the LSM returns to ``LS_RESET``.

Unit ports and pipeline alignment
---------------------------------

All units: ``clk_i`` (link clock), ``rst_ni`` (synchronous, active low), parameter ``CFG``.

``dnb_retry_tx``
  ``in`` (``dnb_flit_if.dst``, from the packer: DATA, CTRL or IDLE flits without sequence
  number, ack fields or CRC; a CTRL flit from the packer carries credits only);
  ``out`` (``dnb_flit_if.src``, to the TX gearbox: complete flits with CRC);
  ``ack`` (``dnb_ack_if.retry_tx``); ``cred_i`` (``[3][12]``, the cumulative released counts,
  for the CTRL flits it creates); ``fmt_i``; ``replay_timeout_i``, ``replay_max_i``;
  ``link_reset_i`` (level: sequence numbers to 0, buffer empty, while high);
  ``replay_all_i`` (pulse: replay every unacknowledged flit, after a retrain);
  ``buf_empty_o``, ``used_o`` (8 bits), ``escalate_o`` (pulse), ``replay_o`` (pulse, one per
  replay), ``flit_tx_o`` (pulse per flit sent). It contains ``dnb_crc_gen`` and
  ``dnb_retry_buf``. Latency ``in`` to ``out``: 2 cycles (field insertion and CRC stage 1, then
  CRC stage 2 into the output register); a replayed flit is read from the buffer into the same
  output register.
``dnb_crc_gen`` / ``dnb_crc_chk``
  ``in`` (``dnb_flit_if.dst``), ``out`` (``dnb_flit_if.src``). The generator fills the CRC bytes
  of the format (Raw: passes the flit unchanged) with 2 cycles of latency. The checker has one
  register stage: ``out`` is its stage-1 register (flit, fmt) and ``out.bad`` is computed
  combinationally from it in that cycle (stage 2 of the CRC is combinational into its user, the
  retry receiver). Raw: ``bad`` is 0.
``dnb_retry_rx``
  ``chk`` (``dnb_flit_if.dst``, from ``dnb_crc_chk.out``); ``dec`` (``dnb_rxdec_if.retry_rx``);
  ``ack`` (``dnb_ack_if.retry_rx``); ``fmt_i``; ``ack_threshold_i``, ``ack_timeout_i``,
  ``replay_timeout_i``; ``link_reset_i``; ``crc_err_o``, ``seq_err_o``, ``flit_rx_o`` (pulses).
  It decodes kind, sequence number and replay start itself from ``chk.flit``.
``dnb_flit_unpacker``
  ``in`` (``dnb_flit_if.dst``, the RX gearbox output, the same flit the CRC checker sees);
  ``dec`` (``dnb_rxdec_if.unpacker``); ``fdi`` (receive and ``cred_partner`` signals);
  ``ack`` (``dnb_ack_if.unpacker``); ``proto_err_o`` (pulse).
``dnb_flit_packer``
  ``fdi`` (transmit and ``cred_released`` signals), ``out`` (``dnb_flit_if.src``), weights,
  timeouts, ``fmt_i``, ``idle_fill_i``, ``stop_i`` (level from the LSM: take no FDI item).
``dnb_tx_gearbox`` / ``dnb_rx_gearbox``
  flits (``dnb_flit_if``) to and from RDI chunks, with ``fmt_i``.
``dnb_lsm``
  RDI state signals, the link-management sideband queues, retry status, ``link_up`` and the
  control fields.
