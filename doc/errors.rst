Error handling
==============

Every error is a one-cycle event on the source unit's error vector in ``dnb_csr_if`` (bit =
``dnb_pkg::err_code_e``). The register file sets the code's bit in ``INT_STATUS``, raises
``irq`` when the bit is enabled in ``INT_ENABLE``, and captures the first error since the last
clear in ``ERR_FIRST`` (code, LTSM state, LSM state, and the low 16 bits of a free-running
cycle counter). Counters count in ``CNT_*``.

======================  ==================  ==================================================
Error                   Source              Action
======================  ==================  ==================================================
``ERR_CRC``             retry RX            flit dropped, nak, replay (``CNT_CRC_ERR``); also a
                                            DATA flit out of sequence (the sequence number is
                                            in the CRC) and a framing error of the RX gearbox
``ERR_SEQ``             retry RX            256B DATA flit whose ``seq`` field differs from the
                                            expected number while its CRC passed: as CRC
                                            error (``CNT_SEQ_ERR``)
``ERR_REPLAY_ESC``      retry TX            ``REPLAY_MAX`` replays without ack progress:
                                            retrain requested; no flit is lost (the buffer
                                            is kept and replayed after the retrain)
``ERR_LINK_DOWN``       LSM                 link left ACTIVE for LINKERROR or RESET (also on
                                            a protocol reset, integration section, resets),
                                            or retrained in Raw format: ``link_up`` falls,
                                            the protocol layer completes every outstanding
                                            request with SLVERR
``ERR_TRAIN_TIMEOUT``   LTSM, LSM           LTSM: substate timer expired (not for a lane
                                            ID compare that found no usable lanes, below):
                                            TRAINERROR, then RESET and a new training if
                                            ``LINK_EN``. LSM: its
                                            parameter exchange, the wait for the partner or a
                                            PM request unanswered for ``TRAIN_TIMEOUT`` cycles:
                                            LINKERROR
``ERR_TRAIN_FAIL``      LTSM                no usable lanes or rate left: TRAINERROR. Also a
                                            lane ID compare (MB_REVERSAL, MB_REPAIRMB) whose
                                            substate timer expires while the partner sends
                                            the pattern (its request came) and no word was
                                            compared (some module never had more than a
                                            quarter of its lanes match, fewer than half
                                            width needs), and the partner's TRAINERROR
                                            message
``ERR_SB_PACKET``       sideband            bad check, class, length or opcode: packet dropped
                                            (``CNT_SB_ERR``); the sender's substate timer or
                                            register-access timeout recovers
``ERR_SB_STALE``        LTSM                training message for an earlier state: dropped
``ERR_SB_TIMEOUT``      register file       remote register access without completion:
                                            ``RR_STATUS.ERR``
``ERR_PARAM_MISMATCH``  LSM                 no common format, a different trained rate, a
                                            partner pool out of range, or a response naming
                                            another format: LINKERROR
``ERR_PROTO``           retry RX, bridges   DATA flit for a destination not enabled or with
                                            a reserved slot type: rejected before it is
                                            acknowledged (CRC formats: not delivered, nak,
                                            replay; Raw: dropped), ``CNT_PROTO_DROP``; or an
                                            unsupported TKEEP pattern (bridges)
``ERR_PM_NAK``          LSM                 PM entry given up or refused: stay ACTIVE, or
                                            retrain after a PHY entry time-out
``ERR_AXI_LINKLOSS``    RX bridge           outstanding requests answered with SLVERR
``ERR_PHY_LINK``        logical PHY         in data mode, a deskew FIFO overflow, a loss of
                                            forwarded-clock or PLL lock, or a run of bad valid
                                            words: retrain (logical PHY, errors and link
                                            health); not for the partner's forwarded clocks
                                            stopping in an orderly L1 or L2 entry
======================  ==================  ==================================================

Every code of bits 1 to 14 reaches ``INT_STATUS`` at the top: the register file ORs the
error vectors of the LTSM, the adapter (LSM, retry engine, unpacker), the logical PHY, the
sideband controller, both protocol bridges (their link-clock side) and the remote register
agent. Some are raised only by a fault no channel or sideband error makes:

* ``ERR_SEQ``: the CRC covers the sequence number (formats section), so a flit whose
  ``seq`` field differs from the expected number while its CRC passes comes only from a
  transmitter that wrote a wrong field, or a CRC collision; channel errors give ``ERR_CRC``;
* ``ERR_SB_STALE``: a training message for an earlier state, as a duplicate or a delayed
  sideband packet gives it;
* ``ERR_PROTO``: a good DATA flit for a destination not enabled or with a reserved slot type
  (only a partner that sends one), a message the RX bridge cannot decode (likewise), or a
  stream beat with a TKEEP pattern the TX bridge does not carry (the local SoC's stream port,
  the one of these a test can drive at the top);
* ``ERR_PM_NAK``: a PM entry given up: the partner answered ``LM_PM_NAK`` (its drain timed
  out), the answer to the die's ``LM_PM_REQ`` did not come in time (a sideband packet
  dropped), the die's own PM drain timed out (a retry buffer that could not empty), the PHY
  did not enter L1 or L2 within ``TRAIN_TIMEOUT/2`` after the ``LM_PM_ACK`` exchange (the
  partner never asked: the LSM retrains), ``CTRL.PM_DENY`` refused a local request, a local
  request came outside ``LS_ACTIVE`` for another state than the one the die is in, or a
  local L2 request met an L1 entry already past its drain (adapter section, link state
  manager).

A flit that fails CRC is never delivered, whatever it carried (data, an ack or credits);
sequence numbers, acks and credit counts are designed so that dropping it loses nothing
(formats section). A bad sideband packet is never acted on.
