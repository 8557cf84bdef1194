Logical PHY
===========

The logical PHY (``rtl/phy``: ``dnb_phy_tx``, ``dnb_phy_rx`` and the top ``dnb_phy``) moves RDI
chunks over the lanes of ``NUM_MODULES`` modules and runs the training patterns the LTSM selects.

Ports and configuration
-----------------------

``dnb_phy`` has the link clock ``clk_i`` and its synchronous reset ``rst_ni``, and four
interfaces, all in the link clock domain: ``dnb_rdi_if.phy_data`` (RDI chunks; the RDI state
signals belong to the LTSM, which connects the same instance through ``modport ltsm``),
``dnb_fe_if.phy`` (front-end lane words; rate, PLL and ``rx_clk_lock`` belong to the LTSM),
``dnb_phy_ctrl_if.phy`` (LTSM control and training results) and ``dnb_csr_if.phy``
(``pattern_err_max`` and ``lane_sel`` in, the selected lane's error counter out).

==========================  =========================================  ======  ======
Value                       Meaning                                    BB-DFE  RF-ctl
==========================  =========================================  ======  ======
``PHY_LANES``               physical lanes per module (data + spare)   68      18
``W``                       lane word bits (``LANE_WORD_BITS``)        16      8
Lane map offset range       ``SPARES + LANES/2``                       36      10
Lane map stages             base-4 digits of the offset range          3       2
``DESKEW_DEPTH``            deskew FIFO words per lane                 16      8
Tolerated lane skew         ``DESKEW_DEPTH - 2`` words                 14      6
==========================  =========================================  ======  ======

Lane numbering
--------------

Per module: *physical lanes* ``0 .. PHY_LANES-1`` (``LANES`` data lanes then ``SPARES`` spares)
as wired at each die, one valid lane and one track lane. *Link lanes* are the receiver's
physical lanes; the transmitter maps onto them, applying reversal last. *Logical lanes*
``0 .. Lact-1`` (``Lact`` = ``LANES``, or ``LANES/2`` at half width) carry the striped data.

* Map: logical lane ``i`` of module ``m`` uses link lane ``k = map(i)``, the ``i``-th lane (in
  ascending order) whose bit is clear in ``tx_fail_mask[m]``. Link lanes not used carry zeros.
* Reversal (TX only): with ``reverse[m]``, link lane ``k`` is driven on TX physical lane
  ``PHY_LANES-1-k``, else on ``k``.
* Unmap (RX): logical lane ``i`` reads link lane ``map(i)`` of the receive direction's mask
  ``fail_mask[m]``.

``dnb_phy_ctrl_if`` carries one mask per direction: ``tx_fail_mask`` (the lanes the partner's
receiver reported, for the transmitter's map) and ``fail_mask`` (the lanes this receiver found,
for its unmap and deskew). The partner's transmitter applies the mask this receiver reported,
so both ends of each direction skip the same lanes.

Lane map network
~~~~~~~~~~~~~~~~

Link lane ``k`` of a used lane moves by its offset ``d(k) = k - map^-1(k)``. Offsets never
decrease along the lanes and grow by at most the distance between two lanes, so moving every
lane by one base-4 digit of its offset per stage, lowest digit first, never makes two lanes
meet; the transmitter runs the same stages in the reverse order (highest digit first, moving
up). Each stage is one 4:1 AND-OR level per lane word with a registered one-hot select; the
stages before the last are registered, the last feeds the PHY's own output register.

The selects are computed when ``fail_mask`` or ``half_width`` changes (only in training): a
walker visits one link lane per cycle with a running count of good lanes and sets, per stage,
the select of the position the lane passes through. The map is ready ``PHY_LANES`` cycles after
the change; until then the transmitter takes no chunk and the receiver delivers none. No
prefix count or wide mux sits on the data path.

When no link lane below ``Lact`` is failed (no repair; the map is the identity), the data
bypasses the network: the latency figures below are those of the bypass, and a repaired link
adds one word per registered stage (2 at Baseband-DFE, 1 at RF-control) in each direction.

Striping
--------

Full width: byte ``b`` of an RDI chunk goes to module ``m = b mod M``, logical lane
``l = (b div M) mod LANES``, byte ``k = b div (M*LANES)`` of the lane word (``M`` =
``NUM_MODULES``). Half width: a chunk takes two lane words; byte ``b < RDI_BYTES/2`` goes in the
first word and byte ``b + RDI_BYTES/2`` in the second, each half striped as above with
``LANES/2`` lanes. All divisions are by constants: each byte has one fixed destination per width.

Rate and cadence
----------------

Lane words are ``LANE_WORD_BITS`` wide at every rate; the rate only sets how often the front end
takes one (``tx_word_valid``): every cycle at rate ``MAX_RATE``, every 2nd cycle one rate lower,
every 4th two lower. At Baseband-DFE (16-bit words) 8 GT/s is a word per cycle, 4 GT/s one per
2 cycles and 2 GT/s one per 4; at RF-control (8-bit words) 4 GT/s is a word per cycle and
2 GT/s one per 2. The PHY TX makes this cadence from ``pc.rate`` with a 2-bit counter and a
registered cadence flag (it enables every lane register), and accepts an RDI chunk
(``tx_ready``) in a cadence cycle (full width) or every second cadence cycle (half width), so
the RDI bandwidth follows the rate and width. The front end delivers
received words with ``rx_word_valid[m]`` at the same cadence.

Transmit
--------

Per cadence cycle: stripe the chunk (or its half) into logical lane words and XOR each with its
scrambler keystream (the LFSR state register, advanced by ``LANE_WORD_BITS`` steps per data
word, formats section). With the identity map the words go straight to the output stage; else
through the lane map network, advanced per cadence cycle. The output stage chooses data,
training pattern (per link lane, from ``dnb_phy_pattern_gen``) or zero, applies reversal (a 2:1
mux per physical lane with a registered select) and registers the lanes, the valid lane (all
ones for a data word, zeros when no chunk was sent) and the track lane. In ``TXM_DATA`` a
cadence cycle without a chunk sends valid low, zero data words, and holds the LFSRs.
``fe.tx_word_valid`` is high in the cycle after the load, while the new words are on the lanes.

At half width the chunk's low half goes out in the first cadence cycle while the adapter holds
``tx_valid``, and the high half in the next, which is also the handshake.

Training patterns are generated per link lane and then reversed like data: ``PAT_LANE_ID``
sends the link lane index ``k``, which is the TX physical index while reversal is off (as in
``MB_REVERSAL``); with reversal on (``MB_REPAIRMB``) the receiver sees its own index on every
good lane. ``PAT_LFSR`` uses the seed of lane ``m*PHY_LANES + k`` for link lane ``k``, held at
the seed while another pattern is sent. ``PAT_DESKEW`` sends four zero words, the marker, then
zeros. The track lane carries ``PAT_TRACK`` whenever the mainband is on.

Latency: a chunk accepted in cycle ``t`` is on ``fe.tx_lane`` in cycle ``t+1`` (identity map).

Receive
-------

1. Deskew FIFOs: one per physical lane and per valid lane, ``DESKEW_DEPTH`` words each, written
   with ``rx_word_valid[m]``. Before the first deskew every module's FIFOs are written and read
   together, unaligned. On ``deskew_start`` every FIFO is emptied and each lane in use drops
   every word up to and including its marker (all ones), then stores every later word. A FIFO
   thus holds only words sent after the marker, and all FIFOs in use are read in lock-step, in
   the cycles in which every one of them holds a word: the first read already takes words of the
   same transmit cycle from every lane of every module, and so does every later read. Nothing
   searches the FIFO contents; the marker is recognized at the write side. Once every lane in
   use has seen its marker, ``deskew_done``. If some lane has not seen its marker
   ``2*DESKEW_DEPTH`` words (of module 0) after the first lane did, or a word arrives at a full
   FIFO, ``deskew_fail``; the FIFOs are emptied and run unaligned until the next
   ``deskew_start``. Lanes marked failed take no part. Alignment across modules is the same
   mechanism over all modules' FIFOs. The valid-lane FIFO stores, with each word, whether most
   of its bits are ones (the data flag), decided at the write side. The track lane is the front
   end's (bit alignment) and is not read by the logical PHY.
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
   counts the compared words once every module has started (``PAT_VALID``: its valid lane
   matched; ``PAT_LANE_ID``: more than a quarter of its lanes matched one order, fewer than the
   ``LANES/2`` good lanes a module keeps at least; ``PAT_LFSR``: a data word arrived), delayed to
   match the results.
   ``csr.phy_lane_err`` shows the counter of lane ``lane_sel`` (``m*PHY_LANES + k``).
3. Unmap (identity bypass or the lane map network, advanced every cycle), descramble (per
   logical lane, LFSR advanced per data word: a lock-step read of aligned FIFOs in data mode
   with every module's data flag set) and destripe into an RDI chunk; ``rx_valid`` for the
   chunk (half width: every second data word). The receiver is in data mode while
   ``pc.tx_mode`` is ``TXM_DATA`` (the LTSM switches both directions together on entry to
   LINKINIT); ``lfsr_reset`` reseeds the descramblers and the half-width phase.

Latency: a word written into the deskew FIFO in cycle ``t`` (skew zero) is read in ``t+1`` and
the chunk leaves the descramble register in ``t+2`` (identity map).

Timing structure
----------------

Every stage holds at most one of: a 4:1 lane map level, the 16:1 deskew FIFO read, a 16-bit
compare or a 16-bit saturating increment, each with a few gates of muxing; every wide select
(map, reversal, width, mode) comes from a register. Lane counts of the pattern compare are
two-stage population counts.

Limitations
-----------

* The training patterns are defined per lane word. Two dies with different ``LANE_WORD_BITS``
  (different ``MAX_RATE`` by parameter) see each other's words split or joined at the lower
  rate (a 16-bit word every second cycle arrives as two 8-bit words), so neither recognizes the
  other's ``PAT_VALID``, ``PAT_LANE_ID`` or deskew marker and such a pair does not train. Pairs
  that differ only in the ``CTRL`` rate and width caps are not affected. Patterns defined per
  byte in the formats section would remove this limit.
* The track lane is not checked by the logical PHY.

Errors
------

The logical PHY raises no error event (``csr.phy_err`` is zero): deskew and pattern results go
to the LTSM, which logs training failures.

Verification
------------

Bound checkers (``dv/chk/phy/phy_chk.f``, bound from ``dnb_phy_bind``):

* ``dnb_phy_lane_map_chk``: every map select one-hot or zero, no source feeding two positions,
  and the network routing logical lane ``i`` to ``map(i)`` of the specification, computed
  independently from the mask (so the map is a permutation of the good lanes), the identity
  flag, and the flag pipeline empty after a flush.
* ``dnb_phy_deskew_chk``: FIFO occupancy within ``DESKEW_DEPTH``, no push into a full FIFO and
  no pop of an empty one, equal counts per module before alignment, no stored word before a
  lane's marker, lock-step reads across all modules only when every lane in use holds a word,
  constant occupancy differences while aligned, failed lanes' FIFOs empty, done and fail never
  together.
* ``dnb_phy_tx_chk``: the RDI transmit contract, ready only in a data-mode cadence cycle (at
  half width only for the high half), valid framing (valid lane all ones or all zeros, equal on
  every module), ``tx_word_valid`` timing.
* ``dnb_phy_rx_chk``: data words only from aligned lock-step reads in data mode, ``rx_valid``
  framing per width, error counters saturating.

The PHY-pair tests of the test plan exercise the unit with the device models.
