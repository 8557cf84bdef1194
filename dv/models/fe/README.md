# Front-end and channel device models

Test-bench models of what sits behind the front-end parallel interface (`dnb_fe_if`, the flat
`fe_*` ports of `dnb_d2d_top`): the analog front end, the PLLs and the die-to-die channel. They
work on flat module-major lane vectors (lane `p` of module `m` at `[(m*PHY_LANES + p)*W +: W]`).

| File | What it is |
| --- | --- |
| `dnb_fe_pkg.sv` | package of the configuration classes below |
| `dnb_fe_lane_cfg.svh` | class: one mainband direction (base delay, per-lane skew in words, reversed wiring, crossed lanes, stuck lanes and stuck bits, a stuck valid lane, bit error rate, forwarded-clock failure and lock delay, words lost for a number of cycles) |
| `dnb_fe_pll_cfg.svh` | class: one die's PLL (relock delay after a rate change, initial lock, forced unlock) |
| `dnb_fe_sb_cfg.svh` | class: one sideband direction (delay, stall, drop, corrupt, repeat and hold packets, optionally only those of one class and opcode, a log of the packets sent, packets injected by the test) |
| `dnb_fe_lane_channel.sv` | module: one mainband direction with its forwarded-clock lock; the receiving side may have another lane word width (`RX_WORD_BITS`: dies of different `MAX_RATE`) or module count (`RX_MODULES`) |
| `dnb_fe_pll.sv` | module: one die's PLL lock |
| `dnb_fe_sb_link.sv` | module: one sideband direction |
| `dnb_fe_pair.sv` | module: two dies back to back (A and B), ports named after the top's `fe_*` ports; die B may have its own configuration (`CFG_B`, default `CFG`) |

Use: instantiate `dnb_fe_pair #(.CFG(CFG))` between two dies, create the configuration objects,
pass them with `u_fe.set_cfg(ab, ba, pll_a, pll_b, sb_ab, sb_ba)` at time zero, and change their
fields at any time during the run (each model reads its object every clock cycle). Without
`set_cfg` every model runs its defaults: a 6-cycle channel (the specification's), no skew or
faults, 200-cycle relock, 4-cycle sideband delay. The headers of each file give the exact
behaviour and timing. `dv/tests/phy_pair_fe_models` checks the models themselves, and
`dv/tests/phy_fe_convert` the channel between sides of different word widths and module counts,
and `dv/tests/phy_fe_convert32` with 32-bit lane words (`MAX_RATE` 3) against 8, 16 and 32 bits.
Lane words are 8, 16 or 32 bits; the stuck masks are 32 bits wide.
