Common cells
============

Overview
--------

The common cells are the only place where a clock or reset crossing, a RAM, a clock gate or a
synchronizer flop is written. Every other unit instantiates them. Technology-dependent cells sit
in ``rtl/tech`` behind wrappers with a behavioural simulation model inside; generic cells sit in
``rtl/common``. Every cell has a checker module ``dnb_<cell>_chk`` with concurrent assertions,
bound from ``dv/chk/common/dnb_common_bind.sv`` (``dv/chk/tech/dnb_tech_bind.sv`` for the wrappers).

Conventions for all cells:

* Clocks are ``clk_i`` (or ``<side>_clk_i``), resets are active low and **synchronous**:
  ``rst_ni`` is sampled on the rising edge of its clock. A cell never resets asynchronously.
* Control state (pointers, counters, valid flags, FSM state) is reset; data storage is not reset
  and is written only under an enable.
* Handshakes are valid/ready: a transfer happens on a rising edge where both are high; once
  ``valid`` is high it stays high, with stable payload, until the transfer.
* Parameters are checked at elaboration; an illegal value stops elaboration with one message
  per rule.

Technology wrappers (``rtl/tech``)
----------------------------------

``dnb_tech_ram_1p`` -- one-port synchronous RAM
  Parameters: ``WIDTH`` (bits, >= 1), ``DEPTH`` (words, >= 2).
  Ports: ``clk_i``; ``req_i`` (access enable); ``we_i`` (write when ``req_i``); ``addr_i``
  (``$clog2(DEPTH)`` bits); ``wdata_i`` (``WIDTH``); ``rdata_o`` (``WIDTH``).
  Behaviour: a read (``req_i`` and not ``we_i``) returns the word on ``rdata_o`` one cycle
  later and ``rdata_o`` holds while there is no access (RAM read data, below). A write stores
  ``wdata_i``; ``rdata_o`` after a write is undefined (the macros give no write-through). No
  reset. Parameter ``READ_HOLD`` as for the two-port RAMs.
  Synthesis: ASAP7 ``fakeram7_<words>x<bits>`` one-port macros (macro ports ``addr_in``,
  ``we_in``, ``wd_in``, ``ce_in``, ``rd_out``, ``clk``) tiled in width and depth, or a flop
  array, by the storage rule below. Simulation uses the behavioural array. The choice is made
  by the ``SYNTHESIS`` define and the size, inside the wrapper only.

``dnb_tech_ram_2p_2clk`` -- two-port (one write, one read) synchronous RAM, two clocks
  Parameters: ``WIDTH``, ``DEPTH``.
  Ports: write side ``wr_clk_i``, ``we_i``, ``waddr_i``, ``wdata_i``; read side ``rd_clk_i``,
  ``re_i``, ``raddr_i``, ``rdata_o``.
  Behaviour: registered read, data one ``rd_clk_i`` cycle after ``re_i``, held until the next
  read. The two clocks may be one clock (then a read and a write of one address in one cycle
  return the old word) or unrelated; with unrelated clocks the user never reads a word in the
  write cycle that writes it (the asynchronous FIFO reads a word only after its write pointer
  has crossed). Synthesis: ASAP7 ``fakeregfile_<words>x<bits>`` macros, which have a write
  port and a registered read port on separate clocks, tiled in width and depth, or a flop array
  with a registered read, by the storage rule below.

``dnb_tech_ram_2p`` -- two-port (one write, one read) synchronous RAM, one clock
  Parameters: ``WIDTH``, ``DEPTH``.
  Ports: ``clk_i``; ``we_i``, ``waddr_i``, ``wdata_i``; ``re_i``, ``raddr_i``, ``rdata_o``.
  Behaviour: read data one cycle after ``re_i``; a read and a write of the same address in the
  same cycle return the old word. It is ``dnb_tech_ram_2p_2clk`` with both ports on ``clk_i``.

RAM read data
  Every RAM wrapper promises that ``rdata_o`` holds the word of the last read until the next
  read (the one-port RAM: until the next access), and the design relies on it: the asynchronous
  FIFO's read register, the protocol TX bridge's RAM FIFO and the RX bridge's receive pool keep a
  word on the RAM's read data for several cycles with the read enable low. This is a
  requirement on the macros: a macro's read port must hold its data while it is not read (as a
  compiled SRAM or register file usually does; the platform documents no behaviour, and the
  platform's register-file model drives X on ``rdata_out`` when ``ren_in`` is low). For a macro
  library without the hold, the wrappers' parameter ``READ_HOLD`` (default
  ``dnb_tech_pkg::RAM_READ_HOLD``, off; the define ``DNB_RAM_READ_HOLD`` turns it on for every
  wrapper) adds ``dnb_tech_ram_hold`` behind the macros: a register of ``WIDTH`` bits loaded in
  the cycle after each read, and a multiplexer that gives the macro's output in that cycle and
  the register otherwise. No cycle of latency is added; the multiplexer is on the read path
  after the macro's clock-to-output. In synthesis the register is built only in front of
  macros (flops hold their data); in simulation the behavioural array stands in for a macro and
  gets it. With the define ``DNB_MACRO_X_UNREAD`` the simulation arrays (and the macro models
  of ``dv/models/tech``) drive X on the read data after a cycle without a read, as the
  platform's register-file model does; ``top_xram_rf`` runs the top level so, with
  ``READ_HOLD`` on.

Storage rule (``dnb_tech_pkg``)
  The physical flow refuses a plain memory over 4,096 bits, and a flop array costs about 0.8 um2
  per bit at ASAP7 (the flop and its share of the write enable and read select; an 8 x 289 flop
  array measured 1,890 um2 in a run of the physical flow), several times a register-file macro's
  area per bit. In synthesis the wrappers use macros for an array over 4,096 bits, and for a
  smaller one of at least 1,024 bits and 8 words whose grid, with a 2 um placement halo around
  each macro, takes less area than the flops; otherwise flops (a few hundred flops are not worth a
  macro's halo and routing). The macro size is the one of least footprint (LEF size plus halo)
  among the sizes whose grid has at most ``max(8, 2 * fewest)`` macros, where ``fewest`` is the
  smallest grid any size gives: the bound keeps one array's address and enable fanout small and
  its macros placeable together (a 16 x 544 array takes three 64 x 256 macros, not 26 of 64 x 21).
  Address and enable go from the user's registers to the macro pins through the row decode only.
  Sizes in use (both configurations):

  ==============================  ==============  ===================================
  Array                           Words x bits    Storage (synthesis)
  ==============================  ==============  ===================================
  Retry buffer, RF-control        16 x 544        3 x ``fakeram7_64x256``
  Protocol crossing FIFO, RF-ctl  16 x 257        6 x ``fakeregfile_32x46``
  Receive pool bank, RF-control   32 x 128        3 x ``fakeregfile_32x46`` (4 banks)
  Crossing FIFO, Baseband-DFE     16 x 1,025      23 x ``fakeregfile_32x46``
  Receive pool bank, BB-DFE       32 x 128        3 x ``fakeregfile_32x46`` (16 banks)
  RX bridge AW queue, BB-DFE      64 x 83         2 x ``fakeregfile_64x64``
  TX bridge write buffer, RF-ctl  8 x 289         7 x ``fakeregfile_32x46``
  TX bridge data FIFOs, RF-ctl    16 x 256        6 x ``fakeregfile_32x46``
  Sideband crossing FIFOs         4 x 70 or less  flops (under 1,024 bits)
  PHY deskew FIFOs                16 x 16         flops (under 1,024 bits)
  ==============================  ==============  ===================================

``dnb_tech_clkgate`` -- integrated clock gate
  Ports: ``clk_i``, ``en_i``, ``test_en_i``, ``clk_o``. ``clk_o`` follows ``clk_i`` while the
  enable latched during the low phase is high. Model: latch plus AND; synthesis: ASAP7
  ``ICGx1_ASAP7_75t_R``.

``dnb_tech_reg_en`` -- datapath register with a load enable
  Parameter: ``WIDTH``. Ports: ``clk_i``, ``en_i``, ``d_i``, ``q_o`` (no reset: datapath).
  ``q_o`` takes ``d_i`` at a rising edge with ``en_i`` high. In synthesis a register of at
  least ``CLOCK_GATE_MIN_BITS`` (8) bits is plain flops on a clock gated by ``en_i`` through
  ``dnb_tech_clkgate``: the ASAP7 library has no enable flop, so an enable otherwise costs a
  multiplexer per bit. Simulation uses an enable flop, which loads and holds on the same
  edges. ``en_i`` must meet the clock gate's setup to the rising edge like a flop input. The
  gate's test enable is tied low (no scan insertion in this flow). Wide datapath registers
  (stage registers, flop storage rows) use it.

``dnb_tech_sync`` -- synchronizer flops
  Parameters: ``STAGES`` (>= 2, default 2), ``RESET_VALUE`` (1 bit).
  Ports: ``clk_i``, ``rst_ni``, ``d_i``, ``q_o``. A chain of ``STAGES`` flops, reset to
  ``RESET_VALUE``. One bit; callers instantiate one per bit and synchronize only gray-coded or
  level signals through it.

Generic cells (``rtl/common``)
------------------------------

``dnb_reset_sync`` -- reset synchronizer
  Parameters: ``STAGES`` (>= 2).
  Ports: ``clk_i``; ``rst_ni`` (reset request from another domain, active low, any timing);
  ``rst_no`` (reset for this domain). ``rst_no`` goes low ``STAGES`` cycles after ``rst_ni`` goes
  low (at most ``STAGES+1``) and high ``STAGES`` to ``STAGES+1`` cycles after it goes high, both
  edges aligned to ``clk_i``. Built on ``dnb_tech_sync`` with reset value 0. Because the design
  resets synchronously, the requester holds ``rst_ni`` low for at least ``STAGES+2`` cycles of
  the slowest clock that uses it.

``dnb_reset_handshake`` -- one reset for both sides of a crossing, from a reset of either
  Parameters: ``STAGES`` (>= 2).
  Ports: side A ``a_clk_i``, ``a_rst_ni``, ``a_rst_no``; side B ``b_clk_i``, ``b_rst_ni``,
  ``b_rst_no``. Each input is a reset already synchronized to its own clock (``dnb_reset_sync``),
  low for at least one cycle; each output resets the crossing state of its side. Each side has
  an announce flag, cleared by its own reset, that crosses to the other side (``dnb_tech_sync``,
  reset value 0), which mirrors it back (reset value 1 in the copy, so a side never takes a
  reset value for the mirror). After its reset a side raises its announce only once it has seen
  its mirror low, so the other side sees the low however short the reset was. A side's output
  is low while its own reset is, while it sees the other side's announce low, and until its own
  announce has come back high in the mirror; the other side's output falls in the cycle its
  mirror of the low announce does. So every reset of either side takes both outputs low, and a
  side's output rises only after the other side's output has been low since that reset. The
  reset side's output stays low at least ``2 x STAGES`` cycles of the other clock; the other
  side's at least ``STAGES`` cycles of each clock, long enough for the reset exchange of an
  asynchronous FIFO between the two outputs to be seen on both sides. Four flags cross. The
  checker asserts the ordering (an output rises only after the other output was low after this
  side's latest reset cycle) and that an announce rises only after its mirror was seen low.
  The sideband controller's crossings use it.

``dnb_pulse_sync`` -- single-cycle pulse crossing
  Ports: ``src_clk_i``, ``src_rst_ni``, ``src_pulse_i``; ``dst_clk_i``, ``dst_rst_ni``,
  ``dst_pulse_o``; ``src_busy_o``. A pulse in the source domain toggles a flag that crosses
  through ``dnb_tech_sync``; each toggle gives one one-cycle ``dst_pulse_o``. ``src_busy_o`` is
  high from the pulse until the toggle has been seen back in the source domain; a pulse while
  busy is a protocol violation (asserted). Latency: 2 to 3 destination cycles.

``dnb_handshake_sync`` -- multi-bit value crossing with request/acknowledge
  Parameters: ``WIDTH``.
  Ports: ``src_clk_i``, ``src_rst_ni``, ``src_valid_i``, ``src_ready_o``, ``src_data_i``;
  ``dst_clk_i``, ``dst_rst_ni``, ``dst_valid_o``, ``dst_ready_i``, ``dst_data_o``.
  Four-phase request/acknowledge: the source holds the data in a register while the request
  crosses; the destination captures the data only after seeing the synchronized request, so the
  data bus needs no synchronizer. One transfer in flight; used for registers and rare events,
  not for throughput paths. Both resets are applied together (from one source); a reset of
  one side alone may lose or repeat the transfer in flight, so a crossing whose sides are
  reset separately uses ``dnb_req_rsp_sync``.

``dnb_req_rsp_sync`` -- request and response crossing, safe against a reset of one side
  Parameters: ``REQ_WIDTH``, ``RSP_WIDTH``, ``STAGES`` (>= 2).
  Ports: requester ``src_clk_i``, ``src_rst_ni``, ``src_valid_i``, ``src_ready_o``,
  ``src_req_i``, ``src_rsp_valid_o``, ``src_rsp_ready_i``, ``src_rsp_o``, ``src_rsp_abort_o``;
  completer ``dst_clk_i``, ``dst_rst_ni``, ``dst_valid_o``, ``dst_ready_i``, ``dst_req_o``,
  ``dst_rsp_valid_i``, ``dst_rsp_i``.
  One four-phase round trip per access: the requester holds the request in a register and
  raises the request flag; the completer copies the request when it sees the flag, presents it,
  holds the completer's response (one per request, in a later cycle) and raises the
  acknowledge; the requester copies the held response when it sees the acknowledge and drops
  the flag once the response is taken; the completer drops the acknowledge. Each data register
  is stable for at least ``STAGES`` cycles of the copying side before the copy, so no data bit
  is synchronized. Latency: ``dst_valid_o`` ``STAGES`` + 1 to ``STAGES`` + 2 completer cycles
  after the requester's transfer; ``src_rsp_valid_o`` ``STAGES`` + 1 to ``STAGES`` + 2 requester
  cycles after the completer's response. Five flags cross, each through ``dnb_tech_sync``:
  request and announce to the completer, acknowledge, abort and mirror back.

  Resets of one side alone (either side may be reset while the other runs):

  * Completer reset: the completer's request chain is not reset, so in the first cycle after
    the reset it sees whether the request flag is up. An access whose flag is up then (in
    flight across the reset, or raised during it) is answered with the abort flag instead of
    being performed: ``src_rsp_abort_o`` with ``src_rsp_valid_o``, ``src_rsp_o`` meaningless.
    An access the completer had already performed is answered with its response if the
    acknowledge reached the requester first (the held response is never touched by a reset),
    else with the abort. So an access across a completer reset is performed at most once and
    always answered. An access that the requester starts within a few cycles after a completer
    reset can meet the abort of the previous access's flag, which the completer found up, and
    then ends with the abort without being performed.
  * Requester reset: the requester's announce flag is set by its reset and crosses; the
    completer mirrors it once it is idle (it first finishes the access it is performing, and
    drops its acknowledge when the request flag, dropped by the reset, falls); the requester
    clears the announce when it sees the mirror, and is ready again only when the mirror has
    fallen. No answer to an access from before the reset reaches the requester after it; the
    access in flight is performed at most once.

  The checker asserts the handshakes, one open access per side, and that every answer follows
  exactly one performed access (an abort: at most one, and only after a completer reset during
  the access or just before it). The registers' APB crossing uses it.

``dnb_async_fifo`` -- gray-pointer asynchronous FIFO
  Parameters: ``WIDTH``; ``DEPTH`` (power of two, >= 4); ``SYNC_STAGES`` (>= 2).
  Ports: write side ``wr_clk_i``, ``wr_rst_ni``, ``wr_valid_i``, ``wr_ready_o``, ``wr_data_i``;
  read side ``rd_clk_i``, ``rd_rst_ni``, ``rd_valid_o``, ``rd_ready_i``, ``rd_data_o``.
  Binary and gray pointers with one extra wrap bit; gray pointers cross through
  ``dnb_tech_sync``. Storage is a ``dnb_tech_ram_2p_2clk`` written on the write clock and read,
  registered, on the read clock (the two-clock register files in synthesis). The read side
  reads ahead into a two-word fall-through stage: the storage's read register, which holds
  the last word read until the next read, and one skid register (``dnb_tech_reg_en``) of
  ``WIDTH`` bits. A storage read is issued when the synchronized write pointer differs from the
  read pointer and the stage holds fewer than two words; a read that lands while the read
  register's word has not been taken moves that word into the skid register in the same edge
  (the skid register is then empty). ``rd_data_o`` is the skid register's word when it holds
  one, else the read register's, valid with ``rd_valid_o`` (first-word fall-through), and one
  word per cycle passes. The read pointer counts the reads issued: a word leaves the storage,
  and its place is offered back to the write side, when it is read into the stage. The storage
  address and enable come from registers and one pointer compare (``rd_ready_i`` reaches only
  the stage's valid flags), and the skid register's load enable from the same. Full
  is a registered flag from the synchronized read pointer. Latency of the first word:
  ``SYNC_STAGES`` + 1 to ``SYNC_STAGES`` + 2 read cycles (the storage read takes the cycle of
  the registered empty flag it replaces). Capacity: ``DEPTH`` words in storage plus up to two
  in the stage. Throughput: one word per cycle on each side. Reset: both sides must be reset
  together (from one source through two ``dnb_reset_sync``); during a reset on either side the
  FIFO is empty (the stage is flushed) and refuses writes, and no word written before the reset
  appears after it.

  Depth. A writer at full rate keeps going only while the storage holds the words written
  during one pointer round trip: the write pointer's register, ``SYNC_STAGES`` read cycles of
  synchronizer, the storage read, then the read pointer's register, ``SYNC_STAGES`` write cycles
  back and the full flag's register, about ``2 * SYNC_STAGES + 4`` = 8 cycles at equal clocks,
  plus one cycle of phase on each crossing, 10 cycles. The protocol crossings run between two
  500 MHz clocks, so 10 words must fit; ``DEPTH`` is the power of two above it, 16 (the
  common cell test measures one word per cycle at depth 16 and less at depth 8). The sideband
  crossings carry a message per several hundred cycles and use depth 4.

``dnb_sync_fifo`` -- synchronous FIFO
  Parameters: ``WIDTH``; ``DEPTH`` (>= 1; any value, not only powers of two);
  ``FALL_THROUGH`` (0 or 1: with 1, a word written into an empty FIFO appears on the output in the
  same cycle).
  Ports: ``clk_i``, ``rst_ni``, ``flush_i`` (empties the FIFO, synchronous);
  ``in_valid_i``, ``in_ready_o``, ``in_data_i``; ``out_valid_o``, ``out_ready_i``, ``out_data_o``;
  ``count_o`` (``$clog2(DEPTH+1)`` bits). Full throughput: a write and a read can happen in the
  same cycle, also when full (with ``FALL_THROUGH``=0 a full FIFO accepts a write in the cycle it
  is read only if ``in_ready_o`` says so: ``in_ready_o`` = not full, registered-path only).
  Storage: a flop array (one ``dnb_tech_reg_en`` per word, loaded when the word is written),
  or where the storage rule above puts the array in macros (the RX
  bridge's AW queue at Baseband-DFE, 64 x 83; the TX bridge's descriptor FIFOs), a
  ``dnb_tech_ram_2p`` with a two-word fall-through stage read ahead of demand and a direct
  register: a word written while the RAM holds nothing goes straight to the stage (a RAM
  read in flight lands before it), any other word goes to the RAM. Latency, throughput,
  ``count_o`` and ``in_ready_o`` are the flop array's; the test runs a 64 x 80 FIFO this way.

``dnb_skid_buffer`` -- two-entry spill register that cuts both valid and ready paths
  Parameters: ``WIDTH``.
  Ports: ``clk_i``, ``rst_ni``, ``in_valid_i``, ``in_ready_o``, ``in_data_i``, ``out_valid_o``,
  ``out_ready_i``, ``out_data_o``. ``in_ready_o`` and ``out_valid_o``/``out_data_o`` come from
  flops. One cycle latency, full throughput. The two data registers are ``dnb_tech_reg_en``.

``dnb_reg_slice`` -- one-entry register slice that registers valid and data, not ready
  Parameters: ``WIDTH``.
  Ports: as ``dnb_skid_buffer``. ``out_valid_o``/``out_data_o`` come from flops (the data in
  ``dnb_tech_reg_en``); ``in_ready_o`` is ``!out_valid_o || out_ready_i``, one gate from the
  output's ready. One cycle latency, full throughput. For a channel whose ready path is short
  on both sides (the protocol section names its users: the RX bridge's AR, W and stream
  outputs, the TX bridge's W stage and its R and stream inputs); half the registers of a skid
  buffer.

``dnb_wrr_arbiter`` -- weighted round-robin arbiter
  Parameters: ``N`` (requesters, >= 2); ``WEIGHT_BITS`` (>= 1).
  Ports: ``clk_i``, ``rst_ni``; ``req_i`` [N]; ``weight_i`` [N][WEIGHT_BITS] (weight w gives a
  requester w+1 grants per round); ``advance_i`` (the current grant was used: update state);
  ``grant_o`` [N] one-hot or zero; ``grant_idx_o``.
  Behaviour: each requester has a grant budget reloaded to ``weight+1`` at the start of a round.
  The grant goes to the first requester, in round-robin order from the last one granted, that
  requests and has budget left; when no requester that requests has budget, all budgets reload
  (a new round) in the same cycle's decision. ``grant_o`` is combinational from ``req_i`` and the
  state; the state changes only on ``advance_i``. Over a long run with all requesters busy, the
  share of requester i is (w_i+1)/sum(w_j+1). A requester i that keeps requesting waits at most
  sum over j != i of (w_j+1), plus N-1, grants: if its budget is spent, the others can use at most
  their whole budgets before the round reloads, and then at most N-1 others come before it in
  round-robin order.

``dnb_credit_counter`` -- credit pool counter
  Parameters: ``POOL`` (>= 1, the number of credits), ``COUNT_BITS`` (>= ``$clog2(POOL+1)``),
  ``TAKE_BITS`` (width of an amount taken in one cycle), ``RETURN_BITS`` (width of an amount
  returned in one cycle).
  Ports: ``clk_i``, ``rst_ni``; ``clear_i`` (synchronous: the count returns to ``POOL``, used
  when the link goes down and the partner's buffers are empty again); ``take_i``
  (``TAKE_BITS``, credits consumed this cycle, may be 0); ``give_i`` (``RETURN_BITS``, credits
  returned this cycle, may be 0); ``avail_o`` (credits held, ``COUNT_BITS``); ``full_o`` (all
  credits home). Reset to ``POOL``. Next count = count - take + give in the same cycle.
  Invariants (asserted): ``take_i`` never exceeds ``avail_o``; the count never exceeds ``POOL``
  (a return above the pool is a protocol error); the count never goes below zero.

``dnb_replica_reg`` -- registered copies of a quasi-static control
  Parameters: ``WIDTH`` (>= 1), ``COPIES`` (>= 1), ``RESET_VAL``.
  Ports: ``clk_i``, ``rst_ni``; ``d_i`` [WIDTH]; ``q_o`` [COPIES][WIDTH].
  Behaviour: every copy takes ``d_i`` at each rising edge (reset: ``RESET_VAL``), so each is
  ``d_i`` one cycle late. For a control that changes only while its loads are idle (the
  trained flit format, width, upper halves and module fold): a unit takes such a control
  through this cell and gives each group of loads its own copy (its control logic, its
  flit-wide selects), so that no one net fans out to a whole flit and to control paths at
  once. Each copy is a process of its own with the ``keep`` attribute: synthesis would
  otherwise merge the equal flops back into one. The users state why the cycle of lag is
  never seen, and their checkers assert it (adapter and logical PHY sections).
  Invariants (asserted): every copy equals ``d_i`` of the cycle before, out of reset.

Verification
------------

The common cells are tested from this section alone (``dv/tests/common_*``): the asynchronous
FIFO between unrelated clocks with random backpressure on both sides and resets under traffic
(every word read in order, none lost or duplicated, nothing from before a reset after it); the
synchronous FIFO against a queue model for small depths and for RAM storage; the skid buffer with
random valid and ready; the credit counter against a model with random take and give, never
below zero or above its pool; the weighted round-robin arbiter's share measured over many grants
against (w+1)/sum(w+1) and its worst-case wait; the RAM wrappers against an array model with
random reads and writes; the pulse and handshake synchronizers between unrelated clocks.
``dnb_replica_reg`` has no test of its own: its checker runs in every test of the adapter, the
logical PHY and the top level, where its users instantiate it.
