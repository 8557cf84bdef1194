Protocol layer
==============

Two bridges (``rtl/prot_tx``: ``dnb_prot_tx``; ``rtl/prot_rx``: ``dnb_prot_rx``) and the request
tracker between them (``rtl/prot_trk``: ``dnb_prot_tracker``) map AXI4 and AXI4-Stream onto the three FDI classes. Each bridge
has an AXI side in ``aclk`` and an FDI side in ``lclk``, joined by one ``dnb_async_fifo`` per
class and direction.

Roles on one die:

* AXI4 subordinate port (``s_axi_*``): the local SoC's requests to the partner. AW, W and AR
  enter the TX bridge; B and R leave the RX bridge.
* AXI4 manager port (``m_axi_*``): the partner's requests replayed on the local SoC. AW, W and AR
  leave the RX bridge; B and R enter the TX bridge, which sends them back as responses.
* AXI4-Stream in (``s_axis_*``) enters the TX bridge; stream out (``m_axis_*``) leaves the RX
  bridge.

Supported AXI4: all of ID, ADDR, LEN (1 to 256 beats), SIZE (up to the data width), BURST
(INCR, WRAP; FIXED is carried too), LOCK, CACHE, PROT, QOS, REGION, WSTRB (narrow and sparse),
RRESP/BRESP. No USER signals. Exclusive accesses are passed through unchanged (LOCK; an
exclusive read that waits too long for a pin is sent as an ordinary one), and the
partner's subordinate (its exclusive monitor) decides EXOKAY. Because the monitor pairs an
exclusive read with an exclusive write by their AXI ID, which on the partner's manager port is
the tag, the tracker gives an ID's exclusive read and exclusive write the same tag value
(exclusive pairs, below).

ID remap and tracker
--------------------

``dnb_prot_tracker`` (``aclk``) remaps subordinate-port IDs to tags, writes and reads apart. Each
direction has ``OUTSTANDING + EXCL_TAGS`` tags: ``OUTSTANDING`` ordinary tags (0 to ``OUTSTANDING -
1``) and, above them, ``EXCL_TAGS`` tags for exclusive pairs (below), so ``TAG_BITS`` is
``$clog2(OUTSTANDING + EXCL_TAGS)``: 7 at Baseband-DFE (66 tags), 4 at RF-control (10 tags). Per
direction the tracker keeps per tag ``{original ID, outstanding count}`` and a free list of the
ordinary tags (a circular buffer of ``OUTSTANDING`` entries that reset fills with every ordinary
tag; its pointers have one bit more than its index, so that a full list and an empty one differ). A
request whose ID holds a tag (a tag with requests outstanding whose original ID is the request's)
takes that tag, so requests with the same original ID share one tag, and the tag is the AXI ID the
partner's manager port uses; a request whose ID holds no tag takes the free list's head tag and
writes its ID into the tag's entry. A tag whose count returns to zero is pushed back on the free
list. Because the partner's SoC keeps same-ID order, responses for one tag come back in request
order, so same-ID order holds on the subordinate port without a reorder buffer; responses of
different IDs come back in whatever order the partner's SoC returns them (AXI4 allows it).

ID lookup: the tag table is the only ID storage, sized by the configuration (``OUTSTANDING +
EXCL_TAGS`` entries of ``AXI_ID_BITS`` bits per direction; a map indexed by the ID would take
``2^AXI_ID_BITS`` entries). The lookup compares the request's ID with the ID of every tag in use,
in parallel, in the cycle the request is loaded into the tracker's request register, and the
answer (hit and tag) is registered with the request. It excludes a tag released in that cycle,
and a request loaded in the cycle the one before it is allocated, with the same ID, takes that
allocation's tag (bypass: the tag table shows a new entry from the next cycle). While the
request waits no other request of its direction is allocated, so only a release of its tag
changes the answer, and the release clears the hit. No two tags in use hold the same ID, so the
lookup finds at most one (asserted in the tracker's checker, which also compares the registered
answer with a search of the tag table in every cycle). Every other access is indexed by a tag,
a record or a list head. An ordinary request waits (``AWREADY``/``ARREADY`` low) only when
``OUTSTANDING`` requests of its direction are in flight: every ordinary tag in use holds at
least one request in flight, so with fewer in flight a request whose ID holds no tag finds a
free ordinary tag, and ``OUTSTANDING`` requests of as many distinct IDs are in flight each way.
An exclusive request may also wait for its pair (exclusive pairs, below).
The port's input stages take up to 3 more requests per direction (two in the TX bridge's skid
buffer, one in the tracker's request register), which wait there and are not counted in
``OUTSTANDING`` (nor in the ``OUTSTANDING`` register).

Read records: for reads the tracker also keeps one record per outstanding read, linked into a
per-tag list in issue order, with one free list of records. Per tag, registers hold the oldest
read's record, the beats it still owes and its last-beat flag (the owed count is 1), and the
next read's record and beats; per record, the record and beats of the read after it, written
when that read is appended. So a read beat needs one lookup by its tag (``rd_beat_id``,
``rd_beat_last``), and the RX bridge knows the original ID, which beat is the last and how many
beats a read still owes. When a tag's oldest read retires, its next read becomes the oldest
from the tag's own registers; the read after that is read from the new oldest read's record in
the next cycle and written into the tag's next-read registers, and in that cycle the tag's next
read is taken from that lookup (a bypass), so a one-beat read retiring right after is served.
An append to a tag left with one read writes the next-read registers directly and takes
priority over that lookup.

Exclusive pairs: the ``EXCL_TAGS`` tags of each direction above the ordinary ones
(``dnb_cfg_pkg``, 2: tags ``OUTSTANDING`` and ``OUTSTANDING + 1``), the pins, are never on the
free lists. An exclusive read (``ARLOCK`` set) pins one of them to its ID and takes it as
its read tag; the same ID's exclusive write (``AWLOCK`` set) takes the same value as its write
tag, so the partner's monitor sees one AXI ID for the pair. An ID reuses its pin for its next
exclusive read (the pin held by an ID is found by comparing its ID with the ``EXCL_TAGS`` pins'
owner IDs; an ID owns at most one pin, asserted). Another ID's exclusive read takes a pin that
is unused, or whose exclusive write has been allocated and which has nothing outstanding in
either direction; failing that, any pin
with nothing outstanding (the earlier owner's exclusive write then takes an ordinary tag and
fails at the monitor with ``OKAY``, which AXI4 allows: an exclusive access may always fail); with
no pin usable the read waits, for a bounded time (exclusive fallback, below). An exclusive
request also waits while its ID has requests of its direction outstanding on another tag, so
same-ID order holds at the partner. Ordinary requests of a pinned ID follow the ID lookup as usual
(they take the pinned tag while it holds requests of the ID, an ordinary tag otherwise), and an
exclusive write of an ID without a pin takes an ordinary tag with ``AWLOCK`` kept.

Exclusive fallback: a pin can stay busy without end, since its owner's ordinary writes keep
hitting the pinned write tag and are not held behind a waiting read, while the waiting read
holds every read behind it. So an exclusive read of an ID that holds no pin waits for a pin at
most ``EXCL_WAIT`` cycles (``dnb_cfg_pkg``, 1,024 ``aclk`` cycles): taken into the request
register in cycle *t*, it can be allocated with a pin in cycles *t+1* to *t+EXCL_WAIT*
(whatever it waits for in them); from cycle *t+EXCL_WAIT+1* it is allocated as an ordinary
read. It then takes the tag its ID holds or a free ordinary tag like any ordinary read, claims no
pin, and its ``AR`` header carries ``ARLOCK`` 0 (``rd_alloc_excl`` low in the answer), all other
fields unchanged. The partner's subordinate performs an ordinary read and answers ``OKAY`` on
every beat, which AXI4 allows for an exclusive read (the subordinate takes no part in the
exclusive access, and the manager's exclusive sequence fails). The fallback read arms no
exclusive monitor at the partner, so no ID can get ``EXOKAY`` from it. A later exclusive write
of that ID (no exclusive read of the ID allocated with a pin in between) finds no pin, so it is sent as an exclusive write (``AWLOCK`` 1) on an ordinary
write tag: the partner's monitors only ever record exclusive reads under the pin values (the top
``EXCL_TAGS`` tag values) and ordinary tags lie below them, so that write fails at the monitor:
``OKAY``, memory unchanged. The bound does not apply to the other waits, which end with
requests already sent, since no later request of the direction is allocated while one waits in
the register: an exclusive read of an ID that holds a pin (it waits only while its ID has reads
outstanding on another tag), an exclusive write, and a request waiting for ``OUTSTANDING`` in
flight; each ends with the partner's responses, or with the drain after a link loss.

The tracker is instantiated beside the two bridges (``dnb_d2d_top`` holds ``dnb_prot_tracker``,
``dnb_prot_tx`` and ``dnb_prot_rx``, joined by one ``dnb_trk_if`` with its ``tracker``,
``tx_bridge`` and ``rx_bridge`` modports). Drain order (link loss): reads and writes are drained
apart, each direction on a drain port of its own (``rd_drain_*``, ``wr_drain_*``) with a scan index
of its own. A scan steps over its direction's tags, one tag per cycle while the indexed tag has
nothing outstanding, and stays on a tag while it has; its port offers that tag's oldest request (a
read with its remaining beats, or one write). A scan wraps, so a request allocated behind it (a new
request while the link is down) is offered on a later pass; a full pass takes at most ``OUTSTANDING
+ EXCL_TAGS`` cycles plus the requests drained. Because the two ports are independent, a drained
read whose beats the SoC does not take (``RREADY`` low) never holds back the ``SLVERR`` of a write,
and a write whose ``B`` waits never holds back a read: an SoC that makes ``RREADY`` wait for
``BVALID`` (or ``BREADY`` for ``RVALID``), which AXI4 allows a manager, gets every drain answer, as
outside a drain (RX bridge, response class).

Interface ``dnb_trk_if`` (``rtl/if``): allocation from the TX bridge, completion from the RX
bridge, and the link-loss drain. Allocation is registered: the TX bridge hands a request
(ID, AxLOCK, and for a read its LEN) to the tracker's request register with valid/ready, and
the tracker allocates it from registers in a later cycle, answering ``alloc_done`` with the
tag (for a read also ``rd_alloc_excl``: the read goes out exclusive, ``ARLOCK`` as requested,
low for an ordinary read and for an exclusive fallback); nothing in the tracker runs from a request input to an output in one cycle. A request in
the register counts as outstanding for the drain (``drain_empty`` is low while one waits),
since it is allocated in drain mode and then answered by the drain. The TX bridge keeps the
request's fields until the answer and hands over a request only when its header FIFO has room
for it and for the one still pending.

TX bridge
---------

AXI side (``aclk``):

* AW: tracker allocation gives the tag; an ``AW`` header is queued, and with it, in AW order,
  what the burst's implied strobes need (low address bits, size, burst type, length; formats
  section, W strobes). AR likewise (``AR`` header). Address, length, size and burst are
  carried unchanged: the partner's manager issues the same burst, so bursts are split only at
  slot and flit boundaries, never as AXI transactions.
* W: beats enter the write-data buffer (``dnb_prot_ram_fifo`` over ``dnb_tech_ram_2p``,
  ``OUTSTANDING`` beats at Baseband-DFE and RF-control alike; a beat that finds it empty passes
  through its holding register in one cycle), then a W stage register of one entry (it takes
  a beat when empty or when its beat leaves in that cycle), where the beat's
  ``WSTRB`` is compared with its implied strobe once its burst's AW is allocated. Each W beat
  is one beat item (interfaces section, FDI): a beat whose strobe is not its implied one
  carries its ``WS`` slots as lead slots (part 0 first), and the first beat of a burst whose
  ``AW`` header is still waiting carries that header as its first lead slot, so a request
  item has at most ``1 + strb_slots`` lead slots (three at Baseband-DFE, two at RF-control). An ``AW`` header is never held back waiting for W data:
  while no W beat is in the W stage it goes as a header item of its own; while beats of
  earlier bursts keep the W stage busy it waits for its own first beat and leads it, so a
  steady stream of writes costs one item per beat. ``AR`` headers are
  always header items; they take turns with the other items when both wait. A W beat leaves
  only behind its burst's ``AW`` (sent before it, or leading it): AXI4 write data follows AW
  order.
* Manager-port responses (local SoC answering the partner): each B gives a ``B`` header item,
  which leaves on a path of its own (below), never behind R data; R beats are grouped, up to 8 consecutive beats of one ID (as many as are waiting, never
  waiting for more), into one ``R`` message: its first beat item led by the ``R`` header, then
  one beat item per further beat.
* Stream in: beats are grouped up to 8 consecutive beats of one TDEST ending at TLAST (as many
  as are waiting, never waiting for more) into one ``SH`` message, whose header leads its
  first beat item. TKEEP must be all ones except on a TLAST beat, where it must be contiguous
  from byte 0; other TKEEP patterns are carried as all ones and logged as ``ERR_PROTO``.
* Input registers: AW, AR and B enter through ``dnb_skid_buffer``; R and stream beats through
  a one-entry register slice (``dnb_reg_slice``) whose ready is "empty, or the group takes the
  beat", the group's ready being from its registers only (data FIFO full flag, descriptor
  count), so RREADY and TREADY depend on registers alone. The W stage is a ``dnb_reg_slice``
  as well.
* ``dnb_prot_ram_fifo`` (write-data buffer, grouping data FIFOs): ``DEPTH`` words in a
  ``dnb_tech_ram_2p``, whose read register keeps its word until the next read and serves as
  one output entry, and one holding register: a word written while the FIFO holds nothing
  else goes to the holding register (on the output in the next cycle), any other to the RAM,
  which is read when its read register is empty or read in that cycle. Capacity ``DEPTH + 2``;
  one word per cycle each way.
* Grouping (``dnb_prot_tx_group``): beats go into a data FIFO (``dnb_prot_ram_fifo``, which a
  beat into an empty FIFO passes in one cycle) as they arrive; a group is closed into a
  descriptor when a beat cannot join it or when the sender is idle and no descriptor waits.
  The sender starts a message only when its descriptor and its first beat are both there.

FDI side (``lclk``): per class an ``dnb_async_fifo`` (depth 16 items, each with its lead count
and lead slots: storage for ``1 + strb_slots`` lead slots at REQ, three at Baseband-DFE and two at
RF-control, one at RSP and STREAM) and a credit gate: an item goes to ``fdi.tx_*`` only when the
class's
``dnb_credit_counter`` holds its slots (1 for a header item, ``BEAT_SLOTS`` plus its lead count
for a beat item; the gate compares the count with a registered threshold per item size), and
the output register drives ``tx_lead_count`` and ``tx_lead`` with the item. ``B`` items cross
from ``aclk`` through their own ``dnb_async_fifo`` (16 entries of tag and ``BRESP``), apart from
the response class's R items, and cost no credit: the RSP output register takes the waiting
``B`` item whenever the R item at the head of the RSP FIFO cannot go (no item, or too few
credits), and alternates with R items when both can, so a ``B`` never waits behind an R item
that waits for credits, and R data never waits for more than one ``B`` while it has credits.
A ``B`` needs no credit because the partner holds its ``B`` headers outside its receive pool,
in a queue of ``OUTSTANDING`` entries (RX bridge), and has at most ``OUTSTANDING`` of them
owed: its own tracker bounds the writes it has outstanding, and each gets one ``B``. ``B``
items may so sit between the beat items of an R message in the class stream. Partner counts
(``cred_partner``) are turned into returns ``(new - last) mod 4096``. When ``link_up`` is low,
items are discarded at the gate (requests are answered by the RX bridge's link-loss drain) and
the counters are cleared.

RX bridge
---------

FDI side (``lclk``): response headers first (``dnb_prot_rx_bsplit``): the response class's
received ``B`` header slots are taken out of its slots before its pool. A register stage in
front of the pool places each other slot by its rank among them (a prefix count over the
received slots and one select per output slot) and the ``B`` slots likewise by their rank among
the ``B`` slots; in the next cycle the remaining slots enter the pool as received slots, and
the ``B`` slots' tag and ``BRESP`` enter a ``B`` queue of ``OUTSTANDING`` entries (flops,
written up to ``FLIT_SLOTS`` per cycle at the queue's write pointer, read one per cycle), which
crosses to ``aclk`` through a ``dnb_async_fifo`` of its own. The queue never fills: the
partner sends one ``B`` per write, and this die's tracker has at most ``OUTSTANDING`` writes
outstanding, each retired only when its ``B`` leaves the queue's ``aclk`` side. So the response
pool holds R data only, ``B`` headers take no pool slot and free no credit, a held ``RREADY``
never stops a ``B`` and a held ``BREADY`` never stops R data. The stage adds one cycle to the
response class; the request and stream classes have none.

Per class a receive pool of ``CREDIT_SLOTS`` slots that takes up to
``FLIT_SLOTS`` slots per cycle and gives one item per cycle into the class's
``dnb_async_fifo`` towards ``aclk``. The pool's slots are one-slot-wide banks of
``dnb_tech_ram_2p`` written round-robin; the bank count is the power of two at or above both
``FLIT_SLOTS`` and the slots of the largest item (16 at Baseband-DFE; 4 at RF-control, whose
largest item is an ``AW``, one ``WS`` slot and a beat of 2 slots), so that the slots written in
one cycle and the slots of one item read in one cycle each lie in distinct banks. A pool's
freed-slot count (``cred_released``) advances by an item's slots when the item leaves the pool
into the FIFO.

Items. The pool rebuilds items from the ``rx_hdr`` marks, whichever way the partner sent them
(interfaces section, FDI): header items, beat items with lead slots, or a mix give the same
items here. An item is:

* a beat: ``BEAT_SLOTS`` data slots, led by the header slots directly before it in the class
  stream that form its lead: a first header slot, then only ``WS`` slots, at most one message
  header and at most ``strb_slots`` ``WS`` slots (request class: an ``AW`` or ``AR``, then the
  beat's ``WS`` slots, at most 3 slots at Baseband-DFE and 2 at RF-control; response and stream
  classes: one ``R`` or ``SH`` header);
* a header alone: every header slot that is not in such a lead, and a header slot whose beat
  (the first data slot after it) is not in the pool when the header is read: the pool never
  waits for a beat that has not arrived.

Boundaries are decided as slots are written: flops beside the banks hold each slot's header
flag and its distance to the beat its lead ends in (zero: none); a beat that arrives updates the
distances of the up to 3 slots written before it. The read takes the item at the read pointer
from these flops and the registered occupancy (one lookup and one compare), so no search of
the slots is on the read path, and the item's slots are read from distinct banks in one cycle.
The banks' read registers hold their words until the next read, so they are the pool's output
register: the item they hold, rotated into place, is offered to the class FIFO, and the next
item is read in the cycle it leaves (or while none is held). The FIFO's ready is a registered
flag, so the read enable is one gate after the occupancy compare, and one item per cycle
passes. An item takes two cycles through the pool: the bank write, then the bank read (an
item reaching an empty pool does not bypass the banks).

The class FIFO (16 items) carries each item with its lead slots, sized per class: up to
``1 + strb_slots`` lead slots in the request class (3 at Baseband-DFE), one in the response and
stream classes.

AXI side (``aclk``): each class handler takes one item per cycle, whole: it waits until every
channel the item feeds has room, so an item's header and beat leave in the same cycle.
Compositions the handlers take:

=========  ================================================================================
Class      Items
=========  ================================================================================
Request    ``AW``, ``AR`` or ``WS`` alone; a W beat alone; a W beat led by an ``AW`` or
           ``AR`` and/or its ``WS`` slots (message header first)
Response   ``R`` alone; an R beat of an open group; an ``R`` header of one or more
           beats with its group's first beat
Stream     ``SH`` alone; a beat of an open group; an ``SH`` header of one or more beats with
           its group's first beat
=========  ================================================================================

Any other item (an unknown message code, an ``AW`` or ``AR`` after a lead's first slot, a
header inside an open group, a beat outside one) is a transmitter error:
it is dropped whole and logged as ``ERR_PROTO``. A well-formed slot stream never gives one.

* Request class: an ``AW`` gives a manager-port AW with ``AWID`` = tag and queues its burst; a
  W beat belongs to the oldest queued burst that still owes beats, or to its own item's ``AW``
  when no burst is queued, and goes out on W in AW order with ``WLAST`` from the burst length;
  its strobes come from the ``WS`` slots of its item, then those of ``WS`` items just before
  it, else it has the strobe its burst implies (formats section); ``AR`` gives AR (an ``AR``
  with a W beat: the beat belongs to an earlier burst). AW requests wait in a queue of
  ``OUTSTANDING`` entries, so the W beats of a burst are reached even when the local
  subordinate waits for ``WVALID`` before it raises ``AWREADY`` (AXI4 allows it) while every
  outstanding AW precedes them in the class stream. AR requests wait in a queue of
  ``OUTSTANDING`` entries as well, so an AR that the local subordinate holds (``ARREADY`` low,
  for instance until it has the W data of a write it already accepted) never stops the W beats
  behind it: the partner has at most ``OUTSTANDING`` reads outstanding, so every AR ahead of a
  W beat fits in the queue.
* Response class: two handlers that share nothing but the tracker, whose write and read
  tables are apart. Each ``B`` from the ``B`` queue gives a subordinate-port B with the tag's
  original ID (tracker completion); ``R`` headers and their beats from the class FIFO give R
  beats with ``RLAST`` from the tracker's beat count; the first beat in its header's item takes
  the header's tag and RRESP directly. B and R leave through skid buffers of their own, so a
  manager that holds ``RREADY`` until it has seen ``BVALID`` (or ``BREADY`` until ``RVALID``)
  still gets both, as on a direct AXI4 connection.
* Stream class: ``SH`` headers and beats give stream-out beats with TDEST, TUSER, TLAST and
  TKEEP (all ones, or the first ``last_bytes+1`` bytes on a TLAST beat); the first beat in its
  header's item takes its fields from the header directly.

Link loss
---------

When ``link_up`` falls (it crosses to ``aclk`` through ``dnb_tech_sync``):

* Subordinate port: every outstanding request gets exactly one response: each outstanding write
  one B with ``SLVERR``, each outstanding read its remaining beats with ``SLVERR`` and ``RLAST``
  on its last, per ID in request order. The B and R answers are given apart (drain order,
  above): an SoC that takes neither channel's answers before it has seen the other's valid
  gets both. W beats still owed for accepted AWs are accepted and
  discarded (``WREADY`` high) so the SoC never hangs, and their B comes after the last W beat
  (a write is drained only while every write the tracker holds has all its W beats; AWs not
  yet allocated do not count, since their W beats may wait behind a full write-data buffer
  until the drain frees a tag). New requests while the link is
  down get ``SLVERR`` the same way without leaving the die. Once the link is back, new requests
  wait (``hold``) until the drain has answered everything. One ``ERR_AXI_LINKLOSS`` event is
  logged per drain period, at its first ``SLVERR`` answer.
* Deadness is recorded with each AW or AR header when it is allocated: a header allocated, or
  still waiting in the TX bridge, while requests do not go to the link (``live`` low) has been
  answered by the drain and is dropped when its turn comes, even if the link is live again by
  then, and so are its W beats.
* Manager port: bursts in flight are completed on the local SoC: owed W beats are sent with
  ``WSTRB`` zero, and the B and R responses are accepted and discarded. The TX bridge counts,
  per tag, the manager-port requests whose responses are owed (AW or AR accepted by the RX
  bridge, reported on its ``mgr_aw``/``mgr_ar`` outputs, minus B or the R message with the last
  beat); while the link is down these counts are copied into per-tag stale counts, and a
  response is discarded while the link is down or while its tag has a stale request left.
  Because responses of one tag keep their order, the first responses of a tag after a link loss
  are exactly its stale ones, so no response to a request from before the loss reaches the
  partner, even when the local SoC returns it after the link is back. "Down" here is the link
  state by which the RX bridge takes requests (``link_up`` synchronized to ``aclk``), not the
  local drain period: the local drain may still run after the link is back while the partner,
  its own drain done, already sends new requests on the tags it freed. Those requests are not
  stale, and their responses go to the partner, whose drain is over and which takes them.
* Stream packets cut by the loss: the RX bridge keeps, per TDEST, whether its packet is open
  on ``m_axis`` (its last beat had no TLAST). From the loss on, it closes every open packet
  with one abort beat: TLAST high, TKEEP all zero, TUSER all ones, TDATA zero, with that TDEST
  (no other beat has TLAST with TKEEP zero, since the TX bridge carries TLAST beats with at
  least byte 0 kept), and logs ``ERR_AXI_LINKLOSS`` (merged with the drain's event while it
  crosses). Received stream items wait, once the link is up again, until every open packet is
  closed (a scan of one TDEST per cycle). The TX bridge keeps, per TDEST, whether its packet
  has sent a message without TLAST; when requests stop going to the link those packets are
  cut, and every later stream message of a cut packet (and of a packet whose first message was
  dropped) is dropped up to and including its TLAST, also after the link is back, so the tail
  of a cut packet never reaches the partner as a packet of its own.
* Receive pools, the ``B`` queue and the FIFOs are flushed (an item held on a pool's output
  still leaves into its FIFO, whose AXI side drops everything while it sees the link down; the
  ``B`` FIFO's AXI side likewise); ``B`` items waiting in the TX bridge are discarded as R items
  are; credit counters return to
  ``CREDIT_SLOTS`` and freed-slot counts to zero. The link must stay down for more than the
  FIFOs' crossing time (about 10 cycles), which every path through LINKERROR or RESET does.

Bridge ports
------------

Both bridges take one parameter ``CFG``. Resets are the synchronized ``dnb_reset_sync`` outputs
of their domains, asserted together.

``dnb_prot_tx``:

==================  =========  =========================================================
Port                Clock      Meaning
==================  =========  =========================================================
``clk_a_i``,        aclk       AXI clock and reset
``rst_a_ni``
``clk_l_i``,        lclk       link clock and reset
``rst_l_ni``
``s_axi``           aclk       ``dnb_axi_if.sub_req``: AW, W, AR of the subordinate port
``m_axi``           aclk       ``dnb_axi_if.mgr_rsp``: B, R of the manager port
``s_axis``          aclk       ``dnb_axis_if.dst``: stream input
``fdi``             lclk       ``dnb_fdi_if.tx_bridge``: FDI transmit, ``cred_partner``,
                               ``link_up``
``trk``             aclk       ``dnb_trk_if.tx_bridge``: tag allocation
``live_i``,         aclk       from ``dnb_prot_rx``: requests go to the link; hold new
``hold_i``                     requests (their OR is the RX bridge's synchronized
                               ``link_up``)
``w_open_o``        aclk       to ``dnb_prot_rx``: tracked writes still owe W beats
``mgr_aw_i``,       aclk       from ``dnb_prot_rx``: manager-port AW accepted (pulse) and
``mgr_aw_tag_i``               its tag (``TAG_BITS``)
``mgr_ar_i``,       aclk       from ``dnb_prot_rx``: manager-port AR accepted and its tag
``mgr_ar_tag_i``
``err_o``           lclk       error events, ``NUM_ERR`` bits (``ERR_PROTO``: TKEEP)
==================  =========  =========================================================

``dnb_prot_rx``:

======================  =========  =====================================================
Port                    Clock      Meaning
======================  =========  =====================================================
``clk_a_i``,            aclk       AXI clock and reset
``rst_a_ni``
``clk_l_i``,            lclk       link clock and reset
``rst_l_ni``
``s_axi``               aclk       ``dnb_axi_if.sub_rsp``: B, R of the subordinate port
``m_axi``               aclk       ``dnb_axi_if.mgr_req``: AW, W, AR of the manager port
``m_axis``              aclk       ``dnb_axis_if.src``: stream output
``fdi``                 lclk       ``dnb_fdi_if.rx_bridge``: FDI receive,
                                   ``cred_released``, ``link_up``
``trk``                 aclk       ``dnb_trk_if.rx_bridge``: completion and drain
``w_open_i``            aclk       from ``dnb_prot_tx``
``live_o``, ``hold_o``  aclk       to ``dnb_prot_tx``
``mgr_aw_o``,           aclk       to ``dnb_prot_tx``: manager-port AW and AR accepted, with
``mgr_aw_tag_o``,                  their tags
``mgr_ar_o``,
``mgr_ar_tag_o``
``wr_outstanding_o``,   lclk       outstanding writes and reads of the subordinate port, 8
``rd_outstanding_o``               bits each, for ``dnb_csr_if.prot`` (through
                                   ``dnb_handshake_sync``, a few cycles old)
``err_o``               lclk       error events, ``NUM_ERR`` bits (``ERR_PROTO``,
                                   ``ERR_AXI_LINKLOSS``)
======================  =========  =====================================================

``dnb_prot_tracker``: ``clk_i``, ``rst_ni`` (aclk) and ``trk`` (``dnb_trk_if.tracker``).

Ordering rules
--------------

Within a class, items leave in order, except that ``B`` items pass R items (AXI4 puts no order
between the B and R channels); between classes there is no order. Same-ID responses keep
their order (tags above). W follows AW order. A stream keeps beat order per die pair.
