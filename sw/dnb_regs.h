/*
 * dnb_regs.h: register offsets and fields of the Danube-D2D die-to-die link controller, as the
 * registers section of the specification defines them (same values as rtl/regs/dnb_regs_pkg.sv).
 */
#ifndef DNB_REGS_H
#define DNB_REGS_H

#define DNB_ID              0x000u
#define DNB_CAP0            0x004u
#define DNB_CAP1            0x008u
#define DNB_CTRL            0x010u
#define DNB_CMD             0x014u
#define DNB_ARB             0x018u
#define DNB_FLIT_TMR        0x01Cu
#define DNB_ACK_TMR         0x020u
#define DNB_REPLAY          0x024u
#define DNB_TRAIN_TMO       0x028u
#define DNB_RELOCK          0x02Cu
#define DNB_PATTERN         0x030u
#define DNB_SB_TMO          0x034u
#define DNB_EQ              0x038u
#define DNB_STATUS          0x040u
#define DNB_OUTSTANDING     0x044u
#define DNB_LANE_FAIL       0x048u
#define DNB_LANE_FAIL_SEL   0x04Cu
#define DNB_LANE_SEL        0x050u
#define DNB_LANE_ERR        0x054u
#define DNB_INT_STATUS      0x060u
#define DNB_INT_ENABLE      0x064u
#define DNB_ERR_FIRST       0x068u
#define DNB_ERR_CLR         0x06Cu
#define DNB_CNT(n)          (0x080u + 4u * (n))
#define DNB_CNT_CLR         0x0A0u
#define DNB_RR_ADDR         0x0C0u
#define DNB_RR_WDATA        0x0C4u
#define DNB_RR_CMD          0x0C8u
#define DNB_RR_STATUS       0x0CCu
#define DNB_RR_RDATA        0x0D0u

#define DNB_ID_VALUE        0x444E4231u

/* CTRL */
#define DNB_CTRL_LINK_EN        (1u << 0)
#define DNB_CTRL_IDLE_FILL      (1u << 1)
#define DNB_CTRL_RATE_CAP(r)    (((r) & 3u) << 2)
#define DNB_CTRL_HALF_WIDTH_CAP (1u << 4)
#define DNB_CTRL_FMT_MASK(m)    (((m) & 7u) << 5)
/* CMD (write one for a pulse) */
#define DNB_CMD_RETRAIN     (1u << 0)
#define DNB_CMD_PM_L1       (1u << 1)
#define DNB_CMD_PM_L2       (1u << 2)
#define DNB_CMD_PM_EXIT     (1u << 3)
/* STATUS */
#define DNB_STATUS_LTSM(s)  ((s) & 0x1Fu)
#define DNB_STATUS_LSM(s)   (((s) >> 5) & 7u)
#define DNB_STATUS_RATE(s)  (((s) >> 8) & 3u)
#define DNB_STATUS_HALF(s)  (((s) >> 10) & 1u)
#define DNB_STATUS_FMT(s)   (((s) >> 11) & 3u)
#define DNB_STATUS_LINK_UP  (1u << 13)
#define DNB_LTSM_ACTIVE     14u
/* RR_CMD / RR_STATUS */
#define DNB_RR_CMD_READ     (1u << 0)
#define DNB_RR_CMD_WRITE    (1u << 1)
#define DNB_RR_STATUS_BUSY  (1u << 0)
#define DNB_RR_STATUS_DONE  (1u << 1)
#define DNB_RR_STATUS_ERR   (1u << 2)
/* INT_STATUS / INT_ENABLE: bit n for error code n (1..13), and these. */
#define DNB_INT_LINK_UP     (1u << 16)
#define DNB_INT_LINK_DOWN   (1u << 17)
#define DNB_INT_RR_DONE     (1u << 18)

#endif /* DNB_REGS_H */
