# Danube-D2D

A die-to-die link controller IP in SystemVerilog for chiplet packages: one source, configured
per die, with a protocol layer (AXI4 and AXI4-Stream bridges), a die-to-die adapter (flits,
CRC, go-back-N retry, link states) and a logical PHY (striping, scrambling, deskew, lane repair,
training, sideband). It links to another copy of itself; it claims no conformance to any open
standard. The specification is in `doc/` (reStructuredText, start at `doc/index.rst`).

```
  AXI4 sub  AXI4-S in     AXI4 mgr  AXI4-S out      APB4 / irq
     |         |             ^         ^               |
  +--v---------v--+     +----+---------+--+     +------v-----------+
  | protocol TX   |     | protocol RX     |     | registers, ints, |
  | tracker, W buf|     | SLVERR on loss  |     | error log        |
  +-------+-------+     +--------^--------+     +------------------+
          |  FDI (REQ, RSP, STREAM classes, credits)   ^
  +-------v--------------------------------------------+--------+
  | adapter: packer + WRR -> retry TX (seq, ack, CRC, buffer)    |
  |          -> TX gearbox | RX gearbox -> CRC check -> retry RX |
  |          -> unpacker; link state manager                      |
  +-------+------------------------------------------------^-----+
          |  RDI                                           |
  +-------v------------------------------------------------+-----+
  | logical PHY: stripe, scramble, lane map | deskew, unmap,      |
  | pattern compare; link training state machine                  |
  +-------+------------------------------------------------^-----+
          | lane words, valid, track            sideband controller
          v                                      (packets, queues)
       front end (outside the block; device models in dv/models/fe)
```

## Configurations

| | Baseband-DFE (`CONFIG="BBDFE"`) | RF-control (`CONFIG="RFCTL"`) |
|---|---|---|
| Modules x data lanes (+ spares) | 2 x 64 (+4 each) | 1 x 16 (+2) |
| Top rate, lane word | 8 GT/s, 16 bits per link clock | 4 GT/s, 8 bits |
| Flit formats | Raw, 68-byte, 256-byte | Raw, 68-byte |
| AXI4 / AXI4-Stream data | 1024 bits | 256 bits |
| Retry buffer, outstanding | 64 flits, 64 each way | 16 flits, 8 each way |
| Deskew FIFO, credit pool | 16 words, 512 slots per class | 8 words, 64 slots per class |

`dnb_d2d_top` takes the configuration by name (`CONFIG`) or as a whole `dnb_cfg_pkg::dnb_cfg_t`
(`CFG`); parameters are checked at elaboration. Clocks: link 500 MHz, AXI 500 MHz
(asynchronous), APB 100 MHz, sideband 100 MHz.

## Layout

`rtl/` (a folder per unit, `pkg` and `if` for the shared definitions, `common` and `tech` for
the common cells and technology wrappers, `.f` file lists, `dnb_rtl.f` at the
root), `dv/` (agents, environment with the reference model, device models, bound checkers in
`dv/chk` with `dv/chk/dnb_chk.f`, tests), `doc/`,
`syn/` (SDC, flow settings, the timing script and the synthesis report), `lint/` (waivers with
reasons), `sw/` (register header and driver).

## Commands

Set up and run every check, as CI does (installs the Debian packages it needs; the EDA tools
must be on the machine):

    bash .ci/run          # make lint, make elab, make test

Run the main scenario and print the measured figures against the targets:

    make perf             # top_e2e_bb/perf: two Baseband-DFE dies, 6-cycle channel

Synthesize and time on ASAP7 (not in CI; OpenROAD-flow-scripts in `$FLOW_HOME`):

    make synth            # both configurations; SYNTH_CONFIGS=RFCTL for one

The single targets: `make lint` (Verilator `-Wall` and slang on both configurations, Verible
format check, C driver syntax), `make elab` (Yosys with read_slang on the synthesis view: no
latch, loop, driver conflict, undriven or multiply driven net), `make test` (every folder of
`dv/tests`, ending with "N passed, N failed").

## Features that work

What the tests of `make test` show (names are the folders of `dv/tests`):

- Both configurations lint (Verilator `-Wall`, slang), pass Yosys elaboration, train to ACTIVE
  through the device models and carry traffic end to end (`top_e2e_bb`, `top_e2e_rf`): random
  AXI4 writes, reads (INCR, WRAP, narrow, sparse strobes, many IDs) and stream packets in both
  directions with backpressure, checked against the reference model; reset under traffic; link
  loss with every write outstanding (each gets exactly one SLVERR).
- Adapter: CRC-32C and CRC-16 against a bit-serial model, every single-bit error and the burst
  guarantee (`adapter_crc`); go-back-N retry through a lossy channel with naks during replay,
  corrupted ack carriers, full buffer, sequence wrap and escalation (`adapter_retry`); two
  adapters back to back in Raw, 68-byte and 256-byte formats (`adapter_loopback_*`).
- Logical PHY, LTSM and sideband: training at full width in both configurations with lane
  skew, lane-accurate data, mixed pairs to the lower rate and width, lane repair and retrain
  (`phy_pair_*`); the LTSM's own bench with early and stale messages, timeouts, speed and width
  degrade (`ltsm_*`).
- Protocol bridges through a flit-level loopback model: reads, writes and streams, link loss
  with 64 writes outstanding, separate request and response pools (`prot_*`).
- Common cells and technology wrappers (`common_*`).

Not built or not tested yet: the make targets `coverage`, `formal`, `mutants` and `pnr`
(`synth` runs; see Known issues for what it has measured); PM L1 entry and exit, remote
register access, interrupts and counters at the top level;
four-module configurations (they elaborate, nothing more). See Known issues.

## Measured results

Cycle counts are link-clock cycles, measured by the named test in `make test` (or `make perf`,
which runs `top_e2e_bb/perf`, or `make synth`); targets are the specification's (performance and
implementation sections).

| Figure | Measured | Target | Make target (test) |
|---|---|---|---|
| AXI write beats per cycle, 4 KB writes both ways, 256-byte flits | 0.976 | 0.9 | `make perf` |
| Payload share of raw lane bandwidth, stream saturated too | 92.7% | 85% | `make perf` |
| Stream beat FDI to FDI | 14 | 14 | `make perf` |
| Stream beat AXI to AXI | 30 | 32 | `make perf` |
| Throughput cost of one corrupted flit in 10,000 (8 CRC errors in 60,000 cycles) | 0.83% (0.968 against 0.976 beats per cycle) | at most 3% | `make perf` |
| Retrain that repairs one lane, back to ACTIVE | 1,897 (RF-control), 1,946 (Baseband-DFE) | 4,000 | `make test` (`phy_pair_*/retrain`) |
| Adapter alone: 256-byte flits per cycle while traffic waits | 1.000, 0 bubbles in 4,000 cycles | 1 | `make test` (`adapter_loopback_bbdfe`) |
| Adapter alone: FDI to FDI over a 9-cycle RDI delay line | 14 | 14 | `make test` (`adapter_loopback_bbdfe`) |
| Protocol bridges alone: write beats per cycle over the loopback model | 0.646 to 0.678 | (no target of its own) | `make test` (`prot_loopback`) |
| Training from reset to ACTIVE, PHY pair | 2,246 to 2,311 | (none) | `make test` (`phy_pair_*`) |
| RF-control standard cells, largest unit (adapter; receive bridge 47,286, transmit bridge 40,470) | 78,082 | under 40,000 per unit | `make synth` |
| RF-control whole: cells, macros | 238,722, 96 | under 40,000 plus macros (aim) | `make synth` |
| Worst setup slack before placement, slow corner, RF-control | +626 ps (500 MHz link clock) | positive | `make synth` |
| Largest plain memory left to the flow, both configurations | 2,306 bits (Baseband-DFE) | 4,096 (flow's limit) | `make synth` |

The throughput figures assume what the specification's bandwidth budget counts: W beats with
full strobes and stream packets of one TDEST (performance section). With a share p of W beats
with partial strobes, each costs two strobe header items, and the bridges' item rate caps 4 KB
writes at 32 / (33 + 64p) beats per cycle (0.70 at p = 20%).

## Known issues

Each line: what, and why it is open. Tests marked known issue in their `test.cfg` report XFAIL
and do not fail `make test`.

1. `phy_pair_bbdfe_faults`, `phy_pair_rfctl_faults` (runs `early`, `recover`) fail: the bench
   requires an early SBINIT request to stay at the head of the training receive queue while
   the partner is in RESET (LINK_EN low) or TRAINERROR. The LTSM takes it off the queue and
   keeps it until it enters SBINIT (not acted on before), which the link training section now
   specifies because a message held in a resting state blocked the queue. Training completes
   in both runs. The bench's check and the specification need to be brought together.
2. Area and timing are not signed off, and `make pnr` is not built. `make synth` at
   RF-control: positive setup slack on every clock before placement (worst +626 ps at
   500 MHz), but three units are over the specification's 40,000 standard cells per unit
   (adapter 78,082, receive bridge 47,286, transmit bridge 40,470) and the whole design is
   238,722 cells, 96 of them macros (implementation section). At Baseband-DFE the flow accepts the
   design under its memory limit, but the whole run (several hours here) was stopped after
   18 minutes at 0.7 GB: no Baseband-DFE cells, area or slack yet.
3. Coverage, formal and mutant targets (`coverage`, `formal`, `mutants`) are not built; the
   covergroups are sampled but not reported.
4. Not tested at the top level: PM L1 entry and exit, remote register access, interrupts,
   error capture and counters over APB. L1 was exercised only in a unit bench outside the
   project.
5. Two dies with different `MAX_RATE` parameters (different lane word widths) do not train:
   the training patterns are defined per lane word. Pairs that differ in the rate and width
   caps of `CTRL` train to the lower rate and width (`phy_pair_*/mixed`).
6. With a repaired lane the lane map adds a cycle per registered stage in each direction:
   FDI to FDI about 18 cycles at Baseband-DFE (measured in a PHY bench outside the project),
   above the 14-cycle target, which is met on an unrepaired link.
7. 68-byte format: a whole RDI chunk lost exactly on flit boundaries is not detected (the
   format has no sequence number). Raw format: flits in the TX gearbox at a retrain are lost
   (Raw has no retry by definition).
8. A corrupted training message is recovered only by the substate timeout and TRAINERROR
   (about 44,000 cycles with test-length timers); a training receive queue that stays full
   blocks all three sideband classes.
9. A lost `LM_ACTIVE_RSP` lets one die transmit into a partner that is not up until the
   link state manager's exchange timeout takes the link down.
10. The AXI protocol checker does not check WSTRB against each beat's byte lanes (the
    scoreboards compare strobes end to end) nor the exclusive-access rules.
