Performance targets and budgets
===============================

Targets
-------

The specification's targets, at Baseband-DFE, with two dies back to back over a channel of 6
link clock cycles (the channel model delays every lane word by 6 cycles from the transmitter's
front-end outputs to the receiver's front-end inputs):

1. 4 KB AXI writes in both directions with 256-byte flits sustain **0.9 AXI data beats per
   cycle** (W beats accepted on each subordinate port per link cycle, measured over the middle
   of a long run after the first response).
2. With the stream port saturated as well, payload (W and stream data bytes) fills **85% of the
   raw lane bandwidth** (256 bytes per link cycle at 8 GT/s over 128 lanes).
3. A stream beat goes from the transmitter's FDI to the receiver's FDI in **14 link cycles**
   (cycle of ``tx_valid && tx_ready`` of its first slot to the cycle its last slot is on
   ``rx_slot``), and from AXI to AXI in **32** (``s_axis`` handshake to ``m_axis`` valid, in
   link cycles; the AXI clock runs at the same frequency in the measurement, offset in phase).
4. One corrupted flit in 10,000 costs **at most 3% of throughput**.
5. A retrain that repairs one lane returns to ACTIVE within **4,000 cycles** with test-length
   timers (``train_timeout`` 20,000, ``relock_time`` 64, ``pattern_words`` 64).

Traffic targets beyond the requirements' (``make perf`` at Baseband-DFE unless stated), which the
FDI item format (interfaces section: a beat item led by its message header and its ``WS``
slots) and the implied strobes (formats section) are there to meet:

6. 4 KB AXI writes with 20% of the W beats carrying a strobe other than their implied one:
   **0.97 beats per cycle**.
7. 4 KB AXI reads (R beats on each subordinate port): **0.95 beats per cycle**.
8. A stream whose TDEST changes every beat: **0.95 beats per cycle**.
9. The 4 KB full-strobe write figure of target 1 is measured in steady state, in a window that
   starts after the buffers have filled, so that it cannot exceed its bound (32/33 beats per
   cycle while an ``AW`` header costs an item of its own).
10. At RF-control, 4 KB writes in both directions: **0.40 beats per cycle** or more per
    direction (the 16-lane link at 4 GT/s carries 16 bytes per cycle, 64 of every 68 as slots:
    at most about 0.47 beats of 32 bytes), measured in ``make test`` at the top level
    (``top_perf_rf/perf``: two RF-control dies through the adapters and logical PHYs, register
    reset values, 60 writes per die, the window of ``make perf`` below opened at the partner's
    15th write); one class alone can fill the link, because each receive pool covers the
    credit round trip (below).

``make perf`` runs the main scenario and prints each measured figure against its target; the
README quotes the figures with that target's name.

How ``make perf`` measures (``top_e2e_bb/perf``, two Baseband-DFE dies over the 6-cycle
channel, AXI and link clocks at 500 MHz). Each throughput phase queues all its 4 KB writes on
both dies at once, with full strobes and every ready high: 300 writes per die for target 1,
300 writes and 10,000 stream beats per die for target 2, 2,000 writes per die for target 4.
Per direction, the window opens when the partner's manager port has taken 100 of the phase's
writes (the write-data buffer, the FIFOs and the credit pools have filled by then; while they
fill, the subordinate port accepts beats faster than the bridges pass them on) and closes when
it has taken all but ``OUTSTANDING`` + 2 (after the last ``AW`` the W beats would flow without
``AW`` items between them). Steady state is checked rather than assumed: the W beats in flight
between the subordinate port and the partner's manager port, and the stream beats between the
two stream ports, may differ by at most 16 between the window's two ends (in target 4's
window 16 plus the request pool's 64 beats, which a replay can hold back), and the manager
driver and the stream source must still hold traffic when it closes; otherwise the run fails.
Target 1 is the W beats accepted on the subordinate port per link cycle over that window (the
lower of the two directions; the rate at the partner's manager port is printed beside it); a
figure above one beat per cycle fails as a measurement error. Target 2 is the W and stream
data bytes delivered to the partner per cycle over the raw lane bytes, in the same window;
above the slot share (240 of 256 bytes) it fails as a measurement error. Target 4 is the
relative loss of target 1's figure when the channel's bit errors, from 1,500 cycles after the
writes are queued (before the window opens) until the window closes, corrupt about one flit in
10,000. Target 3 is the largest latency of 20 single stream beats sent 200 cycles apart on an
idle link.

Bandwidth budget (targets 1 and 2)
----------------------------------

A 256-byte flit has 12 header bytes, 15 slots (240 bytes) and 4 CRC bytes: at most 93.75% of
the lane bytes are slots. Per direction, with 4 KB writes one way and their responses the other:

* A 4 KB write is one ``AW`` slot + 32 beats x 8 slots = 257 slots; full strobes need no
  ``WS`` slot. Its ``B`` is one slot in the other direction, which takes no credit and no pool
  slot there (protocol section, B items).
* Per direction the writes need 0.9 beats x 8 slots = 7.2 slots per cycle plus 7.2/256 slot for
  AW and B: 7.23 of the 15 slots. The link does not limit target 1; the bridges' beat rate does
  (one W beat per cycle per class, one ``AW`` slot per 32 beats: at most 32/33 = 0.97 beats per
  cycle).
* With the stream saturated (one beat per cycle offered), the packer fills all 15 slots per flit
  (write and stream slots interleave). The stream header carries up to 8 beats (65 slots per
  8 beats, 98.5% data) and the write 257 slots per 256 data slots (99.6%). Payload share =
  0.9375 x (data slots / slots), at worst 0.9375 x 0.985 = 92.3% of the lane bandwidth when the
  stream groups reach 8 beats (they do once the stream backs up), and 0.9375 x 0.889 = 83.3% if
  every stream header carried a single beat. Target 2 therefore depends on stream grouping
  under backpressure, which the measurement shows.
* Acks ride in every flit header and credit counts rotate in the header, so no CTRL flit is
  needed in steady state.
* Targets 1 and 2 assume the traffic this budget counts: full strobes on every W beat, and
  stream packets whose beats share one TDEST. Each class moves one FDI item per cycle. Where a
  header slot or a ``WS`` slot is an item of its own, it lowers the figures through the item
  rate while the link still has room: a beat whose strobe is not its implied one costs its two
  ``WS`` items at Baseband-DFE (128 strobe bits, 120 per part) besides its data item, so with
  a share p of such beats a 4 KB write takes 33 + 64p items, at most 32 / (33 + 64p) beats
  per cycle (0.70 at p = 20%); beats that change TDEST every beat make one-beat messages of
  two items, 0.5 stream beats per cycle. Targets 6 to 8 need those slots to lead their beat in
  one item (interfaces section, FDI), which leaves the link (15 slots per flit) as the bound:
  about 269.8 slots per 4 KB write at p = 20%, and 9 slots per stream beat (its SH header).
* The window of a measurement lies wholly inside the traffic, after the buffers have filled
  and before the last writes (how ``make perf`` measures, above): a window that reaches past
  the last beat reports the idle tail as lost throughput, and one that opens while buffers
  fill counts their filling as throughput.

Credit round trip and pool size. A slot's credit leaves the transmitter's counter when its
item enters the credit gate's output register and comes back when the partner's pool has
passed the item on and a flit has carried the new count back: one FDI-to-FDI trip out, the
pool's write and read (2 cycles while the pool holds slots; 3 in the response class, whose B
split stage comes first), the wait for a carrier, one
FDI-to-FDI trip back and the gate's two registers. At Baseband-DFE the carrier is the next
DATA flit header of the reverse
direction that rotates to the class (every third flit), and the 512-slot pools are about 35
cycles of the full link. At RF-control (68-byte flits) the only carrier is a CTRL flit, sent
once a changed count has waited ``CTRL.CREDIT_TIMEOUT`` (64 at reset) cycles: FDI to FDI is
about 25 cycles there (a 68-byte flit spans 4.25 chunks of 16 bytes at each gearbox, and the
packer fills its flit register over cycles: adapter section), so the round trip is about
1 + 25 + 2 + 64 + 25 + 2 = 119 cycles, in which the link carries 0.94 slots per cycle, 112
slots. ``CREDIT_SLOTS`` is therefore 128 at RF-control (the next power of
two), so that one class alone fills the link; a larger ``CTRL.CREDIT_TIMEOUT`` needs a larger
pool by 0.94 slots per cycle.

Corrupted flits (target 4): a CRC error costs the replay of the flits sent since the bad one:
the round trip from the bad flit to the nak's arrival (about 2 x 14 cycles plus the nak's own
flit) plus the replay-start CTRL flit and the PDS gap: about 35 flit times per error. At one
error in 10,000 flits that is 0.35% of throughput, inside the 3% target.

Latency budget (target 3)
-------------------------

FDI to FDI, in link cycles: cycle 0 is the FDI handshake of the beat's data item (its ``SH``
header item precedes it); the figure is the cycle in which the beat's last slot is on
``rx_slot``. Each line is one register:

=====  ========================================================================================
Cycle  Register
=====  ========================================================================================
 1     packer flit register (an item that finds its class buffer empty goes straight into the
       flit being built: the slot buffer is bypassed)
 2     retry TX: sequence number and ack fields inserted, CRC stage 1 (partial CRC per slice)
 3     CRC stage 2, flit register; the retry buffer is written in the same cycle; at 256-byte
       flits and 256-byte chunks this register is also the RDI chunk (TX gearbox bypass)
 4     PHY TX output register to the front end (stripe, scramble, map)
 10    channel of 6 cycles: the word is on the receiver's front-end inputs
 11    deskew FIFO head (written in cycle 10, read in cycle 11 at zero skew)
 12    PHY RX register: unmap, descramble, destripe (RX gearbox bypass at 256-byte flits)
 13    CRC check stage 1, and the unpacker's slot-map decode and per-class prefix counts
 14    CRC check stage 2, retry RX decision, and the unpacker's compacted slots on ``rx_slot``,
       gated by that decision
=====  ========================================================================================

Total: 14 cycles, the target, with no margin. Skew in the channel adds the skew in words.

At RF-control (68-byte flits on 16-byte chunks; no target of its own) a stream beat's FDI-to-FDI
latency on an idle link measures 22 cycles (``top_e2e_rf/repair_latency``, before and after
the repairing retrain, ``make test``); with the slot-buffer packer and the registered-ready
stage it measured 21. The packer takes an item into its FIFO and then into the flit register
(2 cycles instead of 1, adapter section), and the flit goes to the retry transmitter without the
stage's cycle; the rest is the gearboxes' chunk cadence (a 68-byte flit spans 4.25 chunks).

AXI to AXI, stream beat, in link cycles (the AXI clock at the same frequency, offset in
phase); each line is one register on the beat's path (the first beat of a group, which carries
its ``SH`` header as its lead slot). The transmit side's lines follow the registers of
``dnb_prot_tx_stream``, ``dnb_prot_tx_group``, ``dnb_prot_ram_fifo``, ``dnb_async_fifo`` and
``dnb_prot_tx_gate``:

======  ========================================================================================
Cycle   Register
======  ========================================================================================
 0      ``s_axis`` handshake
 1      TX bridge input register (``dnb_prot_tx_stream``'s one-entry register): the group takes
        the beat, which finds the data FIFO empty and goes to its holding register, not the RAM
 2      the holding register is the data FIFO's output, and the group closes
        (the sender is idle, no descriptor waits) with its descriptor falling through to the
        sender: the beat item led by its ``SH`` header is written into the asynchronous FIFO
        (no output register: the FIFO's ready is a registered flag)
 3-5    asynchronous FIFO: write pointer register, two synchronizer stages of the write
        pointer, storage read (3 to 4 cycles by the clocks' phase)
 6      credit gate output register: the FDI handshake (6 to 7 by the phase)
 20     FDI to FDI, 14 cycles (budget above): the beat's slots are on ``rx_slot``
 21     receive pool bank write (the item forms in the pool: the beat and its ``SH``
        header, when both are in the group)
 22     receive pool bank read into the pool's output stage, which falls through into the
        asynchronous FIFO towards ``aclk``
 23     asynchronous FIFO: write pointer register
 24-25  the two synchronizer stages of the write pointer, in ``aclk``
 26     FIFO storage read from the registered read pointer into the read-side stage: the item
        is on the FIFO's output, and ``dnb_prot_rx_stream`` takes header and beat together
 27     ``dnb_prot_rx_stream`` output register (skid buffer): ``m_axis`` valid
======  ========================================================================================

The transmit side's share is 6 cycles from the ``s_axis`` handshake to the FDI handshake (7
when the AXI clock's phase costs a cycle at the synchronizers): the input register, the
group's close with the data FIFO's holding register, 3 in the asynchronous FIFO (write pointer
register, two synchronizer stages, storage read) and the credit gate's output register. Each is
needed at 500 MHz: the input register takes the port's beat (``TREADY`` from registers only),
the group's open-group register is where an arriving beat's key meets the group's, the
asynchronous FIFO is the crossing, and the gate's output register takes the credit compare off
the FDI. The data FIFO passes a beat into an
empty FIFO in one cycle instead of its RAM path's two (RAM write, then RAM read), and the
``SH`` header rides in the beat's item, so it costs no cycle ahead of the beat. A further cut,
closing a lone beat's group in the cycle it arrives with its data passed straight through,
would put the group's key compare, the descriptor's fall-through, the sender's choice and its
cut-packet lookup (one of 256 TDEST flags) in one cycle ahead of the asynchronous FIFO's write;
it is not taken.

The receive side's share is 7 cycles from ``rx_slot`` to ``m_axis`` valid: the pool's bank
write and read, 4 in the asynchronous FIFO (pointer register, two synchronizer stages, storage
read) and the output register, every one of them needed at 500 MHz (the pool's banks are
register-file macros with a registered read, then the crossing, and a registered AXI output);
the AXI clock's phase against the link clock can add a cycle at the synchronizers. About 27
to 28 cycles in all by this budget, against the target of 32 and the aim of 26; ``make perf``
measures it. An item that reaches an empty pool could go straight into the pool's output
stage (a bypass of the bank write and read, 2 cycles); it is not built, because it lets the
last beats of a stream packet reach ``m_axis`` inside the link-loss synchronizer window,
which the stream link-loss test does not yet expect.
