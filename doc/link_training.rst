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
training message opcodes. Every substate from SBINIT to LINKINIT is an *exchange substate*:

1. On entry the LTSM sets up the PHY for the substate (patterns, compare, rate), clears the
   substate timer and sends the request ``{state, 0}`` when its own side is ready (below).
2. When it has received the partner's request for this substate and its own side has the
   result the response needs, it sends the response ``{state, 1}``.
3. It leaves the substate when it has both sent its response and received the partner's
   response. The next state depends on both sides' results, which both LTSMs see (they
   exchanged them), so both take the same branch.
4. If the substate timer reaches ``CTRL.TRAIN_TIMEOUT`` first, it goes to TRAINERROR.

==================  ============================================  =================================
Substate            Local work before sending the response        Exit (both responses seen)
==================  ============================================  =================================
``SBINIT``          none (entered from RESET when ``LINK_EN`` and  MB_PARAM
                    the sideband receiver has seen any valid
                    packet or after sending the first request)
``MB_PARAM``        compute the agreed rate (lower of both max     MB_CAL
                    rates, after ``RATE_CAP``) and width (half if
                    either offers half only); set ``fe.rate``
``MB_CAL``          wait ``relock_time`` and ``pll_lock``          MB_REPAIRCLK
``MB_REPAIRCLK``    every module's ``rx_clk_lock`` high            MB_REPAIRVAL if all modules
                                                                  locked on both sides, else
                                                                  TRAINERROR
``MB_REPAIRVAL``    TX sends ``PAT_VALID`` once the partner's      MB_REVERSAL if ``vld_ok`` on
                    request arrived; RX compares                  both sides, else TRAINERROR
                    ``pattern_words`` words
``MB_REVERSAL``     TX sends ``PAT_LANE_ID`` (reversal off); RX    MB_REPAIRMB; each TX sets
                    decides ``rev_detect`` per module             ``reverse`` from the partner's
                                                                  response
``MB_REPAIRMB``     TX sends ``PAT_LANE_ID`` (reversal on); RX     MT_SPEEDIDLE if every module
                    marks failed lanes (``cmp_err_mask``)          keeps at least ``LANES/2`` good
                                                                  lanes, else TRAINERROR; the
                                                                  TX applies the mask the
                                                                  partner's RX reported
``MT_SPEEDIDLE``    set ``fe.rate``; wait ``relock_time`` and      MT_DESKEW
                    ``pll_lock`` (PLL relock after a rate change)
``MT_DESKEW``       TX sends ``PAT_DESKEW`` once the partner's     MT_DATATRAIN if both sides
                    request arrived; RX ``deskew_start``, waits    aligned, else TRAINERROR
                    for ``deskew_done``
``MT_DATATRAIN``    TX sends ``PAT_LFSR`` once the partner's       MT_LINKSPEED
                    request arrived; RX compares
                    ``pattern_words`` words (``cmp_err_mask``)
``MT_LINKSPEED``    result good = no data lane in use failed in    LINKINIT if both good;
                    DATATRAIN on the local RX                      MT_REPAIR if a failed lane
                                                                  can be replaced by a spare or
                                                                  by going to half width;
                                                                  MT_SPEEDIDLE one rate lower
                                                                  otherwise (if not at the
                                                                  lowest rate); else TRAINERROR
``MT_REPAIR``       add the failed lanes to ``fail_mask``;         MT_SPEEDIDLE at the same rate
                    choose half width if the good lanes are
                    fewer than ``LANES``
``LINKINIT``        pulse ``lfsr_reset``; TX and RX to data mode   ACTIVE
==================  ============================================  =================================

Lane masks: each direction of the link has its own failed-lane mask, found by the receiving
die and sent in its response (``MB_REPAIRMB``, ``MT_DATATRAIN``); each TX applies the mask its
partner reported and each RX the mask it found, so the two ends of every direction agree.
Width is link wide: if either direction needs half width, both use it (``MT_REPAIR`` carries
the choice both ways and both take the OR).

Non-exchange states:

* ``RESET``: PHY off; stays until ``CTRL.LINK_EN``; entered from every state on reset and from
  TRAINERROR after ``train_timeout`` cycles.
* ``ACTIVE``: PHY in data mode, ``state_sts`` = ``RDI_ACTIVE``. Leaves on the adapter's
  ``RDI_REQ_RETRAIN`` or ``CTRL.RETRAIN_REQ`` or a partner's RETRAIN request (to RETRAIN), on
  ``RDI_REQ_L1``/``RDI_REQ_L2`` (to L1/L2 after the exchange), on ``RDI_REQ_RESET`` (RESET).
* ``RETRAIN``: exchange substate (request info[0] tells whether the adapter asked); exit to
  MT_SPEEDIDLE, keeping the rate, reversal and masks (the DATATRAIN that follows finds a lane that
  failed while active).
* ``L1``: exchange on entry; mainband off (``TXM_OFF``), state kept; ``RDI_REQ_ACTIVE`` or a
  partner's MT_SPEEDIDLE request leaves to MT_SPEEDIDLE.
* ``L2``: exchange on entry; mainband off; leaves only to RESET (state lost).
* ``TRAINERROR``: sends ``TRAINERROR`` (info = the failed state) once, ``state_sts`` =
  ``RDI_LINKERROR``, logs ``ERR_TRAIN_TIMEOUT`` or ``ERR_TRAIN_FAIL``; after ``train_timeout``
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
``s`` = ``c``          acted on (request: remembered until the response can be sent;
                       response: remembered as the partner's result) and popped
``s`` after ``c`` in   held at the head, not popped, until the local LTSM reaches ``s``: the
the training order     partner is ahead (its state machine left ``c`` first)
``s`` before ``c``     stale (a repeat from an earlier state): dropped, ``ERR_SB_STALE`` logged
``TRAINERROR``         acted on in every state: go to TRAINERROR
``RETRAIN`` request    acted on in ACTIVE, L1 (as exit) and held otherwise
=====================  ======================================================================

The training order is the encoding order from SBINIT to LINKINIT, with MT_SPEEDIDLE to
MT_REPAIR forming a loop: within MBTRAIN a message for MT_SPEEDIDLE is "after" the current
state when the current state is MT_LINKSPEED or MT_REPAIR (the loop goes round again), and
RETRAIN and the substates after it are "after" ACTIVE.

Timers
------

All timers count link clock cycles and are set by registers with short test-length values:
``train_timeout`` (per substate, reset value 200,000 cycles = 400 us), ``relock_time``
(minimum PLL relock wait after a rate change, reset value 1,000 cycles, and ``pll_lock`` must
be high as well), ``pattern_words`` (training pattern length, reset value 256 words). Tests use
``train_timeout`` = 20,000, ``relock_time`` = 64 and ``pattern_words`` = 64.
