Die-to-die adapter
==================

The adapter (``rtl/adapter``, top ``dnb_adapter``) sits between the FDI and the RDI. Its units:

==========================  =========================================================================
Unit                        Function
==========================  =========================================================================
``dnb_flit_packer``         weighted arbitration among the REQ, RSP and STREAM classes and credit
                            return; slot packing into 256-byte or 68-byte flits (Raw uses the same
                            layouts); partial-flit timeout; CTRL and IDLE flit requests
``dnb_flit_fill``           the packer's datapath where a flit spans several RDI chunks
                            (RF-control): per-class item FIFOs, flit register filled over cycles
``dnb_retry_tx``            sequence numbers, ack fields, CTRL flits (ack, nak, replay start,
                            credits), retry buffer writes, go-back-N replay, replay timer, replay
                            counter and escalation, backpressure to the packer
``dnb_crc_gen``             CRC-32C over 252 bytes or CRC-16 over 66 bytes, and the sequence
                            number of a DATA flit, pipelined
``dnb_retry_buf``           the retry buffer: ``RETRY_DEPTH`` flits of ``FLIT_MAX_BYTES`` in one
                            ``dnb_tech_ram_1p``
``dnb_tx_gearbox``          flits onto RDI chunks (back to back on 4-byte granules, PDS)
``dnb_rx_gearbox``          RDI chunks into flits (flit boundaries, PDS)
``dnb_crc_check``           the CRC syndrome of received flits, pipelined
``dnb_retry_rx``            expected sequence number and its CRC term, destination check, drop
                            of bad, rejected and duplicate flits, ack and nak generation, wait
                            for replay start
``dnb_flit_unpacker``       header decode, routing by destination (stack and protocol ID), slot
                            demux per class with compaction, credit and ack extraction
``dnb_lsm``                 link state manager
==========================  =========================================================================

Wide datapath registers (the slot buffers' ring entries, the packer's flit register, the CRC
generator's and checker's stages, both gearboxes' accumulators and chunk queues, the
unpacker's stage registers) are ``dnb_tech_reg_en`` (common cells section): in synthesis
plain flops on a clock gated by the load enable, as the library has no enable flop. Control
state keeps its synchronous reset.

Transmit path: FDI -> packer -> (``dnb_flit_if``) -> retry TX (seq, ack fields, CRC gen,
buffer write, replay mux, CTRL insert) -> (``dnb_flit_if``) -> TX gearbox -> RDI.

Ready path into the packer: at 256-byte flits (Baseband-DFE) the packer loads its flit
register in the cycle its flit is taken, which the one-flit-per-cycle rate needs. Where a flit
spans several RDI chunks (RF-control) the packer's flit register is free only in the cycle
after its flit was taken, so the retry transmitter's ``ready`` (and through it the CRC
generator's, the TX gearbox's and the PHY's) reaches only the flit register's valid flag and
no arbitration, slot move or enable; the flit rate that leaves (one per 3 to 5 cycles) is
above the link's one per 4.25 cycles for beat items (below).
Receive path: RDI -> RX gearbox -> (``dnb_flit_if``) -> CRC check -> retry RX -> unpacker -> FDI.
The unpacker works alongside the CRC check: in the check's first stage it registers the slot-map
decode and per-class prefix counts (the slots themselves are in the check's stage-1 flit
register), in the second the slots with their classes, from which a compaction per class
(below) puts them on ``rx_slot``, and its outputs are gated
by the retry RX decision made in that same cycle (deliver, drop as bad, drop as rejected, drop
as duplicate), so a flit is on ``rx_slot`` two cycles after the RX gearbox presents it.

Receive contract between the retry receiver and the unpacker: the retry receiver alone decides
whether a flit is delivered, and it decides before anything the flit carries is acknowledged.
It checks the destination rule of the formats section (flit formats: destinations) itself,
from the header fields of the flit in the CRC check's stage-1 register (``stack_id``,
``proto_id``, ``slot_map``), in the same cycle as the CRC decision, so a flit that would be
rejected is never delivered and never acknowledged. The unpacker receives the decision on
``dnb_rxdec_if`` (``valid``, ``deliver``, and ``reject`` for the count), routes every
delivered DATA flit's slots by its destination, and drops no delivered flit; it needs no
reject decode of its own and must not have one that rejects more than the rule.

Flit packer and arbiter
-----------------------

The packer has two datapaths, chosen by the configuration from one source. Where the RDI chunk
holds a flit (Baseband-DFE: 256-byte flits on 256-byte chunks) it builds one flit per cycle
from slot buffers (below). Where a flit spans several RDI chunks (RF-control: a 68-byte flit
on 16-byte chunks, 4.25 link cycles per flit) it fills the flit register over several cycles
(``dnb_flit_fill``, "Datapath over several cycles", below). Arbitration, emission conditions,
credit return and the flit layout are the same in both.

Per class the packer holds a slot buffer (``dnb_slot_buffer``, ``max(3*BEAT_SLOTS,
2*(BEAT_SLOTS+L))`` slots, ``L`` the lead header slots a beat item of the class carries at
most, ``class_lead_slots_cfg``: ``1 + strb_slots`` for REQ (3 at Baseband-DFE, 2 at
RF-control), 1 for RSP and STREAM (interfaces section, FDI); three beats, and at least two of
the class's largest items; 24 slots per class at Baseband-DFE) that accepts one FDI item per cycle (``tx_ready`` is high when the
buffer has room for the class's largest item, from its registered occupancy, and the LSM does
not stop the packer). Each cycle it
may emit one flit (``FLIT_SLOTS`` = 15 slots in 256B format, 4 in 68B; Raw uses the
configuration's layout). The flit is filled class by class in an order chosen per flit by a
``dnb_wrr_arbiter`` over the classes that have slots (weights ``CTRL.ARB_WEIGHT``): the first
class gives as many slots as it has, up to the flit's size, the next classes of the same
destination in index order fill the rest, and a message may continue in the next flit. A flit
never mixes destinations (formats section): REQ and RSP slots share memory-mapped flits
(protocol ID 0), STREAM slots travel in stream flits (protocol ID 1); the packer stamps the
protocol ID (stack ID 0) of each DATA flit. The emission condition below holds per
destination, and a class requests the arbiter only while its destination's emission condition
holds, so every class grant is used. Slot maps mark each slot's type. A DATA flit of a
destination is emitted when the destination's slots fill a flit, when its buffered slots have
waited ``CTRL.PARTIAL_FLIT_TIMEOUT`` cycles since they arrived or since the last DATA flit of
that destination, whichever is later (0, the reset value: emit whatever is there every
cycle), or while the LSM drains the buffers (PM entry, retrain). Each destination keeps its
own partial-flit age, cleared only by a DATA flit of that destination (or when it has no slot
buffered), so traffic of the other destination never holds it back.

Partial-flit bound: a slot of either destination buffered in cycle ``t`` is in a flit on
``out`` by cycle ``t + T + A + 1``, whatever the other destination sends, where ``T`` is
``CTRL.PARTIAL_FLIT_TIMEOUT`` and ``A`` the arbitration wait, at most one round of the
weighted arbiter, ``A`` = sum over the other three requesters of (weight + 1) plus 3 flits,
counting only cycles in which the flit register can move (empty, or ``out.ready``).
``dnb_flit_packer_chk`` asserts the looser bound ``T`` + sum over all four requesters of
(weight + 1) + 6 such cycles, with the control values of the run.

While a full flit's slots wait and the retry path is ready, no cycle goes without a flit: at
Baseband-DFE one 256-byte flit per link clock.

Datapath over several cycles (``dnb_flit_fill``, where a flit spans several RDI chunks). Per
class a FIFO (``dnb_sync_fifo``) of 2 whole FDI items, each stored as received (header flag,
lead count, the class's ``L`` lead slots and the beat's data slots); ``tx_ready`` is "FIFO
not full", from its registered count. The class's slot count (the slots in its FIFO not yet
moved) is a register. A flit starts when the flit register is free (empty, or its flit is
taken by ``out.ready`` in that cycle): the weighted arbiter picks among the classes whose
registered count is not zero and whose destination's emission condition holds, and the
credit-return request, exactly as above (a due return without a DATA flit ready sends a CTRL
flit; else an IDLE flit with ``CTRL.IDLE_FILL``); the emission condition's slot sum is the
registered counts of the destination's classes (no bypass: an item accepted in cycle ``t`` is
counted from ``t+1``). A CTRL or IDLE flit is complete in its first cycle. A DATA flit is
filled 2 slots per cycle (at most the rest of the head item and the room in the flit) from the
head item of one class, starting at slot 0: the granted class while it has slots, then the
other class of the same destination (REQ and RSP) while the first has none; a class's slots
always leave in FIFO order, and an item may continue in the next flit. The flit is closed
(``out.valid``) in the cycle its last slot is written: when it is full, or when its
destination has no slot left after the move and its emission condition holds (partial-flit
timeout, drain, timeout 0). A flit started because the destination had slots for a whole flit
fills up; one started on the timeout or the drain closes once the destination has no slot
left. While a partial flit waits (the drain ended) its destination's age runs, so it closes
within ``CTRL.PARTIAL_FLIT_TIMEOUT`` cycles. The destination's partial-flit age is cleared
when a DATA flit of it closes. Each flit slot is a 128-bit register loaded only when a slot is
moved into it; the slot-map types are registered per slot, and a slot past the fill reads as
zero on ``out`` (masked by its empty type), so no slot register is cleared. The data path is a
select of the head item's next two slots by the registered offset (at most ``L`` + 2 inputs per
slot), a class select by the source class, and per flit slot a 2:1 select by the registered
fill position: no rotator, no per-slot ring. The flit register is presented on
``dnb_flit_if`` to the retry transmitter.

Rate and latency of this datapath: 2 slots per cycle while filling, a new flit started in the
cycle after the previous one is taken (ready path, above), so a full flit of beat items (2, 3
or 4 slots each) leaves every 3 or 4 cycles, faster than the 4.25 cycles a 68-byte flit takes
on the 16-byte RDI; a flit of four header items (one slot each) takes 5. An FDI item accepted
in cycle ``t`` is in the FIFO and counted at ``t+1``, moved into the flit register at ``t+1``
at the earliest (in it at ``t+2``); the flit is offered when it closes. The packer's share of
the FDI-to-FDI latency is therefore 2 cycles here (1 with the slot buffers), plus the cycles a
partial flit waits for its emission condition.

Partial-flit bound of this datapath: as above, except that a flit takes up to ``FLIT_SLOTS``
counted cycles to fill (one slot per cycle when the items are header slots), so the arbitration
wait ``A`` is in flits of up to ``FLIT_SLOTS`` (4) cycles; ``dnb_flit_packer_chk`` asserts
``T`` + 4 x (sum over all four requesters of (weight + 1) + 6) counted cycles, with slots in a
flit under construction counted as buffered.

Credit return: in 256B format every DATA flit carries one class's cumulative released count in
its header (rotating REQ, RSP, STREAM). A CTRL flit with all three counts is requested when a
count has changed and has not been sent for ``CTRL.CREDIT_TIMEOUT`` cycles (68B and Raw formats
have no header field, so this is their only path). A CTRL flit is never stored or replayed, so a
count lost with one would otherwise stay lost while the count does not change; therefore a CTRL
flit with all three counts is also requested when some class's count has not been carried by any
flit (CTRL flit or, in 256B format, a DATA flit header) for ``16 x CTRL.CREDIT_TIMEOUT + 15``
cycles, changed or not (periodic resend, both protected formats and Raw). In steady 256B traffic
the header rotation carries every count long before that; on an idle link the resend costs one
CTRL flit per period. The credit-return request takes part in the
weighted arbitration as a fourth requester (``ARB_WEIGHT[15:12]``). With ``CTRL.IDLE_FILL`` an
IDLE flit goes out when nothing else is ready. The packer reports itself idle to the LSM when no
slot is buffered and its flit register holds no DATA flit (an IDLE or CTRL flit there does not
count, so IDLE fill does not block PM entry).

Pipelining: the slot allocation is computed from the registered buffer occupancies and this
cycle's FDI items, and the slots are muxed into the flit register in the same cycle; an FDI item
that finds its class buffer short goes straight into the flit (bypass), so an item accepted in
cycle ``t`` is in the flit register in cycle ``t+1`` (1 cycle, the packer's share of the latency
budget). The slot buffer is a ring with read and write pointers: its view of the first
``FLIT_SLOTS`` slots is selected by registered pointers only, every accepted item is written at
the write pointer, and the arbitration result (late in the cycle) only moves the read pointer,
so no wide register is shifted or enabled by it. The ring is stored as rows of ``BANKS``
banks, ``BANKS`` the smallest divisor of the depth that is at least the largest item and the
view (24 banks of one row at Baseband-DFE), so consecutive
slots of the stream always lie in distinct banks: each bank receives at most one slot of an
item and gives at most one slot to the view. Each bank selects its slot of the accepted item
by its offset from the write bank (an AND-OR over the item's slots); it offers its buffered
slot, or past the occupancy the item's slot (the bypass); a log-depth rotator
(``ceil(log2(BANKS))`` stages of 2:1 multiplexers) by the read bank less the class's start
slot in the flit puts the banks in stream order and at the same time places them at that
start slot, so flit slot ``k`` sees stream slot ``k - start`` (the slots below the start are
masked by the slot ownership). No data multiplexer has more inputs than the item has slots,
where a view slot selected among all ring entries and all item slots would need one of
``DEPTH + ITEM_SLOTS``, and the placement needs no shifter of its own. The rotation amount
is computed from the registered read bank for every start slot in advance; the start slot,
late in the cycle, only selects one. To
keep the control path short, the allocation (slot counts, start slots, slot ownership) is
computed for each of the three possible first classes in parallel with the arbiter, and the
grant only selects one; the arbiter's requests are gated by the per-destination emission
condition (from the registered occupancies and this cycle's FDI items, ahead of the
arbiter); each slot buffer computes its next read pointer and occupancy for every possible
take in advance.
The flit is presented on ``dnb_flit_if`` from the flit register.

Assertions (``dnb_flit_packer_chk``, ``dnb_slot_buffer_chk``): FDI valid/ready hold and
``tx_ready`` low while stopped; flit output valid/ready hold; one-hot arbiter grant; each flit
slot owned by at most one class and the allocation within the flit's slot count; slot-map
consistency of every emitted flit (no reserved type, no slot typed past the format's count,
empty slots zero, CTRL and IDLE slot maps empty, a DATA flit not empty, reserved header bits
zero); the partial-flit bound above per destination (counted in the checker from the class
occupancies and the flits leaving, with the run's ``CTRL.PARTIAL_FLIT_TIMEOUT`` and
``CTRL.ARB_WEIGHT``); slot buffer occupancy, room and take bounds and pointer consistency.
Where the flit is filled over several cycles the slot ownership and allocation checks apply to
each cycle's move, and ``dnb_flit_fill_chk`` adds: the flit register never filled and offered
at once; the fill within the flit's slots; a move of 1 or 2 slots, from one class, into the
slots from the fill position on, only while a DATA flit is started or filled; each head item's
moved slots below its size, its remaining slots within the class's count, a count of zero
exactly with an empty FIFO; a partial flit closed only with its destination's emission
condition and nothing of it left; an offered DATA flit's slots filled from slot 0 without a
gap; one kind of flit started at a time; an item taken only with room and with at most the
class's ``L`` lead slots. The item FIFOs carry the common FIFO checker (``dnb_sync_fifo_chk``).

Retry engine
------------

Transmit (``dnb_retry_tx``). Each cycle at most one flit enters the CRC generator's stage 1,
chosen by priority: a CTRL flit the transmitter creates (for a replay start, for ``nak_due``,
for ``ack_due`` when no new flit that carries the ack enters, or for credits held behind a
full buffer), a flit read back from the retry buffer, then the packer's flit.

* DATA flits get the next sequence number (``seq`` field in 256B format; implicit in 68B), are
  written into the retry buffer at index ``seq mod RETRY_DEPTH`` in the cycle they enter
  stage 1 (with sequence number, before the CRC), and stay until acknowledged. Every DATA flit,
  new or replayed, enters the CRC generator with its sequence number, which the generator
  covers (``SEQ_TERM``, formats section); CTRL and IDLE flits enter without one. A new DATA
  flit is stalled (``ready`` low) while the buffer holds ``RETRY_DEPTH`` unacknowledged flits,
  so an unacknowledged flit is never overwritten; the full flag is a register, computed from
  the pointers of the cycle before, so that the source select of the 2,048-bit stage-1
  multiplexer waits for no subtraction. A CTRL or IDLE flit from the packer is never stalled
  by a full buffer (it is not stored): credit returns do not wait for acks. Outside a replay
  it is taken in any cycle in which no flit of higher priority (below) takes stage 1. A DATA
  flit held by a full buffer holds the packer's later flits as well, so while it waits the
  transmitter sends a CTRL flit of its own (ack state and the three counts of ``cred_i``)
  whenever ``cred_i`` differs from the counts of the last CTRL flit it sent; no DATA flit can
  go in those cycles, so this costs no throughput.
* Every 256B DATA flit, new or replayed, and every CTRL flit carries the current ack state
  (``ack_kind``/``ack_seq``: ACK with the last good sequence number, or NAK while a nak is
  due); IDLE flits carry none (the receiver ignores their header). A nak always goes out in a
  CTRL flit at once, because a partner in its error state drops DATA flits with their headers
  and delivers only CTRL flits. An ack that is due counts as sent only with a flit the partner
  is sure to read: a CTRL flit, or in 256B format a new DATA flit (a CTRL flit from the packer
  carries it as well). A replayed flit carries the current ack fields but never counts as
  carrying the ack, because the partner drops a duplicate with its header. So an ack that is
  due goes into a CTRL flit of its own whenever no new carrier enters stage 1: in both CRC
  formats also during a replay, ahead of the next replayed flit (one replay cycle per ack,
  about one in ``CTRL.ACK_THRESHOLD``), and in 256B format outside a replay when no DATA or
  CTRL flit is there (an IDLE flit then waits one cycle). Credit counts need no such rule: a
  256B header count is marked sent by the packer only with a new DATA flit, which the partner
  delivers exactly once (a replay refreshes the count), and CTRL flits are never duplicates.
* Credit counts: the 256B header's ``cred_count`` of every DATA flit, new or replayed, is
  replaced by the current count of its class from ``cred_i``, and a CTRL flit from the packer
  is rebuilt with the three counts of ``cred_i``; so no flit carries a count older than one
  sent before it, and a replay never moves the partner's cumulative count backwards.
* An ack ``a`` releases every entry up to ``a``. Acks and naks count only inside the window
  from the last acknowledged to the newest sent flit (a stale value is ignored). A nak ``n``
  (or the replay timer: no ack progress for its period while flits are unacknowledged; or
  ``replay_all_i``) starts a replay: a CTRL flit with ``replay_start`` and
  ``replay_seq`` = ``n+1`` (timer and ``replay_all_i``: the oldest unacknowledged), then every
  buffered flit from there up to the newest, read from the buffer one per cycle, then new
  flits again. A replayed flit goes through field insertion and the CRC generator again (it
  gets the current ack state and credit count, and a new CRC). The first buffer read is
  issued while the replay-start CTRL flit waits for stage 1, so the replayed flits follow it
  without a gap (an ack CTRL flit, above, may go between two of them). A replay with nothing
  to replay (``replay_seq`` is the next new sequence number) sends the CTRL flit alone, which
  releases a receiver waiting in its error state.
* Replay turnaround: after a nak on ``rx_nak_valid`` in cycle ``t`` the replay-start CTRL flit
  enters stage 1 in ``t+1`` (the first buffer read is issued then too) and is on ``out`` in
  ``t+3``; the first replayed flit is on ``out`` in ``t+4``, then one flit per cycle. With the
  latency budget of the performance section (9 cycles from the transmitter's output register
  to the partner's RX gearbox output, 2 more to its decision and ack extraction), a corrupted
  flit costs the round trip to the partner and back plus this turnaround, about 28 flit times:
  at one corrupted flit in 10,000 about 0.3% of throughput.
* Replay timer period: ``max(CTRL.REPLAY_TIMEOUT, CTRL.ACK_TIMEOUT + 256)`` cycles;
  ``CTRL.REPLAY_TIMEOUT`` 0 turns the timer off. 256 cycles (``ACK_RTT_CYCLES``) is the
  longest round trip of a flit and its ack without coalescing, at the lowest rate and half
  width of either configuration (a 68-byte flit then spans 17 cycles at RF-control) with room
  for a channel of some tens of cycles, and ``CTRL.ACK_TIMEOUT`` is the longest the partner
  holds an ack back (both dies are programmed alike). So on a link that loses nothing the timer
  never expires, and every expiry, which counts towards ``CTRL.REPLAY_MAX``, follows a whole
  round trip without ack progress: a small ``CTRL.REPLAY_TIMEOUT`` cannot escalate a clean
  link to a retrain. The period is registered from the controls (the add, then the compare),
  so a control change takes effect two cycles later. A receiver in its error state does not
  depend on this timer (retry receive, below).
* A nak during a replay (or a timer expiry) restarts the replay from its own start; a request
  in the very cycle the replay-start CTRL flit enters stage 1 sends a second replay-start CTRL
  flit for the new start. Every replay is counted (``CNT_REPLAY``); ``CTRL.REPLAY_MAX``
  replays in a row without ack progress request a retrain (``ERR_REPLAY_ESC``) and start a new
  count (0 disables escalation): the ``REPLAY_MAX``-th replay is counted in ``CNT_REPLAY`` and
  requests the retrain as its replay-start CTRL flit enters the generator; the retrain ends it
  and replays the buffer. The buffer is one-port: writes happen only outside a replay
  and reads only during one, so reads and writes never collide and no entry changes while it
  is replayed.
* Outside ``LS_ACTIVE`` (``link_active_i`` low: retrain, L1) the retry state is frozen: no flit
  enters stage 1, the replay timer neither counts nor expires, no replay is requested by the
  timer and the replay count does not change, so a retrain of any length causes no replay and
  no escalation by itself. The retrain's own replay (``replay_all_i``, in the last cycle of
  ``LS_RETRAIN``) sets the replay count to 0 and restarts the timer; it is counted in
  ``CNT_REPLAY`` but not towards ``REPLAY_MAX``, so after a retrain the first replay without
  ack progress counts 1. Flits still in the generator's two stages when the link leaves
  ``LS_ACTIVE`` are thrown away by the TX gearbox (CRC formats; they are in the buffer and
  replayed).
* Hold after a retrain (CRC formats; an L1 exit passes through ``LS_RETRAIN`` and holds
  alike): the two dies leave a retrain at different times, and a flit sent before the
  partner's receive path runs is lost there. After the retrain's replay request the
  replay-start CTRL flit goes out at once, and then no flit at all until a flit from the
  partner has arrived (``partner_flit_i``: the CRC checker's output valid): no DATA flit,
  replayed or new, no CTRL or IDLE flit of the packer (``CTRL.IDLE_FILL`` included), and no
  ack, nak or credit CTRL flit of the transmitter's own; what falls due meanwhile goes out
  after the hold. The partner sends its own replay start as it enters ``LS_ACTIVE``, the
  moment its receive path starts. The partner's RX gearbox takes its first chunk as the
  start of a flit; in a chunk stream without a gap a gearbox that started inside a flit would
  stay out of the flit alignment until the next missed transfer slot, every flit it took
  would fail the CRC check, and each of its naks would restart a replay and count towards
  ``REPLAY_MAX``. The lone replay start has a PDS and an empty transfer slot before it and
  nothing after it: the partner receives it whole, or its gearbox, starting while it
  arrives, holds less than a flit at the next missed transfer slot and drops it without a
  mark (TX and RX gearboxes, below). The partner's arrival repeats the retrain's replay
  start (a second replay-start CTRL flit, from the oldest unacknowledged flit, again after a
  PDS and an empty transfer slot; no DATA flit has gone since the first, so the buffered
  flits are still sent once, after it), which the partner receives whichever die left the
  retrain first, and everything after the repeat is framed from that empty slot. The repeat
  belongs to the retrain's replay: it is not counted again in ``CNT_REPLAY`` nor towards
  ``REPLAY_MAX``. During the hold the replay timer neither counts nor expires. The hold ends
  with the partner's first flit or with the link reset, and at the latest after 4,095 cycles
  in ``LS_ACTIVE`` (far above the hundreds of cycles by which the two exits differ), as if
  that flit had come: flits then sent may be lost, as without the hold, and the partner's
  nak or the replay timer recovers them.
* Hold after an L1 exit in Raw: the exit from ``LS_L1`` keeps ``link_up`` in Raw too (link
  state manager), and the two dies restart their flit streams at different times as after a
  retrain. Raw has no CRC that would drop a flit that a partner's RX gearbox, starting inside
  it, frames wrongly, so the end of the hold differs (below); otherwise it is the same hold:
  ``replay_all_i`` (the LSM raises it on every return from ``LS_RETRAIN`` to ``LS_ACTIVE``,
  in Raw only at an L1 exit) sends the replay-start CTRL flit alone (nothing is buffered in
  Raw; it carries the three credit counts of ``cred_i``, which the partner takes like any
  CTRL flit's), and then no flit of the packer, DATA, CTRL or IDLE, enters until a flit from
  the partner has arrived. That arrival repeats the replay-start CTRL flit and ends the
  hold. Each replay-start CTRL flit follows a
  PDS and an empty transfer slot (TX and RX gearboxes, below), and before the partner's flit
  nothing follows the first one, so it is a lone flit with missed transfer slots before and
  after it: a partner whose RX gearbox starts while it arrives holds less than a flit at the
  next missed slot and drops it, and no partial flit is ever presented. The partner's flit
  proves that the partner is in ``LS_ACTIVE`` with its receive path running, and the repeat
  and everything after it are framed from the empty slot before the repeat; the partner's own
  hold ends with that repeat. So nothing is lost, garbled or invented across the exit. A Raw
  hold is not counted in ``CNT_REPLAY``. It ends with the partner's flit or the link reset;
  after 4,095 cycles in ``LS_ACTIVE`` without the partner's flit it requests a retrain
  (``escalate_o``, ``ERR_REPLAY_ESC``), which in Raw takes the link down (link state
  manager, retrain in Raw format) instead of sending into a receive path not known to run.
* Bound after a retrain (CRC formats, no flit corrupted): let ``t0`` be the cycle in which the
  later of the two dies enters ``LS_ACTIVE``. Each die's hold ends when the other's first
  replay start arrives, by ``t0 + 3 + L``, ``L`` the one-way flit latency from the
  transmitter's input to the partner's ack extraction (2 + 9 + 2 = 13 cycles with the latency
  budget quoted for the replay turnaround, plus the TX gearbox's gap slot before a replay
  start). Its repeated replay (at most ``RETRY_DEPTH`` flits, one per flit time ``F``: 1
  cycle for 256-byte flits at Baseband-DFE, the chunk time of a flit at RF-control) reaches
  the partner, which delivers
  the new flits and drops the duplicates; the first duplicate makes its ack due at once, a
  delivered flit within ``CTRL.ACK_TIMEOUT`` cycles (or ``CTRL.ACK_THRESHOLD`` flits), and
  the ack goes out in the partner's next flit or in a CTRL flit of its own, also in the
  middle of the partner's own replay. So every retry buffer is empty by
  ``t0 + 2 x (3 + L) + (RETRY_DEPTH + 4) x F + CTRL.ACK_TIMEOUT`` cycles, with any
  ``CTRL.REPLAY_TIMEOUT`` (0 included) and any ``CTRL.CREDIT_TIMEOUT``, when the dies send no
  new DATA flit meanwhile. This bound is derived from the rules above; it is not asserted in
  the checkers (it spans both dies).
* Raw format: no sequence numbers, no buffer, no CRC; flits pass through, apart from the
  hold after an L1 exit (above).

Receive (``dnb_retry_rx``), after the CRC check:

* It keeps the expected sequence number ``e`` (last good + 1) and a counter ``r`` for the
  sequence number of the next DATA flit to arrive. The CRC check of a DATA flit is against
  ``r``: the checker presents the syndrome (computed CRC XOR received CRC field) and the
  retry receiver compares it with ``SEQ_TERM(r)`` (zero for CTRL and IDLE flits, chosen by the
  received ``kind``), so a deleted, repeated or reordered DATA flit is a bad flit in both
  formats. A good DATA flit with ``r`` = ``e`` (and in 256B format ``seq`` = ``e``) is passed
  on, ``e`` and ``r`` advance; with ``r`` before ``e`` it is a duplicate from a replay and is
  dropped (``r`` advances).
* Destination check (formats section): a good DATA flit for a destination that is not enabled
  (``stack_id`` = 1) or with a reserved slot type is rejected (its slot types are not checked
  against ``proto_id``: a flit of ``DST_AXI_STR`` with REQ or RSP slots, or the reverse, is
  delivered and routed by slot type):
  in the CRC formats it is handled exactly as a bad flit (error state, nak; not delivered, so
  not acknowledged, and ``r`` does not advance), in Raw it is dropped; ``dec.reject`` pulses
  for the count (``CNT_PROTO_DROP``, ``ERR_PROTO``).
* A duplicate means the partner replayed because an ack was lost: the first duplicate after
  each replay start makes an ack due at once, even with nothing new to acknowledge (else the
  partner's replay timer would expire again and again after a lost last ack).
* A bad flit (CRC), or a 256B DATA flit with ``seq`` not equal to ``r``, enters the error state:
  ``nak_due`` is raised, and every DATA flit is dropped until a good CTRL flit with
  ``replay_start`` arrives; then ``r`` = ``replay_seq`` and reception resumes. While in the
  error state, a DATA flit is dropped unchecked (``r`` is not its number until the replay
  start sets it, so it is not counted as a CRC error), and ``nak_due`` is raised again every
  ``max(CTRL.REPLAY_TIMEOUT/2, 256)`` cycles in ``LS_ACTIVE`` (256: ``ACK_RTT_CYCLES``, the
  round trip of the nak and the partner's replay start, transmit above), and at once for a bad
  CTRL or IDLE flit or a flit the RX gearbox marked bad received there (each may have been the
  replay start it waits for, or followed it; the repeat period restarts then), once 256
  cycles (``ACK_RTT_CYCLES``) in ``LS_ACTIVE`` have passed since the last nak was raised: a
  flit arriving sooner was sent before the partner could answer that nak. A receiver out of
  the partner's flit alignment (words lost on the wire) takes a bad flit in every flit time
  until the partner's replay start realigns it, and a nak for each would restart the
  partner's replay, and count towards ``REPLAY_MAX``, before its start could arrive (the
  round trip is some tens of cycles at RF-control's top rate). A bad flit whose kind reads
  DATA is dropped unchecked and raises nothing itself. At ``CTRL.REPLAY_TIMEOUT`` 0 the
  partner's replay timer is off and the repeat runs every 256 cycles, so a lost nak or replay
  start is repaired at every setting: the error state always ends (asserted: no more than the
  repeat period and 2 cycles in ``LS_ACTIVE`` in it without ``nak_due``). The floor keeps a
  repeat from restarting a replay whose start is still on its way. A replay start clears
  ``nak_due``. A good CTRL flit with
  ``replay_start`` also sets ``r`` outside the error state (a replay after a timer expiry).
* The RX gearbox's mark (``frame_bad``: a flit before this one was cut short or misframed and
  dropped) makes any flit bad but a replay-start CTRL flit that passes its CRC check, which
  is taken as good, marked or not, in either state. The replay resends every DATA flit from
  ``replay_seq``, which is never after the first DATA flit this receiver has not delivered
  (its acks and naks name delivered flits only, and a replay starts after one of them), and
  the acks and credit counts that a lost CTRL flit carried are cumulative, so what was lost
  before a replay start is sent again or superseded. This matters for a receiver that lost
  the partner's flit alignment: its gearbox finds the alignment again at the empty transfer
  slot before the partner's replay start, where it drops the misframed partial flit and
  marks the next flit, which is that replay start; taken as good, it ends the error state
  with one replay. Words lost on the wire in ``LS_ACTIVE`` are so repaired by one nak and one
  replay, without a retrain at every ``REPLAY_MAX`` from 2 (the reset value 4 included; at 1
  every replay requests a retrain).
* Outside ``LS_ACTIVE`` (``link_active_i`` low) no flit arrives (the RX gearbox is empty),
  the ack and nak timers hold, and ``nak_due`` is cleared and not raised: the partner replays
  every unacknowledged flit after the retrain anyway, so a nak sent then would only start a
  second replay. The receive state (error state included) is kept; the partner's first flit
  after a retrain is its replay start when both dies return to ``LS_ACTIVE`` together.
* Asymmetric exit from a retrain: the two LTSMs leave LINKINIT on their own sideband
  messages, so one die can be in ``LS_ACTIVE`` hundreds of cycles before the other. The
  early die's first replay-start CTRL flit reaches a partner whose RX gearbox is still
  flushed and is lost there (its RDI receive side has no backpressure); every later flit
  waits for the late die's first flit (hold after a retrain, above), and the repeated replay
  start that this arrival causes reaches the late die. The late die's RX gearbox may start
  while the early die's lone replay start is arriving, the only flit the early die sends
  before the repeat; it drops that flit's tail at the missed transfer slot after it without
  marking the next flit bad (TX and RX gearboxes, below), and the repeated replay start, after
  a PDS and an empty transfer slot, is taken as good (it would be taken if marked, above)
  and also releases a late die that waits in its error state. The late die's gearbox so
  never starts inside a stream of flits without a gap (``CTRL.IDLE_FILL`` sends IDLE flits
  back to back only after the hold), takes no misframed flit and sends no nak, and the
  retrain returns to ``LS_ACTIVE`` once, without a replay counted towards ``REPLAY_MAX`` at
  any setting from 1. Nothing else
  depends on the early die's flits: the late die keeps its ``e`` and ``r`` across the
  retrain, its RX gearbox takes its first chunk as the start of a flit, and its first DATA
  flit is either the one it counts on (number ``r``: delivered, or dropped as a duplicate
  when ``r`` is before ``e``) or, cut out of place or numbered otherwise, fails the CRC
  check against ``SEQ_TERM(r)`` in both CRC formats (the implicit 68B numbering included,
  up to the CRC's residual error rate) and enters the error state; the nak replays from
  ``e``, and the PDS and empty transfer slot before that replay start realign the flits. So
  the late die delivers no flit out of order, and no DATA flit is sent into the window.
* Good CTRL flits go to the unpacker (credits, acks) in every state; good IDLE flits are
  delivered too and carry nothing. ``ack_due`` rises after ``CTRL.ACK_THRESHOLD`` good DATA
  flits since the last ack sent or ``CTRL.ACK_TIMEOUT`` cycles after the first of them.
* A flit that carried an ack and was corrupted is dropped with its ack; acks are cumulative, so
  the next ack covers it (and if it was the last one, the partner's replay timer replays, the
  duplicates make the ack due again).

Assertions: ``dnb_retry_tx_chk``, ``dnb_retry_rx_chk`` and ``dnb_retry_buf_chk``, bound from
``dnb_retry_bind`` (``adapter_chk.f``), check the valid/ready hold rule on the transmitter's
input and output, no buffer write over an unacknowledged entry (checked twice: against the
design's count, and against a shadow of the buffer in the checker that records each entry's
sequence number and releases it only by the partner's acks and naks inside the checker's own
window; a replay read must name an entry holding its sequence number) or during a replay, no
read and write in one cycle, no replayed flit counted as carrying the ack, occupancy within
0 .. ``RETRY_DEPTH`` with ``ready`` low for a DATA flit when full, a CTRL or IDLE flit not refused for a full buffer, acks and naks within the window,
replay start and read pointer within the buffered flits, no replay timer count, timer replay or
replay count change outside ``LS_ACTIVE``, the replay count zero after a retrain's replay, no
timer replay at ``CTRL.REPLAY_TIMEOUT`` 0 nor before the timer's period (recomputed in the
checker), no bad or rejected flit delivered, no DATA flit delivered in the error state, the
last good sequence number (the ack) advancing by one only with a delivered flit, a rejected
flit entering the error state, ``nak_due`` only in the error state and never outside
``LS_ACTIVE``, ``nak_due`` raised by a bad CTRL or IDLE flit or a marked flit in the error
state 256 cycles or more after the last nak, no marked flit delivered but a replay-start CTRL
flit, no more than the nak repeat period (recomputed in the checker) and 2 cycles in
``LS_ACTIVE`` in the error state without ``nak_due``, ``flit_rx_o`` (``CNT_FLIT_RX``) for
every flit received good and for no bad one, and no flit but the replay-start CTRL flit
entering the transmitter's stage 1 during a hold, which lasts at most 4,095 cycles in
``LS_ACTIVE``.

CRC unit
--------

``dnb_crc_gen`` and ``dnb_crc_check`` share one combinational core per polynomial
(``dnb_crc_core``) built from a constant matrix that a function computes at elaboration from
the polynomial (no generated files). The CRC is linear: each CRC bit is the XOR of the data
bits its matrix column selects (about 1,000 of the 2,016 bits) and a constant for the
all-ones initial value. The core is split into two stages around a register: stage 1
XOR-reduces each slice of the flit into a partial CRC, stage 2 XORs the partials.

* Sequence term: ``SEQ_TERM(s)`` (formats section) is the XOR of 8 constant columns, one per
  bit of ``s`` (``dnb_pkg::crc_seq_term``), computed at elaboration by a constant function of
  the polynomial and the covered length (``dnb_pkg::crc_seq_columns``): an XOR of at most 8
  inputs per CRC bit.
* Generator: 128-bit slices (16 partials at 252 bytes, 5 at 66 bytes). Stage 1 follows the
  retry transmitter's source multiplexer and field insertion in the same cycle (a tree of at
  most 128 inputs per bit) and registers the sequence term of ``seq_i`` when ``seq_en_i`` is
  high (zero otherwise); stage 2 XORs the partials and the term and inserts the CRC into the
  output register. Latency 2 cycles, one flit per cycle, valid/ready on both sides.
  ``seq_i`` and ``seq_en_i`` are side inputs of ``in``, sampled with it; they default to 0 (a
  flit without sequence number).
* Checker: 512-bit slices (4 partials at 252 bytes, 2 at 66 bytes; a tree of at most 512
  inputs per bit, from the RX register). Stage 2 (XOR of the partials and the received field)
  is combinational into ``syndrome`` and leaves most of its cycle to the retry receiver's
  decision and the unpacker's output enables that follow it. ``syndrome`` is the computed CRC
  XOR the received CRC field (zero-extended to 32 bits at 68 bytes; zero in Raw), and
  ``frame_bad`` is the RX gearbox's framing mark. The verdict is the retry receiver's
  (``syndrome`` against the sequence term it expects, and ``frame_bad``), so the checker's
  ``bad`` is not computed and is 0. Latency 1 cycle to the stage-1 register, ``syndrome`` in
  that cycle.

Assertions (``dnb_crc_gen_chk``, ``dnb_crc_check_chk``, bound from ``dnb_adapter_bind``): the
generator's output valid/ready hold, its ``in.ready`` rule from the stage-1 occupancy, at most
two flits inside and each passing stage 1, no sequence term for a flit without sequence
number, Raw flits unchanged; the checker's output exactly one cycle after its input, ``bad``
0, no syndrome or framing mark in Raw and no syndrome wider than the CRC-16 at 68 bytes.

TX and RX gearboxes
-------------------

The TX gearbox writes each flit (68 or 256 bytes) at the current granule offset of an
accumulator of ``RDI_BYTES + flit + min(RDI_BYTES, flit)`` bytes on 4-byte granules (100
bytes at RF-control, 392 at Baseband-DFE in 68B format). A flit is taken while the fill leaves
room for it, a condition of the registered fill only. With flits larger than a chunk
(RF-control) the PHY drains the accumulator, and a flit is taken at a fill of at most two
chunks, so while flits wait the fill never falls below one chunk and no transfer slot passes
without one; with flits smaller than a chunk a flit is taken at any fill up to a chunk and a
flit less one granule, so one flit per cycle goes in while the chunks leave. The flit lands
through a shifter by the registered fill (at most one flit per cycle; the shifter covers the
fills up to the accumulator size less the smallest flit, and the kept granules, the flit and
the PDS, which never overlap, are merged by an OR). The gearbox sends an RDI chunk whenever
the accumulator holds a whole chunk and the PHY is ready. It closes a partly filled
chunk with the PDS header and zeros (formats section) when no flit follows, and at once when
the chunk just sent ended inside a flit, so that the next chunk is complete for the next
transfer slot: the chunk stream never has a gap inside a flit, given the PHY's regular ready
cadence. When ``RDI_BYTES`` equals the flit size (256-byte flits at Baseband-DFE) the flit
register of the retry transmitter is the chunk (bypass, 0 cycles). Before the replay-start CTRL
flit of every replay the TX gearbox closes the current chunk with a PDS and leaves one transfer
slot (a cycle with the PHY's ``tx_slot``, interfaces section, RDI) without a chunk, so a
receiver that lost its flit alignment finds it again at the replay.

The RX gearbox is the inverse: it cuts flits from consecutive chunks (a two-chunk window of a
queue of 4 chunks for flits smaller than a chunk, an accumulator of one flit plus one chunk for
flits larger than a chunk, bypass at equal sizes), restarts at the next chunk boundary after a
PDS, and takes the first chunk after a missed transfer slot (no ``rx_valid`` for longer
than the chunk period of the trained rate and width) as the start of a flit. A flit cut short
that way is dropped, and the next flit it presents is marked ``bad``, so the retry receiver
enters its error state and naks (unless that flit is a replay-start CTRL flit that passes its
CRC check, which the retry receiver takes despite the mark: retry engine, above). This mark
needs the gearbox's flit alignment, which it has from the first flit it takes after a flush: before that (after a retrain or an L1 exit the
gearbox may start while one of the partner's flits is arriving, a flit sent before this
receive path ran) a flit cut short and a framing error are dropped without a mark, so the next
flit, the partner's replay start aligned by the PDS and the empty transfer slot before it, is
taken as it is. PDS recognition follows the framing rules of the formats
section (flits on the raw boundary): the first granule of each flit position is compared with
``PDS_GRANULE`` and the rest of the chunk with zero; for the chunk queue, three flags per
granule (all zero, exactly ``PDS_GRANULE``, ``PDS_GRANULE`` with one kind bit cleared) are
computed when a chunk is written and stored with it, so the decision selects flags by the
registered flit position and the padding check is an AND of one flag per granule above it;
the accumulator compares its few granules directly. A framing error drops the rest of the
chunk like a PDS and marks the next flit presented ``bad`` (once aligned, as above). The TX
gearbox writes every PDS as ``PDS_GRANULE`` followed by zero
granules to the end of the chunk.

Both gearboxes are emptied whenever the LSM is not in ``LS_ACTIVE`` (link reset, retrain, L1,
L2): a chunk cut short is never completed afterwards, and both sides restart at a chunk
boundary. The TX gearbox's flush is that of its own die: it begins in the first cycle in which
the transmitting die's LSM is not in ``LS_ACTIVE`` and no offered chunk is pending (RDI hold
rule: a chunk offered to an ACTIVE PHY is sent first). Until then the chunk stream continues
flit by flit across chunk boundaries, also while the partner or the PHY has already begun a
retrain; after it, the next chunk sent starts a flit at byte 0. After a flush while the link
holds (retrain, L1) the TX gearbox throws away every flit up to the replay-start CTRL flit
that the retrain's replay sends first. In a CRC format flits still in the retry
transmitter's pipeline would otherwise reach the receiver ahead of the replay start and be
counted by the 68B implicit numbering against flits lost in the flushed accumulator; they are
all in the retry buffer and are replayed. In Raw format only an L1 exit keeps the link, and
the PM drain left no DATA flit in the pipeline, only CTRL and IDLE flits, whose credit counts
the replay-start CTRL flit carries again; a Raw flit sent ahead of it would break the lone
replay start of the hold after an L1 exit (retry engine). After a flush with the transmit
path in reset (link down) the TX gearbox holds its input instead, which is then empty. Latency: bypass 0 cycles; otherwise a flit accepted in cycle ``t`` is
in a chunk offered from ``t+1`` (a lone flit waits one more cycle for its PDS), and a received
flit is presented the cycle after the chunk holding its end.

Assertions (``dnb_tx_gearbox_chk``, ``dnb_rx_gearbox_chk``): RDI transmit valid/ready hold
(a flush withdraws), accumulator fill within its size, nothing sent or taken during a flush, a
replay-start flit only after the empty transfer slot, a PDS granule written only with zero
granules after it to the end of its chunk, no received chunk without room (the RDI receive
side has no backpressure), once a flit has been taken since the flush a framing error or a
flit cut short always followed by a bad mark on the next flit and, before that, neither
marking it, and no flit presented after a flush.

Link state manager
------------------

States (``dnb_pkg::lsm_state_e``, all seven encoded):

* ``LS_RESET``: waits for the PHY's ``RDI_ACTIVE``; then ``LS_PARAM``.
* ``LS_PARAM``: sends ``LM_PARAM_REQ`` (formats offered after ``CTRL.FMT_MASK``, trained rate,
  and its receive pool per class, ``CREDIT_SLOTS`` for each of REQ, RSP and STREAM); on the
  partner's request, answers ``LM_PARAM_RSP`` with the best common format (256B, 68B, Raw) and
  its own rate and pools, and stores the partner's three pools, which ``dnb_adapter`` presents
  on ``partner_pool_o`` (registered, stable from then until the next parameter exchange; the
  protocol TX bridge's credit gate uses at most them, formats section, credits). A parameter
  mismatch (``ERR_PARAM_MISMATCH``, ``LM_LINKERROR`` sent, ``LS_LINKERROR``) is: no common
  format; a request or response whose trained rate differs from the local one (both PHYs train
  to one rate, so a difference is a fault); a request with a pool outside 4 x ``BEAT_SLOTS`` +
  16 .. 2,048 slots for any class (the range of ``CREDIT_SLOTS``: a partner pool below it could
  not take the largest item in flight, one above it would make the cumulative counts
  ambiguous); a response naming another format than the one this side chose from the
  partner's request; or a response received before the partner's request (the request lost on
  the sideband). Different pools on the two dies are legal: each side's credit gate uses at
  most the other's pools, so dies with different ``CREDIT_SLOTS`` link. Having
  sent its response and received the partner's, it sends ``LM_ACTIVE_REQ``; on the partner's
  ``LM_ACTIVE_REQ`` it answers ``LM_ACTIVE_RSP`` and, in the cycle that response enters the
  sideband queue, enters ``LS_ACTIVE``: ``link_up`` rises and the receive path leaves reset.
  The transmit path (packer, retry transmitter, TX gearbox) stays in reset until the
  partner's ``LM_ACTIVE_RSP`` has arrived (in ``LS_PARAM`` or later): the partner's receive
  path and its protocol RX bridge (which drops items while its ``link_up`` is low) then run,
  so no flit reaches a partner that is not yet up. Sequence numbers and credits start from
  their reset values.
* ``LS_ACTIVE``: flits flow. The retry engine's escalation or ``CTRL.RETRAIN_REQ`` requests
  ``RDI_REQ_RETRAIN`` (to ``LS_RETRAIN``); a PHY leaving ``RDI_ACTIVE`` by itself to
  ``RDI_RETRAIN`` also gives ``LS_RETRAIN``; a PHY in any other state than ACTIVE, RETRAIN,
  L1 or L2, or a partner's ``LM_LINKERROR``, gives ``LS_LINKERROR``. ``CTRL.PM_REQ`` (or the
  partner's ``LM_PM_REQ``) starts PM entry, unless ``CTRL.PM_DENY`` refuses it (below). A
  retrain request or a PHY retrain aborts a PM
  entry in any of its steps (drain, waiting for the answer, requesting L1 or L2) and runs the
  retrain path: the PM handshake ends, its pending messages are dropped, and the retrain's
  flush and replay follow as from plain ACTIVE.
* PM entry (L1 or L2): the packer stops taking FDI items and drains its buffers; once the retry
  buffer is empty (every flit acknowledged) and the packer holds no DATA flit, for 4 cycles in
  a row, the LSM sends ``LM_PM_REQ`` (info[0]: L2). In Raw, which stores no flit, the empty
  buffer says nothing about the flits sent, so the condition must hold for 64 cycles in a row:
  by then the packer's last DATA flit has also left the TX gearbox (2 cycles in the retry
  transmitter, then at most 7 chunks of 16 bytes at RF-control at a chunk period of up to 4
  cycles), and none is lost in the flush at the L1 or L2 entry. The partner, once drained the same way,
  answers ``LM_PM_ACK``; when both sides asked at once each answers the other's request, and
  L2 wins over L1 if either asked for L2. Then both request ``RDI_REQ_L1``/``RDI_REQ_L2`` and
  enter ``LS_L1``/``LS_L2`` when the PHY reports it. A received ``LM_PM_NAK`` gives
  ``ERR_PM_NAK`` and back to plain ACTIVE. A PM message that arrives while the LSM is in
  ``LS_RETRAIN`` belongs to a PM entry the retrain aborted and is dropped (a partner that
  started a new PM entry after its own retrain gets no answer and gives up after
  ``TRAIN_TIMEOUT`` with ``ERR_PM_NAK``). PM entry never starts while the retry buffer holds
  an unacknowledged flit (asserted).
* PM drain time-out: the drain is timed by ``CTRL.TRAIN_TIMEOUT`` (0: untimed). A drain of
  the die's own request gives up after ``TRAIN_TIMEOUT`` cycles, a drain the partner waits
  for (it sent ``LM_PM_REQ``) after ``TRAIN_TIMEOUT/2``, so that the answer reaches the
  partner before its own wait of ``TRAIN_TIMEOUT`` for it ends (sideband latency below
  ``TRAIN_TIMEOUT/4``). Giving up ends the PM entry on this die with ``ERR_PM_NAK`` (the
  packer is no longer stopped: the FDI's ready is back), and a die that owed the partner an
  answer sends ``LM_PM_NAK``, so the partner gives up with ``ERR_PM_NAK`` too.
* PM refused by control (``CTRL.PM_DENY``, reset 0: PM allowed): while the bit is set, a PM
  request that would start an entry (``LS_ACTIVE`` with no PM entry in progress) is refused.
  A local ``CTRL.PM_REQ`` then gives ``ERR_PM_NAK`` and starts nothing (the packer is not
  stopped); a partner's ``LM_PM_REQ`` is popped and answered with ``LM_PM_NAK`` at once,
  without a drain, and the partner gives up with ``ERR_PM_NAK``. The bit is read only where
  an entry would start: an entry that started while it was clear goes on when it is set, and
  requests that meet an entry in progress follow the rules below as without it. A die sends
  ``LM_PM_NAK`` only when its drain for the partner timed out or ``CTRL.PM_DENY`` refuses the
  partner's request.
* PHY entry time-out: the step that requests ``RDI_REQ_L1``/``RDI_REQ_L2`` after the
  ``LM_PM_ACK`` exchange is timed: its count starts at 0 in its first cycle, and it gives up
  when the count reaches ``TRAIN_TIMEOUT/2`` (so it lasts at most ``TRAIN_TIMEOUT/2 + 1``
  cycles; 0: untimed). The PHY enters L1 or L2 only when both dies ask for it (the LTSM's entry
  exchange, link training section), so a die whose partner never asks (its ``LM_PM_ACK`` was
  lost, so the partner's wait for the answer ends without it, or the partner gave up for
  another reason) would otherwise wait until the LTSM's own exchange time-out of ``TRAIN_TIMEOUT``
  ends in TRAINERROR; half the count gives up first. When the count is reached and the PHY
  has not reported ``RDI_L1``/``RDI_L2`` (a report in that same cycle is entered), the LSM
  ends the PM entry with ``ERR_PM_NAK`` and takes the retrain path: ``LS_RETRAIN``, which
  requests ``RDI_REQ_RETRAIN``. The LTSM leaves its L1/L2 entry exchange for RETRAIN on that
  request, its RETRAIN request takes the partner's LTSM from ACTIVE to RETRAIN, and both LSMs
  return through ``LS_RETRAIN`` to ``LS_ACTIVE`` (in Raw format through ``LS_PARAM``, as
  every retrain entered from ``LS_ACTIVE``) with the link kept. The partner sees that retrain
  abort its own PM entry if it is still waiting for the answer (no ``ERR_PM_NAK`` there), or
  has given up already with ``ERR_PM_NAK``; either way both dies are back in ``LS_ACTIVE``.
  Should the LTSM's exchange complete in the cycles of the give-up (the partner asked at the
  last moment), the PHY reports ``RDI_L1`` or ``RDI_L2`` in ``LS_RETRAIN``: for ``RDI_L1`` the
  LSM requests ``RDI_REQ_ACTIVE`` there, so the retrain goes on through the L1 exit; for
  ``RDI_L2`` it goes to ``LS_LINKERROR`` (the link is lost, as in L2). A partner that asked in
  those cycles is left in its own L1/L2 request step (its LTSM in the entry exchange, which
  this die no longer answers) until its own PHY entry time-out, up to ``TRAIN_TIMEOUT/2``
  later; its LTSM then follows into RETRAIN, where this die's RETRAIN request waits for it.
* Local PM requests outside ``LS_ACTIVE``: a ``CTRL.PM_REQ`` is taken in ``LS_ACTIVE`` only.
  In every other state it is refused with ``ERR_PM_NAK`` and nothing is remembered, except a
  request for the state the die is in (``PM_L1`` in ``LS_L1``, ``PM_L2`` in ``LS_L2``), which
  is covered and gives no event. So an L2 request in ``LS_L1`` is refused and the die stays
  in L1: software leaves L1 with ``CTRL.PM_EXIT`` and asks for L2 once the LSM is back in
  ``LS_ACTIVE``.
* PM requests that meet: a local ``CTRL.PM_REQ`` is taken while the entry is still draining
  and has queued no ``LM_PM_REQ`` or ``LM_PM_ACK`` (also in the cycle after the partner's
  ``LM_PM_REQ`` started a drain; a request in the cycle the drain completes holds the
  completion for one cycle): it joins the entry, L2 wins over L1, and the die then both
  answers the partner (``LM_PM_ACK``) and asks itself (``LM_PM_REQ`` with its level, which
  the partner, waiting for its answer, takes as a request and answers). After that point a
  local L2 request that meets an L1 entry is refused with ``ERR_PM_NAK`` (the entry goes on
  to L1); a local request for the level being entered, or for L1 during an L2 entry, is
  covered by the entry.
* ``LS_L1``: ``link_up`` stays high; ``CTRL.PM_EXIT`` (``RDI_REQ_ACTIVE``) or the partner's
  exit (the PHY leaves ``RDI_L1``) returns through ``LS_RETRAIN`` to ``LS_ACTIVE``.
* ``LS_L2``: ``link_up`` falls (the link is lost, outstanding requests complete with SLVERR);
  ``CTRL.PM_EXIT`` requests ``RDI_REQ_RESET``, and when the PHY reports ``RDI_RESET`` the LSM
  returns to ``LS_RESET`` for a full bring-up.
* ``LS_RETRAIN``: ``link_up`` stays high, the packer is stopped and both gearboxes are empty;
  the retry state is frozen (retry engine); when the PHY returns to ``RDI_ACTIVE``, back to
  ``LS_ACTIVE`` and the retry engine replays every unacknowledged flit (replay start at the
  oldest), so nothing is lost across a retrain in the CRC formats.
* Retrain in Raw format: Raw has no replay, so the flits in flight when the retrain starts are
  lost. A retrain entered from ``LS_ACTIVE`` in Raw format is therefore a loss of the link for
  the protocol layer: ``link_up`` falls as the LSM enters ``LS_RETRAIN`` (``ERR_LINK_DOWN``;
  both paths are held in reset and the partner counts are cleared), the bridges answer every
  outstanding request with ``SLVERR``, and when the PHY returns to ``RDI_ACTIVE`` the LSM goes
  to ``LS_PARAM`` and brings the link up again with a new parameter exchange, as after a reset
  (sequence of ``LM_PARAM`` and ``LM_ACTIVE`` messages, ``link_up`` rising in ``LS_ACTIVE``).
  Both dies see the retrain (the PHY retrains the link as a whole), so both take ``link_up``
  down, though not in the same cycle. What is lost is bounded by each die's own ``link_up``:
  an FDI item that a die's adapter accepted before that die's ``link_up`` fell may be lost
  (it belongs to a request the die's own bridges complete with ``SLVERR``, or to a response
  whose request they complete so), even when the partner's ``link_up`` fell a few cycles
  earlier; every item accepted after ``link_up`` rose again is delivered exactly once. The
  transmit path accepts no item from the fall of ``link_up`` until the partner's
  ``LM_ACTIVE_RSP`` after the new parameter exchange. The exit from ``LS_L1`` through
  ``LS_RETRAIN`` keeps ``link_up`` in Raw as well: PM entry drained both sides, TX gearboxes
  included (PM entry, above), so no flit is in flight. The two dies still return to ``LS_ACTIVE`` at different times, so in Raw as in
  the CRC formats the return raises ``replay_all_o``, and each die's transmitter sends only a
  lone replay-start CTRL flit until the partner's first flit shows that its receive path
  runs (retry engine, hold after an L1 exit in Raw).
* ``LS_LINKERROR``: entered on the PHY's ``RDI_LINKERROR``, a parameter mismatch, a partner's
  ``LM_LINKERROR`` or a protocol reset (below); ``link_up`` falls (``ERR_LINK_DOWN``), the
  retry buffer and credits are cleared, the LSM requests ``RDI_REQ_RESET``, and after the PHY
  reports ``RDI_RESET`` it returns to ``LS_RESET``.
* Protocol reset (``prot_reset_i``, a level in the link clock domain: the die's bridges and
  tracker are in reset, integration section, resets): in ``LS_PARAM``, ``LS_ACTIVE``,
  ``LS_L1`` or ``LS_RETRAIN`` the LSM goes to ``LS_LINKERROR`` in the first cycle it sees the
  level and queues ``LM_LINKERROR`` with info[7:0] = ``ERR_LINK_DOWN`` (a parameter mismatch
  sends ``ERR_PARAM_MISMATCH``), so the partner takes its link down too (it acts on the
  message in the same states) and drains its outstanding requests with SLVERR. In ``LS_RESET``
  it requests ``RDI_REQ_RESET`` while the level lasts (the LTSM stays in, or returns from
  ACTIVE to, RESET) and does not go to ``LS_PARAM``; when the level falls it requests nothing,
  the LTSMs train again and the link comes back as after a reset (new parameter exchange,
  sequence numbers and credits from their reset values). ``LS_L2`` is left as before (the link
  is already down there). The partner's LTSM, waiting in SBINIT for the reset die, may time
  out and retry meanwhile (``ERR_TRAIN_TIMEOUT`` on the partner).

Received link-management messages are acted on only in a state that expects them; the head of
the receive queue is either acted on, held (not popped, the partner is ahead) or dropped
(stale):

=====================  =====================================  ==============================
Message                Acted on in                            Held in
=====================  =====================================  ==============================
``LM_PARAM_REQ/RSP``   ``LS_PARAM``                           ``LS_RESET`` and ``LS_RETRAIN``
                                                              after a Raw retrain (request
                                                              only)
``LM_ACTIVE_REQ``      ``LS_PARAM`` once its own parameter    ``LS_PARAM`` before that
                       exchange is done
``LM_ACTIVE_RSP``      ``LS_PARAM``, ``LS_ACTIVE``,           --
                       ``LS_RETRAIN``, ``LS_L1``
``LM_PM_REQ``          ``LS_ACTIVE`` (with ``CTRL.PM_DENY``   ``LS_PARAM``
                       and no entry: ``LM_PM_NAK``)
``LM_PM_ACK/NAK``      ``LS_ACTIVE``, waiting for an answer   --
``LM_LINKERROR``       ``LS_PARAM``, ``LS_ACTIVE``,           --
                       ``LS_RETRAIN``, ``LS_L1`` (either
                       code)
=====================  =====================================  ==============================

Time-out: a sideband packet dropped for a bad check byte would leave the LSM waiting, and a
retry buffer that cannot empty would hold the PM drain. It therefore counts the cycles it
spends in ``LS_PARAM``, in ``LS_ACTIVE`` before the partner's ``LM_ACTIVE_RSP``, in the PM
drain and waiting for the answer to its ``LM_PM_REQ`` (the count restarts at each change of
link or PM step); when the count reaches ``CTRL.TRAIN_TIMEOUT`` (0 disables the time-out)
the first two go to ``LS_LINKERROR`` with ``ERR_TRAIN_TIMEOUT`` (the PHY is reset and the
link trains again), the last two give up PM entry as if refused (``ERR_PM_NAK``; the drain
at half the count when the partner waits, above). The step requesting ``RDI_REQ_L1`` or
``RDI_REQ_L2`` is counted the same way and ends at ``TRAIN_TIMEOUT/2`` in a retrain (PHY
entry time-out, above).

Latency: outputs are decodes of the state registers; ``link_up``, the transmit path's reset
and ``stop`` are flops loaded with the decode of the next state, so they equal the decode of
the state registers in every cycle (asserted) and reach the packer, the FDI's ready and the
reset fan-out from a flop, with no added cycle; a message at the queue head is
handled and popped in that cycle.

Assertions (``dnb_lsm_chk``): legal state encodings, PM handshake only in ACTIVE, PM entry
messages and L1/L2 requests only with the retry buffer empty and the packer drained (in Raw
for 64 cycles in a row, counted in the checker), the PM
drain no longer than ``CTRL.TRAIN_TIMEOUT`` cycles (counted in the checker), the step
requesting ``RDI_REQ_L1``/``RDI_REQ_L2`` no longer than ``TRAIN_TIMEOUT/2`` cycles and left
only for L1, L2, RETRAIN or LINKERROR (counted in the checker), no PM entry started while
``CTRL.PM_DENY`` is set, ``LM_PM_NAK`` only in ACTIVE,
``link_up`` exactly in ACTIVE, L1 and RETRAIN except a RETRAIN after a Raw retrain, the
registered ``stop`` and transmit reset equal to their decode of the state registers, a
protocol reset leaving PARAM, ACTIVE, L1 and RETRAIN for LINKERROR with ``LM_LINKERROR``
queued and holding RESET with ``RDI_REQ_RESET``,
a retrain request never ignored (a retrain condition in ACTIVE always leaves ACTIVE), a Raw
retrain always leaving RETRAIN for PARAM, the partner pools unchanged while ``link_up`` is
high and within their range, the packer stopped outside ACTIVE, the transmit path in reset
until the partner's ``LM_ACTIVE_RSP``, and the sideband transmit valid/ready hold.

Unit ports and pipeline alignment
---------------------------------

All units: ``clk_i`` (link clock), ``rst_ni`` (synchronous, active low), parameter ``CFG``.

``fmt_i`` (packer, retry transmitter and receiver, both gearboxes) is the LSM's format
register. Each of these units takes it through ``dnb_replica_reg`` (common cells section): one
copy for its control logic and one for its flit-wide selects (the flit register's layout, the
CTRL flit layout and header rewrite, the gearbox bypass multiplexers); one copy only where the
unit has no flit-wide select (the retry receiver, the gearboxes without a bypass, the packer
with ``dnb_flit_fill``). So no net of the format fans out to a whole flit and to control paths
at once, and every use starts at a flop of its unit. The format is in force in these units one
cycle after the LSM's register; the register changes only in ``LS_PARAM`` on the partner's
parameter request, while both paths are in reset and the gearboxes flushed (asserted by
``dnb_adapter_chk``), so no flit sees that cycle. The RX gearbox's flits carry its copy as
their format, which the CRC checker and the unpacker take with the flit.

``dnb_retry_tx``
  ``in`` (``dnb_flit_if.dst``, from the packer: DATA, CTRL or IDLE flits without sequence
  number, ack fields or CRC; a CTRL flit from the packer carries credits only);
  ``out`` (``dnb_flit_if.src``, to the TX gearbox: complete flits with CRC);
  ``ack`` (``dnb_ack_if.retry_tx``); ``cred_i`` (``[3][12]``, the cumulative released counts,
  for CTRL flits and the 256B header counts); ``fmt_i``; ``replay_timeout_i``,
  ``replay_max_i``;
  ``link_reset_i`` (level: sequence numbers to 0, buffer empty, while high);
  ``link_active_i`` (level, the LSM in ``LS_ACTIVE``; low freezes the retry state as described
  above; defaults to 1 for a unit without an LSM);
  ``replay_all_i`` (pulse: replay every unacknowledged flit, after a retrain or an L1 exit;
  in Raw the lone replay start and the hold);
  ``ack_timeout_i`` (``CTRL.ACK_TIMEOUT``, for the replay timer's floor);
  ``partner_flit_i`` (a flit from the partner arrived: ends the hold after a retrain;
  defaults to 1 for a unit without a receive path);
  ``buf_empty_o``, ``used_o`` (8 bits), ``escalate_o`` (pulse), ``replay_o`` (pulse, one per
  replay), ``flit_tx_o`` (pulse per flit sent). ``buf_empty_o`` is the status the LSM waits for
  before PM entry. It contains ``dnb_crc_gen`` and ``dnb_retry_buf``. Latency ``in`` to
  ``out``: 2 cycles (field insertion and CRC stage 1, then CRC stage 2 into the output
  register); a replayed flit is read from the buffer one cycle before it enters stage 1.
``dnb_crc_gen`` / ``dnb_crc_check``
  ``in`` (``dnb_flit_if.dst``), ``out`` (``dnb_flit_if.src``); the generator also ``seq_i``
  and ``seq_en_i`` (with ``in``). The generator fills the CRC bytes of the format with
  ``CRC(bytes) ^ SEQ_TERM(seq_i)`` when ``seq_en_i``, else ``CRC(bytes)`` (Raw: passes the
  flit unchanged) with 2 cycles of latency. The checker has one register stage: ``out`` is its
  stage-1 register (flit, fmt, ``frame_bad``) and ``out.syndrome`` is computed
  combinationally from it in that cycle (stage 2 of the CRC is combinational into its user,
  the retry receiver); ``out.bad`` is 0. Raw: ``syndrome`` and ``frame_bad`` are 0.
``dnb_retry_rx``
  ``chk`` (``dnb_flit_if.dst``, from ``dnb_crc_check.out``: flit, ``syndrome``,
  ``frame_bad``); ``dec`` (``dnb_rxdec_if.retry_rx``: ``valid``, ``deliver``, ``reject``);
  ``ack`` (``dnb_ack_if.retry_rx``); ``fmt_i``; ``ack_threshold_i``, ``ack_timeout_i``,
  ``replay_timeout_i``; ``link_reset_i``; ``link_active_i`` (level, default 1);
  ``crc_err_o``, ``seq_err_o``, ``flit_rx_o`` (pulses; ``flit_rx_o`` for each flit received
  good, ``CNT_FLIT_RX``: a flit of any kind that passes the CRC check and framing, DATA
  duplicates included, every flit in Raw; not a DATA flit dropped unchecked in the error
  state). It decodes kind, destination, slot
  map, sequence number and replay start itself from ``chk.flit``, and computes
  ``SEQ_TERM(r)`` from its own ``r`` register.
``dnb_flit_unpacker``
  ``in`` (``dnb_flit_if.dst``, the RX gearbox output, the same flit the CRC checker sees);
  ``s1_flit_i`` (the CRC checker's stage-1 flit register, the same flit one cycle later);
  ``dec`` (``dnb_rxdec_if.unpacker``); ``fdi`` (receive and ``cred_partner`` signals);
  ``ack`` (``dnb_ack_if.unpacker``); ``link_reset_i`` (level: partner counts to zero);
  no reject decision of its own. Stage 1 registers the slot-map decode, each slot's
  move within its class (the slots of other classes before it, from parallel prefix counts)
  and the ack and credit fields (256B DATA header, or CTRL slot 0); its slots are those of
  ``s1_flit_i`` (one flit register serves the CRC checker and the unpacker). Stage 2
  registers the ``FLIT_SLOTS`` slots with their classes, header flags and moves, and the
  compaction onto ``rx_slot`` and ``rx_hdr`` is combinational from that register (a register
  of ``FLIT_SLOTS`` slots instead of ``3 x FLIT_SLOTS`` compacted ones; the network's levels,
  selected by register bits only, are the delay ahead of the protocol RX bridge's pool
  write). At 4 slots per flit (RF-control) output ``j`` of a class selects directly the slot
  ``k >= j`` of the class whose move is ``k - j`` (an AND-OR of at most 4 slots per bit, by
  register bits only), fewer cells than the network's 2 levels of 4 places. At 15 slots per
  flit (Baseband-DFE) the compaction is a network of ``ceil(log2(FLIT_SLOTS))``
  stages per class (4): in stage ``s`` every slot of the
  class whose move has bit ``s`` set moves ``2^s`` places to the front. With the move bits
  taken from the lowest up no two slots meet in one place, so each place takes the slot
  ``2^s`` behind it or keeps its own (an AND-OR of two per bit), and a place that receives no
  slot of the class is zero; output ``j`` is the class's slot ``j`` in slot order for any
  slot map, as with a direct multiplexer of all slots per output. The retry
  receiver's decision (late in the cycle) gates only ``rx_count``, the credit and ack
  registers, never the enable of the wide slot register. Both destinations of this release
  (protocol ID 0 and 1, stack ID 0) are delivered, each slot routed by its slot type; the
  retry receiver rejects a flit of stack ID 1 or with a reserved slot type before it is
  delivered (``dec.reject``, counted as ``CNT_PROTO_DROP``), and the unpacker uses every
  delivered flit, CTRL flits' acks and credits included. Latency 2 cycles.
``dnb_flit_packer``
  ``fdi`` (transmit and ``cred_released`` signals), ``out`` (``dnb_flit_if.src``), weights,
  timeouts, ``fmt_i``, ``idle_fill_i``, ``stop_i`` (level from the LSM: take no FDI item,
  drain), ``link_reset_i`` (level: the transmit path reset), ``idle_o`` (no slot buffered and
  no DATA flit in the flit register, none being filled). Latency 1 cycle with the slot
  buffers; 2 cycles to the flit register where a flit spans several RDI chunks
  (``dnb_flit_fill``).
``dnb_flit_fill``
  the accepted items of the three classes, ``ready_o`` (FIFO not full), ``occ_o`` (registered
  slot counts), ``start_ok_o`` and the packer's start (``start_data_i`` with the granted
  class, ``start_ctrl_i`` with the credit slot, ``start_idle_i``), ``dst_go_i`` (emission
  condition per destination), ``out`` (``dnb_flit_if.src``); status ``close_dst_o`` (a DATA
  flit of the destination closed: its partial-flit age restarts), ``build_dst_o``, ``data_o``.
``dnb_slot_buffer``
  one class's ring of slots (depth above) in banks: the accepted item, ``place_i`` (the
  class's start slot in the flit), ``view_o``/``view_hdr_o`` (the first ``FLIT_SLOTS`` slots
  of buffer plus item, placed from ``place_i`` on), ``avail_o``, ``take_i``, ``ready_o``.
``dnb_tx_gearbox``
  ``in`` (``dnb_flit_if.dst``), ``rdi`` (transmit signals), ``fmt_i``, ``flush_i`` (level:
  empty, send nothing), ``resync_i`` (sampled during the flush: throw flits away until the
  replay start; else hold them). Latency 0 (bypass) or 1 cycle.
``dnb_rx_gearbox``
  ``rdi`` (receive signals, ``rate``, ``half_width``), ``out`` (``dnb_flit_if.src``, ``bad``
  for the flit after a cut one), ``fmt_i``, ``flush_i``. Latency 0 (bypass) or 1 cycle.
``dnb_lsm``
  ``rdi`` (state request and status, rate), ``sb_tx``/``sb_rx`` (link-management queues), the
  control fields (format mask, retrain, PM request and exit, ``TRAIN_TIMEOUT`` as the exchange
  time-out), ``prot_reset_i`` (level: the protocol layer in reset), the retry and packer
  status (``retry_empty_i``, ``escalate_i``, ``tx_idle_i``); outputs ``state_o``, ``fmt_o``,
  ``link_up_o``, ``link_reset_o`` (receive path), ``tx_reset_o`` (transmit path),
  ``flush_o`` (gearboxes), ``stop_o`` (packer), ``replay_all_o`` and ``retrain_o`` (pulses),
  ``partner_pool_o`` (the partner's receive pool per class), ``err_o``.
``dnb_adapter``
  ``fdi`` (``dnb_fdi_if.adapter``), ``rdi`` (``dnb_rdi_if.adapter``), ``sb_tx``/``sb_rx``
  (``dnb_sb_msg_if``, link-management class), ``csr`` (``dnb_csr_if.adapter``),
  ``prot_reset_i`` (the protocol reset level to the LSM; defaults to 0 for a bench without
  bridges), and
  ``partner_pool_o`` (``[NUM_CLASSES][CRED_CNT_BITS]``, indexed by ``class_e``: the partner's
  receive pool in slots per class from the parameter exchange; registered, valid and constant
  while ``fdi.link_up`` is high, the limit of the protocol TX bridge's credit gate).
  No slot is presented on the FDI (``rx_count`` is zero) while ``link_up`` is low, also in
  the cycle after it fell with a flit still in the unpacker's pipeline.
  The assertions of ``dnb_adapter_chk`` watch the FDI credit counts: each ``cred_partner``
  count moves forward only, by at most the partner's pool of its class per change, while
  ``link_up`` is high; and the format: it changes only in a cycle in which both paths are in
  reset and the gearboxes flushed. Latency at
  256-byte flits on 256-byte chunks: FDI item to RDI chunk 3
  cycles (packer 1, retry
  transmitter 2, TX gearbox 0), RDI chunk to ``rx_slot`` 2 cycles (RX gearbox 0, unpacker 2),
  the adapter's share of the latency budget (performance section).
