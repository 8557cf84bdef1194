Logical PHY
===========

The logical PHY (``rtl/phy``: ``dnb_phy_tx``, ``dnb_phy_rx`` and the top ``dnb_phy``) moves RDI
chunks over the lanes of ``NUM_MODULES`` modules and runs the training patterns the LTSM selects.

Lane numbering
--------------

Per module: *physical lanes* ``0 .. PHY_LANES-1`` (``LANES`` data lanes then ``SPARES`` spares)
as wired at each die, one valid lane and one track lane. *Link lanes* are the receiver's
physical lanes; the transmitter maps onto them, applying reversal last. *Logical lanes*
``0 .. Lact-1`` (``Lact`` = ``LANES``, or ``LANES/2`` at half width) carry the striped data.

* Map: logical lane ``i`` of module ``m`` uses link lane ``k = map(i)``, the ``i``-th lane (in
  ascending order) whose bit is clear in ``fail_mask[m]``. Link lanes not used carry zeros.
* Reversal (TX only): with ``reverse[m]``, link lane ``k`` is driven on TX physical lane
  ``PHY_LANES-1-k``, else on ``k``.
* Unmap (RX): logical lane ``i`` reads link lane ``map(i)``, with the same ``fail_mask``.

The map is computed when ``fail_mask`` changes (only in training) into a registered select per
logical lane; each select ranges over ``i .. i+SPARES+LANES/2``, so a logical lane's mux has at
most ``SPARES+LANES/2+1`` inputs and no prefix count sits on the data path.

Striping
--------

Full width: byte ``b`` of an RDI chunk goes to module ``m = b mod M``, logical lane
``l = (b div M) mod LANES``, byte ``k = b div (M*LANES)`` of the lane word (``M`` =
``NUM_MODULES``). Half width: a chunk takes two lane words; byte ``b < RDI_BYTES/2`` goes in the
first word and byte ``b + RDI_BYTES/2`` in the second, each half striped as above with
``LANES/2`` lanes. All divisions are by constants: each byte has one fixed destination per width.

Rate and cadence
----------------

The front end takes one lane word per lane in each cycle with ``tx_word_valid``: every cycle at
rate ``MAX_RATE``, every 2nd cycle one rate lower, every 4th two lower. The PHY TX makes this
cadence from the trained rate with a small counter and accepts an RDI chunk (``tx_ready``) in
a cadence cycle (full width) or every second cadence cycle (half width). Received words arrive
with ``rx_word_valid[m]``.

Transmit
--------

One stage: stripe the chunk into logical lane words, scramble each with its LFSR (advanced by
``LANE_WORD_BITS`` steps per data word), apply the map and reversal (a mux per physical lane),
choose data or the training pattern, and register the result as the output to the front end,
with the valid lane (all ones for a data word, zeros when no chunk is sent) and the track lane.
In ``TXM_DATA`` a cadence cycle without a chunk sends valid low and holds the LFSRs. Latency: a
chunk accepted in cycle ``t`` is on ``fe.tx_lane`` in cycle ``t+1``.

Receive
-------

1. Deskew FIFOs: one per physical lane and per valid lane, ``DESKEW_DEPTH`` words each, written
   with ``rx_word_valid[m]``. In normal operation every FIFO is read in the same cycle
   (lock-step), so the lanes stay aligned. On ``deskew_start`` every FIFO is emptied and drops
   words until it receives the marker word (all ones); once every lane of every module in use
   holds its marker, reading starts in lock-step with the markers popped together
   (``deskew_done``). If some lane has not seen its marker ``2*DESKEW_DEPTH`` words after the
   first lane did, or a FIFO would overflow, ``deskew_fail``. Lanes marked failed take no part.
   Alignment across modules is the same mechanism over all modules' FIFOs.
2. Pattern compare on link lanes (before unmap): per physical lane a saturating 16-bit error
   counter of words that differ from the expected pattern word (``PAT_LANE_ID``: the lane's own
   ID and, separately, the reversed ID; ``PAT_LFSR``: the lane's compare LFSR, advanced per
   compared word; ``PAT_VALID``: the valid lane). ``cmp_err_mask`` marks lanes whose counter
   exceeds ``pattern_err_max``. ``rev_detect[m]`` is set when more lanes match the reversed ID
   with no error than match their own ID.
3. Unmap, descramble (per logical lane, LFSR advanced per word with the valid lane all ones) and
   destripe into an RDI chunk; ``rx_valid`` for the chunk (half width: every second data word).

Latency: a word written into the deskew FIFO in cycle ``t`` (skew zero) is read in ``t+1`` and
the chunk leaves the descramble register in ``t+2``.
