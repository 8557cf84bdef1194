Link training state machine
===========================

The LTSM (``rtl/ltsm``) trains the mainband over the sideband and then keeps the link's
physical state: ACTIVE, RETRAIN, the low-power states and TRAINERROR. It drives the logical
PHY through ``dnb_phy_ctrl_if``, the front end's rate and equalization through ``dnb_fe_if``,
exchanges ``SBC_TRAIN`` messages through one transmit and one receive ``dnb_sb_msg_if``, and
answers the adapter on the RDI state signals.

States and substates
--------------------

The state encoding is ``dnb_pkg::ltsm_state_e``; its value is also the substate index in the
training message opcodes and the ``STATUS`` LTSM state field. The codes: RESET 0, SBINIT 1,
MB_PARAM 2, MB_CAL 3, MB_REPAIRCLK 4, MB_REPAIRVAL 5, MB_REVERSAL 6, MB_REPAIRMB 7,
MT_SPEEDIDLE 8, MT_DESKEW 9, MT_DATATRAIN 10, MT_LINKSPEED 11, MT_REPAIR 12, LINKINIT 13,
ACTIVE 14, RETRAIN 15, L1 16, L2 17, TRAINERROR 18. Every substate from SBINIT to LINKINIT is an *exchange substate*:

1. On entry the LTSM sets up the PHY for the substate (patterns, compare, rate), clears the
   substate timer and sends the request ``{state, 0}`` when its own side is ready (below).
2. When it has received the partner's request for this substate and its own side has the
   result the response needs, it sends the response ``{state, 1}``.
3. It leaves the substate when it has both sent its response and received the partner's
   response, three cycles later (the lane decision pipeline needs them). The next state
   depends on both sides' results, which both LTSMs see (they exchanged them), so both take
   the same branch.
4. If the substate timer reaches ``CTRL.TRAIN_TIMEOUT`` first, it goes to TRAINERROR.

==================  ================================================  ==============================
Substate            Local work before sending the response            Exit (both responses seen)
==================  ================================================  ==============================
``SBINIT``          none (entered from RESET when ``LINK_EN`` is set  MB_PARAM if the partner's
                    and the adapter does not request RESET); a        response carries this die's
                    repeated SBINIT request (the partner restarted)   sideband version
                    sends the response again                          (``LT_SB_VERSION``), else
                                                                      TRAINERROR
``MB_PARAM``        compute the agreed rate (lower of both max        MB_CAL; TRAINERROR if the
                    rates, after ``RATE_CAP``), width (half if        partner has another lane
                    either offers half only), link modules (lower     count or spares
                    module count) and narrow mode (partner's lane
                    words narrower); set ``fe.rate``
``MB_CAL``          wait ``relock_time`` and ``pll_lock``             MB_REPAIRCLK
``MB_REPAIRCLK``    every module's ``rx_clk_lock`` high; a module     MB_REPAIRVAL if all modules
                    not locked ``relock_time`` cycles after entry     locked on both sides, else
                    takes its forwarded clock from the track lane     TRAINERROR
                    (clock repair: ``fe.rx_clk_trk[m]``, kept until
                    RESET) and gets another ``relock_time``; the
                    response reports the modules locked
``MB_REPAIRVAL``    TX sends ``PAT_VALID`` once the partner's         MB_REVERSAL if every module
                    request arrived; RX compares ``pattern_words``    of both sides has a good
                    words on the valid lane and, as its spare copy,   valid lane or a good spare
                    on link lane ``PHY_LANES-1`` (valid repair,       copy, else TRAINERROR
                    below)
``MB_REVERSAL``     TX sends ``PAT_LANE_ID`` (reversal off); RX       MB_REPAIRMB; each TX sets
                    decides ``rev_detect`` per module                 ``reverse`` from the partner's
                                                                      response
``MB_REPAIRMB``     TX sends ``PAT_LANE_ID`` (reversal on); RX marks  MT_SPEEDIDLE if every module
                    failed lanes (``cmp_err_mask``)                   can run at full or half
                                                                      width (below), else
                                                                      TRAINERROR; the masks of
                                                                      both directions are applied
``MT_SPEEDIDLE``    set ``fe.rate``; wait ``relock_time`` and         MT_DESKEW
                    ``pll_lock`` (PLL relock after a rate change)
                    before the request goes; then, from the
                    partner's request (its PLL, which drives the
                    forwarded clock, has relocked), every module's
                    ``rx_clk_lock`` with the clock repair of
                    MB_REPAIRCLK (a forwarded clock lost in ACTIVE
                    is repaired in the retrain)
``MT_DESKEW``       TX sends ``PAT_DESKEW`` once the partner's        MT_DATATRAIN if both sides
                    request arrived; RX ``deskew_start``, waits for   aligned, else TRAINERROR
                    ``deskew_done`` (data lanes that miss the
                    deadline or overflow are mapped out and do not
                    stop the alignment; a valid lane does)
``MT_DATATRAIN``    TX sends ``PAT_LFSR`` once the partner's          MT_LINKSPEED
                    request arrived; RX compares ``pattern_words``
                    words (``cmp_err_mask``, which also marks the
                    lanes the deskew mapped out)
``MT_LINKSPEED``    result good = no lane outside the applied mask    LINKINIT if both good;
                    failed in DATATRAIN on the local RX (only the     MT_REPAIR if a failed lane
                    lanes the map uses have a DATATRAIN verdict)      can be replaced by a spare or
                                                                      by going to half width;
                                                                      MT_SPEEDIDLE one rate lower
                                                                      otherwise (if not at the
                                                                      lowest rate); else TRAINERROR
``MT_REPAIR``       add the failed lanes to ``fail_mask``; choose     MT_SPEEDIDLE at the same rate
                    half width if some module has more than
                    ``SPARES`` failed lanes, and the half per module
``LINKINIT``        pulse ``lfsr_reset``; TX and RX to data mode      ACTIVE
==================  ================================================  ==============================

Mixed pairs (logical PHY section): dies with different ``MAX_RATE`` (lane word widths) or
module counts train to the lower rate and on the *link modules*, modules ``0 .. ML-1`` with
``ML`` the lower module count, both from the MB_PARAM requests (module count and lane word
width fields). From the MB_PARAM exit until RESET every per-module verdict counts the link
modules only: the forwarded clocks waited for and repaired (a module without a partner counts
as locked), the valid lanes of MB_REPAIRVAL, the lane masks (compare results of the other
modules are cleared) and the lane mask responses of MB_REPAIRMB and MT_DATATRAIN (one per link
module each way). ``dnb_phy_ctrl_if.link_modules`` and ``narrow`` tell the PHY. A pair that
cannot link still fails with a named cause: another lane count or spares in MB_PARAM
(``ERR_PARAM_MISMATCH``), no locked clock, valid lane or usable width on the link modules
(``ERR_TRAIN_FAIL``).

Valid repair: a module whose valid lane failed ``PAT_VALID`` while its link lane
``PHY_LANES-1`` (the last spare) passed it carries its valid lane on that spare from then on,
until RESET: the receiver reads its valid words from link lane ``PHY_LANES-1``
(``dnb_phy_ctrl_if.rx_vld_spare[m]``), the partner's transmitter drives every valid word
(patterns and data) on link lane ``PHY_LANES-1`` as well (``tx_vld_spare[m]``, from the
partner's MB_REPAIRVAL response), and that lane is failed in that direction's mask from
MB_REPAIRMB on, so the map never gives it data. ``PAT_VALID`` is sent on physical lanes 0 and
``PHY_LANES-1`` too, so the spare copy is found whether the wiring is reversed or not (reversal
is decided only later).

Clock repair: the track lane carries ``PAT_TRACK`` whenever the mainband is on, a clock
pattern the front end can lock to. ``fe.rx_clk_trk[m]`` (a flat output of the top,
``fe_rx_clk_trk_o``) asks the receiving front end to take module ``m``'s forwarded clock from
its track lane; the LTSM sets it for a module whose ``rx_clk_lock`` stays low ``relock_time``
cycles in MB_REPAIRCLK or MT_SPEEDIDLE, and clears it in RESET. In MT_SPEEDIDLE that wait starts
only when this die's own relock is done and the partner's MT_SPEEDIDLE request has arrived: the
partner sends that request only once its PLL has relocked at the new rate, so a partner that
enters MT_SPEEDIDLE late never makes a healthy forwarded clock look lost (the repair would stay
until RESET). The front end's lock status
for the track clock comes back on the same ``rx_clk_lock[m]``.

Lane masks: each direction of the link has its own failed-lane mask, found by the receiving
die and sent in its response (``MB_REPAIRMB``, ``MT_DATATRAIN``). Each receiver applies the
mask it found (``dnb_phy_ctrl_if.fail_mask``) and each transmitter the mask its partner
reported (``tx_fail_mask``), so the two ends of every direction apply the same map and a lane
that fails in one direction stays in use in the other. The repair and width decisions count
the union of both directions' masks, so both dies take the same branch. Width is link wide:
if either direction needs half width, both use it (``MT_REPAIR`` carries the choice both ways
and both take the OR). The width and repair decisions count the failed lanes of the union per
module in a registered pipeline, over three windows: the whole module, the lower half window
(lanes ``0 .. LANES/2+SPARES-1``) and the upper half window (``LANES/2 .. PHY_LANES-1``). Full
width needs at most ``SPARES`` failed lanes in the module; half width needs at most ``SPARES``
in one half window, and uses the lower half if its window qualifies, else the upper
(``half_upper[m]``, to the PHY for both directions). The lane map's shift reaches ``SPARES``
lanes, which is why a half window may hold no more failed lanes than the spares. Both dies
count the same union and take the same half; the half is not exchanged.

Non-exchange states:

* ``RESET``: PHY off (the receiver's deskew back in its unaligned pass-through, as in every
  state with the mainband off: logical PHY section, receive); stays until ``CTRL.LINK_EN``;
  entered from every state on reset and from TRAINERROR after ``train_timeout`` cycles.
* ``ACTIVE``: PHY in data mode, ``state_sts`` = ``RDI_ACTIVE``. Leaves on the adapter's
  ``RDI_REQ_RETRAIN``, ``CTRL.RETRAIN_REQ``, a partner's RETRAIN request or the PHY's
  ``deskew_fail`` (link health: deskew, clock-lock or valid-framing loss, logical PHY section;
  request info[0] = 0) (to RETRAIN), on a partner's SBINIT request (the partner restarted: to
  RESET, sequence table below), on
  ``RDI_REQ_L1``/``RDI_REQ_L2`` (to L1/L2 after the exchange), on ``RDI_REQ_RESET`` (RESET).
* ``RETRAIN``: exchange substate (request info[0] tells whether the adapter asked); exit to
  MT_SPEEDIDLE, keeping the rate, reversal and masks (the DATATRAIN that follows finds a lane that
  failed while active).
* ``L1``: exchange on entry (the state reported stays ``RDI_ACTIVE`` and the mainband in data
  mode until the exchange is done; a response with info[0] = 0 returns to ACTIVE; the
  adapter's ``RDI_REQ_RETRAIN`` before the exchange is done leaves to RETRAIN: the adapter
  gives up a PM entry the partner never joined, adapter section, PHY entry time-out); then
  mainband off (``TXM_OFF``), state kept, no substate timer; ``RDI_REQ_ACTIVE`` or a
  partner's MT_SPEEDIDLE request leaves to MT_SPEEDIDLE, a partner's RETRAIN request to
  RETRAIN, ``RDI_REQ_RESET`` to RESET. The MT_SPEEDIDLE .. LINKINIT path that follows reports
  ``RDI_RETRAIN``.
* ``L2``: exchange on entry (left for RETRAIN on ``RDI_REQ_RETRAIN`` before it is done, as
  in L1); mainband off; after the exchange leaves only to RESET (state lost), on
  ``RDI_REQ_RESET`` or a partner's SBINIT message.
* L1 and L2 entry: each die turns its mainband off as soon as its own exchange is done, so the
  die that finishes first stops its forwarded clocks while the partner may still wait for its
  response, in data mode. From the partner's request until the exchange ends (the partner can
  end its exchange only once it has this die's response) the LTSM raises
  ``dnb_phy_ctrl_if.pm_entry``, with ``tx_mode``, and the logical PHY holds a forwarded-clock
  loss instead of reporting it (logical PHY section, errors and link health). The window is
  part of the exchange, so the substate timer bounds it.
* ``TRAINERROR``: sends ``TRAINERROR`` (info = the failed state) once, ``state_sts`` =
  ``RDI_LINKERROR``, logs ``ERR_TRAIN_TIMEOUT``, ``ERR_PARAM_MISMATCH`` (a failed exit of
  SBINIT or MB_PARAM: another sideband version, lane count or spares) or
  ``ERR_TRAIN_FAIL`` (any other failure, or the partner's TRAINERROR message), so
  ``ERR_FIRST`` names the cause. A timeout in MB_REVERSAL or MB_REPAIRMB after the partner's
  request came (it sends ``PAT_LANE_ID``) with ``cmp_words`` still zero is a failure too
  (``ERR_TRAIN_FAIL``, not ``ERR_TRAIN_TIMEOUT``): the compare never started because some
  module never had more than a quarter of its lanes match, fewer than half width needs, so no
  usable lanes are left; after ``train_timeout``
  cycles goes to RESET and trains again if ``LINK_EN``. A TRAINERROR message from the partner
  sends the local LTSM to TRAINERROR too.

Sideband messages and state
---------------------------

No training message is acted on before the local LTSM reaches the state that expects it.
The training receive queue is a FIFO of depth 4 in front of the LTSM; its head message with
substate index ``s`` is handled by the current state ``c`` as follows:

=====================  ======================================================================
Case                   Action
=====================  ======================================================================
``s`` = ``c``          acted on (request: remembered until the response can be sent, and a
                       repeated request after the response went sends the response again;
                       response: remembered as the partner's result) and popped
SBINIT request in any  the partner restarted its training: popped and remembered as an early
other state but        SBINIT request, and the LTSM goes to RESET (and from there to SBINIT
RESET, TRAINERROR,     when ``LINK_EN`` is set, where it answers the remembered request).
SBINIT and L2          Checked before the repeat below, with one exception: the first SBINIT
                       request in MB_PARAM before the partner's MB_PARAM request is a repeat
                       (the partner may still be in SBINIT: it missed this die's response, or
                       resent its request just before that response reached it); a second one
                       there is a restart. A restarted partner answered that way has the
                       response but not the request, and in SBINIT the request is repeated
                       also while the partner's request is missing, so the second one comes
Request of the         the partner missed this die's response there (it is at most one state
previous state ``p``   behind): popped, and the response(s) of ``p`` are sent again (``p`` is
                       the exchange state this die left by its normal exit; not in RESET or
                       TRAINERROR)
Request of a later     the partner is ahead (its state machine left ``c`` first). While this
state the partner may  die has the partner's request and response(s) of ``c`` it leaves ``c``
be in                  without the queue, and the request is held at the head until the local
                       LTSM reaches ``s``. While one of them is still missing (lost, or the
                       partner restarted and sends it anew), the request is popped and
                       remembered (the early-request entry below), because the partner's
                       repeat of the missing message queues behind it. Within SBINIT .. LINKINIT
                       these are the requests of ``c+1`` .. LINKINIT, MT_SPEEDIDLE in
                       MT_LINKSPEED and MT_REPAIR, and in LINKINIT also RETRAIN, L1 and L2
                       (the partner may be in ACTIVE already); MT_SPEEDIDLE in RETRAIN;
                       MT_SPEEDIDLE and RETRAIN in L1 (the exit requests below)
``TRAINERROR``         acted on in every state but RESET and TRAINERROR: go to TRAINERROR
Exit requests of a     held (or remembered, as the row above says), and they end the state at
resting state          once: RETRAIN request in ACTIVE (to RETRAIN); MT_SPEEDIDLE request in
                       RETRAIN; MT_SPEEDIDLE or RETRAIN request in L1 after its exchange;
                       SBINIT message in L2 (to RESET)
Early requests         popped and remembered in one entry with their info field, acted on
                       (response sent) on the next entry to that state: SBINIT request in
                       RESET or TRAINERROR, L1 or L2 request in ACTIVE, and the requests of a
                       later state above. The next entry to any state other than RESET ends
                       the memory, except that ACTIVE keeps a RETRAIN, L1 or L2 request
                       remembered in LINKINIT (a remembered RETRAIN request ends ACTIVE, and
                       in L1 after its exchange a remembered RETRAIN or MT_SPEEDIDLE request
                       ends L1, as a held one does); a TRAINERROR message in RESET or
                       TRAINERROR cancels it. The remembered request is taken in the entry
                       cycle, while the queue head waits one cycle
Response of the        a late duplicate of the response this die took there (the partner
previous state ``p``   answered a repeated request again): popped and dropped silently, no
                       error (not in RESET or TRAINERROR)
Anything else          stale: dropped, ``ERR_SB_STALE`` logged. This includes every other
                       response of a state other than ``c`` (the partner responds only to this
                       die's request, which goes only in the response's own state), and the
                       leftovers of an abandoned
                       training (a RETRAIN, L1 or L2 message in SBINIT .. MT_REPAIR, any
                       message but an SBINIT request in RESET and TRAINERROR)
=====================  ======================================================================

Lost and corrupted messages: the sideband drops a bad packet (``ERR_SB_PACKET``). The LTSM
sends its request again ``R`` + 2 link cycles after it last sent it, ``R`` being the *resend
period* ``TRAIN_RESEND.RESEND_PERIOD`` (registers section; reset value 1,024, several sideband
round trips; the 2 cycles are the repeat timer's registered decision), while the partner's
response is missing (in SBINIT also while the partner's request is missing), and answers every
repeated request with its response again (for the current state, or for the previous one as
above). A period of 0 sends no repeat: a lost message then ends in the substate timeout. A
period shorter than one exchange sends repeats in a fault-free training as well, which are
harmless duplicates (below). No queue head can keep such a repeat away: a request of a
later state is held only once this die has the partner's request and response, and popped and
remembered while one of them is missing. So one lost or corrupted request or response of any
substate costs at most the resend period plus one exchange of that state (request and
response, about 150 link cycles with the test bench's sideband delay): ``R`` + 176 link cycles
in all, 1,200 at the reset value, instead of a TRAINERROR; duplicates are harmless because a
request is idempotent in its state and a response of another state is dropped. A lost SBINIT
response is answered the same way (the first SBINIT request in MB_PARAM is a repeat); should
the repeated response be lost as well, the next SBINIT request is a restart, which costs one
more resend period and an SBINIT exchange. A partner that restarts while this die trains costs
at most one resend period and two SBINIT exchanges more than a training. These bounds are
derived from the design; the training sweeps of the test plan measure the first at the reset
value and at a period of 256 (``phy_pair_*_sbsweep``, ``make test`` and ``make regress``),
the LTSM bench the period itself (``ltsm_*/resend*``). A lost TRAINERROR message is not
repeated: the partner then reaches TRAINERROR through its own timeout.

The training order is the encoding order from SBINIT to LINKINIT, with MT_SPEEDIDLE to
MT_REPAIR forming a loop: within MBTRAIN a message for MT_SPEEDIDLE is "after" the current
state when the current state is MT_LINKSPEED or MT_REPAIR (the loop goes round again).

Resting states (RESET, TRAINERROR, ACTIVE, L1 and L2 after their exchange) have no substate
timer, so they hold only messages that end them at once; a held message there that the local
side never acts on would block the queue for good, with a TRAINERROR message waiting behind
it. The early requests are remembered instead: an SBINIT request so that a partner retrying
while this die stays in RESET (``LINK_EN`` low) cannot fill the queue and, through the shared
receive crossing, block the other sideband classes; an L1 or L2 request because the local
adapter may never ask for the same state (the partner then times out in L1 and its
TRAINERROR message reaches this die). A repeated SBINIT request in SBINIT (the partner
restarted its training) sends the response again.

Because a die leaves a substate only after it has received the partner's response, and the
partner sends that response only in the same substate, a partner is at most one substate
ahead: at most the request of the next substate waits at the head of the queue (or in the
one-entry memory), and the queue, of depth 4, does not fill. A held head never blocks a message
this die still needs: it is held only when the partner's request and response of the current
state are there, and the partner sends nothing for the current state after them but repeats
that this die does not need. The same argument, with in-order delivery on the sideband, bounds a
repeated
request: it reaches this die while this die is in its state or in the next one.

Rate step: when MT_LINKSPEED steps the rate down, the failed-lane masks and the width go back
to those found in MB_REPAIRMB (the static faults): lanes that failed the data pattern at the
higher rate are tried again at the lower one.

Timers
------

All timers count link clock cycles and are set by registers with short test-length values:
``train_timeout`` (per substate, reset value 200,000 cycles = 400 us), ``relock_time``
(minimum PLL relock wait after a rate change, reset value 1,000 cycles, and ``pll_lock`` must
be high as well), ``pattern_words`` (training pattern length, reset value 256 words),
``resend_period`` (request repeat, ``TRAIN_RESEND``, reset value 1,024 cycles, above; a down
counter as the others, loaded at every request sent and whenever no repeat is waited for).
Tests use
``train_timeout`` = 20,000, ``relock_time`` = 64 and ``pattern_words`` = 64. The substate timer
restarts on every state change; the relock timer restarts on every state change and in the
first cycle of MB_CAL and MT_SPEEDIDLE, when the rate is put on ``fe.rate``. Both count down
from the register value to zero, so expiry is a zero test. ``relock_time`` must cover the
front end's delay from a rate change to ``pll_lock`` falling: the LTSM takes ``pll_lock``
high after the wait as locked. ``pll_lock`` and ``rx_clk_lock`` come from the analog front end
asynchronously and are taken through ``dnb_tech_sync`` (two stages) once, in the LTSM, before
any use; the logical PHY's link health monitor reads the same synchronized copies
(``dnb_phy_ctrl_if.pll_lock`` and ``clk_lock``).

Structure
---------

======================  =====================================================================
File                    Function
======================  =====================================================================
``dnb_ltsm``            unit top: state register, next-state logic, context flags, error and
                        counter events, status to the register file
``dnb_ltsm_out``        PHY setup (modes, patterns, compare and deskew starts, scrambler
                        reset, reversal) and RDI state per state, registered
``dnb_ltsm_msg``        classification of the training receive queue head (table above)
``dnb_ltsm_xchg``       exchange flags, local work per substate, transmit message register
``dnb_ltsm_rate``       agreed rate and width, current rate, width and reversal, relock wait
``dnb_ltsm_lanes``      failed-lane masks, repair and width decisions
``dnb_ltsm_clk``        forwarded-clock lock wait and clock repair (track lane)
``dnb_ltsm_timer``      programmable down counter (substate timeout, relock wait, request repeat)
======================  =====================================================================

Assertions (``dnb_ltsm_chk``, bound by ``dnb_ltsm_bind``): legal state and one state group at
a time, transmit queue handshake, every receive head classified exactly once, a head held
only in ACTIVE and L2, in the cycle a remembered request is taken, or once the partner's
request and response of the state are there, no message acted on in a state that does not
accept it, the fixed exits of RESET and TRAINERROR and the
entry of ACTIVE, one-cycle PHY pulses, the PM entry window (open from the cycle after this
die's L1/L2 response is loaded until its exchange is done, and only within a timed L1/L2
exchange in data mode), and the invariant of the next paragraph;
``dnb_ltsm_lanes_chk``: the failed-lane masks change only on a clear, the MB_REPAIRMB
application (to its findings, also applied at a rate step down) or the MT_REPAIR application
(adding lanes only), so they only grow between two such points; ``dnb_ltsm_rate_chk``: the agreed rate never above ``MAX_RATE``, the
current rate never above the agreed one and changing only at the MB_PARAM exit, a step down
of one or RESET, ``fe.rate`` changing only after the first cycle of MB_CAL or MT_SPEEDIDLE;
``dnb_ltsm_clk_chk``: a clock repair bit set only in MB_REPAIRCLK or MT_SPEEDIDLE for a module
not locked, cleared only in RESET, and the wait over with a clock unlocked only after a
repair was tried.

Early messages: popping a message is not acting on it. The property that makes "no sideband
message is acted on before the local state machine reaches the state that expects it" exact
is: a training response is loaded for transmission only in the state its substate index
names, after the first cycle of that state, and only once the partner's request for that
state has been popped in that state or a request remembered as early was taken at the entry
to that state. The checker tracks the requests received and remembered independently of the
exchange flags (from the receive queue handshake and the head classification) and fails on a
response loaded otherwise. Popping an early request in RESET, TRAINERROR or ACTIVE, or an
L1/L2 request that is never answered, is allowed. The one response sent outside its own state
is the repeat of the previous state's responses, and only after the partner's repeated request
of that state was popped (this die acted in that state already); the checker holds it to that.
