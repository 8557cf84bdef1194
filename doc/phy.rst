Logical PHY
===========

The logical PHY (``rtl/phy``: ``dnb_phy_tx``, ``dnb_phy_rx`` and the top ``dnb_phy``) moves RDI
chunks over the lanes of ``NUM_MODULES`` modules and runs the training patterns the LTSM selects.

Ports and configuration
-----------------------

``dnb_phy`` has the link clock ``clk_i`` and its synchronous reset ``rst_ni``, and four
interfaces, all in the link clock domain: ``dnb_rdi_if.phy_data`` (RDI chunks; the RDI state
signals belong to the LTSM, which connects the same instance through ``modport ltsm``),
``dnb_fe_if.phy`` (front-end lane words; the rate and the lock status belong to the LTSM),
``dnb_phy_ctrl_if.phy`` (LTSM control and training results, and for the link health monitor
the LTSM's synchronized ``pll_lock`` and ``clk_lock`` and its ``pm_entry`` window) and
``dnb_csr_if.phy`` (``pattern_err_max`` and ``lane_sel`` in, the selected lane's error counter
and the PHY's error events out).

==========================  =========================================  ======  ======
Value                       Meaning                                    BB-DFE  RF-ctl
==========================  =========================================  ======  ======
``PHY_LANES``               physical lanes per module (data + spare)   68      18
``W``                       lane word bits (``LANE_WORD_BITS``)        16      8
Lane map shift range        ``0 .. SPARES`` lanes                      0..4    0..2
Lane map select inputs      ``SPARES + 1`` (one AND-OR level)          5       3
``DESKEW_DEPTH``            deskew FIFO words per lane                 16      8
Tolerated lane skew         ``DESKEW_DEPTH - 2`` words, top rate       14      6
==========================  =========================================  ======  ======

Skew budget and deskew depth: the tolerated skew is ``DESKEW_DEPTH - 2`` lane words between
the earliest and the latest lane in use of all modules at a word per cycle (the top rate), and
``DESKEW_DEPTH - 3`` words when a word takes two or more cycles (receive, alignment deadline).
A lane word lasts 2 ns at the top rate of both configurations, so the budget is 12 ns at
RF-control and 28 ns at Baseband-DFE. RF-control's 8 entries are the requirements' figure.
Baseband-DFE keeps 16: its two modules run on two independent forwarded clocks, so the skew
between the modules adds to the lane skew inside each, and no package figure for that skew is
given; 16 entries cover it with the same 12 ns per module plus 16 ns between the modules.
Halving the depth would remove about 17,700 flops of deskew storage (138 lanes x 8 words x 16
bits) at Baseband-DFE, once a package skew figure of 6 words or less is known. In a mixed pair
(below) the budget is counted in the receiver's words at the link rate: a 16-bit receiver at
rate 1 holds two of the partner's bytes per entry (4 ns each, a word every second cycle), an
8-bit receiver one byte (2 ns, a word per cycle): with 8 entries, 12 ns towards the 8-bit die
and 20 ns towards the 16-bit die. A 32-bit receiver (``MAX_RATE``
3) holds four of the partner's bytes per entry: 2 ns at 16 GT/s, 4 ns at the 8 GT/s of a
16-bit partner, 8 ns at the 4 GT/s of an 8-bit partner.

Lane numbering
--------------

Per module: *physical lanes* ``0 .. PHY_LANES-1`` (``LANES`` data lanes then ``SPARES`` spares)
as wired at each die, one valid lane and one track lane. *Link lanes* are the receiver's
physical lanes; the transmitter maps onto them, applying reversal last. *Logical lanes*
``0 .. LANES-1`` carry the striped data; the *active* logical lanes are all of them at full
width, and at half width the half that ``half_upper[m]`` selects: ``0 .. LANES/2-1`` (lower,
base 0) or ``LANES/2 .. LANES-1`` (upper, base ``LANES/2``).

* Map: active logical lane ``i`` of module ``m`` uses link lane ``k = map(i)``, the
  ``(i - base)``-th lane (in ascending order, from the base) at or above the base whose bit is
  clear in ``tx_fail_mask[m]``. The offset ``map(i) - i`` is at most ``SPARES``: the LTSM
  chooses full width only with at most ``SPARES`` failed lanes in the module, and half width
  only on a half whose window (``0 .. LANES/2+SPARES-1`` for the lower half, ``LANES/2 ..
  PHY_LANES-1`` for the upper) has at most ``SPARES`` failed lanes. Link lanes not used carry
  zeros.
* Reversal (TX only): with ``reverse[m]``, link lane ``k`` is driven on TX physical lane
  ``PHY_LANES-1-k``, else on ``k``.
* Unmap (RX): active logical lane ``i`` reads link lane ``map(i)`` of the receive direction's
  mask ``fail_mask[m]``.

``dnb_phy_ctrl_if`` carries one mask per direction: ``tx_fail_mask`` (the lanes the partner's
receiver reported, for the transmitter's map) and ``fail_mask`` (the lanes this receiver found,
for its unmap and deskew), and one ``half_upper`` bit per module that both directions use. The
partner's transmitter applies the mask this receiver reported, so both ends of each direction
skip the same lanes.

Lane map
~~~~~~~~

The map is one shift level: logical lane ``i`` reads link lane ``i + j`` (receive), link lane
``k`` reads logical lane ``k - j`` (transmit), with ``j`` in ``0 .. SPARES`` given by a
registered one-hot select per row. It is one AND-OR level of ``SPARES + 1`` lane words, inside
the stage that already holds the scrambler XOR (transmit, before the output register) or the
descrambler XOR (receive, before the chunk register), whether the link is repaired or not. The
identity map is the select ``j = 0`` on every row; so the latency is the same with and without
repair, and FDI to FDI stays at the 14 cycles of the performance section on a repaired link.

The selects are computed when ``fail_mask``, ``half_width`` or ``half_upper`` changes (only in
training): a walker visits one link lane per cycle with a running count of active logical
lanes and sets the select of the row the lane uses, and the lane's bit in the *used* mask (the
lanes the deskew aligns). The map is ready ``PHY_LANES`` cycles after the change; until then
the transmitter takes no chunk and the receiver delivers none. No prefix count or wide mux
sits on the data path.

Striping
--------

Striping is module-major. A chunk is ``NUM_MODULES`` *shares* of ``S = LANES * W/8`` bytes, one
full-width lane word per module: byte ``b`` belongs to share ``j = b div S`` at offset
``o = b mod S``. Full width: offset ``o`` goes to logical lane ``o mod LANES``, byte
``o div LANES`` of the lane word. Half width: a share takes two lane words; offset ``o < S/2``
goes in the first and ``o + S/2`` in the second, each half striped as above with ``LANES/2``
lanes onto the active half's logical lanes (``base + l``).

The link uses ``ML`` modules, the ones both dies have (modules ``0 .. ML-1``, link training
section, MB_PARAM); ``ML`` is ``NUM_MODULES`` unless the partner has fewer. Share ``j`` goes on
module ``j mod ML`` in turn ``j div ML``, so a chunk takes ``P = (NUM_MODULES / ML) * H``
words on each link module (*phases*, ``H`` = 2 at half width, else 1), share ``j``'s words in
phases ``(j div ML) * H`` onwards. With one module this is the striping of earlier revisions;
on a die with more modules than the link, the shares simply follow each other on the link
modules. All divisions are by constants: each byte has one fixed destination per width, link
module count and phase.

This layout keeps the byte stream of each link lane the same on both dies of a mixed pair
(below): the partner with fewer modules sees the shares as consecutive chunks of its own.

Mixed pairs
-----------

Two dies may differ in ``MAX_RATE`` (so in ``LANE_WORD_BITS``: 8 at MAX_RATE 1, 16 at 2, 32
at 3) and in ``NUM_MODULES``; lanes per module and spares must be equal (MB_PARAM fails
otherwise). They train to the lower rate, on the modules both have. Everything on a lane is
defined on its bit stream (bit ``j`` of a word sent ``j``-th), in bytes: the training patterns
repeat per byte (formats section), the valid lane is one byte of ones per data byte, and the
data bytes of a lane are in word order. A die with 16-bit words runs rate 1 with a word every
second cycle (the cadence below), the partner with 8-bit words one word per cycle, so the line
carries the same bits; a die with 32-bit words runs rate 2 with a word every second cycle and
rate 1 with one every fourth.

* *Wider words towards a narrower receiver*: the receiving front end cuts each word into two
  or four words of its own width, first bytes first, so the receiver sees the stream of a die
  of its own width; nothing changes at either end.
* *Narrower words towards a wider receiver* (*narrow mode*, ``dnb_phy_ctrl_if.narrow``: log2
  of the width ratio, 1 for 8 against 16 or 16 against 32 bits, 2 for 8 against 32; set from
  MB_PARAM when the partner's word width is smaller): the front end joins two or four of the
  partner's words into one, at a phase it does not know (the partner's words start at
  multiples of their own byte count within the receiver's word), and the partner sends data,
  idle and sync words in its own bytes. The receiver takes the deskew marker per partner word
  (receive, step 1) and realigns each lane's later words to the byte after it, so all lanes
  and modules hold the partner's bytes in step; after the deskew a *packing stage*
  (``dnb_phy_rx_pack``) collects the data bytes, ``W/8`` to a word, in order across idle
  bytes, by the valid lane's per-byte data flags: every word after it is a whole data word,
  as from a transmitter of the receiver's width. A sync byte (``SCR_SYNC_BYTE``, the last byte
  of the sync valid word) always ends a word, and the transmitter's sync period
  (``SCR_SYNC_WORDS`` of its words: 16 or 32 bytes) is a multiple of the receiver's word
  bytes, so a correct stream always fills the word there and a lost byte costs at most one
  resynchronization period. The receiver's chunk takes two or four of the partner's, which
  may come with idle words between them.
* *Fewer link modules than this die* (``link_modules``, from MB_PARAM): the transmitter sends
  the shares in turn (striping) and the receiver collects the phases of a chunk; the
  partner's smaller chunks may come with idle words between them. Modules ``ML ..
  NUM_MODULES-1`` take no part: their transmitter is off (``fe.tx_en`` low), their deskew
  FIFOs, valid lanes, clock locks and compare results are left out of every decision, and
  they carry no lane mask responses. They are the footing of module failover: a link can run
  on a subset of a die's modules.

In both mixed cases the die with the larger chunks does not end a chunk at an idle word (its
partner may idle between two of its own chunks); the sync word still ends one. Latency in
narrow mode: one cycle more on receive (the packing register); otherwise unchanged.

Rate and cadence
----------------

Lane words are ``LANE_WORD_BITS`` wide at every rate; the rate only sets how often the front end
takes one (``tx_word_valid``): every cycle at rate ``MAX_RATE``, every 2nd cycle one rate lower,
every 4th two lower, every 8th three lower. At Baseband-DFE (16-bit words) 8 GT/s is a word per
cycle, 4 GT/s one per 2 cycles and 2 GT/s one per 4; at RF-control (8-bit words) 4 GT/s is a
word per cycle and 2 GT/s one per 2; a die with ``MAX_RATE`` 3 (32-bit words) runs 16 GT/s at
a word per cycle down to 2 GT/s at one per 8. The PHY TX makes this cadence from ``pc.rate``
with a 3-bit counter and a registered cadence flag (it enables every lane register), and
accepts an RDI chunk
(``tx_ready``) in the cadence cycle of a chunk's last phase (striping: every cadence cycle at
full width on all modules, every second at half width), so the RDI bandwidth follows the rate,
width and link modules. The cadence cycle of a chunk's first phase is the transfer slot
(``tx_slot``): an offered chunk starts there, and with none offered the slot passes empty,
the empty transfer slot the TX gearbox waits for before a replay-start flit (adapter section,
TX and RX gearboxes), at every width. Neither signal depends on ``tx_valid`` (interfaces
section, RDI). The front end delivers
received words with ``rx_word_valid[m]`` at the same cadence.

Transmit
--------

Per cadence cycle: stripe the chunk (or its half) into logical lane words and XOR each with its
scrambler keystream (the LFSR state register, advanced by ``LANE_WORD_BITS`` steps per data
word, formats section; a 32-bit word, wider than the 23-bit state, takes its last 9 keystream
bits from a look-ahead register loaded and advanced with the state), then through the lane
map's shift level. The output stage chooses data,
training pattern (per link lane, from ``dnb_phy_pattern_gen``) or zero, applies reversal (a 2:1
mux per physical lane with a registered select) and registers the lanes, the valid lane (all
ones for a data word, the sync valid word on every 16th data word, zeros when no chunk was
sent) and the track lane. In ``TXM_DATA`` a
cadence cycle without a chunk sends valid low, zero data words, and holds the LFSRs.
``fe.tx_word_valid`` is high in the cycle after the load, while the new words are on the lanes.

Valid repair (``tx_vld_spare[m]``, from the LTSM): link lane ``PHY_LANES-1`` of module ``m``
carries the valid word of every cycle (pattern or data) instead of its own word, before
reversal; the receiver (``rx_vld_spare[m]``) writes its valid-lane FIFO from link lane
``PHY_LANES-1`` instead of the valid lane. Both selects are registered levels.

At half width the chunk's low half goes out in the first cadence cycle while the adapter holds
``tx_valid``, and the high half in the next, which is also the handshake.

Training patterns are generated per link lane and then reversed like data: ``PAT_LANE_ID``
sends the link lane index ``k``, which is the TX physical index while reversal is off (as in
``MB_REVERSAL``); with reversal on (``MB_REPAIRMB``) the receiver sees its own index on every
good lane. ``PAT_LFSR`` uses the seed of lane ``m*PHY_LANES + k`` for link lane ``k``, held at
the seed while another pattern is sent. ``PAT_DESKEW`` sends four zero words, the marker, then
zeros. The track lane carries ``PAT_TRACK`` whenever the mainband is on.

Latency: a chunk accepted in cycle ``t`` is on ``fe.tx_lane`` in cycle ``t+1``, with and
without repair.

Receive
-------

1. Deskew FIFOs: one per physical lane and per valid lane, ``DESKEW_DEPTH`` words each, written
   with ``rx_word_valid[m]``. Before the first deskew every module's FIFOs are written and read
   together, unaligned. On ``deskew_start`` every FIFO is emptied and each lane in use drops
   every word up to and including its marker, then stores every later word. The *marker* is an
   all-ones word whose previous word on the same lane was not all ones, so a lane stuck at ones
   never shows one. In narrow mode it is the first partner word of all-ones bytes (one byte
   from an 8-bit partner; two, at byte 0 or 2, from a 16-bit partner of a 32-bit receiver)
   whose previous byte was not all ones, and the lane stores its later words realigned to
   start at the byte after the marker (a 2:1 byte mux per lane at 16-bit words, 4:1 at 32,
   with a select registered at the marker; the previous word's last bytes are held). The
   marker ends within its word, since the partner's words start at multiples of their byte
   count. The valid lane stores its data flag per byte as well (more than 4 of the
   byte's 8 bits ones). A FIFO thus holds only words sent after the marker, and all FIFOs in use
   are read in lock-step, in the cycles in which every one of them holds a word: the first read
   already takes words of the same transmit cycle from every lane of every module, and so does
   every later read. Nothing searches the FIFO contents; the marker is recognized at the write
   side.

   *Lanes in use* are the lanes the receive lane map uses (the first ``Lact`` link lanes whose
   ``fail_mask`` bit is clear, from the map's select walk) and every module's valid lane. An
   unused spare, a lane of the idle half at half width and a lane marked failed take no part:
   their FIFOs are held empty and their words are never looked at. A ``deskew_start`` that
   comes while the map's select walk runs (busy) waits for the walk's end, so the lanes in use
   are always the settled map's.

   *Alignment deadline*: ``DESKEW_DEPTH - 2`` words of module 0 after the first lane in use saw
   its marker at a word per cycle (the top rate), ``DESKEW_DEPTH - 3`` words when a word takes
   two or more cycles (the deadline counts ``DESKEW_DEPTH - 3`` of module 0's words from the
   second cycle after the first marker), every data lane in use that has not seen its marker is
   *mapped out*: it leaves the lanes in use (its FIFO is emptied) and its bit is set in the
   deskew lane error mask. So at the top rate a lane ``DESKEW_DEPTH - 2`` words behind the
   earliest lane keeps its data and a lane ``DESKEW_DEPTH - 1`` or more words late is mapped
   out. A data lane in use that receives a word at a full FIFO before alignment completes is
   mapped out the same way. The remaining lanes are then read in lock-step. At the first
   lock-step read the FIFO of the earliest lane holds at most ``DESKEW_DEPTH - 1`` words (marker
   flags, deadline and read strobe are registered), so no lane in use overflows; the tolerated
   skew is ``DESKEW_DEPTH - 2`` words at the top rate (``DESKEW_DEPTH - 3`` below it).
   ``deskew_done`` rises once every lane still in
   use has seen its marker and every valid lane is among them; if a valid lane has not seen
   its marker at the deadline or overflows, ``deskew_fail`` (valid lanes are not repaired by
   the deskew; the FIFOs are emptied and run unaligned until the next ``deskew_start``).
   Whenever the mainband is off (``TXM_OFF``: RESET, SBINIT, MB_PARAM, TRAINERROR, and L1 and
   L2 after their exchange) the deskew returns to the unaligned pass-through, whatever its
   state: a search still running, an alignment or a failed one. Every FIFO is emptied in that
   cycle, and no ``deskew_fail`` is left from the old alignment. Every training from RESET
   passes through these states, so its lane ID compares (MB_REVERSAL, MB_REPAIRMB) read every
   lane unaligned, the spares included, whatever an earlier training left: an alignment kept
   from an earlier link (a protocol reset of either die, a partner reset, an L2 exit) would
   hold the FIFOs of the lanes its map did not use empty, and a search whose markers never
   come (the partner restarted during MT_DESKEW) would stop every read. A retrain from
   ACTIVE keeps the mainband on (RETRAIN, MT_SPEEDIDLE) and the alignment until MT_DESKEW
   starts a new search; no lane ID compare lies on that path.

   The deskew lane error mask is kept until the next ``deskew_start`` and is reported through
   the next pattern compare: in ``PAT_LFSR`` (MT_DATATRAIN) every lane in the mask is set in
   ``cmp_err_mask``. So the LTSM maps a lane that never aligned or overflowed out exactly as a
   lane that failed the data pattern (repair, then width, then speed), with no extra message.
   Lanes the map does not use have no verdict in ``PAT_LFSR`` (their words are not aligned):
   their ``cmp_err_mask`` bits are zero there. They were checked with ``PAT_LANE_ID`` in
   MB_REPAIRMB; a spare that fails later is found by the deskew and the data pattern once the
   map uses it.

   Alignment across modules is the same mechanism over all modules' FIFOs. The valid-lane FIFO
   stores, with each word, whether most of its bits are ones (the data flag), decided at the
   write side. The track lane is the front end's (bit alignment, and the forwarded clock
   under clock repair) and is not read by the logical PHY.

2. Pattern compare on link lanes (before unmap): per physical lane a saturating 16-bit error
   counter of words that differ from the expected pattern word (``PAT_LANE_ID``: the lane's own
   ID and, separately, the reversed ID; ``PAT_LFSR``: the lane's compare LFSR, advanced per
   compared word, only words whose valid lane is a data word are compared; ``PAT_VALID``: the
   valid lane). For ``PAT_VALID`` and ``PAT_LANE_ID`` a counter restarts from zero at its
   lane's first matching word, so the words that arrive before the partner's pattern do not
   count for a good lane; a lane that never matches counts every word. ``PAT_LFSR`` words are
   framed by the valid lane, so every mismatch counts (a garbage lane cannot pass after one
   chance match). ``cmp_err_mask`` marks lanes whose counter exceeds
   ``pattern_err_max``; ``rev_err_mask`` lanes above it in both orders. ``rev_detect[m]`` is set
   when more lanes match the reversed ID with no error than match their own ID. ``cmp_words``
   counts the compared words once every module has started (``PAT_VALID``: its valid lane or
   the spare copy on link lane ``PHY_LANES-1`` matched; ``PAT_LANE_ID``: more than a quarter of its lanes matched one order, fewer than the
   ``LANES/2`` good lanes a module keeps at least; ``PAT_LFSR``: a data word arrived), delayed to
   match the results.
   Per physical lane a second counter (``LANE_ERR``, registers section) copies the lane's
   count while fewer than ``pattern_words`` words are compared (``PAT_LFSR``: lanes the map
   uses only), keeps it, and in data mode counts the valid framing errors of its module
   (``frm_err``: an aligned lock-step read whose valid word is neither all zeros, nor all ones,
   nor the sync word; in narrow mode per valid byte of the partner, each all zeros, all ones or
   the sync byte, since a data byte next to an idle byte is legal); ``csr.phy_lane_err`` shows the
   counter of lane ``lane_sel``
   (``m*PHY_LANES + k``).

3. Unmap (the lane map's shift level), descramble (per
   logical lane, LFSR advanced per data word: a lock-step read of aligned FIFOs in data mode
   with the data flag of every link module set, or in narrow mode a word of the packing stage)
   and destripe into an RDI chunk; ``rx_valid`` for the chunk with the data word of its last
   phase (striping: every data word at full width on all modules, every second at half width).
   The receiver is in data mode while ``pc.tx_mode`` is ``TXM_DATA`` (the LTSM switches both
   directions together on entry to LINKINIT); ``lfsr_reset`` reseeds the descramblers and the
   phase, and so does a data word with the sync valid word (formats section, scrambler: after
   it); an idle word also ends a chunk, except on the die with the larger chunks of a mixed
   pair (mixed pairs, above).

Latency: a word written into the deskew FIFO in cycle ``t`` (skew zero) is read in ``t+1`` and
the chunk leaves the descramble register in ``t+2``, with and without repair (narrow mode:
``t+3``).

Timing structure
----------------

Every stage holds at most one of: the 16:1 deskew FIFO read with the ``SPARES+1`` lane map
level and the descrambler XOR, the stripe mux with the scrambler XOR, the map level and the
mode and reversal muxes, a lane word compare (up to 32 bits) or a 16-bit saturating increment; every wide select
(map, reversal, width, half, mode) comes from a register. The width's select of the transmit
stripe, and the width, upper halves and module fold of the receive destripe's selects and
load enables, come from registers of the unit itself (``dnb_replica_reg``, common cells
section) rather than from the LTSM's registers through the unit's ports: the LTSM changes
them only on a training state change, outside data mode (asserted by ``dnb_phy_tx_chk`` and
``dnb_phy_rx_chk``), so the cycle of lag is never seen by a chunk; the phase counts take the
LTSM's signals directly. The deskew's lock-step read strobe is computed a
cycle ahead (from each FIFO's next occupancy and the next lanes in use) and registered per
module, so the strobe that reaches every lane's FIFO and the receive datapath comes from a
flop. The lane error readout (``csr.phy_lane_err``) is an indexed read in two registered
steps (16:1 by ``lane_sel[3:0]`` within each group of 16 lanes, then the group by
``lane_sel[7:4]``), two cycles after the select, from the registered lane error counters.
``rx_clk_lock`` and ``pll_lock`` enter through
``dnb_tech_sync`` once, in the LTSM, which passes the synchronized copies to the PHY. Mixed pairs:
the transmit share select (one-hot per module) is registered
with the phase it belongs to and sits after the 3:1 stripe mux (an AND-OR of at most
``NUM_MODULES`` shares, 2 at Baseband-DFE, none with one module); the receive destripe is a
``3 * (log2(NUM_MODULES) + 1)``-input byte mux (3 with one module, 6 at Baseband-DFE) with
load enables from the registered phase; the narrow-mode realign is a 2:1 byte mux (4:1 at
32-bit words) before the FIFO write, and the packing stage holds the valid lane's per-byte
flags from the FIFO read, a 3:1 byte select per lane (5:1 at 32-bit words: a held byte or one
of the read's four, with selects computed once for all lanes from the four byte flags) and
its output register (the datapath then takes the packing register or the FIFO head by a
registered select, a 2:1 mux ahead of the lane map level). These muxes have not been timed:
``make synth`` was not run for these changes, and no configuration with 32-bit lane words
has been synthesized. Not done here: the RDI between adapter and PHY is not registered at the
boundary at Baseband-DFE (the PHY TX takes ``tx_data`` combinationally into its stripe, XOR,
lane map, mode and reversal stage; the two units are to be timed together). Lane counts of the pattern compare are
two-stage population counts.

Limitations
-----------

* Mixed pairs (above) need the same lanes per module and spares; word widths are 8, 16 and
  32 bits. 32-bit lane words (16 GT/s, ``MAX_RATE`` 3) are tested in PHY pair benches only
  (one 16-lane module, and against 16- and 8-bit partners); no shipped configuration uses
  them, and the adapter and the top level have not been built or run at 16 GT/s.
* A module with fewer than a quarter of its lanes matching the lane ID pattern never opens its
  ``PAT_LANE_ID`` compare window (receive, step 2), so MB_REVERSAL then ends by the substate
  timeout (``ERR_TRAIN_TIMEOUT``) rather than by a failed MB_REPAIRMB exit with
  ``ERR_TRAIN_FAIL``.
* The track lane is not checked by the logical PHY.
* A failed valid lane is repaired onto link lane ``PHY_LANES-1`` and a failed forwarded clock
  onto the track lane (link training section); a module whose valid lane and last spare both
  fail, or whose track clock does not lock either, fails the training.

Errors and link health
----------------------

While the receiver is in data mode and aligned (LINKINIT, ACTIVE and the L1/L2 exchanges), a
link health monitor watches for a receiver that can no longer deliver correct data:

* *deskew loss*: a word arrives at a full deskew FIFO of a lane in use (for example one
  module's forwarded clock stopped, so the lock-step read stops and the other modules'
  FIFOs fill);
* *clock lock loss*: ``rx_clk_lock`` of some link module low, or ``pll_lock`` low (both
  brought into the link clock through ``dnb_tech_sync``, two stages), with the exception
  below for the L1/L2 entry exchange;
* *valid framing loss*: ``VLD_ERR_RUN`` (8) lock-step reads in a row in which some link
  module's valid word is neither all zeros, nor all ones, nor the scrambler's sync valid word
  (narrow mode: some byte of it neither all zeros, nor all ones, nor ``SCR_SYNC_BYTE``).

The first of these raises one ``ERR_PHY_LINK`` event on ``csr.phy_err`` and takes the deskew
out of alignment (``deskew_fail`` high, FIFOs emptied, no further data word delivered). The LTSM
leaves ACTIVE for RETRAIN on ``deskew_fail`` (link training section), which counts
``CNT_RETRAIN``; the retrain's deskew and data pattern then find and map out the lanes at fault,
or the training fails with its own error if nothing usable is left. A valid lane stuck at zero
looks like an idle link and is not a health event. Training results (deskew, pattern compare)
outside data mode raise no event: they go to the LTSM, which logs training failures.

PM entry: each die turns its mainband off as soon as its own L1 or L2 exchange is done (link
training section), and a transmitter that is off forwards no clock (integration section, top
level). So the die that finishes first stops the forwarded clocks of a partner that may still
wait for its response, in data mode. A die's partner can finish only once it has this die's
response, which goes only after the partner's request; so from the partner's request until its
own exchange ends (``dnb_phy_ctrl_if.pm_entry``, from the LTSM, in step with ``tx_mode``) a die
holds a forwarded-clock loss instead of raising the event. In the cycle after that window the
held loss is seen together with the mode that follows: mainband off (the entry was made: no
event, and the deskew returns to its pass-through) or data mode (a refused entry, back in
ACTIVE: the loss is real, ``ERR_PHY_LINK`` and a retrain as above). An exchange left for
RETRAIN (the adapter gave up the entry), TRAINERROR or RESET raises no ``ERR_PHY_LINK`` for a
held loss: the adapter logs ``ERR_PM_NAK`` or the LTSM its training error, and the way back to
ACTIVE waits for every forwarded clock and repairs a lost one (MT_SPEEDIDLE). A loss of
``pll_lock`` (this die's own PLL), deskew loss and valid framing loss are reported at once
throughout the exchange; an orderly entry shows none of them, since the partner's modules stop
together, each after the last words it sent.

Verification
------------

Bound checkers (``dv/chk/phy/phy_chk.f``, bound from ``dnb_phy_bind``):

* ``dnb_phy_lane_map_chk``: every map select one-hot or zero, no source feeding two rows, the
  selects and the used lanes equal to ``map(i)`` of the specification computed independently
  from the mask, width and half, and every output word equal to the input word the map
  names (or zero).
* ``dnb_phy_deskew_chk``: FIFO occupancy within ``DESKEW_DEPTH``, no push into a full FIFO and
  no pop of an empty one, equal counts per module before alignment, no stored word before a
  lane's marker, lock-step reads across all modules only when every lane in use holds a word,
  constant occupancy differences while aligned, FIFOs of lanes not in use empty, done and fail
  never together, lanes in use only among the lanes the map uses, a lane mapped out only when
  it missed the deadline or overflowed, the error mask only growing between two starts, no
  ``deskew_start`` while the map walks, one ``ERR_PHY_LINK`` event per loss of alignment, the
  return to the unaligned pass-through in the cycle after the mainband is off.
* ``dnb_phy_tx_chk``: the RDI transmit contract, ready only in a data-mode cadence cycle and
  only in the chunk's last phase (at half width only for the high half), valid framing (valid lane all ones, all zeros or the sync
  valid word, equal on every module), the sync valid word on every 16th data word,
  ``tx_word_valid`` timing, the width changed only outside data mode.
* ``dnb_phy_rx_chk``: data words only from aligned lock-step reads in data mode, ``rx_valid``
  only after the data word of a chunk's last phase, error counters saturating, no ``deskew_start`` while the map walks,
  the width, upper halves and module fold changed only outside data mode.
* ``dnb_phy_scrambler_chk``: the LFSR never zero, at its seed (recomputed from the seed rule)
  after a load, ``W`` serial steps of the polynomial (computed bit by bit) after an advance,
  held otherwise, every keystream bit the serial output of its step (the state's top bits,
  and the look-ahead bits of a 32-bit word).
* ``dnb_phy_pattern_gen_chk``: every training pattern word as the formats section defines it
  (valid, lane IDs, LFSR valid lane, one deskew marker per run after a zero word, track lane).
* ``dnb_phy_pattern_cmp_chk``: error masks from the counters, reversal errors only with own
  errors, counters moving by at most one (or back to zero), the lane error readout.

The PHY-pair tests of the test plan exercise the unit with the device models.
