`verilator_config

/* Lint waivers of the units' synthesis tops (syn/pnr/syn_tops.f), read only for their lint.
   A unit laid out alone drives and reads only its own modport's signals of each interface it
   instantiates, and reads only the control fields it uses from the register structure: the
   interfaces' other signals are neither driven nor read inside a synthesis top. */
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*"
