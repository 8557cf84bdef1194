`verilator_config

/* Lint waivers of Danube-D2D for Verilator. Every waiver names its rule and file and says why. */

/* The packages define every named constant of the specification; each unit uses only some. */
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"
lint_off -rule UNUSEDPARAM -file "*rtl/regs/dnb_regs_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/regs/dnb_regs_map_pkg.sv"
/* The flop-array limit of the RAM macro package is read only when SYNTHESIS is defined (the
   synthesis view), which a simulation lint does not define. */
lint_off -rule UNUSEDPARAM -file "*rtl/tech/dnb_tech_pkg.sv"

/* Each derived-value function of the configuration package reads only the fields it needs
   from the configuration structure it is passed. */
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/dnb_cfg_pkg.sv"

/* The receive track lane is for the front end's bit alignment inside each lane word; the
   logical PHY aligns on the valid lane and the deskew marker and does not read it. */
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/dnb_fe_if.sv" -match "*rx_trk_lane*"

/* The header accessors of the package (kind, destination) read one field of the header they are
   given. */
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/dnb_pkg.sv" -match "*function variable*"

/* Field decoders: the retry receiver reads from the received flit only the header fields, slot
   map and CTRL slot fields its decision needs (the unpacker reads the rest); the TX gearbox
   reads only the replay-start bit of a CTRL flit's first slot. */
lint_off -rule UNUSEDSIGNAL -file "*rtl/adapter/dnb_retry_rx.sv" -match "*'flit'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/adapter/dnb_retry_rx.sv" -match "*'cslot*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/adapter/dnb_retry_rx.sv" -match "*'h68'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/adapter/dnb_retry_rx.sv" -match "*'h256'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/adapter/dnb_tx_gearbox.sv" -match "*'cslot*"
/* A slot buffer's take count never exceeds its view of VIEW_SLOTS slots; its upper bits are
   zero and are not read (the bound checker asserts the bound). */
lint_off -rule UNUSEDSIGNAL -file "*rtl/adapter/dnb_slot_buffer.sv" -match "*'take_i'*"

/* FIFOs whose room is guaranteed where they are written, so their ready output is not read by
   the design (dnb_sync_fifo_chk asserts that no write meets a full FIFO; in the lint of
   make lint the bound checkers read these signals, a design-only lint does not see that):
   the AW and AR header FIFOs are written only by a tracker allocation requested with room
   (aw_room, ar_room); the grouping unit's descriptor FIFO is as deep as its data FIFO. The
   implied-strobe FIFO's count is not needed (its ready is). */
lint_off -rule UNUSEDSIGNAL -file "*rtl/prot_tx/dnb_prot_tx_axi.sv" -match "*'awh_in_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/prot_tx/dnb_prot_tx_axi.sv" -match "*'arh_in_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/prot_tx/dnb_prot_tx_axi.sv" -match "*'info_count'*"
/* The implied-strobe FIFO is written only by an AW allocation, which waits for its room
   (info_room), so its ready is not read by the design (dnb_sync_fifo_chk asserts that no write
   meets a full FIFO). */
lint_off -rule UNUSEDSIGNAL -file "*rtl/prot_tx/dnb_prot_tx_axi.sv" -match "*'info_in_ready'*"
/* The W stage's first-beat flag is read only by the bound checker (an AW lead slot only on a
   burst's first beat); the design needs no flag: a beat with no AW sent ahead of it for its
   burst (bursts_q zero) is a first beat, and its AW leads it. */
lint_off -rule UNUSEDSIGNAL -file "*rtl/prot_tx/dnb_prot_tx_axi.sv" -match "*'wf'*"
/* The slot buffer's ring indices of the read and write positions feed only the bound
   checker's occupancy rule; the design works on the row and bank fields. */
lint_off -rule UNUSEDSIGNAL -file "*rtl/adapter/dnb_slot_buffer.sv" -match "*'rd_q'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/adapter/dnb_slot_buffer.sv" -match "*'wr_q'*"
/* The packer's allocation flag, its slot ownership where the flit is filled over several
   cycles (the slot mux reads it only with the slot buffers), and the flit fill's head item
   offsets and sizes feed only the bound checkers (dnb_flit_packer_chk, dnb_flit_fill_chk). */
lint_off -rule UNUSEDSIGNAL -file "*rtl/adapter/dnb_flit_packer.sv" -match "*'alloc_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/adapter/dnb_flit_packer.sv" -match "*'mine'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/adapter/dnb_flit_fill.sv" -match "*'hofs'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/adapter/dnb_flit_fill.sv" -match "*'head_slots'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/prot_tx/dnb_prot_tx_group.sv" -match "*'desc_in_ready'*"
