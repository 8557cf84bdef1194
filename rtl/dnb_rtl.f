// Danube-D2D synthesizable sources, in dependency order.
// Level 0: shared definitions (packages, configuration check, interfaces).
-f rtl/pkg/pkg.f
-f rtl/if/if.f
// Level 1: technology wrappers and common cells.
-f rtl/tech/tech.f
-f rtl/common/common.f
// Level 2: units.
-f rtl/adapter/adapter.f
-f rtl/phy/phy.f
-f rtl/ltsm/ltsm.f
-f rtl/sideband/sideband.f
-f rtl/prot_tx/prot_tx.f
-f rtl/prot_trk/prot_trk.f
-f rtl/prot_rx/prot_rx.f
-f rtl/regs/regs.f
// Level 3: top level and the two shipped configurations.
-f rtl/top/top.f
