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

=================================================  ========================================
Feature or invariant                               Tests
=================================================  ========================================
Common cells (FIFOs, synchronizers, arbiter,       ``common_*``
credit counter, RAM wrappers)
CRC generator and checker, error detection         ``adapter_crc``
guarantees
No flit lost, duplicated or reordered across a     ``adapter_retry``, ``adapter_loopback``,
replay; nak during replay; corrupted flit with an  ``top_e2e_*``
ack; buffer full; sequence wrap; replay timer;
escalation
The retry buffer never overwrites an               ``adapter_retry`` (assertion in
unacknowledged flit                                ``dnb_retry_tx_chk``)
Packing in Raw, 68B and 256B, PDS, one 256-byte    ``adapter_loopback``
flit per cycle with no bubble
Training to ACTIVE at full width, both             ``phy_pair``, ``top_e2e_*``
configurations, lane skew, lane-accurate data
Mixed pairs train to the lower rate and width      ``phy_pair``
Sideband message ahead of the partner's state      ``ltsm``, ``phy_pair``
Rate change waits for PLL relock                   ``ltsm``, ``phy_pair``
Lane failing right after reversal detect; lane     ``phy_pair``, ``top_retrain``
repair; retrain returns within 4,000 cycles
AXI4 reads and writes, IDs, INCR/WRAP, narrow and  ``prot_loopback``, ``top_e2e_*``
sparse strobes; same-ID order; one response each
Stream beats by TDEST with TLAST, TKEEP, TUSER     ``prot_loopback``, ``top_e2e_*``
64 outstanding writes at link loss get one SLVERR  ``prot_loopback``, ``top_linkloss``
each
A full request queue does not block the response   ``prot_loopback``
that drains it (separate credit pools)
No credit counter negative or above its pool       assertions in ``dnb_prot_tx_chk`` and
                                                   ``dnb_credit_counter_chk``, all tests
PM entry only with the retry buffer empty; PM      ``top_pm``
request with flits unacknowledged
Registers, interrupts, first error, remote         ``top_regs``
register access
Throughput and latency targets                     ``top_perf`` (``make perf``)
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
