/* Kintamani-MAC register map: byte addresses on the Wishbone slave, fields, window layouts. */
#ifndef KM_REGS_H
#define KM_REGS_H

/* Windows: address bits [19:16] */
#define KM_WIN_REGS            0x00000u
#define KM_WIN_VL              0x10000u
#define KM_WIN_DISP            0x20000u
#define KM_WIN_ACC             0x30000u
#define KM_WIN_VL_CTR          0x40000u
#define KM_WIN_PORT_CTR        0x50000u
#define KM_WIN_PERM_LOG        0x60000u

/* Identification and configuration (RO) */
#define KM_ID                  0x000u
#define KM_ID_VALUE            0x4B4D4143u /* "KMAC" */
#define KM_VERSION             0x004u
#define KM_VERSION_VALUE       0x00010000u
#define KM_CFG0                0x008u
#define KM_CFG0_NUM_CH_SHIFT   0
#define KM_CFG0_NUM_CH_MASK    0x000000FFu
#define KM_CFG0_NUM_VL_SHIFT   16
#define KM_CFG0_NUM_VL_MASK    0xFFFF0000u
#define KM_CFG1                0x00Cu
#define KM_CFG1_NUM_SCHED_SHIFT 0
#define KM_CFG1_NUM_SCHED_MASK 0x0000FFFFu
#define KM_CFG1_NUM_ACC_SHIFT  16
#define KM_CFG1_NUM_ACC_MASK   0xFFFF0000u
#define KM_CFG2                0x010u      /* BUF_BYTES */

/* Global */
#define KM_CTRL                0x020u
#define KM_CTRL_EN             (1u << 0)
#define KM_CTRL_BE_PROMISC     (1u << 1)
#define KM_CH_EN               0x024u      /* bit c: channel c */
#define KM_BANK                0x028u      /* write only while KM_CTRL_EN = 0 */
#define KM_BANK_SEL            (1u << 0)
#define KM_RATE                0x02Cu      /* shadow bank */
#define KM_RATE_ACTIVE         0x030u      /* RO */
#define KM_RATE_SHIFT(c)       (2u * (c))
#define KM_RATE_MASK(c)        (0x3u << KM_RATE_SHIFT(c))
#define KM_RATE_10G            0u
#define KM_RATE_1G             1u
#define KM_RATE_100M           2u
#define KM_CT_MARKER           0x034u
#define KM_PCF_VL_ID           0x038u
#define KM_STATION_MAC_LO      0x03Cu      /* address [31:0] */
#define KM_STATION_MAC_HI      0x040u      /* [15:0] = address [47:32] */

/* Time and synchronization */
#define KM_SYNC_CTRL           0x100u
#define KM_SYNC_CTRL_ROLE_SHIFT 0
#define KM_SYNC_CTRL_ROLE_MASK 0x00000003u
#define KM_ROLE_FREE           0u
#define KM_ROLE_SM             1u
#define KM_ROLE_SC             2u
#define KM_SYNC_CTRL_DOMAIN_SHIFT 8
#define KM_SYNC_CTRL_DOMAIN_MASK 0x0000FF00u
#define KM_SYNC_CTRL_PRIORITY_SHIFT 16
#define KM_SYNC_CTRL_PRIORITY_MASK 0x00FF0000u
#define KM_OWN_MEMBERSHIP      0x104u
#define KM_IC_DUR              0x108u
#define KM_CC_LOG2             0x10Cu
#define KM_MAX_TX_DELAY        0x110u
#define KM_PRECISION           0x114u
#define KM_SM_DISPATCH         0x118u
#define KM_EXPECTED_PIT        0x11Cu
#define KM_COLDSTART_TIMEOUT   0x120u
#define KM_LISTEN_TIMEOUT      0x124u
#define KM_CS_OFFSET           0x128u
#define KM_CA_OFFSET           0x12Cu
#define KM_THRESHOLDS          0x130u
#define KM_THRESHOLDS_SYNC_SHIFT 0
#define KM_THRESHOLDS_SYNC_MASK 0x0000003Fu
#define KM_THRESHOLDS_ASYNC_SHIFT 8
#define KM_THRESHOLDS_ASYNC_MASK 0x00003F00u
#define KM_PI_SHIFT            0x134u
#define KM_PI_SHIFT_KP_SHIFT   0
#define KM_PI_SHIFT_KP_MASK    0x0000001Fu
#define KM_PI_SHIFT_KI_SHIFT   8
#define KM_PI_SHIFT_KI_MASK    0x00001F00u
#define KM_SLEW_MAX            0x138u      /* [23:0], 2^-24 ns per core cycle */
#define KM_HOST_CORR           0x13Cu      /* signed ns; each write applies once */
#define KM_WIRE_DELAY(c)       (0x140u + 4u * (c))
#define KM_TX_DELAY(c, r)      (0x150u + 16u * (c) + 4u * (r))
#define KM_RX_DELAY(c, r)      (0x180u + 16u * (c) + 4u * (r))
#define KM_TIME_LO             0x1C0u      /* read latches KM_TIME_HI */
#define KM_TIME_HI             0x1C4u
#define KM_IC_NUM              0x1C8u
#define KM_CC_NUM              0x1CCu
#define KM_TIME_STATUS         0x1D0u
#define KM_TIME_STATUS_IC_VALID (1u << 0)
#define KM_TIME_STATUS_CC_VALID (1u << 1)
#define KM_TIME_STATUS_SYNC_OK (1u << 2)
#define KM_SYNC_STATE          0x1D4u
#define KM_SS_INTEGRATE        0u
#define KM_SS_LISTEN           1u
#define KM_SS_CS_WAIT          2u
#define KM_SS_CA_WAIT          3u
#define KM_SS_SYNC             4u
#define KM_SS_STABLE           5u
#define KM_SS_FREE             6u
#define KM_SYNC_MEMBERSHIP     0x1D8u
#define KM_SYNC_LAST_CORR      0x1DCu
#define KM_SYNC_EVENTS         0x1E0u
#define KM_SYNC_EVENTS_CLIQUE_SHIFT 0
#define KM_SYNC_EVENTS_CLIQUE_MASK 0x0000FFFFu
#define KM_SYNC_EVENTS_INTEG_SHIFT 16
#define KM_SYNC_EVENTS_INTEG_MASK 0xFFFF0000u
#define KM_INT_WINDOW          0x1E4u      /* [23:0] ns; 0: integrate on the first IN */
#define KM_MEMB_IGNORE         0x1E8u      /* membership bits not counted */
#define KM_SYNC_CFG            0x1ECu      /* RO; bits 0-2 refuse enabling as SM or SC */
#define KM_SYNC_CFG_FRAME      (1u << 0)
#define KM_SYNC_CFG_PIT_LOW    (1u << 1)
#define KM_SYNC_CFG_PIT_HIGH   (1u << 2)
#define KM_SYNC_CFG_WINDOW_CLAMPED (1u << 3)
#define KM_SYNC_CFG_ASYNC_MINORITY (1u << 4)

/* Rate index r of the per-rate registers */
#define KM_R_10G               0u
#define KM_R_1G                1u
#define KM_R_100M              2u

/* Transmit scheduling */
#define KM_LEAD                0x200u      /* [23:0] ns */
#define KM_LEAD_MASK           0x00FFFFFFu
#define KM_HOL_TIMEOUT         0x204u
#define KM_LAUNCH_COMP(r)      (0x210u + 4u * (r))
#define KM_PATH_LAT(r)         (0x220u + 4u * (r))

/* Buffer */
#define KM_POOL_LIMIT(i)       (0x300u + 4u * (i))
#define KM_POOL_TX_TT          0u
#define KM_POOL_TX_RC          1u
#define KM_POOL_TX_BE          2u
#define KM_POOL_RX_TT          3u
#define KM_POOL_RX_RC          4u
#define KM_POOL_RX_BE          5u
#define KM_REF_LIMIT(c, k)     (0x320u + 16u * (c) + 4u * (k)) /* k: 0 tt, 1 rc, 2 be */

/* Commit */
#define KM_COMMIT              0x400u      /* START = 1 refused (ERR) while locked */
#define KM_COMMIT_START        (1u << 0)
#define KM_COMMIT_CYCLE        0x404u
#define KM_COMMIT_CRC          0x408u      /* zlib crc32 of the commit image */
#define KM_COMMIT_LEAD         0x40Cu
#define KM_TRANSITION          0x410u
#define KM_COMMIT_STATUS       0x414u
#define KM_COMMIT_STATUS_ARMED (1u << 0)
#define KM_COMMIT_STATUS_LOCKED (1u << 1)
#define KM_COMMIT_STATUS_TRANSITION (1u << 2)
#define KM_COMMIT_STATUS_CHECKING (1u << 3)
#define KM_COMMIT_STATUS_DONE  (1u << 4)
#define KM_COMMIT_STATUS_FAILED (1u << 5)
#define KM_COMMIT_STATUS_FROZEN (1u << 6) /* past the point of no return */
#define KM_COMMIT_STATUS_ACTIVE (1u << 8)
#define KM_COMMIT_STATUS_CODE_SHIFT 12
#define KM_COMMIT_STATUS_CODE_MASK 0x0001F000u
#define KM_COMMIT_STATUS_CH_SHIFT 20
#define KM_COMMIT_STATUS_CH_MASK 0x00300000u
#define KM_COMMIT_STATUS_ENTRY_SHIFT 24
#define KM_COMMIT_STATUS_ENTRY_MASK 0xFF000000u
/* COMMIT_STATUS.CODE */
#define KM_COMMIT_OK           0u
#define KM_COMMIT_CRC_BAD      1u
#define KM_COMMIT_DISP_COUNT   2u
#define KM_COMMIT_DISP_ORDER   3u
#define KM_COMMIT_DISP_RANGE   4u
#define KM_COMMIT_ACC_COUNT    5u
#define KM_COMMIT_ACC_ORDER    6u
#define KM_COMMIT_ACC_EMPTY    7u
#define KM_COMMIT_ACC_WINDOWS  8u
#define KM_COMMIT_BUS          9u
#define KM_COMMIT_LATE         10u
#define KM_COMMIT_RECHECK      11u
#define KM_COMMIT_NO_CYCLE     12u
#define KM_COMMIT_CC_LEN       13u
#define KM_COMMIT_SYNC_LOST    14u
#define KM_COMMIT_NEXT_FIELD   15u         /* w1 selector or w2/w3 free-by time wrong */
#define KM_COMMIT_LEAD_SHORT   16u         /* LEAD out of range, COMMIT_LEAD too short */

/* Interrupts */
#define KM_IRQ_STATUS          0x500u      /* W1C */
#define KM_IRQ_ENABLE          0x504u
#define KM_IRQ_DIAG_SENT       (1u << 0)
#define KM_IRQ_RX_AVAIL        (1u << 1)
#define KM_IRQ_STATS_OVF       (1u << 2)
#define KM_IRQ_SYNC_CHANGE     (1u << 3)
#define KM_IRQ_COMMIT_LATE     (1u << 4)
#define KM_IRQ_COMMIT_ERR      (1u << 5)
#define KM_IRQ_COMMIT_DONE     (1u << 6)

/* Diagnosis */
#define KM_DIAG_CTRL           0x600u
#define KM_DIAG_CTRL_EN        (1u << 0)
#define KM_DIAG_CTRL_RC        (1u << 1)
#define KM_DIAG_CTRL_MASK_SHIFT 8
#define KM_DIAG_CTRL_MASK_MASK 0x00000700u
#define KM_DIAG_CTRL_VL_SHIFT  16
#define KM_DIAG_CTRL_VL_MASK   0xFFFF0000u
#define KM_DIAG_PERIOD         0x604u

/* VL table, shadow bank: entry v, word w */
#define KM_VL_WORDS            8u
#define KM_VLW_FLAGS           0u          /* vl_id[31:16] flags[15:0] */
#define KM_VLW_SIZE            1u          /* mcfl[31:24] rc_depth[23:16] mfs[10:0] */
#define KM_VLW_BAG             2u
#define KM_VLW_JIT             3u
#define KM_VLW_SKEW            4u
#define KM_VL_ADDR(v, w)       (KM_WIN_VL + 4u * (KM_VL_WORDS * (v) + (w)))
#define KM_VLF_VALID           (1u << 0)
#define KM_VLF_TX_EN           (1u << 1)
#define KM_VLF_RX_EN           (1u << 2)
#define KM_VLF_CLS_SHIFT       3
#define KM_VLF_CLS_MASK        0x00000018u
#define KM_VLF_CLS_TT          0u
#define KM_VLF_CLS_RC          1u
#define KM_VLF_DELIVER_ALL     (1u << 5)
#define KM_VLF_INTEGRITY       (1u << 6)
#define KM_VLF_PRIO_SHIFT      8
#define KM_VLF_PRIO_MASK       0x00000300u
#define KM_VLF_MASK_SHIFT      12
#define KM_VLF_MASK_MASK       0x00007000u
#define KM_VL_ID_SHIFT         16
#define KM_VL_ID_MASK          0xFFFF0000u
#define KM_VLS_MFS_MASK        0x000007FFu
#define KM_VLS_RC_DEPTH_SHIFT  16
#define KM_VLS_RC_DEPTH_MASK   0x00FF0000u
#define KM_VLS_MCFL_SHIFT      24
#define KM_VLS_MCFL_MASK       0xFF000000u

/* Dispatch and acceptance tables, shadow bank: channel c, word */
#define KM_TBL_CH_STRIDE       0x4000u
#define KM_TBL_COUNT_WORD      0x800u
#define KM_DISP_ADDR(c, word)  (KM_WIN_DISP + KM_TBL_CH_STRIDE * (c) + 4u * (word))
/* w0 offset; w1 selectors, mode and VL; w2, w3 free-by offsets for RESERVE and PREEMPT */
#define KM_DISP_WORDS          4u
#define KM_DISP_ENTRY(c, e, w) KM_DISP_ADDR(c, KM_DISP_WORDS * (e) + (w))
#define KM_DISP_COUNT(c)       KM_DISP_ADDR(c, KM_TBL_COUNT_WORD)
#define KM_DISP_MODE_SHIFT     16
#define KM_DISP_MODE_MASK      0x00030000u
#define KM_DISP_VL_MASK        0x0000FFFFu
#define KM_DISP_NRES_SEL_SHIFT 18
#define KM_DISP_NRES_SEL_MASK  0x000C0000u
#define KM_DISP_NPRE_SEL_SHIFT 20
#define KM_DISP_NPRE_SEL_MASK  0x00300000u
#define KM_DISP_NEXT_NONE      0u          /* no entry of that mode in the table */
#define KM_DISP_NEXT_THIS      1u          /* w2/w3 is an offset in this communication cycle */
#define KM_DISP_NEXT_CYCLE     2u          /* ... in the next one */
#define KM_TTM_RESERVE         0u
#define KM_TTM_SHUFFLE         1u
#define KM_TTM_PREEMPT         2u
#define KM_ACC_ADDR(c, word)   (KM_WIN_ACC + KM_TBL_CH_STRIDE * (c) + 4u * (word))
#define KM_ACC_ENTRY(c, e, w)  KM_ACC_ADDR(c, 4u * (e) + (w)) /* w0 open, w1 close, w2 VL */
#define KM_ACC_COUNT(c)        KM_ACC_ADDR(c, KM_TBL_COUNT_WORD)

/* Per-VL counters: 32-bit saturating; a write clears */
#define KM_VL_CTR_STRIDE       16u
#define KM_VL_CTR_ADDR(v, k)   (KM_WIN_VL_CTR + 4u * (KM_VL_CTR_STRIDE * (v) + (k)))
#define KM_VC_TX               0u
#define KM_VC_TX_DROP          1u
#define KM_VC_RX_OK            2u
#define KM_VC_TT_RX            3u
#define KM_VC_TT_DROP          4u
#define KM_VC_BAG_VIOL         5u
#define KM_VC_INTEGRITY        6u
#define KM_VC_REDUNDANT        7u
#define KM_VC_MFS_DROP         8u
#define KM_NUM_VL_CTR          9u

/* Per-port counters: 32-bit saturating, octets 64-bit (read LO first: it latches HI) */
#define KM_PORT_CTR_STRIDE     32u
#define KM_PORT_CTR_ADDR(c, k) (KM_WIN_PORT_CTR + 4u * (KM_PORT_CTR_STRIDE * (c) + (k)))
#define KM_PC_TX               0u
#define KM_PC_RX               1u
#define KM_PC_FCS_ERR          2u
#define KM_PC_RUNT             3u
#define KM_PC_OVERSIZE         4u
#define KM_PC_PHY_ERR          5u
#define KM_PC_PAUSE_RX         6u
#define KM_PC_ABORT            7u
#define KM_PC_UNDERRUN         8u
#define KM_PC_NO_BUFFER        9u
#define KM_PC_UNKNOWN_VL       10u
#define KM_PC_ADDR_DROP        11u
#define KM_PC_PCF_RX           12u
#define KM_PC_PCF_DROP         13u
#define KM_PC_HOL_DROP         14u
#define KM_PC_TT_EMPTY         15u
#define KM_PC_TT_LATE          16u
#define KM_PC_TT_FLUSH         17u
#define KM_PC_Q_DROP           18u
#define KM_PC_TX_OCTETS_LO     19u
#define KM_PC_TX_OCTETS_HI     20u
#define KM_PC_RX_OCTETS_LO     21u
#define KM_PC_RX_OCTETS_HI     22u
#define KM_PC_SHUFFLE_LATE     23u
#define KM_PC_PHY_DEAD         24u
#define KM_PC_SFD_DROP         25u
#define KM_PC_ADAPTER_DROP     26u
#define KM_PC_TX_VL_DROP       27u
#define KM_NUM_PORT_WORDS      28u

/* Statistics status: [0] OVF sticky, any write clears; [8] READ_CLEAR, RW: every counter read
 * returns the value and clears it */
#define KM_STATS_STATUS        (KM_WIN_PORT_CTR + 0x400u)
#define KM_STATS_STATUS_OVF    (1u << 0)
#define KM_STATS_STATUS_READ_CLEAR (1u << 8)

/* Permanence log */
#define KM_PERM_LOG_ADDR(word) (KM_WIN_PERM_LOG + 4u * (word))

/* Diagnostic frame */
#define KM_DIAG_ETHERTYPE      0x88B5u

#endif /* KM_REGS_H */
