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
``ERR_LINK_DOWN``       LSM                 link left ACTIVE for LINKERROR or RESET, or
                                            retrained in Raw format: ``link_up`` falls, the
                                            protocol layer completes every outstanding
                                            request with SLVERR
``ERR_TRAIN_TIMEOUT``   LTSM, LSM           LTSM: substate timer expired: TRAINERROR, then
                                            RESET and a new training if ``LINK_EN``. LSM: its
                                            parameter exchange, the wait for the partner or a
                                            PM request unanswered for ``TRAIN_TIMEOUT`` cycles:
                                            LINKERROR
``ERR_TRAIN_FAIL``      LTSM                no usable lanes or rate left: TRAINERROR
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
``ERR_PM_NAK``          LSM                 partner refused PM entry: stay ACTIVE (this
                                            release never refuses: no register disables PM)
``ERR_AXI_LINKLOSS``    RX bridge           outstanding requests answered with SLVERR
``ERR_PHY_LINK``        logical PHY         in data mode, a deskew FIFO overflow, a loss of
                                            forwarded-clock or PLL lock, or a run of bad valid
                                            words: retrain (logical PHY, errors and link health)
======================  ==================  ==================================================

A flit that fails CRC is never delivered, whatever it carried (data, an ack or credits);
sequence numbers, acks and credit counts are designed so that dropping it loses nothing
(formats section). A bad sideband packet is never acted on.
