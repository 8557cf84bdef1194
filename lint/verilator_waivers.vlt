`verilator_config

/* Lint waivers of Danube-D2D for Verilator. Every waiver names its rule and file and says why. */

/* The packages define every named constant of the specification; each unit uses only some. */
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"
lint_off -rule UNUSEDPARAM -file "*rtl/regs/dnb_regs_pkg.sv"
/* The flop-array limit of the RAM macro package is read only when SYNTHESIS is defined (the
   synthesis view), which a simulation lint does not define. */
lint_off -rule UNUSEDPARAM -file "*rtl/tech/dnb_tech_pkg.sv"

/* Each derived-value function of the configuration package reads only the fields it needs
   from the configuration structure it is passed. */
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/dnb_cfg_pkg.sv"

/* The receive track lane is for the front end's bit alignment inside each lane word; the
   logical PHY aligns on the valid lane and the deskew marker and does not read it. */
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/dnb_fe_if.sv" -match "*rx_trk_lane*"
