Registers
=========

The register map has one source, the SystemRDL file ``rtl/regs/dnb_regs.rdl``; this table
gives the same offsets, fields, access types and reset values. PeakRDL generates the C header
``sw/dnb_regs.h`` (every field: position, mask, width, reset) and one IP-XACT description per
configuration (``rtl/regs/dnb_regs_bbdfe.xml``, ``rtl/regs/dnb_regs_rfctl.xml``; ``CAP0``,
``CAP1`` and ``CTRL.RATE_CAP`` reset values differ) with ``make regs``, and the RTL's constant
package ``rtl/regs/dnb_regs_map_pkg.sv`` (each register's offset, each field's position, width
and reset value) through the project's PeakRDL exporter ``rtl/regs/peakrdl_sv_fields.py``;
``make lint`` regenerates them and fails when the committed files differ. The register file
(``rtl/regs/dnb_regs_file.sv``) is written by hand and names every offset and field by the
package's constants (the reset values that the configuration sets, ``CAP0``, ``CAP1`` and
``CTRL.RATE_CAP``, it takes from the configuration); the test ``regs_map`` checks it for both
configurations against the IP-XACT descriptions (offsets, reset values, access types,
``PSLVERR`` on every unmapped offset) and ``top_regs_rf`` does the same at the top on both dies.

APB4 port, 32-bit registers at 4-byte offsets, ``pclk`` domain; each access crosses to the link
clock register file and back through ``dnb_req_rsp_sync`` (common cells section) and ``PREADY``
is low until it completes: 3 to 4 APB cycles plus 4 to 5 link cycles after the setup phase.
That bound holds for an access whose setup phase ends 10 APB cycles or more after the release
of the resets (all four released together, integration section, resets). Before that the APB
side's reset synchronizer (2 to 3 APB cycles) and the crossing's reset exchange (its announce
and mirror flags, each through a two-stage synchronizer) hold the access: it is taken 8 to 10
APB cycles after the release and ends at most 14 APB cycles plus 5 link cycles after it (about
15 APB cycles at 100 MHz APB and 500 MHz link clocks). These figures are derived from the
design's synchronizer stages (``STAGES`` 2 in ``dnb_reset_sync`` and ``dnb_req_rsp_sync``),
not measured.

Resets of one domain (integration section, resets): an APB access in flight across a reset of
the link domain alone ends with ``PSLVERR`` (read data zero) and is performed at most once; it
never waits for ever. An access that the register file performed before the reset and whose
acknowledge had already crossed ends normally. An access started during the link reset, or
within a few cycles after it, ends either with ``PSLVERR`` without being performed or performed
and answered normally. A reset of the APB domain abandons the access in flight (it is
performed at most once) and leaves no answer behind for the next access. The interrupt
crosses as a level (``irq_o``, from a link-clock register through ``dnb_tech_sync``): a link
reset clears ``INT_STATUS`` and ``irq_o`` falls 2 to 3 APB cycles later; after an APB reset
``irq_o`` follows the level again 2 to 3 APB cycles after the release. No other status crosses
between the two domains.

Offsets outside the map give ``PSLVERR`` (reads return zero), and so does a write with a
``PSTRB`` other than all ones. ``PPROT`` is ignored: every register is open to every access
type, and protection is left to the interconnect. Access types: RO read only (a write to an
RO register or field is ignored and answered OKAY; remote writes: below), RW read/write, W1C
write one to clear, W1P write one for a one-cycle pulse (reads zero).

==========  ==================  ======  ==========================================================
Offset      Register            Access  Fields (reset value)
==========  ==================  ======  ==========================================================
``0x000``   ``ID``              RO      [31:0] ``0x444E4231`` ("DNB1")
``0x004``   ``CAP0``            RO      [2:0] modules, [9:3] lanes per module, [13:10] spares,
                                        [15:14] max rate, [18:16] formats (bit 0 Raw, 1 68B,
                                        2 256B), [24:19] lane word bits (8, 16 or 32)
``0x008``   ``CAP1``            RO      [7:0] retry depth, [15:8] outstanding, [27:16] credit
                                        slots, [31:28] deskew depth log2
``0x010``   ``CTRL``            RW      [0] LINK_EN (1), [1] IDLE_FILL (0), [3:2] RATE_CAP (max
                                        rate), [4] HALF_WIDTH_CAP (0), [7:5] FMT_MASK (7: bit 5
                                        Raw, 6 68B, 7 256B), [8] PM_DENY (0: PM allowed; 1:
                                        refuse PM entry, local requests with ``ERR_PM_NAK``,
                                        the partner's with ``LM_PM_NAK``, adapter section)
``0x014``   ``CMD``             W1P     [0] RETRAIN, [1] PM_L1, [2] PM_L2 (PM_L1 and PM_L2
                                        together request L1), [3] PM_EXIT (taken once
                                        ``STATUS.LSM_STATE`` shows L1 or L2; written
                                        earlier it is ignored)
``0x018``   ``ARB``             RW      [15:0] ARB_WEIGHT: [3:0] REQ (3), [7:4] RSP (3),
                                        [11:8] STREAM (3), [15:12] credit return (0)
``0x01C``   ``FLIT_TMR``        RW      [7:0] PARTIAL_FLIT_TIMEOUT (0), [15:8] ACK_THRESHOLD (8)
``0x020``   ``ACK_TMR``         RW      [15:0] ACK_TIMEOUT (64), [31:16] CREDIT_TIMEOUT (64)
``0x024``   ``REPLAY``          RW      [15:0] REPLAY_TIMEOUT (2048), [19:16] REPLAY_MAX (4).
                                        The replay timer runs with a period of
                                        max(REPLAY_TIMEOUT, ACK_TIMEOUT + 256) cycles; 0
                                        turns it off. A receiver in its error state repeats
                                        its nak every max(REPLAY_TIMEOUT/2, 256) cycles, at
                                        0 every 256, and at once for a bad CTRL or IDLE flit
                                        or a flit the RX gearbox marked received there 256 or
                                        more cycles after its last nak (adapter section, retry
                                        engine). REPLAY_MAX replays in a row without ack
                                        progress request a retrain; 0: never. Every setting
                                        from 1 to 15 is legal. A retrain's or an L1 exit's own
                                        replay is not counted, so no retrain follows one at
                                        any setting; words lost on the wire cost one replay,
                                        which at 1 requests a retrain
``0x028``   ``TRAIN_TMO``       RW      [23:0] TRAIN_TIMEOUT (200000)
``0x02C``   ``RELOCK``          RW      [23:0] RELOCK_TIME (1000)
``0x030``   ``PATTERN``         RW      [15:0] PATTERN_WORDS (256), [23:16] PATTERN_ERR_MAX (0)
``0x034``   ``SB_TMO``          RW      [15:0] SB_TIMEOUT (4096): remote access timeout,
                                        counted from the start (send and wait); the access
                                        ends once the cycles waited reach it or exceed it
``0x038``   ``EQ``              RW      [3:0] TX_EQ_PRESET (0), [7:4] RX_EQ_PRESET (0)
``0x03C``   ``TRAIN_RESEND``    RW      [15:0] RESEND_PERIOD (1024): training request repeat
                                        period in link cycles; while the partner's response
                                        of an exchange substate is missing the LTSM sends
                                        its request again ``RESEND_PERIOD`` + 2 cycles after
                                        the last one (link training section, lost and
                                        corrupted messages); 0 sends no repeat. A new value
                                        applies from the next request sent
``0x040``   ``STATUS``          RO      [4:0] LTSM state, [7:5] LSM state, [9:8] rate, [10] half
                                        width, [12:11] format, [13] link up, [17:14] reversed
                                        per module (this die's transmitter drives the lanes
                                        reversed: the partner's receiver found the wiring
                                        reversed), [25:18] retry buffer used
``0x044``   ``OUTSTANDING``     RO      [7:0] writes outstanding, [15:8] reads outstanding
``0x048``   ``LANE_FAIL``       RO      failed-lane mask word of the receive direction (the lanes
                                        this die's receiver found failed; the partner's
                                        ``LANE_FAIL`` gives the other direction):
                                        ``LANE_FAIL_SEL`` selects module and 32-bit word
``0x04C``   ``LANE_FAIL_SEL``   RW      [1:0] word, [3:2] module (0)
``0x050``   ``LANE_SEL``        RW      [7:0] physical lane for ``LANE_ERR``, ``m*PHY_LANES +
                                        p`` (0)
``0x054``   ``LANE_ERR``        RO      [15:0] error counter of the selected lane, saturating:
                                        last training compare, then valid framing errors in
                                        data mode (below)
``0x060``   ``INT_STATUS``      W1C     bit per ``err_code_e`` [14:1] (``CRC``, ``SEQ``,
                                        ``REPLAY_ESC``, ``LINK_DOWN_ERR``, ``TRAIN_TIMEOUT``,
                                        ``TRAIN_FAIL``, ``SB_PACKET``, ``SB_STALE``,
                                        ``SB_TIMEOUT``, ``PARAM_MISMATCH``, ``PROTO``,
                                        ``PM_NAK``, ``AXI_LINKLOSS``, ``PHY_LINK``); [16]
                                        ``LINK_UP`` event,
                                        [17] ``LINK_DOWN`` event, [18] ``RR_DONE`` remote access
                                        done (0); set by hardware
``0x064``   ``INT_ENABLE``      RW      as ``INT_STATUS`` (0)
``0x068``   ``ERR_FIRST``       RO      [3:0] code, [8:4] LTSM state, [11:9] LSM state, [31:16]
                                        cycle stamp; [15] valid; of errors in one cycle, the
                                        lowest code. Cleared by ``ERR_CLR``; an error in the
                                        cycle of the clear is captured
``0x06C``   ``ERR_CLR``         W1P     [0] clear ``ERR_FIRST``
``0x080``   ``CNT_FLIT_TX``     RO      flits sent, every flit: DATA new and replayed, CTRL
                                        and IDLE (each counter 32-bit, wraps; one per
                                        ``cnt_e``)
``0x084``   ``CNT_FLIT_RX``     RO      flits received good: every flit that passes the CRC
                                        check and framing, of every kind (DATA new and
                                        replayed, CTRL and IDLE; in Raw every flit); a DATA
                                        flit dropped unchecked in the error state is not
                                        counted (adapter section, retry engine)
``0x088``   ``CNT_CRC_ERR``     RO      CRC errors
``0x08C``   ``CNT_REPLAY``      RO      replays
``0x090``   ``CNT_RETRAIN``     RO      retrains (LTSM entries to RETRAIN)
``0x094``   ``CNT_SB_ERR``      RO      bad sideband packets
``0x098``   ``CNT_PROTO_DROP``  RO      flits dropped for stack, protocol or slot type
``0x09C``   ``CNT_SEQ_ERR``     RO      sequence errors
``0x0A0``   ``CNT_CLR``         W1P     [0] clear all counters; an event in the cycle of the
                                        clear is counted (the counter reads 1)
``0x0C0``   ``RR_ADDR``         RW      [15:0] remote register offset (0)
``0x0C4``   ``RR_WDATA``        RW      [31:0] remote write data (0)
``0x0C8``   ``RR_CMD``          W1P     [0] start remote read, [1] start remote write; while
                                        ``RR_STATUS.BUSY`` the write starts nothing and gets
                                        ``PSLVERR``
``0x0CC``   ``RR_STATUS``       RO      [0] ``BUSY``, [1] ``DONE``, [2] ``ERR`` (timeout of the
                                        send or the wait, or partner error), [3] ``CMD_ERR``
                                        (an ``RR_CMD`` was refused while busy; cleared by the
                                        next accepted ``RR_CMD``, which also clears ``DONE`` and
                                        ``ERR``)
``0x0D0``   ``RR_RDATA``        RO      [31:0] remote read data
==========  ==================  ======  ==========================================================

Lane error counters (``LANE_ERR``): one 16-bit saturating counter per physical lane of the
receive direction, in the logical PHY's pattern compare. During a training compare
(``PAT_VALID`` in MB_REPAIRVAL, ``PAT_LANE_ID`` in MB_REVERSAL and MB_REPAIRMB, ``PAT_LFSR`` in
MT_DATATRAIN) it follows the compare's own count of the lane's mismatching words over the
compare's first ``PATTERN_WORDS`` words (the words the training verdict is taken on; words
after them, while the partner leaves the pattern, are not counted); in the data pattern compare
only the lanes the lane map uses are counted, the others keep their count of the lane ID
compare before. Each training compare restarts the count, also in a retrain. In data mode
(LINKINIT, ACTIVE, L1 and L2 exchanges) every lane of module ``m`` counts each valid framing
error of module ``m``: an aligned lock-step read whose valid word is neither all zeros, nor all
ones, nor the sync valid word (logical PHY section, errors and link health); data words are
scrambled and carry no per-lane check, so the valid lane's framing is what the receiver can
attribute to a module. A clean lane reads 0 after training. ``LANE_SEL`` values past
``NUM_MODULES x PHY_LANES`` read 0. The read is an indexed select in registered steps (16 lanes,
then the group), never a chain over every lane; ``LANE_ERR`` shows a new ``LANE_SEL`` three link
cycles after its write. Reset clears the counters; there is no software clear.

The remote register agent serves the partner's ``RR_RD_REQ``/``RR_WR_REQ`` on the same register
file (the same offsets; ``RR_*`` registers themselves, ``RR_STATUS`` and ``RR_RDATA`` included,
and ``CMD`` are not remotely writable and answer with the error bit). A remote offset outside
the map answers with the error bit, as locally: an offset with any bit set above bit 11 (the
map's 12 offset bits; ``RR_ADDR`` has 16) is not cut to 12 bits but refused without an access.
The partner's ``RR_STATUS.ERR`` then shows it.

The driver ``sw/dnb_drv.c`` uses the generated header's names (offsets through the
``dnb_regs_t`` layout, fields through the ``_bm``/``_bp`` macros); the RTL uses the generated
``dnb_regs_map_pkg``, so software and RTL take offsets and fields from the one source.

Remote register access, as the driver performs it: wait until ``RR_STATUS.BUSY`` is low;
write ``RR_ADDR`` (and ``RR_WDATA``); write ``RR_CMD``; fail if ``RR_STATUS.CMD_ERR`` is set;
poll until ``BUSY`` is low and ``DONE`` set; fail if ``ERR`` is set; read ``RR_RDATA``. The
timeout ``SB_TMO`` covers the send and the wait: ``SB_TMO`` link cycles after the start the
access ends with ``DONE`` and ``ERR`` and ``ERR_SB_TIMEOUT`` (the compare is at or past the
limit, so lowering ``SB_TMO`` below the cycles already waited ends the access at once). A
request that the sideband queue had not taken by then stays offered (a queue handshake is never
withdrawn) and ``BUSY`` stays high until the queue takes it; its completion is dropped, as any
completion with an old tag.
