Protocol layer
==============

Two bridges (``rtl/prot_tx``: ``dnb_prot_tx``; ``rtl/prot_rx``: ``dnb_prot_rx`` and the
tracker ``dnb_prot_tracker``) map AXI4 and AXI4-Stream onto the three FDI classes. Each bridge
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
RRESP/BRESP. No USER signals. Exclusive accesses are passed through unchanged (LOCK), and the
partner's subordinate decides EXOKAY.

ID remap and tracker
--------------------

``dnb_prot_tracker`` (``aclk``) remaps subordinate-port IDs to tags of ``TAG_BITS`` bits with two
tables (writes and reads) of ``OUTSTANDING`` entries. An entry is ``{valid, original ID,
outstanding count}``; requests with the same original ID share one entry and so one tag, and the
tag is the AXI ID the partner's manager port uses. Because the partner's SoC keeps same-ID order,
responses for one tag come back in request order, so same-ID order holds on the subordinate port
without a reorder buffer; responses of different IDs come back in whatever order the partner's
SoC returns them (AXI4 allows it). Lookup is a parallel compare of the registered table (one
cycle); a request waits (``AWREADY``/``ARREADY`` low) when its ID has no entry and none is free,
or when ``OUTSTANDING`` requests of its direction are in flight. For reads the tracker also keeps
each outstanding read's beat count in a per-tag list (entries linked in issue order, one free
list), so the RX bridge knows which beat is the last and how many beats a read still owes.

Interface ``dnb_trk_if`` (``rtl/if``): allocation from the TX bridge, completion from the RX
bridge, and the link-loss drain.

TX bridge
---------

AXI side (``aclk``):

* AW: tracker allocation gives the tag; an ``AW`` header item is queued. AR likewise (``AR``
  header). Address, length, size and burst are carried unchanged: the partner's manager issues
  the same burst, so bursts are split only at slot and flit boundaries, never as AXI
  transactions.
* W: beats enter the write-data buffer (a ``dnb_sync_fifo``-style FIFO over
  ``dnb_tech_ram_2p``, ``OUTSTANDING`` beats at Baseband-DFE and RF-control alike); a W beat is
  queued only after its burst's AW header has been queued (AXI4 write data follows AW order).
  A beat with partial strobes is preceded by its ``WS`` header items.
* Manager-port responses (local SoC answering the partner): each B gives a ``B`` header; R beats
  are grouped, up to 8 consecutive beats of one ID (as many as are waiting, never waiting for
  more), into one ``R`` header followed by the beats.
* Stream in: beats are grouped up to 8 consecutive beats of one TDEST ending at TLAST (as many
  as are waiting, never waiting for more) into one ``SH`` header followed by the beats. TKEEP
  must be all ones except on a TLAST beat, where it must be contiguous from byte 0; other TKEEP
  patterns are carried as all ones and logged as ``ERR_PROTO``.

FDI side (``lclk``): per class an ``dnb_async_fifo`` (depth 16 items) and a credit gate: an
item goes to ``fdi.tx_*`` only when the class's ``dnb_credit_counter`` holds its slots
(1 header, ``BEAT_SLOTS`` per beat). Partner counts (``cred_partner``) are turned into returns
``(new - last) mod 4096``. When ``link_up`` is low, items are discarded at the gate (requests
are answered by the RX bridge's link-loss drain) and the counters are cleared.

RX bridge
---------

FDI side (``lclk``): per class a receive pool of ``CREDIT_SLOTS`` slots that takes up to
``FLIT_SLOTS`` slots per cycle (16 one-slot-wide banks of ``dnb_tech_ram_2p`` written round-robin,
so a run of up to 16 consecutive slots lands in distinct banks) and gives one item per cycle: a
header (1 slot) or a beat (``BEAT_SLOTS`` consecutive slots, read from distinct banks in one
cycle). A pool's freed-slot count (``cred_released``) advances when an item leaves the pool into
the class's ``dnb_async_fifo`` towards ``aclk``.

AXI side (``aclk``):

* Request class: ``AW`` headers give manager-port AW with ``AWID`` = tag; the following W beats
  (strobes from ``WS`` items, else all ones; ``WLAST`` from the burst length) go out on W in AW
  order; ``AR`` headers give AR.
* Response class: ``B`` gives a subordinate-port B with the tag's original ID (tracker
  completion); ``R`` headers and their beats give R beats with ``RLAST`` from the tracker's beat
  count.
* Stream class: ``SH`` headers and beats give stream-out beats with TDEST, TUSER, TLAST and
  TKEEP (all ones, or the first ``last_bytes+1`` bytes on a TLAST beat).

Link loss
---------

When ``link_up`` falls (it crosses to ``aclk`` through ``dnb_tech_sync``):

* Subordinate port: every outstanding request gets exactly one response: each outstanding write
  one B with ``SLVERR``, each outstanding read its remaining beats with ``SLVERR`` and ``RLAST``
  on its last, per ID in request order. W beats still owed for accepted AWs are accepted and
  discarded (``WREADY`` high) so the SoC never hangs, and their B comes after the last W beat.
  New requests while the link is down get ``SLVERR`` the same way without leaving the die.
  One ``ERR_AXI_LINKLOSS`` event is logged.
* Manager port: bursts in flight are completed on the local SoC: owed W beats are sent with
  ``WSTRB`` zero, and the B and R responses are accepted and discarded.
* Receive pools and FIFOs are flushed; credit counters return to ``CREDIT_SLOTS`` when the link
  comes back.

Ordering rules
--------------

Within a class, items leave in order; between classes there is no order. Same-ID responses keep
their order (tags above). W follows AW order. A stream keeps beat order per die pair.
