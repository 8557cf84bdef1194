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
change, sideband link delay), each set by the test.

Features and invariants to tests
--------------------------------

Test folders of ``dv/tests``; ``name/run`` is one named run of a folder (its ``RUNS``). The
end-to-end runs are ``top_e2e_bb/*`` (Baseband-DFE) and ``top_e2e_rf/*`` (RF-control), with
the scenarios ``writes``, ``mixed``, ``reset``, ``linkloss`` and (Baseband-DFE) ``perf``.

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
configurations, lane skew, lane-accurate data      ``top_e2e_*``
Mixed pairs train to the lower rate and width      ``phy_pair_*/mixed``, ``ltsm_*``
Sideband message ahead of the partner's state      ``ltsm_*/early``, ``phy_pair_*_faults``
                                                   (``early``, ``recover``)
Rate change waits for PLL relock                   ``ltsm_*/speed``, the die monitor of
                                                   ``phy_pair_*``
Lane failing right after reversal detect; lane     ``ltsm_*/lanefail``,
repair; retrain returns within 4,000 cycles        ``phy_pair_*/lanefail``,
                                                   ``phy_pair_*/retrain``
AXI4 reads and writes, IDs, INCR/WRAP, narrow and  ``prot_loopback``, ``prot_loopback_rfctl``,
sparse strobes; same-ID order; one response each   ``top_e2e_*/writes``, ``top_e2e_*/mixed``
Stream beats by TDEST with TLAST, TKEEP, TUSER     ``prot_loopback``, ``top_e2e_*/mixed``
Reset under traffic                                ``top_e2e_*/reset``
64 outstanding writes at link loss get one SLVERR  ``prot_link_loss``, ``top_e2e_*/linkloss``
each
A full request queue does not block the response   ``prot_rsp_pool``
that drains it (separate credit pools)
No credit counter negative or above its pool       assertions in ``dnb_prot_tx_gate_chk`` and
                                                   ``dnb_credit_counter_chk``, all tests
PM entry only with the retry buffer empty; PM      ``top_e2e_*/linkloss`` (L2 requested
request with flits unacknowledged                  while writes are in flight; assertion
                                                   ``a_pm_entry_empty`` of ``dnb_lsm_chk``);
                                                   L1 entry and exit: no test yet
Registers, interrupts, first error, remote         not built as a test (``linkloss`` uses
register access                                    the APB port for ``CMD`` and ``STATUS``)
Throughput, latency and corrupted-flit cost        ``top_e2e_bb/perf`` (``make perf``)
=================================================  ========================================

Cover points
------------

Covergroups in ``dv/env`` sample: LTSM states and substates visited (each of
``ltsm_state_e``), flit formats in ACTIVE (Raw, 68B, 256B), flit kinds received (DATA, CTRL,
IDLE, PDS), replays (count 1, 2 to 3, escalation), nak during replay, credit levels per class
(empty, low, half, full), rates trained (each of the ladder), width (full, half), reversal, lanes
repaired (0, 1, 2 or more). Verilator's covergroup results are read from its coverage data file.

What is not tested here
-----------------------

Four-module configurations, 16 GT/s, FEC and the other next-release features are not built.
The gate-level run and the layout of ``make pnr`` are outside the per-landing tests.
