Test plan
=========

Every test is a folder of ``dv/tests`` run by ``make test`` with assertions on, from a random
initial state (Verilator ``--x-assign unique --x-initial unique``, ``+verilator+rand+reset+2``)
on fixed seeds; each has a cycle watchdog and passes only with at least one check done and no
check failed. Expected values come from reference models written from this specification: the
bit-serial CRC model, the retry scoreboard, the lane and pattern models of the device models,
and the transaction-level model of the block (``dv/env``).

Environment
-----------

``dv/env`` holds the class-based environment of the top-level tests: AXI4 and AXI4-Stream
agents (driver, monitor, random sequences with backpressure and valid/ready gaps), the AXI4
protocol checker bound to every AXI port, the FDI checker, the transaction-level reference model
of the block (what each die's ports must show, given what the other die's ports were given), the
end-to-end scoreboard fed by the monitors, and covergroups. ``dv/models`` holds the front-end
and channel device models (per-lane delay and skew in words, bit errors at a set rate, stuck
lanes, crossed lanes, reversed wiring, forwarded-clock lock and PLL relock delay after a rate
change, sideband link delay), each set by the test. The top-level bench turns its assertions
on from reset: once the reset request, low from time 0, has been low for three rising edges of
each of the four clocks (the two stages of the reset synchronizers plus one), every
synchronized reset holds; before that the design, its reset synchronizers included, holds its
random power-up state.

Features and invariants to tests
--------------------------------

Test folders of ``dv/tests``; ``name/run`` is one named run of a folder (its ``RUNS``). The
top-level tests are classes of ``dv/env``, one per file (``dnb_e2e_<name>_test``), selected with
``+test=<name>``; they share the bench ``tb_top_e2e`` and one build per folder:
``top_e2e_bb`` (Baseband-DFE: traffic, link drops with 64 writes and 64 reads outstanding,
``perf``), ``top_e2e_rf`` (RF-control: traffic on three seeds, AXI clock at 500, 487 and
250 MHz), ``top_regs_rf`` (registers, interrupts, counters, remote access, PM),
``top_faults_rf`` (faults of the device models), ``top_faults_bb`` (Baseband-DFE: skew, clock
repair, the SEQ error, register settings of the packer, a Raw retrain with streams),
``top_axi_rf`` and ``top_axi_bb`` (SoC behaviours AXI4 permits, exclusive pairs, partial-flit
starvation), ``top_retry_rf`` (RF-control: retry engine, Raw L1 exit and flit counter, with
single flits corrupted on a die's RDI receive side by the bench's corrupter, exits from a
retrain or L1 into an IDLE-filled stream, receive words lost in ACTIVE),
``top_campaign_rf`` and ``top_campaign_bb`` (the fault campaign below), ``top_perf_rf``
(target 10 at RF-control), and ``top_phy_rf`` and ``top_phy_bb`` (the logical PHY's spare
lanes after a training from RESET, link health on PM entry); these share the builds of
``top_e2e_rf`` and ``top_e2e_bb``. Unless a run says otherwise the AXI clock runs
at 487 MHz in ``top_regs_rf`` and ``top_faults_rf``, with APB (97 MHz) and sideband (103 MHz)
clocks unrelated to it and to the 500 MHz link clock. A run marked known issue in its
``test.cfg`` fails as listed there (``KNOWN_FAIL``) and is reported XFAIL; any other failure of
it, and a pass, fail ``make test``.

=================================================  ========================================
Feature or invariant                               Tests
=================================================  ========================================
Common cells (FIFOs, synchronizers, arbiter,       ``common_*``
credit counter, RAM wrappers)
CRC generator and checker, error detection         ``adapter_crc``
guarantees
No flit lost, duplicated or reordered across a     ``adapter_retry``,
replay; nak during replay; corrupted flit with an  ``adapter_loopback_bbdfe``,
ack; buffer full; sequence wrap; replay timer;     ``adapter_loopback_rfctl``
escalation
The retry buffer never overwrites an               ``adapter_retry`` (assertion in
unacknowledged flit                                ``dnb_retry_tx_chk``)
Packing in Raw, 68B and 256B, PDS, one 256-byte    ``adapter_loopback_bbdfe``,
flit per cycle with no bubble                      ``adapter_loopback_rfctl``
Training to ACTIVE at full width, both             ``phy_pair_bbdfe``, ``phy_pair_rfctl``,
configurations, lane-accurate data                 ``top_e2e_*``
Lane skew up to ``DESKEW_DEPTH - 3`` words (one    ``top_faults_rf/skew`` (5 words),
below the tolerated skew) on every lane, both      ``top_faults_bb/skew`` (13 words)
directions, no lane mapped out
One data lane beyond the tolerated skew (one,      ``top_faults_rf/skew_over`` (one word),
two or four words), the other lanes up to it       ``top_faults_rf/skew_over2``,
(``DESKEW_DEPTH - 2`` words): that lane mapped     ``top_faults_rf/skew_over4``,
out at the alignment deadline and repaired by a    ``top_faults_bb/skew_over``,
spare, the others kept, training completes at      ``top_faults_bb/skew_over2``
full width and the top rate, LANE_FAIL shows
that lane alone, traffic intact
Clock repair at the top: one module's forwarded    ``top_faults_rf/clk_repair``,
clock lost for good, on the active link (link      ``top_faults_rf/clk_repair_reset``,
health retrains, MT_SPEEDIDLE repairs it) or       ``top_faults_bb/clk_repair`` (each die's
before training (MB_REPAIRCLK): the module's       ``fe_rx_clk_trk_o`` drives the channel
clock taken from its track lane, back in ACTIVE    model; ``MEASURED top_clk_repair``)
within 4,000 cycles with the link kept up, no
TRAINERROR, no lane failed, traffic intact
Packer settings other than the reset values under  ``top_e2e_rf/knobs``,
mixed traffic: ``CTRL.IDLE_FILL`` (idle flits      ``top_faults_bb/knobs``
fill a quiet link to 90% of the lanes, below half
without it), arbiter weights, non-zero
``PARTIAL_FLIT_TIMEOUT``, read back, traffic
intact
Bit errors both ways (one per 150 cycles per       ``top_faults_rf/biterr`` (counted by the
direction): nak during replay, corrupted flit      retry monitor ``dnb_e2e_retry_mon`` from
that carried an ack, nothing lost                  the RDI flit logs; each count must be
                                                   above zero)
Stuck and crossed lanes repaired by spares; a      ``top_faults_rf/lanes``,
lane dying in ACTIVE repaired by a retrain;        ``top_faults_rf/dead_lane``,
reversed wiring; a lane failing right after        ``top_faults_rf/reversal``,
reversal detect; half width, rate 0, Raw format    ``top_faults_rf/degrade`` (``FMT_MASK``
(read back in ``STATUS``)                          with the Raw bit only)
Mixed pairs train to the lower rate and width      ``phy_pair_*/mixed``, ``ltsm_*``
Sideband message ahead of the partner's state      ``ltsm_*/early``, ``phy_pair_*_faults``
                                                   (``early``, ``recover``),
                                                   ``top_faults_rf/relock`` (from the
                                                   sideband link model's packet records)
Rate change waits for PLL relock; rate step-down   ``ltsm_*/speed``, the die monitor of
at the top                                         ``phy_pair_*``, ``top_faults_rf/relock``
                                                   (each die's own PLL lock; after reset
                                                   and in a step-down that bit errors at
                                                   the trained rate force)
Lane failing right after reversal detect; lane     ``ltsm_*/lanefail``,
repair; retrain returns within 4,000 cycles        ``phy_pair_*/lanefail``,
                                                   ``phy_pair_*/retrain``
MT_LINKSPEED failure at the lowest rate; L1 left   ``ltsm_rfctl/speed_fail``,
by the partner's RETRAIN and by reset; L2 held     ``ltsm_rfctl/pm``, ``ltsm_rfctl/pm_l2``,
past the substate timeout, left to a new           ``ltsm_rfctl/pm_refuse``              
bring-up; an L1 exchange the partner refuses
A valid lane failing during the deskew search:     ``phy_pair_rfctl_hard/vlddeskew``
training fails from MT_DESKEW, the next one
repairs the valid lane onto the last spare
AXI4 reads and writes, IDs, INCR/WRAP, narrow and  ``prot_loopback``, ``prot_loopback_rfctl``,
sparse strobes; same-ID order; one response each   ``top_e2e_*/writes``, ``top_e2e_*/mixed``
Stream beats by TDEST with TLAST, TKEEP, TUSER     ``prot_loopback``, ``top_e2e_*/mixed``
Reset under traffic                                ``top_e2e_*/reset``
64 outstanding writes at link loss get one SLVERR  ``prot_link_loss``, ``top_e2e_*/linkloss``
each; a real drop (channel cut, partner reset)     (L2), ``top_e2e_bb/cut``,
with 64 writes and 64 reads of 4 beats             ``top_e2e_bb/partner_reset``,
outstanding while the partner's SoC takes no       ``top_faults_rf/cut``,
request (Baseband-DFE: known issue, the path       ``top_faults_rf/partner_reset`` (8 and 8)
holds the W beats of only 24 such writes)
The same drop with every request taken by the      ``top_e2e_bb/cut_held``,
partner's SoC, which holds the responses: all      ``top_e2e_bb/partner_reset_held`` (64 and
tracked at die A (its OUTSTANDING register shows   64), ``top_faults_rf/cut_held``,
them) and still held at the drop, one SLVERR       ``top_faults_rf/partner_reset_held``
each, the held answers given after the link is     (8 and 8)
back never reach die A, traffic after
Raw retrain under AXI traffic: link_up falls on    ``top_e2e_rf/raw_retrain`` (three seeds)
both dies, every request answered once (SLVERR
if the drop lost it), LINK_DOWN and AXI_LINKLOSS
raised, the link back in Raw, traffic resumes
The same with stream packets both ways in flight   ``top_e2e_rf/raw_retrain_str``,
at the drop: stream beats lost only inside the     ``top_faults_bb/raw_retrain_str``
loss window, in order, nothing duplicated (the
fault campaign's reference model)
FDI-to-FDI latency of a stream beat on a link      ``top_e2e_bb/repair_latency`` (the 14
repaired by a retrain (a stuck lane onto a         cycles are stated for Baseband-DFE),
spare: LANE_FAIL shows that lane only, full width  ``top_e2e_rf/repair_latency`` (three
and the same rate), against the 14 cycles of the   seeds; the smallest latency compared,
performance section and the unrepaired latency;    as a beat meeting a periodic credit
the retrain back to ACTIVE within 4,000 cycles     CTRL flit waits a flit longer)
A full request queue does not block the response   ``prot_rsp_pool``
that drains it (separate credit pools)
No credit counter negative or above its pool       assertions in ``dnb_prot_tx_gate_chk`` and
                                                   ``dnb_credit_counter_chk``, all tests
PM entry only with the retry buffer empty; PM      ``top_regs_rf/pm`` (L1 and L2 requested
request with flits unacknowledged; L1 and L2       with flits unacknowledged, the wait
entry, exit, traffic after, status in registers    measured; exit; traffic after),
                                                   ``top_regs_rf/pm_busy`` (both dies ask
                                                   under traffic; unacknowledged flits
                                                   counted by the retry monitor), assertion
                                                   ``a_pm_entry_empty`` of ``dnb_lsm_chk``
                                                   (from the design's retry buffer state)
Register map: reset values, read-write,            ``regs_map`` (register block, both
read-only, write-only, ``PSLVERR`` on unmapped     configurations, against the IP-XACT
offsets and partial writes                         descriptions), ``top_regs_rf/regs`` (both
                                                   dies at the top)
Interrupts raised by injected errors, ``irq``,     ``top_regs_rf/irq`` (LINK_UP, CRC,
W1C; first-error capture; late duplicate           SB_PACKET, SB_TIMEOUT, RR_DONE, PROTO by
training responses dropped silently                a TKEEP hole, PM_NAK by a lost PM request
                                                   and by an ``LM_PM_NAK`` the sideband
                                                   model delivers, PHY_LINK, REPLAY_ESC,
                                                   SB_STALE by old training messages the
                                                   sideband model replays in ACTIVE (none
                                                   from the late duplicates of a stalled
                                                   sideband), LINK_DOWN_ERR, AXI_LINKLOSS
                                                   and LINK_DOWN by a partner reset,
                                                   TRAIN_TIMEOUT, PARAM_MISMATCH; ERR_FIRST),
                                                   ``top_regs_rf/irq_train_fail``
                                                   (TRAIN_FAIL),
                                                   ``top_faults_rf/cut``,
                                                   ``top_faults_rf/dead_lane``,
                                                   ``top_faults_bb/seq`` (SEQ: DATA flits
                                                   rewritten at die B's RDI with a wrong
                                                   ``seq`` field and a CRC that matches,
                                                   computed from the formats section; code 2
                                                   in ERR_FIRST, CNT_SEQ_ERR, one replay
                                                   each). Not raised at the top: a
                                                   PROTO from a flit or message the RX side
                                                   cannot take (only a faulty partner sends
                                                   one; ``adapter_retry_reject``), and a
                                                   PM_NAK sent by a partner's LSM (none
                                                   sends one)
Counters count what was injected (CRC errors,      ``top_regs_rf/counters`` (flits against
replays, retrains, bad sideband packets) and the   the flit monitors on both dies' RDI, on a
flits sent and received good exactly (also the     quiet link and after traffic),
periodic CTRL flits of a quiet link); per-lane     ``top_regs_rf/retrain_count`` and
error counters of every lane: zero on clean        ``top_regs_rf/lane_counters``
lanes, the lane with training errors, valid
framing errors in ACTIVE per module
Reset of one die's AXI clock domain alone under    ``top_domain_reset_rf`` (known issue
traffic: the partner's requests answered once,     until the design takes the link down on
no response for a request from before the reset,   a one-domain reset)
both links back, fresh traffic, credits and tags
in step
A reset of die A's AXI domain alone (``arst_ni``,  ``top_axi_rf/axi_reset_aw``,
20 AXI cycles) with a port backed up and its       ``top_axi_rf/axi_reset_stream``,
valid dropped in the cycle the reset asserts, as   ``top_axi_rf/axi_reset_r``
AMBA AXI4 allows: AWVALID under a held AWREADY,
TVALID under a held TREADY, the manager port's
RVALID under a held RREADY. No assertion fires,
both links return, die B's requests answered
once, none of die A's old ones, fresh traffic
checked, credits and tags in step
Die A's SoC offers a write (AW and its W beat),    ``top_axi_rf/axi_reset_early``,
a read and a stream beat from the first AXI edge   ``top_axi_rf/axi_reset_early_487``
after its ``arst_ni`` rises, as AMBA AXI4
allows: each taken, the write and the read each
answered exactly once, SLVERR while the link is
down; both links return, fresh traffic checked,
credits and tags in step
``OUTSTANDING`` writes and ``OUTSTANDING`` reads,  ``top_axi_rf/outstanding``,
every request with an ID of its own, the           ``top_axi_bb/outstanding``
partner's SoC holding every response: all of
them reach the partner's manager port (AW and AR
handshakes counted there) and ``OUTSTANDING``
shows them; then each answered once
The driver's calls (``sw/dnb_drv.c`` through       ``sw_drv``
DPI-C, against a register model scripting
``STATUS`` read by read): ``dnb_pm_enter`` 0 for
an L1 or L2 entry, -1 when refused;
``dnb_pm_exit`` returns only after the exit, -1
when it does not happen; ``dnb_wait_link_up``
after ``dnb_retrain`` only after the retrain
(``LINK_UP`` stays set in L1 and in a CRC-format
retrain); ``dnb_bring_up``
Remote register access while training and under    ``top_regs_rf/remote`` (reads against the
traffic; refused writes; RR_CMD while busy;        description's reset values and the
timeouts of send and wait                          partner's own reads), ``regs_map`` (send
                                                   timeout)
Register edge cases: a remote offset past the      ``regs_edges``
map and remote writes to RR_STATUS and RR_RDATA
answer with the error bit; SB_TMO lowered below
the cycles waited ends the access; an error in
the cycle of ERR_CLR is captured, an event in
the cycle of CNT_CLR counted
An APB access across a reset of the link domain    ``regs_map`` (directed phases)
alone or of the APB domain alone ends once, with
PSLVERR where the reset lost it, never hangs
RAM read data not held by the macro: with the      ``top_xram_rf`` (``mixed``, ``writes``)
RAM models driving X when not read, the wrappers'
read-hold registers on, traffic through two dies
checked by the reference model
Sequence numbers in the CRC: deleted, repeated,    ``adapter_retry_seq``, ``adapter_retry``
reordered and corrupted flits in both CRC
formats recover with no loss or duplication
A single bit flipped in the first header of a      ``adapter_hdr_flip_bbdfe``,
chunk, every bit in turn, both CRC formats: no     ``adapter_hdr_flip_rfctl``
loss, credits within the pools; PDS framing
Retry frozen outside ACTIVE: a retrain longer      ``adapter_retrain_bbdfe``,
than three replay timeouts gives one replay and    ``adapter_retrain_rfctl``
no escalation; Raw retrain takes link_up down
Credit return past a full retry buffer; a lost     ``adapter_credit_bbdfe``,
credit flit repaired; dies with different pools    ``adapter_credit_rfctl``,
                                                   ``adapter_credit_pools``
A DATA flit for a destination not enabled is       ``adapter_retry_reject``
rejected before it is acknowledged
Parameter exchange: different trained rates or a   ``adapter_param_mismatch``
pool out of range fail with ERR_PARAM_MISMATCH
A retrain during PM entry aborts the entry         ``adapter_pm_retrain``
Bounds against hangs (adapter section), both       ``adapter_hang_bbdfe``,
configurations: a lone REQ or RSP item beside a    ``adapter_hang_rfctl`` (``starve_req``,
saturated stream leaves the packer within the      ``starve_rsp``)
partial-flit bound
After a retrain with only duplicates held and      ``adapter_hang_bbdfe/retrain_acks``,
their acks lost, both retry buffers empty within   ``adapter_hang_rfctl/retrain_acks``
the bound after a retrain (256B and 68B)
A PM drain whose acks never come gives up with     ``adapter_hang_*/pm_drain``,
ERR_PM_NAK within TRAIN_TIMEOUT, and within half   ``adapter_hang_*/pm_drain_partner``
of it with LM_PM_NAK when the partner waits
L1 and L2 asked in one cycle, in adjacent cycles   ``adapter_hang_*/pm_l1l2_same``,
and one cycle after the partner's LM_PM_REQ: L2    ``adapter_hang_*/pm_l1l2_next``,
wins on both dies, nothing lost, full bring-up     ``adapter_hang_*/pm_l2_after_req``,
after PM exit; L2 asked after the die's own        ``adapter_hang_*/pm_l2_after_ack``,
LM_PM_ACK: refused with ERR_PM_NAK, both in L1;    ``adapter_hang_*/pm_sweep``
at every offset up to L1 one of the two
A CTRL flit with stack ID 1 or a reserved slot     ``adapter_hang_*/ctrl_stack``,
type keeps its acks and credits (256B and 68B)     ``adapter_hang_*/ctrl_rsvd``
The partner's LM_ACTIVE_RSP 400 cycles late: no    ``adapter_hang_rfctl/rsp_late``
FDI item, RDI chunk or FLIT_TX event before it;
FLIT_TX from reset equals the flits sent on the
RDI
PM entries asked by one die alone: the asking die  ``adapter_hang_rfctl/pm_alone``
sends no LM_PM_ACK; every LM_PM_ACK or LM_PM_NAK
answers a received LM_PM_REQ
CTRL.PM_DENY: the partner's request answered       ``adapter_hang_rfctl/pm_deny``
LM_PM_NAK at once (no drain), the requester gives
up with ERR_PM_NAK and its FDI opens again; a
local request refused with ERR_PM_NAK
A lost LM_PM_ACK: the responder's L1 request step  ``adapter_hang_rfctl/pm_ack_lost``
ends at TRAIN_TIMEOUT/2 with ERR_PM_NAK and a
retrain, both dies back in ACTIVE, link kept
An L2 (or L1) request in L1: refused with          ``adapter_hang_rfctl/pm_l2_in_l1``
ERR_PM_NAK (covered), both stay in L1; L2 from
ACTIVE works
Hard lane faults (whole lane stuck, dead spare,    ``phy_pair_rfctl_hard``,
dead lane in the idle half), forwarded clock       ``phy_pair_bbdfe_hard``,
lost or repaired onto the track lane, failed       ``phy_pair_rfctl_repair``,
valid lane, lost and corrupted training            ``phy_pair_4x16``
messages, partner restart, RDI latency on a
repaired link; 4 x 16 lanes
Receive deskew alone: skews up to DESKEW_DEPTH-3   ``phy_deskew_rfctl`` (``skew``,
words align in lock-step, a lane DESKEW_DEPTH      ``restart_early``, ``restart_late``)
words late is mapped out; a search restarted
before or after its deadline aligns from the new
markers
Lost, corrupted or repeated training message:      ``phy_pair_rfctl_sbsweep``,
each request and response of either die once,      ``phy_pair_bbdfe_sbsweep`` (fewer
in each substate SBINIT .. LINKINIT and            points); ``MEASURED`` extra cycles;
MT_REPAIR; ACTIVE with no TRAINERROR within the    ``phy_pair_rfctl_sbsweep/short``
resend period plus one exchange of the             (resend period 256)
fault-free training, at the resend period's reset
value and at 256; each die's ERR_SB_PACKET events
and CNT_SB_ERR increments equal to the packets
the bench corrupted towards it
Training request repeat at the TRAIN_RESEND        ``ltsm_rfctl/resend``, ``resend_short``,
period: every repeat of a request the partner      ``resend_off``,
does not answer exactly RESEND_PERIOD + 2 cycles   ``ltsm_bbdfe/resend_short``
after the last, at the reset value (1,024) and at
200; none at 0; the substate timeout after them
Partner restart in each state SBINIT .. ACTIVE     ``phy_pair_rfctl_sbrestart``,
(either die restarts): both back in ACTIVE         ``phy_pair_bbdfe_sbsweep/restart``
within one training plus the resend period and
an exchange
Link-domain reset alone of 3 link cycles (shorter  ``phy_pair_rfctl_sblinkreset``
than a sideband cycle) of either die in SBINIT,
MB_PARAM, MB_CAL, MT_DATATRAIN, LINKINIT and
ACTIVE: the sideband controller restarts on both
clocks, both back in ACTIVE within the restart
bound
Training receive queue overflowed by a burst of    ``phy_pair_rfctl_sbqueue``
held requests in MB_CAL and in MT_DATATRAIN (with  (``mbcal``, ``mtdatatrain``)
corrupted packets between them): each drop and
bad packet counted (ERR_SB_PACKET, CNT_SB_ERR)
exactly against the bench's count, queue
handshake kept, training completes
Rate step with the partner entering                ``phy_pair_rfctl_sbrate``
MT_SPEEDIDLE late (its MT_LINKSPEED response
held): no clock repair on healthy forwarded
clocks
Dies of different MAX_RATE or module count train   ``phy_mixed_rate``, ``phy_mixed_modules``
to the lower rate on the modules both have, with
byte-stream data checks and every lane's LANE_ERR
0 after the traffic (narrow mode's per-byte valid
framing: legal byte pairs are not counted); such
a pair that cannot
link (no usable width, no locked clock on the
link modules) fails with ``ERR_TRAIN_FAIL`` first
Device model of different word widths              ``phy_fe_convert``, ``phy_fe_convert32``
                                                   (32-bit words against 8, 16 and 32)
16 GT/s with 32-bit lane words, one 16-lane        ``phy_pair_r3``
module: training to ACTIVE at rate 3 with skew
and data both ways; stuck, dead and crossed
lanes, reversed wiring with a lane failing after
reversal detect, lost and dead forwarded clocks,
a dead valid lane, a retrain that repairs a
lane, RDI latency; a rate step down from 16 GT/s
by bit errors (``ratestep``); rate caps 2, 1 and
0 with the PLL relock (``mixed``, ``cap1``,
``cap0``; the slot cadence is not asserted)
32-bit dies against 16-bit and 8-bit dies train    ``phy_mixed_r3_16``, ``phy_mixed_r3_8``
to the lower rate (full and half width, a
repairing retrain, byte-stream data checks); a
pair without usable width fails
Rate ladder from index 3 at the LTSM alone (one    ``ltsm_r3`` (``speed``, ``speed_fail``)
step down with relock; every rate 3 to 0, then
TRAINERROR)
Parameter checks of 16 GT/s: MAX_RATE 3 accepted   ``phy_cfg_rate``
where the RDI fits the flit datapath, rejected
otherwise, word width tied to the rate
Exclusive pairs through two dies against an        ``prot_exclusive`` (``directed``)
exclusive monitor (EXOKAY, OKAY after a
competing write)
Exclusive fallback: with both pins held by         ``prot_exclusive`` (``fallback``)
exclusive reads whose responses the partner's
subordinate holds, a third ID's exclusive read
reaches the partner as an ordinary read (ARLOCK
0) more than ``EXCL_WAIT`` cycles after its AR
and within ``EXCL_WAIT`` plus twice the measured
forward latency, answered OKAY while the pins
stay busy; the pinned pairs then EXOKAY, the read
behind it answered
BREADY held low under single-beat writes;          ``prot_bready_hold``, ``prot_stale_rsp``
reads answered after the link came back
A stream packet cut by a link loss closed by an    ``prot_stream_loss``
abort beat; link loss under random traffic;        ``prot_link_loss_mixed``,
reset of the AXI domain alone (known issues)       ``prot_domain_reset``
FDI items with lead header slots: AW with its      ``prot_lead_items``,
burst's first W beat, WS slots leading their       ``prot_lead_items_rfctl`` (``random``;
beat, R and SH headers leading their first beat;   ``lead_shapes``: known issue), lead-slot
WS slots in full, narrow and unaligned INCR, WRAP  assertions of ``dnb_fdi_chk``
and FIXED bursts against strobes the bench
implies itself; narrow beats on their implied
strobe; AR between W beats; R groups of 1 to 8
beats; a new TDEST every beat; slots and credits
per item (``BEAT_SLOTS`` + lead count) within the
pools and all returned
SoC ready dependencies AXI4 allows: RREADY         ``top_axi_rf``, ``top_axi_bb``
waiting for a BVALID, BREADY for an RVALID (die    (``r_after_b``, ``b_after_r``,
A's manager), ARREADY for the last W beat of a     ``ar_after_w``; known issue:
write whose AW was taken (die B's subordinate),    ``top_axi_bb/b_after_r`` does not reach
under mixed reads and writes: every request        its dependency on seed 1)
answered once with its data, within a cycle bound
Exclusive pairs of three IDs over the two pinned   ``top_axi_rf/excl``, ``top_axi_bb/excl``
tags beside a fourth ID's ordinary reads: EXOKAY
reads, EXOKAY or OKAY writes, the partner's
memory as each outcome says, at least one pair
succeeding, everything answered
SoC behaviours AXI4 permits, both ways: each       ``top_axi_rf/soc``,
die's manager-port SoC answers SLVERR and          ``top_axi_rf/soc_dense``,
DECERR in address windows chosen per run (a        ``top_axi_bb/soc``
read across a window's edge mixes OKAY and
error beats), interleaves R beats of different
IDs and delays responses so that other IDs'
overtake them; the subordinate-port SoC mixes
FIXED bursts (aligned and unaligned) and
exclusive pairs into random traffic. Every
response code at both dies as the reference
model predicts from the windows and its model
of the exclusive monitors, every request
answered once, same-ID order, each behaviour
seen at least once
A lone AR and a lone B behind saturated stream     ``top_axi_rf/starve``,
traffic of the same direction with                 ``top_axi_bb/starve``
``PARTIAL_FLIT_TIMEOUT`` 8: AXI-to-AXI latency
within the timeout, one flit and the AXI-to-AXI
latency of the performance section, on an idle
link and under the stream
A corrupted DATA flit and the corrupted replay     ``top_retry_rf/retrain_bound``,
start that answers its nak, then CMD.RETRAIN on    ``top_retry_rf/retrain_esc`` (flits
die A with die B in its error state and the dies   corrupted on die B's RDI receive side by
leaving the retrain apart: both retry buffers      the bench's corrupter)
empty within the bound after a retrain (t0 + 2 x
(3 + 13) + (RETRY_DEPTH + 4) x 4.25 +
ACK_TIMEOUT), the writes delivered, at most one
retrain; REPLAY_MAX 1 on die A and one corrupted
DATA flit: the writes delivered and at most one
retrain per die in 20,000 cycles
REPLAY_TIMEOUT 0 and REPLAY_MAX 4, a corrupted     ``top_retry_rf/lost_start``,
DATA flit and its corrupted replay start: the      ``top_retry_rf/short_timer``
four writes delivered within 40,000 cycles and
both retry buffers empty; REPLAY_TIMEOUT 20 to 40
and REPLAY_MAX 1 or 2 per die on a clean channel:
30 random writes and 30 reads per die all
answered as the reference model predicts within
150,000 cycles
Raw format only on both dies, L1 entered by        ``top_retry_rf/raw_l1`` (four rounds)
either die and left by either, requests queued in
L1: every request delivered as sent and answered
once (reference model), nothing invented, no
SLVERR, link_up kept, Raw kept
CNT_FLIT_RX counts good flits only: IDLE fill on   ``top_retry_rf/flit_rx_good``
die A, three IDLE flits corrupted: die B's
CNT_FLIT_RX equals the flits die A's RDI monitor
counted sent less the three, CNT_CRC_ERR 3
Asymmetric exit into a gapless stream: IDLE_FILL   ``top_retry_rf/idle_retrain1``,
and REPLAY_MAX 1 or 3 on both dies, an idle link   ``idle_retrain3`` (CMD.RETRAIN on die
after a few requests each way; CMD.RETRAIN, or     A), ``idle_l1_1``, ``idle_l1_3``
CMD.PM_L1 then CMD.PM_EXIT, the dies leaving       (CMD.PM_L1 on die A, CMD.PM_EXIT on die
LINKINIT apart: one LSM entry to LS_ACTIVE per     B; ``dnb_e2e_idle_exit_test``)
die, no LTSM entry to RETRAIN and CNT_RETRAIN
unchanged for 8,000 cycles after the return
(CNT_RETRAIN +1 for the retrain, +0 for the L1
exit), no ERR_REPLAY_ESC on either die, random
traffic after it answered once as the reference
model predicts
Receive words lost in ACTIVE: register reset       ``top_retry_rf/word_gap``
values, requests in flight both ways, no word of   (``dnb_e2e_word_gap_test``; the lane
the only module towards die A for 9 cycles: the    channel model's ``drop_cycles``)
channel lost 9 words, die B replays, no
ERR_REPLAY_ESC, no retrain for 8,000 cycles after
the traffic drained, every request answered once
as the reference model predicts
Spare lanes after a training from RESET that       ``top_phy_rf/spares_axi_reset``,
follows an aligned link without a reset of the     ``top_phy_rf/spares_partner_reset``,
die's own link domain (one die's AXI domain        ``top_phy_rf/spares_l2``,
reset alone, the survivor of a partner reset, an   ``top_phy_bb/spares_axi_reset``
L2 exit): no lane failed on the clean channel      (``dnb_e2e_spares_reset_test``;
(LANE_FAIL of every module of both dies), full     ``top_phy_bb``'s stuck-lane step: known
width; then one data lane per direction stuck at   issue)
ones under traffic: repaired on a spare at full
width, each LANE_FAIL showing its stuck lane
alone, traffic intact
Retrain to half width under traffic with no spare  ``top_faults_rf/half_retrain``,
left (every spare stuck at zeros, or ones, in      ``top_faults_rf/half_retrain_ones``
both channels before training; trained at full     (``dnb_e2e_half_retrain_test``)
width, LANE_FAIL the spares on both dies; then
one data lane per direction stuck at ones): both
dies back in ACTIVE within 200,000 cycles,
STATUS.HALF_WIDTH 1, each LANE_FAIL the spares
and its stuck lane, the traffic queued before the
fault and fresh traffic each drained within
100,000 cycles, nothing lost, duplicated or
reordered
An orderly L1 (L2) entry on an idle link, the      ``top_phy_rf/pm_l1``,
channel models forwarding a module's clock only    ``top_phy_rf/pm_l2``,
while its transmitter is on: after the L1 entry    ``top_phy_bb/pm_l1``
no error bit in INT_STATUS and ERR_FIRST not       (``dnb_e2e_pm_phy_link_test``)
valid on either die (L2: no PHY_LINK, no
ERR_PHY_LINK), STATUS in L1 (L2); exit by
CMD.PM_EXIT without PHY_LINK, traffic after
Throughput, latency and corrupted-flit cost, in    ``top_e2e_bb/perf`` (``make perf``)
steady-state windows
RF-control throughput at the top (target 10): 4    ``top_perf_rf/perf`` (known issue:
KB writes both ways through both dies' adapters    0.362), ``top_perf_rf/perf_ack5`` and
and logical PHYs, W beats per cycle per            ``perf_ack_tmo24`` (CTRL timers written
direction against 0.40, with the transmitter's     through APB; known issues: 0.386, 0.391);
DATA and CTRL flits, idle slots, retry-buffer-     ``prot_loopback_rfctl`` (bridges alone
full cycles and ack wait over the window           over a model of the link: 0.438)
No hang under any single fault or any legal AXI    ``top_campaign_rf`` (seeds 1 to 4),
behaviour: one random fault of the catalog per     ``top_campaign_bb`` (2 seeds); more
seed, at a random time under random traffic both   seeds for ``make regress``;
                                                   ``top_campaign_rf_seed20`` (known issue)
ways, random CTRL timers and SoC behaviour;
nothing lost or duplicated, one response per
request, the link back in ACTIVE and the traffic
drained within the bounds below (fault campaign)
=================================================  ========================================

Fault campaign
~~~~~~~~~~~~~~

``dnb_e2e_campaign_test`` (``+test=campaign``) runs one seed as: random SoC knobs of both dies;
reset and training (``t_train``, measured); ``TRAIN_TMO`` 20,000 (the test length of the link
training section's timers) and per die a random ``PARTIAL_FLIT_TIMEOUT`` of 1 to 255, a
``REPLAY_TIMEOUT`` of 256 to 65,535 and a ``CREDIT_TIMEOUT`` of 1 to 1,023 (log-uniform; the
register fields reach 65,535, but, by reasoning and not measured, a ``CREDIT_TIMEOUT`` far
above 1,000 would starve 68-byte flit traffic, whose only credit return is the timed CTRL
flit, so far that the run's traffic no longer fits the watchdog, and a ``REPLAY_TIMEOUT`` below
the ack round trip replays flits before their acks can come); a warm-up of ``V`` writes, ``V`` reads and ``V/4`` stream packets per
die (``+bursts=V``; time ``t_warm``); the fault phase with the same volume again, one fault
starting at a random time up to ``t_warm/2`` cycles into it; then ``V/2`` of each with every
loss rule off, which must be delivered intact.

Catalog (``dnb_e2e_fault``): a lane skew of 1 to ``DESKEW_DEPTH + 2`` words on one lane, bit
errors on one lane or a whole module (rate 1e-5 to 1e-2), a lane stuck at ones or dead (zeros),
one bit of a lane stuck, two data lanes crossed (these permanent), a forwarded-clock loss, a
valid lane stuck (permanent or transient), a PLL unlock, a PLL relock delay of 1,000 to 10,000
cycles met by a bring-up (a relock longer than ``TRAIN_TMO`` could never finish MB_CAL: link
training section, timers), a channel cut (every forwarded clock and the sideband both ways), a
reset of one die alone, and one sideband message of any class and opcode dropped, corrupted
(one bit of word 0), held back up to 3,000 sideband cycles or delivered twice. Transient faults
last 100 to 40,000 cycles (a die reset 100 to 5,000). A sideband fault comes with the operation
that sends its message: a retrain (``CMD.RETRAIN``), a bring-up (``CMD.PM_L2``, then
``CMD.PM_EXIT`` on both dies) or a remote register access; a quarter of the other faults start
in a training substate of such a retrain or bring-up. SoC behaviour (AXI permits all of it):
ready and valid rates, response delays of up to 64 cycles and reordering across IDs, R
interleaving, RREADY waiting for BVALID or BREADY for RVALID, ARREADY waiting for the write data,
and, during the fault phase, BREADY, RREADY, TREADY or every request ready of one die held low
for stretches of up to 5,000 cycles.

Checks: the reference model checks every delivery and response; a link drop (``link_up`` of
either die falls) opens a loss window that closes once both links are up again and every request
taken before that has been answered. Only a request taken while the window was open may get
SLVERR (protocol section, link loss), and only a stream beat sent while it was open, or a later
beat of a packet open at its close up to its TLAST, may be lost; a beat that arrives is the
oldest one expected, and abort beats are taken. Bounds, in link cycles:

* back in ACTIVE (LTSM, LSM and ``link_up`` of both dies) by ``t_end + R`` with
  ``R = 3 TRAIN_TMO + 3 t_train + 2 x 1,200 + 4 REPLAY_TIMEOUT + 2 relock + 6 hold``, where
  ``t_end`` is the end of the fault (its removal; for a permanent fault its start; for a sideband
  fault the end of its operation), 1,200 the cost of one lost training message at the resend
  period's reset value (link training section), ``relock`` the relock delay of the fault and ``hold`` the sideband hold in sideband
  cycles: a training that fails costs ``TRAIN_TMO`` in its substate and ``TRAIN_TMO`` in
  TRAINERROR, and a bring-up's PM entry may wait one drain of ``TRAIN_TMO``;
* every request answered and every stream beat delivered or lost by ``t_back + 2 t_warm +
  16 CREDIT_TIMEOUT + 4 REPLAY_TIMEOUT + 20,000``, where ``t_back`` is the last return to
  ACTIVE: the rest of the phase's traffic, a periodic credit resend (adapter section) and a
  timed replay;
* a sideband fault has hit its message.

The log prints the SoC knobs, the timers, the fault with its parameters and time (``FAULT at
cycle``) and ``MEASURED top_campaign <config> <fault> recovery_cycles <n> bound <b>
drain_cycles <n> bound <b>``.

``t_train`` is the fault-free training of the same run, the baseline of every training the
fault causes. Status: RF-control seed 3 found a hang (a partner reset during a retrain; the
link-loss drain served reads before writes, one request at a time, and the SoC's RREADY waited
for a BVALID), fixed in the tracker and the RX bridge (protocol section, drain order); with
the fix RF-control seeds 1 to 19 and 21 to 24 pass (5, 8, 15, 22 and 24 once the receive-pool
and tracker pin checkers start their models at the first reset; before that they stopped at
the first clock edges on the random power-up state), and seed 20 is the known-issue folder
``top_campaign_rf_seed20`` (README, known issues): a permanent valid-lane loss takes the link
out of ACTIVE only about 11,000 cycles after the fault (replays, a retrain that ends in
TRAINERROR, then a full training that repairs the valid lane and returns to ACTIVE), after the
test has taken the link as recovered, so its checks at the drain fail; the test does not wait
for a late drop.
Baseband-DFE seeds 1 and 2 passed on the design before that fix and have not been run with
it; RF-control seeds 25 to 40 and Baseband-DFE seeds 3 to 10 have not been run.

The scenario of seed 3 is also a directed test, ``dnb_e2e_retrain_reset_test``
(``+test=retrain_reset``): die A's SoC makes RREADY wait for BVALID (``+dep=rb``) or BREADY for
RVALID (``+dep=br``); it issues ``OUTSTANDING`` requests of one kind and then ``OUTSTANDING`` of
the other, all held by die B's SoC; die B asks for a retrain and is reset alone in the retrain
substate ``+at_state`` for ``+reset_cycles``; every request must get one SLVERR within 100,000
cycles, ``AXI_LINKLOSS`` and ``LINK_DOWN`` are set, and traffic flows after the relink.
``top_e2e_rf/retrain_reset_speedidle``, ``_deskew`` (both in ``make test``) and ``_br``
(RETRAIN) pass; ``top_e2e_bb/retrain_reset_speedidle`` and ``_datatrain`` have not been run.

Formal proofs
-------------

``make formal`` runs the SymbiYosys proofs of ``dv/formal`` (one ``.sby`` file per cell, each
with a harness ``dnb_<cell>_fv``), prints one line per proof and ``N proved, N not proved``,
and fails on any proof that is not PASS (a failed, undecided or timed-out proof, 240 s each).
The cells are proved at small parameters; each harness drives the cell from free inputs,
assumes reset in the first cycle and only what the cell's users promise, and states its
properties as immediate assertions (the form Yosys proves). Unbounded: ``abc pdr``, or
k-induction (``smtbmc`` with Yices) with lemmas that are proved as well.

========================  =====================================================  ===========
Cell                      Proved (parameters)                                    Engine
========================  =====================================================  ===========
``dnb_wrr_arbiter``       (N 3, 2-bit weights) grant one-hot or zero, only to a  abc pdr
                          requester, given when one requests, index names it;
                          a requester that keeps requesting is granted within
                          (N-1)·2^WEIGHT_BITS + N-2 grants of others
``dnb_sync_fifo``         (3 bits, depth 3, registered and fall-through) no      abc pdr
                          overflow, no underflow or duplication, no word lost
                          or kept back, data order on a tracked word, output
                          held until ready, ``count_o`` equal to the
                          handshakes' count, flush at any time
``dnb_async_fifo``        (1 bit, depth 4, 2 stages; both clocks free, sby       k-induction
                          multiclock) words held never above DEPTH + 2 nor
                          below zero, tracked word read at its write index,
                          read output held until ready; one reset at power-up
                          (not a reset under traffic)
``dnb_credit_counter``    (pool 5) never negative, never above the pool, equal   abc pdr
                          to the pool minus the credits out (shadow), full
                          flag at the pool; clear at any time
``dnb_skid_buffer``       (3 bits) no loss or duplication, at most 2 held, data  abc pdr
                          order, valid and data held until ready
``dnb_reg_slice``         (3 bits) the same, at most 1 held                      abc pdr
``dnb_retry_tx``          (RF-control with an 8-flit buffer, Raw and 68B) no     k-induction
                          buffer entry written while it holds an
                          unacknowledged flit (independent shadow of the
                          entries, seen at the RAM's write port); the entry is
                          the next sequence number modulo the depth; a write
                          exactly for a new DATA flit taken in a CRC format
========================  =====================================================  ===========

Each property is also concurrent SVA in the cell's bound checker (``dv/chk/common``), so it is
checked in every simulation that uses the cell; the retry buffer's rule is written as SVA in
its harness only (``a_no_overwrite``), not in the adapter's checkers, and is not run in
simulation. Not proved: the RAM-backed storage of ``dnb_sync_fifo`` (used above 4,096 bits),
a reset under traffic of ``dnb_async_fifo``, and the 256B format of the retry transmitter.

Planted faults (mutants)
------------------------

The rows of ``dv/mutants/mutants.tsv`` are deliberate test bugs: one-line faults planted in a
copy of the tree to show that the tests catch them; none is a switch of the product.
``dv/mutants/draw.py`` drew them once with ``shuf`` and a fixed seed (in the table's header)
over the units' RTL (one-line statements only), 15 in control logic and 15 in the datapath
by the script's stated rule, each with a fault from a fixed list of operators; the table was
committed before any run, and a row leaves it only when it does not build or its line is gone
(it then stays as a ``#left`` comment and ``draw.py --add`` adds a row).
A 31st row is the named fault "``aw_pend_q`` never cleared" in the TX bridge. Each row names
the test (and run) of the smallest configuration that instantiates its file.

``make mutants`` (``dv/mutants/run.sh``) runs each row's test on the unmutated tree (the
baseline) and on the mutated copy: KILLED only when the test fails there (an assertion, a
scoreboard or the bench's cycle watchdog) and passes on the baseline; a build error is NO
BUILD and a wall-clock time-out SURVIVED/TIMEOUT, neither a kill. A row that survives its own
test is run against the tests listed for it in ``extra.tsv`` (where the table's test does not
exercise the line), and then, if listed in ``equiv.tsv``, goes to an eqy equivalence proof
(``equiv.sh``). Survivors not killed, proved or waived (at most two, ``waivers.tsv``) are
known issues in ``known.tsv`` and do not fail the target; any other survivor does.

Result per row (the 31 rows present; m06, m12, m15 and m16 left when a later change rewrote their
lines, m32 to m35 were drawn in their place; m26 left when the 32-bit narrow-mode packer
repeated its statement, so the line is no longer once in its file, and m36 was drawn in its
place):

=====  ====================================  ==============================  =======================
Row    File (class)                          Fault                           Result
=====  ====================================  ==============================  =======================
m01    ltsm/dnb_ltsm_rate.sv (ctrl)          invert condition                killed
m02    phy/dnb_phy_deskew.sv (data)          1'b0 -> 1'b1                    survived, known issue  
m03    regs/dnb_regs_file.sv (ctrl)          && -> ||                        killed
m04    adapter/dnb_lsm.sv (data)             invert condition                killed
m05    prot_rx/dnb_prot_rx_req.sv (ctrl)     drop && term                    killed
m06    phy/dnb_phy_rx_pack.sv (data)         && -> ||                        left (line rewritten)
m07    common/dnb_skid_buffer.sv (ctrl)      || -> &&                        killed
m08    adapter/dnb_retry_rx.sv (data)        == -> !=                        killed
m09    sideband/dnb_sb_rx_engine.sv (ctrl)   && -> ||                        killed
m10    adapter/dnb_lsm.sv (data)             1'b1 -> 1'b0                    killed
m11    adapter/dnb_lsm.sv (ctrl)             invert condition                killed
m12    phy/dnb_phy_rx_pack.sv (data)         && -> ||                        left (line rewritten)
m13    common/dnb_sync_fifo.sv (ctrl)        + -> -                          killed
m14    adapter/dnb_lsm.sv (data)             invert condition                killed (adapter_hang_rfctl)
m15    ltsm/dnb_ltsm_clk.sv (ctrl)           drop && term                    left (line rewritten)
m16    phy/dnb_phy_rx_pack.sv (data)         drop && term                    left (line rewritten)
m17    prot_rx/dnb_prot_rx_req.sv (ctrl)     || -> &&                        killed
m18    adapter/dnb_flit_packer.sv (data)     invert condition                survived, known issue
m19    ltsm/dnb_ltsm_out.sv (ctrl)           invert condition                killed
m20    adapter/dnb_flit_packer.sv (data)     < -> <=                         survived, known issue
m21    adapter/dnb_lsm.sv (ctrl)             drop && term                    killed
m22    adapter/dnb_retry_tx.sv (data)        1'b0 -> 1'b1                    killed (adapter_hang_rfctl)
m23    sideband/dnb_sb_rx_engine.sv (ctrl)   1'b0 -> 1'b1                    killed
m24    adapter/dnb_lsm.sv (data)             1'b0 -> 1'b1                    killed (adapter_hang_rfctl)
m25    adapter/dnb_lsm.sv (ctrl)             && -> ||                        killed
m26    phy/dnb_phy_rx_pack.sv (data)         invert condition                left (line repeated)
m27    prot_tx/dnb_prot_ram_fifo.sv (ctrl)   drop && term                    equivalent (eqy)
m28    adapter/dnb_lsm.sv (data)             1'b1 -> 1'b0                    killed
m29    adapter/dnb_lsm.sv (ctrl)             invert condition                killed
m30    adapter/dnb_crc_check.sv (data)       invert condition                killed
m31    prot_tx/dnb_prot_tx_axi.sv (ctrl)     named: aw_pend_q never cleared  survived, known issue
m32    ltsm/dnb_ltsm_clk.sv (ctrl)           == -> !=                        killed (phy_pair_rfctl_repair)
m33    sideband/dnb_sb_ctrl.sv (data)        invert condition                killed
m34    common/dnb_async_fifo.sv (ctrl)       drop && term                    killed
m35    prot_trk/dnb_prot_tracker.sv (data)   drop !                          killed
m36    prot_trk/dnb_prot_tracker.sv (ctrl)   && -> ||                        killed
=====  ====================================  ==============================  =======================

The last whole ``make mutants`` run, before the tests of ``extra.tsv`` for m02, m14, m22, m24
and m32 were added, gave 23 killed, 7 survived, 1 equivalent, 0 no build, 0 waived, 0 gone.
Each of those five rows was then run alone with ``dv/mutants/run.sh`` (``MUTANT_ROWS``): each
survives its own test and is killed by its ``extra.tsv`` test, whose baseline passes, by
that test's checks (not a time-out): m02 by ``phy_deskew_rfctl/restart_early`` (a search
restarted ``DESKEW_DEPTH - 3`` words after a marker maps every lane out), m14 and m22 by
``adapter_hang_rfctl/rsp_late`` (FDI items accepted, or a FLIT_TX event counted, before the
partner's LM_ACTIVE_RSP; FLIT_TX one above the flits sent), m24 by
``adapter_hang_rfctl/pm_alone`` (an LM_PM_ACK with no LM_PM_REQ to answer), m32 by
``phy_pair_rfctl_repair/clkdead`` (the repaired clock lost again: TRAINERROR). Expected counts
of a whole run before the deadline-count fix: 28 killed, 2 survived (known issues), 1
equivalent. The fix (a deskew start clears the deadline count in its own cycle) makes m02
equivalent by reasoning (``known.tsv``): run alone after it, m02 survives
``phy_pair_rfctl/basic`` and ``phy_deskew_rfctl/restart_early``, so the expected counts are 27
killed, 3 survived (known issues: m02, m20, m31), 1 equivalent. The whole run of ``make
regress`` on commit 1a1af7d measured 26 killed, 4 survived, 1 equivalent: m18 survives its
test as well (the table's Result column above is that run's), and is a known issue. Half of
the drawn rows are control (15) and half datapath (15).

The survivors are known issues, each with its reason in ``known.tsv``: m18 (the packer's
CTRL and IDLE flit kinds swapped: in the CRC formats the retry transmitter rebuilds every
CTRL flit with the cumulative credit counts, so nothing the tests see is lost; the Raw run
``adapter_loopback_rfctl/rfraw`` does not kill it either; not traced further), m20 (a fifth 68-byte
slot type written past the 12-bit slot map: a write outside the field, which the language
ignores; the netlists of the original and the mutated packer differ only in source
attributes, but eqy's partition step did not finish within 10 minutes, so it is not proved)
and m31, the named TX bridge slowdown: 4 KB writes carry one AW per 32 or 128 beats, so the
bridges still reach their throughput targets, and the specification states neither a rate
of AW acceptance nor a target for short bursts, so no test of a specified property fails on
it. m27 is proved equivalent by eqy (``equiv.sh``). For several rows the table's test
instantiates the file but does not drive the line; the ``extra.tsv`` tests drive it.


Coverage
--------

``make coverage`` reports the coverage of the suite's own runs, not of a second suite: it runs
``make test``'s runs with ``COVERAGE=1``, which builds every bench with Verilator's ``--coverage-line
--coverage-expr --coverage-user`` (a build of its own, apart from the uninstrumented one) and
lets every run write its own data file (``run_<label>_seed<n>.dat`` next to its log); then
``make coverage`` (``dv/coverage/report.py``) merges the files with ``verilator_coverage``
and counts the points of ``rtl/`` per unit folder. A point is one coverage point of one source
location, covered when any instance of it in any run, in either configuration, counted once.
The columns: lines (Verilator's line points: each block of statements, each case item, the
statements under an ``if`` or ``else if``), branches (its branch points: both arms of every
``if``, the unwritten ``else`` included, and of every ``?:``), expressions (each smallest
combination of a condition's terms that decides its value). Toggle coverage is not measured.

* Floor (requirements, sign-off): 90% of lines and of branches in every unit; the target
  fails below it. Target (this specification): 95% of lines and branches per unit, and 90%
  of expressions; the report says per unit whether it is met, and a miss does not fail it.
* Exclusions: ``dv/coverage/exclusions.txt``, one rule and one reason per line (functions
  evaluated only at elaboration, default arms that no encoding reaches, code that only the
  checkers read). A rule that matches no point, or matches a point that was reached, fails
  the target.
* Data files: every run that passed must have written one; a run that ends on ``$stop`` (a
  failed assertion or check, as the known-issue runs do) writes none, and the report counts
  and names those runs. A missing file of any other run fails the target.
* Cover points: ``dv/coverage/cover_points.txt`` lists every covergroup bin and cover
  property; each must be reached, except those listed as known, each with its reason
  (README, known issues), which fail the target once reached. A point of the data that the
  list does not name fails it too.

Measured (``make coverage COV_TESTS=build/cov_tests``, this revision): the ``make test`` runs
of 8 folders only, built with ``COVERAGE=1``: ``prot_loopback``, ``prot_loopback_rfctl``,
``prot_exclusive`` (its known-issue run ``fallback`` writes no data),
``prot_link_loss`` (its ``dead_return`` run holds the partners' manager ports from the loss
until after the link is back, so that the receive bridge counts its dead bursts down with the
link up), ``prot_stream_loss``, ``prot_stale_rsp``, ``regs_map`` and ``regs_edges``;
``prot_link_loss_mixed`` failed instrumented at seed 1 (its uninstrumented build passes) and
has no data (README, known issues). This
is not the whole suite, and the report fails on it: the other folders have no results, the
adapter, PHY, LTSM, sideband and top units have no data, and no covergroup bin was sampled
(the top-level benches did not run; the instrumented ``top_e2e_rf`` build did not finish).
Figures of these runs only:

==============  ====================  ====================  ======================
Unit            Lines                 Branches              Expressions
==============  ====================  ====================  ======================
``prot_tx``     64/64 100.0%          121/124 97.6%         1238/1504 82.3%
``prot_rx``     73/73 100.0%          124/126 98.4%         893/972 91.9%
``prot_trk``    27/27 100.0%          96/96 100.0%          211/213 99.1%
``regs``        79/79 100.0%          112/120 93.3%         195/224 87.1%
``common``      65/66 98.5%           88/90 97.8%           249/261 95.4%
``tech``        5/5 100.0%            10/10 100.0%          2/2 100.0%
==============  ====================  ====================  ======================

Not yet measured: the whole suite, ``rtl/top``, the covergroup bins, and on this revision the
adapter, PHY, LTSM and sideband units. Expression coverage evaluates a condition's terms again,
so a side effect inside a condition (a queue pop) runs twice in an instrumented build: the AXI
checker's pops now stand apart from their conditions. The agents still draw random numbers
inside conditions, so an instrumented run need not repeat the stimulus of ``make test``'s run
of the same seed.

Planted bench faults
--------------------

The rows of ``dv/mutants/bench_faults.tsv`` are deliberate test bugs in the benches, not the
RTL: each prevents the event a corner-case check needs, or adds a second error of another kind
to a run listed as a known issue. ``dv/mutants/bench_faults.sh`` applies all rows to one copy of
the tree, where each is active only with its plusarg ``+bench_fault_<id>`` (the product has
no such switch), and runs each row's run with its plusarg: the run must FAIL (a PASS would be a
check that passes without its event, an XFAIL a known-issue rule that hides another error). A
build error or a time-out is no catch. Command:
``BUILD_LOCK=<lock file> dv/mutants/bench_faults.sh`` (one top-level build of the copy per
configuration; ``BENCH_FAULT_ROWS`` selects rows). Row b6 plants its error before the known
failure, whose assertion stops the simulation: a planted error placed after it would never be
reached, and the run could not show the rule. Results of the last run of each row (the
script's ``CAUGHT`` or ``MISSED`` line):

=====  ==============================  ==================================================  =========
Row    Run                             Fault                                               Result
=====  ==============================  ==================================================  =========
b1     ``top_faults_rf/biterr``        no bit error on a die's flits within 400 cycles of  caught
                                       its replay start: no nak during a replay
b2     ``top_faults_rf/biterr``        no bit error on a die's flits within 60 cycles of   caught
                                       an ack-carrying flit it sent
b3     ``top_faults_rf/relock``        die A's PLL keeps its lock through the rate change  caught
                                       after reset (no relock at die A)
b4     ``top_faults_rf/relock``        no bit errors in the step-down retrain (no          caught
                                       step-down, no relock in it)
b5     ``top_faults_rf/relock``        die B requests the retrain (die A's RETRAIN         caught
                                       request not ahead of die B's state)
b6     ``prot_domain_reset``           the known-issue run with a second error before its  caught
                                       known failure (1,000 of die 0's requests in flight  (FAIL,
                                       expected before the reset)                          both
                                                                                           seeds)
b7     ``top_faults_rf/clk_repair``    die B's ``fe_rx_clk_trk_o`` not connected to the    caught
                                       front-end model: no clock repair
b8     ``top_faults_rf/                the track lane's clock fails with the forwarded     caught
       clk_repair_reset``              clock: nothing to repair onto
b9     ``top_faults_rf/skew_over2``    the lane meant beyond the tolerated skew gets the   caught
                                       limit: no lane to map out
b10    ``top_faults_bb/seq``           the rewrite keeps the ``seq`` field: no flit with   not run
                                       a wrong sequence field
b11    ``top_faults_bb/seq``           the rewrite keeps the old CRC field: a CRC error,   not run
                                       not a SEQ error
b12    ``top_e2e_rf/knobs``            ``CTRL.IDLE_FILL`` never written: no idle flits     caught
b13    ``top_faults_bb/                no stream packet queued around the retrain: no      not run
       raw_retrain_str``               stream beat in flight at the drop
=====  ==============================  ==================================================  =========

Rows b10, b11 and b13 need the Baseband-DFE build of the copy, which has not been made
(the Baseband-DFE bench's build did not complete on the shared machine: out of memory).
The first run of rows b1 to b5 and b7 to b12 stopped at a build error of the copy: row b4's
new text ended its line with a comment and so commented out the rest of the condition; the
row now puts its comment on a line of its own. After that fix:
``BENCH_FAULT_ROWS="b1 b2 b3 b4 b5 b7 b8 b9 b12" dv/mutants/bench_faults.sh`` gave 9 caught,
0 missed (each run FAIL on the check its fault prevents: b1 no nak accepted during a replay;
b2 no corrupted ack-carrying flit; b3 die A left MB_CAL and MT_SPEEDIDLE before its PLL
relocked; b4 STATUS.RATE 1 after the step-down, no relock in MT_SPEEDIDLE; b5 die A's RETRAIN
request not ahead of die B's state; b7 not back in ACTIVE 200,000 cycles after the clock
loss, then TRAINERROR; b8 TRAINERROR, links not up; b9 LANE_FAIL 0 where the lane was
expected; b12 CTRL.IDLE_FILL not set, on three seeds), and
``BENCH_FAULT_ROWS="b6" dv/mutants/bench_faults.sh`` caught b6 on both seeds (the run's log
has the planted error and the known tracker failure after it: FAIL, not XFAIL).


Cover points
------------

Covergroups in ``dv/env`` (``dnb_e2e_cov``, per die; every bin named, every bin a value the
design can take) sample: LTSM states visited (each of ``ltsm_state_e``); the LTSM's changes
into and out of its resting states (ACTIVE to RETRAIN, L1, L2 and RESET; RETRAIN to
MT_SPEEDIDLE; L1 to RETRAIN, MT_SPEEDIDLE and RESET; L2 to RESET;
MT_LINKSPEED to MT_REPAIR, to MT_SPEEDIDLE one rate lower and to TRAINERROR; TRAINERROR to
RESET); LSM states, and the LSM's changes (ACTIVE to L1, L2, RETRAIN and LINKERROR; L1 to
RETRAIN; L2 to RESET; RETRAIN to ACTIVE and, after a Raw retrain, to PARAM; LINKERROR to
RESET); on each entry to ACTIVE the flit format (Raw, 68B, 256B), the rate (each rate of the
configuration's ladder), the width (full, half), reversal and lanes repaired (0, 1, 2 or
more); replays in a row without ack progress (1, 2 to 3, 4 or more: the escalation at
``REPLAY_MAX``'s reset value; a row ends when the retry buffer shrinks); CRC errors; transmit
credit levels per class (empty, below a quarter of the pool, below three quarters, below the
pool, full). The top-level benches sample them (the format bins need both configurations:
256B exists only at Baseband-DFE). Sequences are cover properties of the bound checkers: a
nak and an ack arriving during a replay and the retry buffer full (``dnb_retry_tx_chk``), a
PM drain while flits are unacknowledged (``dnb_lsm_chk``), a training message held for a
later state, an early request remembered and taken (``dnb_ltsm_chk``), a sideband packet
dropped at the receive crossing (``dnb_sb_ctrl_chk``). The LTSM bench (``ltsm_rfctl``)
reaches the LTSM's branches that a pair of dies cannot (a die always accepts L1, so the
refusal is not a bin of the top-level covergroups): a partner that refuses L1
(``pm_refuse``), L1 left by the partner's RETRAIN request and reset in L1 (``pm``), L2 held
past the substate timeout and left by reset to a new bring-up (``pm_l2``), and the
MT_LINKSPEED failure at the lowest rate (``speed_fail``); the PHY pair bench
(``phy_pair_rfctl_hard/vlddeskew``) a valid lane failing during the deskew search.
Flit kinds received and nak during replay are not covergroup bins: ``top_faults_rf/biterr``
counts and checks the nak during replay and the corrupted ack-carrying flit (retry monitor).

What is not tested here
-----------------------

Four-module configurations, FEC and the other next-release features are not built. 16 GT/s is
tested in the logical PHY and LTSM benches only: the adapter and the top level have not been
run with 32-bit lane words, and no shipped configuration uses them.
The gate-level run and the layout of ``make pnr`` are outside the per-landing tests.
