/* Loggerhead-TSU register offsets, fields and reset values */
#ifndef LH_TSU_REGS_H
#define LH_TSU_REGS_H

/*
 * Byte offsets on the AXI4-Lite port. Registers of single blocks are given as
 * absolute offsets. Registers of repeated blocks (receive ports, stamp lanes,
 * matchers, histograms) are given relative to their instance, whose offset is
 * LH_<BLOCK>_BASE + n * LH_<BLOCK>_STRIDE (see the LH_<BLOCK>_REG macros).
 * Fields are given as a shift and a mask in register position.
 */

/* Global */
#define LH_GLOBAL_ID                     0x0000u
#define LH_GLOBAL_VERSION                0x0004u
#define LH_GLOBAL_SCRATCH                0x0008u
#define LH_GLOBAL_IRQ_STATUS             0x0010u
#define LH_GLOBAL_IRQ_ENABLE             0x0014u
#define LH_GLOBAL_BYTE_TIME              0x0020u
#define LH_GLOBAL_LINE_SEL               0x0024u

#define LH_GLOBAL_ID_RESET               0x4C485453u
#define LH_GLOBAL_VERSION_RESET          0x00010100u
#define LH_GLOBAL_SCRATCH_RESET          0x00000000u
#define LH_GLOBAL_IRQ_STATUS_RESET       0x00000000u
#define LH_GLOBAL_IRQ_ENABLE_RESET       0x00000000u
#define LH_GLOBAL_BYTE_TIME_RESET        0x0051EB85u
#define LH_GLOBAL_LINE_SEL_RESET         0x0000000Au
#define LH_GLOBAL_LINE_SEL_MASK          0x0000000Fu

/* Interrupt sources, bits of IRQ_STATUS and IRQ_ENABLE */
#define LH_IRQ_DMA_DONE_SHIFT            0
#define LH_IRQ_DMA_DONE_MASK             0x00000001u
#define LH_IRQ_DMA_ERR_SHIFT             1
#define LH_IRQ_DMA_ERR_MASK              0x00000002u
#define LH_IRQ_DMA_DROP_SHIFT            2
#define LH_IRQ_DMA_DROP_MASK             0x00000004u
#define LH_IRQ_HIST_DONE_SHIFT           3
#define LH_IRQ_HIST_DONE_MASK            0x00000008u
#define LH_IRQ_TOD_REFUSED_SHIFT         4
#define LH_IRQ_TOD_REFUSED_MASK          0x00000010u
#define LH_IRQ_SOF_ERR_SHIFT             5
#define LH_IRQ_SOF_ERR_MASK              0x00000020u
#define LH_IRQ_STAMP_FLAG_SHIFT          6
#define LH_IRQ_STAMP_FLAG_MASK           0x00000040u
#define LH_IRQ_TOD_SNAP_SHIFT            7
#define LH_IRQ_TOD_SNAP_MASK             0x00000080u
#define LH_IRQ_PARSE_DROP_SHIFT          8
#define LH_IRQ_PARSE_DROP_MASK           0x00000100u
#define LH_IRQ_PTP_DISCARD_SHIFT         9
#define LH_IRQ_PTP_DISCARD_MASK          0x00000200u
#define LH_IRQ_DREQ_LOST_SHIFT           10
#define LH_IRQ_DREQ_LOST_MASK            0x00000400u
#define LH_IRQ_SERVO_HOLDOVER_SHIFT      11
#define LH_IRQ_SERVO_HOLDOVER_MASK       0x00000800u
#define LH_IRQ_SERVO_STEP_SHIFT          12
#define LH_IRQ_SERVO_STEP_MASK           0x00001000u
#define LH_IRQ_SERVO_LOCK_SHIFT          13
#define LH_IRQ_SERVO_LOCK_MASK           0x00002000u
#define LH_IRQ_PPS_EVENT_SHIFT           14
#define LH_IRQ_PPS_EVENT_MASK            0x00004000u
#define LH_IRQ_PPS_OVERFLOW_SHIFT        15
#define LH_IRQ_PPS_OVERFLOW_MASK         0x00008000u
#define LH_IRQ_PDELAY_DISCARD_SHIFT      16
#define LH_IRQ_PDELAY_DISCARD_MASK       0x00010000u
#define LH_IRQ_PDELAY_SAMPLE_SHIFT       17
#define LH_IRQ_PDELAY_SAMPLE_MASK        0x00020000u
#define LH_IRQ_ALL_MASK                  0x0003FFFFu

/* Time of day: full-time read, latched by reading TIME_NS */
#define LH_TOD_TIME_NS                   0x0100u
#define LH_TOD_TIME_SEC_LO               0x0104u
#define LH_TOD_TIME_SEC_HI               0x0108u
#define LH_TOD_TIME_SUBNS                0x010Cu
#define LH_TOD_TIME_UTC_SEC_LO           0x0110u
#define LH_TOD_TIME_UTC_SEC_HI           0x0114u

#define LH_TOD_SEC_HI_MASK               0x0000FFFFu
#define LH_TOD_SUBNS_SHIFT               0
#define LH_TOD_SUBNS_MASK                0x0000FFFFu
#define LH_TOD_EPOCH_SHIFT               16
#define LH_TOD_EPOCH_MASK                0x000F0000u

/* Time of day: rate addend, committed by ADDEND_NS */
#define LH_TOD_ADDEND_FRAC               0x0120u
#define LH_TOD_ADDEND_NS                 0x0124u
#define LH_TOD_ADDEND_NS_MASK            0x000000FFu
#define LH_TOD_ADDEND_FRAC_RESET         0x00000000u
#define LH_TOD_ADDEND_NS_RESET           0x00000003u

/* Time of day: addend clamp, both bounds committed by ADDEND_MAX_NS */
#define LH_TOD_ADDEND_MIN_FRAC           0x0128u
#define LH_TOD_ADDEND_MIN_NS             0x012Cu
#define LH_TOD_ADDEND_MAX_FRAC           0x0130u
#define LH_TOD_ADDEND_MAX_NS             0x0134u
#define LH_TOD_ADDEND_MIN_FRAC_RESET     0xE6666666u
#define LH_TOD_ADDEND_MIN_NS_RESET       0x00000002u
#define LH_TOD_ADDEND_MAX_FRAC_RESET     0x1999999Au
#define LH_TOD_ADDEND_MAX_NS_RESET       0x00000003u

/* Time of day: phase step, committed by STEP_SEC_HI */
#define LH_TOD_STEP_SUBNS                0x0140u
#define LH_TOD_STEP_NS                   0x0144u
#define LH_TOD_STEP_SEC_LO               0x0148u
#define LH_TOD_STEP_SEC_HI               0x014Cu

/* Time of day: absolute set, committed by SET_SEC_HI */
#define LH_TOD_SET_SUBNS                 0x0150u
#define LH_TOD_SET_NS                    0x0154u
#define LH_TOD_SET_SEC_LO                0x0158u
#define LH_TOD_SET_SEC_HI                0x015Cu

/* Time of day: slew, amount committed by SLEW_AMT_HI */
#define LH_TOD_SLEW_AMT_LO               0x0160u
#define LH_TOD_SLEW_AMT_HI               0x0164u
#define LH_TOD_SLEW_RATE                 0x0168u
#define LH_TOD_SLEW_REMAIN_LO            0x016Cu
#define LH_TOD_SLEW_REMAIN_HI            0x0170u
#define LH_TOD_SLEW_RATE_RESET           0x00640000u

/* Time of day: UTC offset, change committed by UTC_APPLY_SEC_HI */
#define LH_TOD_UTC_OFFSET                0x0178u
#define LH_TOD_UTC_PENDING               0x017Cu
#define LH_TOD_UTC_APPLY_SEC_LO          0x0180u
#define LH_TOD_UTC_APPLY_SEC_HI          0x0184u
#define LH_TOD_UTC_PENDING_MASK          0x0000FFFFu

/* Time of day: control and status */
#define LH_TOD_CTRL                      0x0188u
#define LH_TOD_CTRL_SNAP_REQ_SHIFT       0
#define LH_TOD_CTRL_SNAP_REQ_MASK        0x00000001u
#define LH_TOD_STATUS                    0x018Cu
#define LH_TOD_STATUS_SLEW_ACTIVE_SHIFT  0
#define LH_TOD_STATUS_SLEW_ACTIVE_MASK   0x00000001u
#define LH_TOD_STATUS_UTC_PENDING_SHIFT  1
#define LH_TOD_STATUS_UTC_PENDING_MASK   0x00000002u
#define LH_TOD_STATUS_EPOCH_SHIFT        4
#define LH_TOD_STATUS_EPOCH_MASK         0x000000F0u
#define LH_TOD_STATUS_SNAP_VALID_SHIFT   8
#define LH_TOD_STATUS_SNAP_VALID_MASK    0x00000100u

/* Time of day: snapshot */
#define LH_TOD_SNAP_NS                   0x0190u
#define LH_TOD_SNAP_SEC_LO               0x0194u
#define LH_TOD_SNAP_SEC_HI               0x0198u
#define LH_TOD_SNAP_SUBNS                0x019Cu
#define LH_TOD_SNAP_UTC_SEC_LO           0x01A0u
#define LH_TOD_SNAP_UTC_SEC_HI           0x01A4u

/* Time of day: counters and the addend in use */
#define LH_TOD_CNT_STEP                  0x01B0u
#define LH_TOD_CNT_SET                   0x01B4u
#define LH_TOD_CNT_STEP_REFUSED          0x01B8u
#define LH_TOD_CNT_ADDEND_CLAMP          0x01BCu
#define LH_TOD_ADDEND_CUR_FRAC           0x01C0u
#define LH_TOD_ADDEND_CUR_NS             0x01C4u

/* Receive ports 0 to 4 (4 is the timing port) */
#define LH_RX_BASE                       0x0200u
#define LH_RX_STRIDE                     0x0020u
#define LH_RX_COUNT                      5
#define LH_RX_REG(port, reg)             (LH_RX_BASE + (port) * LH_RX_STRIDE + (reg))
#define LH_RX_RX_LATENCY                 0x0000u
#define LH_RX_CNT_FRAMES                 0x0004u
#define LH_RX_CNT_NO_SIDEBAND            0x0008u
#define LH_RX_CNT_STRAY_SIDEBAND         0x000Cu
#define LH_RX_CNT_MAC_ERR                0x0010u
#define LH_RX_LAST_TAG                   0x0014u
#define LH_RX_LAST_TAG_MASK              0x0000FFFFu

/* Stamp lanes 0 to 3 */
#define LH_STAMP_BASE                    0x0300u
#define LH_STAMP_STRIDE                  0x0020u
#define LH_STAMP_COUNT                   4
#define LH_STAMP_REG(lane, reg)          (LH_STAMP_BASE + (lane) * LH_STAMP_STRIDE + (reg))
#define LH_STAMP_CNT_EVENTS              0x0000u
#define LH_STAMP_CNT_STALE               0x0004u
#define LH_STAMP_CNT_SOF_BAD             0x0008u
#define LH_STAMP_CNT_EPOCH               0x000Cu
#define LH_STAMP_FIFO_LEVEL              0x0010u
#define LH_STAMP_FIFO_LEVEL_MASK         0x0000001Fu

/* Matchers, one per feed */
#define LH_MATCH_BASE                    0x0400u
#define LH_MATCH_STRIDE                  0x0080u
#define LH_MATCH_COUNT                   2
#define LH_MATCH_REG(feed, reg)          (LH_MATCH_BASE + (feed) * LH_MATCH_STRIDE + (reg))
#define LH_MATCH_CTRL                    0x0000u
#define LH_MATCH_AGE_OUT_NS              0x0004u
#define LH_MATCH_STATUS                  0x0008u
#define LH_MATCH_HIGH_SEQ                0x000Cu
#define LH_MATCH_PENDING                 0x0010u
#define LH_MATCH_CNT_LOOKUPS             0x0014u
#define LH_MATCH_CNT_PAIRS               0x0018u
#define LH_MATCH_CNT_LATE                0x001Cu
#define LH_MATCH_CNT_DUP                 0x0020u
#define LH_MATCH_CNT_AGED_SEQ            0x0024u
#define LH_MATCH_CNT_AGED                0x0028u
#define LH_MATCH_CNT_FLUSHED             0x002Cu
#define LH_MATCH_CNT_INSTALLS            0x0030u
#define LH_MATCH_CNT_STAMP_INVALID       0x0034u
#define LH_MATCH_CNT_SCRUB_PAUSE         0x0038u

#define LH_MATCH_CTRL_FLUSH_SHIFT        0
#define LH_MATCH_CTRL_FLUSH_MASK         0x00000001u
#define LH_MATCH_CTRL_RESYNC_SHIFT       1
#define LH_MATCH_CTRL_RESYNC_MASK        0x00000002u
#define LH_MATCH_CTRL_SCRUB_EN_SHIFT     8
#define LH_MATCH_CTRL_SCRUB_EN_MASK      0x00000100u
#define LH_MATCH_CTRL_RESET              0x00000100u
#define LH_MATCH_AGE_OUT_NS_RESET        0x000186A0u
#define LH_MATCH_STATUS_HIGH_VALID_SHIFT 0
#define LH_MATCH_STATUS_HIGH_VALID_MASK  0x00000001u
#define LH_MATCH_PENDING_MASK            0x00001FFFu

/* Histogram units, one per feed */
#define LH_HIST_BASE                     0x0500u
#define LH_HIST_STRIDE                   0x0080u
#define LH_HIST_COUNT                    2
#define LH_HIST_REG(feed, reg)           (LH_HIST_BASE + (feed) * LH_HIST_STRIDE + (reg))
#define LH_HIST_CTRL                     0x0000u
#define LH_HIST_SNAP_PERIOD              0x0004u
#define LH_HIST_LAT_BASE                 0x0008u
#define LH_HIST_LAT_SHIFT                0x000Cu
#define LH_HIST_SKEW_BASE                0x0010u
#define LH_HIST_SKEW_SHIFT               0x0014u
#define LH_HIST_STATUS                   0x0018u
#define LH_HIST_CNT_SNAPSHOTS            0x001Cu
#define LH_HIST_CNT_MERGED               0x0020u
#define LH_HIST_CNT_LAT_SAMPLES          0x0024u
#define LH_HIST_CNT_SKEW_SAMPLES         0x0028u

#define LH_HIST_CTRL_SNAP_SHIFT          0
#define LH_HIST_CTRL_SNAP_MASK           0x00000001u
#define LH_HIST_CTRL_ENABLE_SHIFT        8
#define LH_HIST_CTRL_ENABLE_MASK         0x00000100u
#define LH_HIST_CTRL_RESET               0x00000100u
#define LH_HIST_SNAP_PERIOD_MASK         0x000000FFu
#define LH_HIST_SNAP_PERIOD_RESET        0x00000000u
#define LH_HIST_LAT_BASE_RESET           0x00000000u
#define LH_HIST_LAT_SHIFT_MASK           0x0000001Fu
#define LH_HIST_LAT_SHIFT_RESET          0x00000008u
#define LH_HIST_SKEW_BASE_RESET          0xFFFFE000u
#define LH_HIST_SKEW_SHIFT_MASK          0x0000001Fu
#define LH_HIST_SKEW_SHIFT_RESET         0x0000000Au
#define LH_HIST_STATUS_DUMP_BUSY_MASK    0x00000001u
#define LH_HIST_STATUS_SNAP_PENDING_MASK 0x00000002u
#define LH_HIST_STATUS_ACTIVE_BANK_MASK  0x00000004u
#define LH_HIST_STATUS_LAT_SAT_MASK      0x00000008u
#define LH_HIST_STATUS_SKEW_SAT_MASK     0x00000010u

/* Record writer */
#define LH_DMA_CTRL                      0x0600u
#define LH_DMA_STATUS                    0x0604u
#define LH_DMA_RING_BASE_LO              0x0608u
#define LH_DMA_RING_BASE_HI              0x060Cu
#define LH_DMA_RING_LOG2                 0x0610u
#define LH_DMA_RING_TAIL                 0x0614u
#define LH_DMA_RING_HEAD                 0x0618u
#define LH_DMA_FLUSH_TIME                0x061Cu
#define LH_DMA_BUF_TIMEOUT               0x0620u
#define LH_DMA_IRQ_COUNT                 0x0624u
#define LH_DMA_IRQ_TIME                  0x0628u
#define LH_DMA_ERR_ADDR_LO               0x062Cu
#define LH_DMA_ERR_ADDR_HI               0x0630u
#define LH_DMA_CNT_RECORDS               0x0634u
#define LH_DMA_CNT_LOSS_RECORDS          0x0638u
#define LH_DMA_CNT_DROP0                 0x063Cu
#define LH_DMA_CNT_DROP1                 0x0640u
#define LH_DMA_CNT_LOST_SRC0             0x0644u
#define LH_DMA_CNT_LOST_SRC1             0x0648u
#define LH_DMA_CNT_LOST_SRC2             0x064Cu
#define LH_DMA_CNT_LOST_SRC3             0x0650u
#define LH_DMA_CNT_BURSTS                0x0654u
#define LH_DMA_CNT_BAD_DESC              0x0658u
#define LH_DMA_CNT_COMPLETIONS           0x065Cu
#define LH_DMA_CNT_BRESP_ERR             0x0660u
#define LH_DMA_CNT_RRESP_ERR             0x0664u
#define LH_DMA_CNT_LOST_SRC(src)         (LH_DMA_CNT_LOST_SRC0 + (src) * 4u)

#define LH_DMA_CTRL_ENABLE_SHIFT         0
#define LH_DMA_CTRL_ENABLE_MASK          0x00000001u
#define LH_DMA_CTRL_RING_RESET_SHIFT     1
#define LH_DMA_CTRL_RING_RESET_MASK      0x00000002u
#define LH_DMA_CTRL_RESET                0x00000000u
#define LH_DMA_STATUS_STATE_SHIFT        0
#define LH_DMA_STATUS_STATE_MASK         0x00000003u
#define LH_DMA_STATUS_ERR_CODE_SHIFT     8
#define LH_DMA_STATUS_ERR_CODE_MASK      0x0000FF00u
#define LH_DMA_STATE_STOPPED             0
#define LH_DMA_STATE_RUNNING             1
#define LH_DMA_STATE_RESETTING           2
#define LH_DMA_STATE_ERROR               3
#define LH_DMA_RING_LOG2_MASK            0x0000001Fu
#define LH_DMA_RING_LOG2_RESET           0x00000001u
#define LH_DMA_RING_PTR_MASK             0x0000FFFFu
#define LH_DMA_FLUSH_TIME_MASK           0x0000FFFFu
#define LH_DMA_FLUSH_TIME_RESET          0x00000100u
#define LH_DMA_BUF_TIMEOUT_RESET         0x00008235u
#define LH_DMA_IRQ_COUNT_MASK            0x000000FFu
#define LH_DMA_IRQ_COUNT_RESET           0x00000001u
#define LH_DMA_IRQ_TIME_RESET            0x00000D05u

/* Descriptor words (byte offsets in a 32-byte descriptor) and status bits */
#define LH_DESC_BYTES                    32
#define LH_DESC_ADDR_LO                  0x00u
#define LH_DESC_ADDR_HI                  0x04u
#define LH_DESC_LENGTH                   0x08u
#define LH_DESC_CONTROL                  0x0Cu
#define LH_DESC_BYTE_COUNT               0x10u
#define LH_DESC_STATUS                   0x14u
#define LH_DESC_CONTROL_IRQ_MASK         0x00000001u
#define LH_DESC_STATUS_DONE_MASK         0x00000001u
#define LH_DESC_STATUS_ERROR_MASK        0x00000002u
#define LH_DESC_STATUS_LOSS_MASK         0x00000004u
#define LH_DESC_STATUS_BAD_MASK          0x00000008u
#define LH_DESC_STATUS_TIMEOUT_MASK      0x00000010u
#define LH_DESC_STATUS_RESET_MASK        0x00000020u
#define LH_BUF_ALIGN                     256
#define LH_BUF_MIN_BYTES                 4096

/* PTP parser registers */
#define LH_PARSE_CTRL                    0x0700u
#define LH_PARSE_CNT_FRAMES              0x0704u
#define LH_PARSE_CNT_SYNC                0x0708u
#define LH_PARSE_CNT_FOLLOW_UP           0x070Cu
#define LH_PARSE_CNT_DELAY_RESP          0x0710u
#define LH_PARSE_CNT_MAC_ERR             0x0714u
#define LH_PARSE_CNT_TRUNCATED           0x0718u
#define LH_PARSE_CNT_VERSION             0x071Cu
#define LH_PARSE_CNT_BAD_NS              0x0720u
#define LH_PARSE_CNT_FRAGMENT            0x0724u
#define LH_PARSE_CNT_IPV6_EXT            0x0728u
#define LH_PARSE_CNT_NON_PTP             0x072Cu
#define LH_PARSE_CNT_ANNOUNCE            0x0730u
#define LH_PARSE_CNT_SIGNALING           0x0734u
#define LH_PARSE_CNT_MANAGEMENT          0x0738u
#define LH_PARSE_CNT_PDELAY              0x073Cu
#define LH_PARSE_CNT_OTHER_TYPE          0x0740u

#define LH_PARSE_CTRL_L2_EN_SHIFT        0
#define LH_PARSE_CTRL_L2_EN_MASK         0x00000001u
#define LH_PARSE_CTRL_IPV4_EN_SHIFT      1
#define LH_PARSE_CTRL_IPV4_EN_MASK       0x00000002u
#define LH_PARSE_CTRL_IPV6_EN_SHIFT      2
#define LH_PARSE_CTRL_IPV6_EN_MASK       0x00000004u
#define LH_PARSE_CTRL_RESET              0x00000007u
/* end PTP parser */

/* Delay_Req transmitter registers */
#define LH_TSTX_CTRL                     0x0780u
#define LH_TSTX_VLAN_TCI                 0x0784u
#define LH_TSTX_DST_MAC_LO               0x0788u
#define LH_TSTX_DST_MAC_HI               0x078Cu
#define LH_TSTX_SRC_MAC_LO               0x0790u
#define LH_TSTX_SRC_MAC_HI               0x0794u
#define LH_TSTX_SRC_IP4                  0x0798u
#define LH_TSTX_DST_IP4                  0x079Cu
#define LH_TSTX_SRC_IP6_0                0x07A0u
#define LH_TSTX_SRC_IP6_1                0x07A4u
#define LH_TSTX_SRC_IP6_2                0x07A8u
#define LH_TSTX_SRC_IP6_3                0x07ACu
#define LH_TSTX_DST_IP6_0                0x07B0u
#define LH_TSTX_DST_IP6_1                0x07B4u
#define LH_TSTX_DST_IP6_2                0x07B8u
#define LH_TSTX_DST_IP6_3                0x07BCu
#define LH_TSTX_IP_TRAFFIC               0x07C0u
#define LH_TSTX_UDP_SRC_PORT             0x07C4u
#define LH_TSTX_CLOCK_ID_LO              0x07C8u
#define LH_TSTX_CLOCK_ID_HI              0x07CCu
#define LH_TSTX_PORT_NUMBER              0x07D0u
#define LH_TSTX_DOMAIN                   0x07D4u
#define LH_TSTX_TX_LATENCY               0x07D8u
#define LH_TSTX_TIMEOUT                  0x07DCu
#define LH_TSTX_STATUS                   0x07E0u
#define LH_TSTX_CNT_REQUESTS             0x07E4u
#define LH_TSTX_CNT_FRAMES               0x07E8u
#define LH_TSTX_CNT_SIDEBANDS            0x07ECu
#define LH_TSTX_CNT_ABANDONED            0x07F0u
#define LH_TSTX_CNT_REFUSED              0x07F4u
#define LH_TSTX_CNT_STRAY                0x07F8u

#define LH_TSTX_CTRL_TRANSPORT_SHIFT     0
#define LH_TSTX_CTRL_TRANSPORT_MASK      0x00000003u
#define LH_TSTX_CTRL_VLAN_EN_SHIFT       4
#define LH_TSTX_CTRL_VLAN_EN_MASK        0x00000010u
#define LH_TSTX_TRANSPORT_L2             0
#define LH_TSTX_TRANSPORT_IPV4           1
#define LH_TSTX_TRANSPORT_IPV6           2
#define LH_TSTX_VLAN_VID_SHIFT           0
#define LH_TSTX_VLAN_VID_MASK            0x00000FFFu
#define LH_TSTX_VLAN_PCP_SHIFT           13
#define LH_TSTX_VLAN_PCP_MASK            0x0000E000u
#define LH_TSTX_MAC_HI_MASK              0x0000FFFFu
#define LH_TSTX_DSCP_SHIFT               0
#define LH_TSTX_DSCP_MASK                0x0000003Fu
#define LH_TSTX_HOP_LIMIT_SHIFT          8
#define LH_TSTX_HOP_LIMIT_MASK           0x0000FF00u
#define LH_TSTX_UDP_SRC_PORT_MASK        0x0000FFFFu
#define LH_TSTX_PORT_NUMBER_MASK         0x0000FFFFu
#define LH_TSTX_DOMAIN_MASK              0x000000FFu
#define LH_TSTX_STATUS_BUSY_SHIFT        0
#define LH_TSTX_STATUS_BUSY_MASK         0x00000001u
#define LH_TSTX_STATUS_NEXT_SEQ_SHIFT    16
#define LH_TSTX_STATUS_NEXT_SEQ_MASK     0xFFFF0000u

#define LH_TSTX_CTRL_RESET               0x00000000u
#define LH_TSTX_VLAN_TCI_RESET           0x00000000u
#define LH_TSTX_DST_MAC_LO_RESET         0x19000000u
#define LH_TSTX_DST_MAC_HI_RESET         0x0000011Bu
#define LH_TSTX_DST_IP4_RESET            0xE0000181u
#define LH_TSTX_DST_IP6_0_RESET          0x00000181u
#define LH_TSTX_DST_IP6_3_RESET          0xFF0E0000u
#define LH_TSTX_IP_TRAFFIC_RESET         0x00000100u
#define LH_TSTX_UDP_SRC_PORT_RESET       0x0000013Fu
#define LH_TSTX_PORT_NUMBER_RESET        0x00000001u
#define LH_TSTX_TIMEOUT_RESET            0x00008235u
/* end Delay_Req transmitter */

/* PTP engine registers */
#define LH_ENGINE_CTRL                   0x0800u
#define LH_ENGINE_DOMAIN                 0x0804u
#define LH_ENGINE_MASTER_CLOCK_LO        0x0808u
#define LH_ENGINE_MASTER_CLOCK_HI        0x080Cu
#define LH_ENGINE_MASTER_PORT            0x0810u
#define LH_ENGINE_DREQ_EVERY             0x0814u
#define LH_ENGINE_DREQ_TIMEOUT           0x0818u
#define LH_ENGINE_DREQ_SEED              0x081Cu
#define LH_ENGINE_STATUS                 0x0820u
#define LH_ENGINE_MASTER_USE_CLOCK_LO    0x0824u
#define LH_ENGINE_MASTER_USE_CLOCK_HI    0x0828u
#define LH_ENGINE_MASTER_USE_PORT        0x082Cu

#define LH_ENGINE_CTRL_ENABLE_SHIFT      0
#define LH_ENGINE_CTRL_ENABLE_MASK       0x00000001u
#define LH_ENGINE_CTRL_LEARN_SHIFT       1
#define LH_ENGINE_CTRL_LEARN_MASK        0x00000002u
#define LH_ENGINE_CTRL_RESTART_SHIFT     8
#define LH_ENGINE_CTRL_RESTART_MASK      0x00000100u
#define LH_ENGINE_CTRL_RESET             0x00000002u
#define LH_ENGINE_DOMAIN_MASK            0x000000FFu
#define LH_ENGINE_MASTER_PORT_MASK       0x0000FFFFu
#define LH_ENGINE_DREQ_EVERY_MASK        0x000000FFu
#define LH_ENGINE_DREQ_EVERY_RESET       0x00000001u
#define LH_ENGINE_DREQ_TIMEOUT_RESET     0x00000000u
#define LH_ENGINE_DREQ_SEED_RESET        0x1F2E3D4Cu
#define LH_ENGINE_STATUS_MASTER_KNOWN_MASK 0x00000001u
#define LH_ENGINE_STATUS_MASTER_LEARNED_MASK 0x00000002u
#define LH_ENGINE_STATUS_SYNC_PENDING_MASK 0x00000004u
#define LH_ENGINE_STATUS_DREQ_STATE_SHIFT 4
#define LH_ENGINE_STATUS_DREQ_STATE_MASK 0x00000030u
#define LH_ENGINE_STATUS_DREQ_OUTSTANDING_MASK 0x00000040u
#define LH_ENGINE_STATUS_DREQ_DUE_MASK   0x00000080u
#define LH_ENGINE_STATUS_DREQ_ARMED_MASK 0x00000100u
#define LH_ENGINE_STATUS_EXCHANGE_PENDING_MASK 0x00000200u
#define LH_ENGINE_DREQ_IDLE              0
#define LH_ENGINE_DREQ_ASKED             1
#define LH_ENGINE_DREQ_SENT              2
#define LH_ENGINE_DREQ_TIMED             3

/* PTP engine: counters */
#define LH_ENGINE_CNT_BASE               0x0840u
#define LH_ENGINE_CNT_COUNT              20
#define LH_ENGINE_CNT(index)             (LH_ENGINE_CNT_BASE + 4u * (index))
#define LH_ENGINE_CNT_SYNC               0x0840u
#define LH_ENGINE_CNT_FOLLOW_UP          0x0844u
#define LH_ENGINE_CNT_DELAY_RESP         0x0848u
#define LH_ENGINE_CNT_MEAS               0x084Cu
#define LH_ENGINE_CNT_COARSE             0x0850u
#define LH_ENGINE_CNT_DREQ               0x0854u
#define LH_ENGINE_CNT_DREQ_LOST          0x0858u
#define LH_ENGINE_CNT_DREQ_ABANDONED     0x085Cu
#define LH_ENGINE_CNT_DOMAIN             0x0860u
#define LH_ENGINE_CNT_MASTER             0x0864u
#define LH_ENGINE_CNT_DUPLICATE          0x0868u
#define LH_ENGINE_CNT_STALE              0x086Cu
#define LH_ENGINE_CNT_SOF_BAD            0x0870u
#define LH_ENGINE_CNT_FUP_NO_SYNC        0x0874u
#define LH_ENGINE_CNT_SYNC_NO_FUP        0x0878u
#define LH_ENGINE_CNT_RESP_PORT          0x087Cu
#define LH_ENGINE_CNT_RESP_UNKNOWN       0x0880u
#define LH_ENGINE_CNT_EPOCH_SYNC         0x0884u
#define LH_ENGINE_CNT_EPOCH_DELAY        0x0888u
#define LH_ENGINE_CNT_RANGE              0x088Cu

/* PTP engine: last measurement, latched by reading LAST_T1_NS */
#define LH_ENGINE_LAST_T1_NS             0x0900u
#define LH_ENGINE_LAST_T1_SEC_LO         0x0904u
#define LH_ENGINE_LAST_T1_SEC_HI         0x0908u
#define LH_ENGINE_LAST_T1_SUBNS          0x090Cu
#define LH_ENGINE_LAST_T2_NS             0x0910u
#define LH_ENGINE_LAST_T2_SEC_LO         0x0914u
#define LH_ENGINE_LAST_T2_SEC_HI         0x0918u
#define LH_ENGINE_LAST_T2_SUBNS          0x091Cu
#define LH_ENGINE_LAST_T3_NS             0x0920u
#define LH_ENGINE_LAST_T3_SEC_LO         0x0924u
#define LH_ENGINE_LAST_T3_SEC_HI         0x0928u
#define LH_ENGINE_LAST_T3_SUBNS          0x092Cu
#define LH_ENGINE_LAST_T4_NS             0x0930u
#define LH_ENGINE_LAST_T4_SEC_LO         0x0934u
#define LH_ENGINE_LAST_T4_SEC_HI         0x0938u
#define LH_ENGINE_LAST_T4_SUBNS          0x093Cu
#define LH_ENGINE_LAST_MS_LO             0x0940u
#define LH_ENGINE_LAST_MS_HI             0x0944u
#define LH_ENGINE_LAST_SM_LO             0x0948u
#define LH_ENGINE_LAST_SM_HI             0x094Cu
#define LH_ENGINE_LAST_SEQ               0x0950u
#define LH_ENGINE_LAST_INFO              0x0954u
#define LH_ENGINE_LAST_SEC_HI_MASK       0x0000FFFFu
#define LH_ENGINE_LAST_SUBNS_MASK        0x0000FFFFu
#define LH_ENGINE_LAST_SEQ_ID_SHIFT      0
#define LH_ENGINE_LAST_SEQ_ID_MASK       0x0000FFFFu
#define LH_ENGINE_LAST_SM_SEQ_ID_SHIFT   16
#define LH_ENGINE_LAST_SM_SEQ_ID_MASK    0xFFFF0000u
#define LH_ENGINE_LAST_INFO_COARSE_MASK  0x00000001u
#define LH_ENGINE_LAST_INFO_SM_FRESH_MASK 0x00000002u
#define LH_ENGINE_LAST_INFO_EPOCH_SHIFT  4
#define LH_ENGINE_LAST_INFO_EPOCH_MASK   0x000000F0u
#define LH_ENGINE_LAST_INFO_LOG_INTERVAL_SHIFT 8
#define LH_ENGINE_LAST_INFO_LOG_INTERVAL_MASK 0x0000FF00u
/* end PTP engine */

/* Servo registers */
/* Servo: settings */
#define LH_SERVO_CTRL                    0x0A00u
#define LH_SERVO_KP_ACQ                  0x0A04u
#define LH_SERVO_KI_ACQ                  0x0A08u
#define LH_SERVO_KP_TRK                  0x0A0Cu
#define LH_SERVO_KI_TRK                  0x0A10u
#define LH_SERVO_FILTER                  0x0A14u
#define LH_SERVO_STEP_THRESH             0x0A18u
#define LH_SERVO_LOCK_WINDOW             0x0A1Cu
#define LH_SERVO_LOCK_COUNT              0x0A20u
#define LH_SERVO_OUTLIER                 0x0A24u
#define LH_SERVO_OUTLIER_FLOOR           0x0A28u
#define LH_SERVO_HOLDOVER_TIMEOUT        0x0A2Cu
#define LH_SERVO_CTRL_RESET              0x00000000u
#define LH_SERVO_KP_ACQ_RESET            0x00006000u
#define LH_SERVO_KI_ACQ_RESET            0x00001000u
#define LH_SERVO_KP_TRK_RESET            0x00000C00u
#define LH_SERVO_KI_TRK_RESET            0x00000060u
#define LH_SERVO_FILTER_RESET            0x00000404u
#define LH_SERVO_STEP_THRESH_RESET       0x000003E8u
#define LH_SERVO_LOCK_WINDOW_RESET       0x0000001Eu
#define LH_SERVO_LOCK_COUNT_RESET        0x00000020u
#define LH_SERVO_OUTLIER_RESET           0x00000440u
#define LH_SERVO_OUTLIER_FLOOR_RESET     0x00000032u
#define LH_SERVO_HOLDOVER_TIMEOUT_RESET  0x00000000u
#define LH_SERVO_CTRL_ENABLE_SHIFT       0
#define LH_SERVO_CTRL_ENABLE_MASK        0x00000001u
#define LH_SERVO_GAIN_MASK               0x0000FFFFu
#define LH_SERVO_FILTER_DELAY_SHIFT      0
#define LH_SERVO_FILTER_DELAY_MASK       0x0000000Fu
#define LH_SERVO_FILTER_FAVG_SHIFT       8
#define LH_SERVO_FILTER_FAVG_MASK        0x00000F00u
#define LH_SERVO_LOCK_COUNT_MASK         0x000000FFu
#define LH_SERVO_OUTLIER_MULT_SHIFT      0
#define LH_SERVO_OUTLIER_MULT_MASK       0x000000FFu
#define LH_SERVO_OUTLIER_MAX_SHIFT       8
#define LH_SERVO_OUTLIER_MAX_MASK        0x0000FF00u

/* Servo: state, read the low word of a pair first */
#define LH_SERVO_STATUS                  0x0A40u
#define LH_SERVO_OFFSET_LO               0x0A44u
#define LH_SERVO_OFFSET_HI               0x0A48u
#define LH_SERVO_DELAY_LO                0x0A4Cu
#define LH_SERVO_DELAY_HI                0x0A50u
#define LH_SERVO_FREQ_FRAC               0x0A54u
#define LH_SERVO_FREQ_NS                 0x0A58u
#define LH_SERVO_FBASE_LO                0x0A5Cu
#define LH_SERVO_FBASE_HI                0x0A60u
#define LH_SERVO_FAVG_LO                 0x0A64u
#define LH_SERVO_FAVG_HI                 0x0A68u
#define LH_SERVO_STATUS_STATE_SHIFT      0
#define LH_SERVO_STATUS_STATE_MASK       0x00000007u
#define LH_SERVO_STATUS_LOCKED_SHIFT     4
#define LH_SERVO_STATUS_LOCKED_MASK      0x00000010u
#define LH_SERVO_STATUS_HOLDOVER_SHIFT   5
#define LH_SERVO_STATUS_HOLDOVER_MASK    0x00000020u
#define LH_SERVO_STATUS_DELAY_VALID_SHIFT 6
#define LH_SERVO_STATUS_DELAY_VALID_MASK 0x00000040u
#define LH_SERVO_STATUS_STEP_WAIT_SHIFT  7
#define LH_SERVO_STATUS_STEP_WAIT_MASK   0x00000080u
#define LH_SERVO_STATUS_LINK_WAIT_SHIFT  8
#define LH_SERVO_STATUS_LINK_WAIT_MASK   0x00000100u
#define LH_SERVO_STATE_START             0
#define LH_SERVO_STATE_FREQ              1
#define LH_SERVO_STATE_DELAY             2
#define LH_SERVO_STATE_TRACK             3
#define LH_SERVO_STATE_HOLDOVER          4
#define LH_SERVO_FREQ_NS_MASK            0x000000FFu

/* Servo: counters */
#define LH_SERVO_CNT_UPDATE              0x0A80u
#define LH_SERVO_CNT_DROP_EPOCH          0x0A84u
#define LH_SERVO_CNT_DROP_INTERVAL       0x0A88u
#define LH_SERVO_CNT_DROP_BUSY           0x0A8Cu
#define LH_SERVO_CNT_FREQ_SKIP           0x0A90u
#define LH_SERVO_CNT_OUTLIER             0x0A94u
#define LH_SERVO_CNT_CLAMP               0x0A98u
#define LH_SERVO_CNT_STEP                0x0A9Cu
#define LH_SERVO_CNT_STEP_REFUSED        0x0AA0u
#define LH_SERVO_CNT_EXTERN_STEP         0x0AA4u
#define LH_SERVO_CNT_HOLDOVER            0x0AA8u
/* end Servo */

/* Pulse per second and event capture registers */
#define LH_PPS_CTRL                      0x0B00u
#define LH_PPS_CTRL_ENABLE_SHIFT         0
#define LH_PPS_CTRL_ENABLE_MASK          0x00000001u
#define LH_PPS_CTRL_LOCK_GATE_SHIFT      1
#define LH_PPS_CTRL_LOCK_GATE_MASK       0x00000002u
#define LH_PPS_CTRL_EVT_ENABLE_SHIFT     2
#define LH_PPS_CTRL_EVT_ENABLE_MASK      0x00000004u
#define LH_PPS_CTRL_RESET                0x00000000u
#define LH_PPS_LEAD                      0x0B04u
#define LH_PPS_LEAD_MASK                 0x00000FFFu
#define LH_PPS_LEAD_RESET                0x00000000u
#define LH_PPS_WIDTH                     0x0B08u
#define LH_PPS_WIDTH_RESET               0x01FCA055u
#define LH_PPS_STATUS                    0x0B0Cu
#define LH_PPS_STATUS_PULSE_SHIFT        0
#define LH_PPS_STATUS_PULSE_MASK         0x00000001u
#define LH_PPS_STATUS_LOCKED_SHIFT       1
#define LH_PPS_STATUS_LOCKED_MASK        0x00000002u
#define LH_PPS_STATUS_EVT_VALID_SHIFT    2
#define LH_PPS_STATUS_EVT_VALID_MASK     0x00000004u
#define LH_PPS_STATUS_EVT_LEVEL_SHIFT    8
#define LH_PPS_STATUS_EVT_LEVEL_MASK     0x00001F00u
#define LH_PPS_LAST_SEC_LO               0x0B10u
#define LH_PPS_LAST_SEC_HI               0x0B14u
#define LH_PPS_LAST_SEC_HI_MASK          0x0000FFFFu

/* Pulse per second and event capture: FIFO head, latched by reading EVT_NS, popped by reading EVT_SUBNS */
#define LH_PPS_EVT_NS                    0x0B20u
#define LH_PPS_EVT_SEC_LO                0x0B24u
#define LH_PPS_EVT_SEC_HI                0x0B28u
#define LH_PPS_EVT_SUBNS                 0x0B2Cu
#define LH_PPS_EVT_SEC_HI_MASK           0x0000FFFFu
#define LH_PPS_EVT_SUBNS_SHIFT           0
#define LH_PPS_EVT_SUBNS_MASK            0x0000FFFFu
#define LH_PPS_EVT_EPOCH_SHIFT           16
#define LH_PPS_EVT_EPOCH_MASK            0x000F0000u
#define LH_PPS_EVT_VALID_SHIFT           31
#define LH_PPS_EVT_VALID_MASK            0x80000000u
#define LH_PPS_EVT_FIFO_DEPTH            16

/* Pulse per second and event capture: counters */
#define LH_PPS_CNT_PULSES                0x0B30u
#define LH_PPS_CNT_EVENTS                0x0B34u
#define LH_PPS_CNT_OVERFLOW              0x0B38u
/* end Pulse per second and event capture */

/* Peer delay registers */
/* Peer delay: settings and state */
#define LH_PDELAY_DELAY_MECH             0x0C00u
#define LH_PDELAY_DELAY_MECH_CUR         0x0C04u
#define LH_PDELAY_INTERVAL               0x0C08u
#define LH_PDELAY_TIMEOUT                0x0C0Cu
#define LH_PDELAY_STATUS                 0x0C10u
#define LH_PDELAY_DELAY_MECH_RESET       0x00000000u
#define LH_PDELAY_DELAY_MECH_P2P_SHIFT   0
#define LH_PDELAY_DELAY_MECH_P2P_MASK    0x00000001u
#define LH_PDELAY_MECH_E2E               0
#define LH_PDELAY_MECH_P2P               1
#define LH_PDELAY_INTERVAL_RESET         0x00000000u
#define LH_PDELAY_INTERVAL_MASK          0x000000FFu
#define LH_PDELAY_TIMEOUT_RESET          0x00000000u
#define LH_PDELAY_STATUS_REQ_OUTSTANDING_SHIFT 0
#define LH_PDELAY_STATUS_REQ_OUTSTANDING_MASK 0x00000001u
#define LH_PDELAY_STATUS_SAMPLE_SEEN_SHIFT 1
#define LH_PDELAY_STATUS_SAMPLE_SEEN_MASK 0x00000002u
#define LH_PDELAY_STATUS_RESP_WAITING_SHIFT 4
#define LH_PDELAY_STATUS_RESP_WAITING_MASK 0x00000030u

/* Peer delay: last released exchange, latched by reading LAST_SEQ */
#define LH_PDELAY_LAST_SEQ               0x0C14u
#define LH_PDELAY_LINK_LO                0x0C18u
#define LH_PDELAY_LINK_HI                0x0C1Cu
#define LH_PDELAY_T1_NS                  0x0C20u
#define LH_PDELAY_T1_SEC_LO              0x0C24u
#define LH_PDELAY_T1_SEC_HI              0x0C28u
#define LH_PDELAY_T1_SUBNS               0x0C2Cu
#define LH_PDELAY_T2_NS                  0x0C30u
#define LH_PDELAY_T2_SEC_LO              0x0C34u
#define LH_PDELAY_T2_SEC_HI              0x0C38u
#define LH_PDELAY_T2_SUBNS               0x0C3Cu
#define LH_PDELAY_T3_NS                  0x0C40u
#define LH_PDELAY_T3_SEC_LO              0x0C44u
#define LH_PDELAY_T3_SEC_HI              0x0C48u
#define LH_PDELAY_T3_SUBNS               0x0C4Cu
#define LH_PDELAY_T4_NS                  0x0C50u
#define LH_PDELAY_T4_SEC_LO              0x0C54u
#define LH_PDELAY_T4_SEC_HI              0x0C58u
#define LH_PDELAY_T4_SUBNS               0x0C5Cu
#define LH_PDELAY_CORR_LO                0x0C60u
#define LH_PDELAY_CORR_HI                0x0C64u
#define LH_PDELAY_RESP_CLOCK_LO          0x0C68u
#define LH_PDELAY_RESP_CLOCK_HI          0x0C6Cu
#define LH_PDELAY_RESP_PORT              0x0C70u
#define LH_PDELAY_LAST_SEQ_MASK          0x0000FFFFu
#define LH_PDELAY_SEC_HI_MASK            0x0000FFFFu
#define LH_PDELAY_SUBNS_MASK             0x0000FFFFu
#define LH_PDELAY_RESP_PORT_MASK         0x0000FFFFu

/* Peer delay: counters of the engine, in index order, then of the transmitter and the servo */
#define LH_PDELAY_CNT_BASE               0x0C80u
#define LH_PDELAY_CNT_COUNT              24
#define LH_PDELAY_CNT(index)             (LH_PDELAY_CNT_BASE + 4u * (index))
#define LH_PDELAY_CNT_REQ_SENT           0x0C80u
#define LH_PDELAY_CNT_REQ_ABANDONED      0x0C84u
#define LH_PDELAY_CNT_RESP               0x0C88u
#define LH_PDELAY_CNT_FUP                0x0C8Cu
#define LH_PDELAY_CNT_SAMPLE             0x0C90u
#define LH_PDELAY_CNT_LOST               0x0C94u
#define LH_PDELAY_CNT_STALE              0x0C98u
#define LH_PDELAY_CNT_DUPLICATE          0x0C9Cu
#define LH_PDELAY_CNT_MULTI              0x0CA0u
#define LH_PDELAY_CNT_REQ_PORT           0x0CA4u
#define LH_PDELAY_CNT_DOMAIN             0x0CA8u
#define LH_PDELAY_CNT_FUP_NO_RESP        0x0CACu
#define LH_PDELAY_CNT_EPOCH              0x0CB0u
#define LH_PDELAY_CNT_SOF_BAD            0x0CB4u
#define LH_PDELAY_CNT_RQ_ANSWER          0x0CB8u
#define LH_PDELAY_CNT_RQ_FULL            0x0CBCu
#define LH_PDELAY_CNT_RQ_SOF_BAD         0x0CC0u
#define LH_PDELAY_CNT_RQ_LOOP            0x0CC4u
#define LH_PDELAY_CNT_RESP_SENT          0x0CC8u
#define LH_PDELAY_CNT_FUP_SENT           0x0CCCu
#define LH_PDELAY_CNT_NO_FUP             0x0CD0u
#define LH_PDELAY_CNT_FUP_ABANDONED      0x0CD4u
#define LH_PDELAY_CNT_E2E_IGNORED        0x0CD8u
#define LH_PDELAY_CNT_P2P_DELAY_RESP     0x0CDCu
#define LH_PDELAY_TSTX_CNT_PD_REQ_FRAMES 0x0CE0u
#define LH_PDELAY_TSTX_CNT_PD_RESP_FRAMES 0x0CE4u
#define LH_PDELAY_TSTX_CNT_PD_FUP_FRAMES 0x0CE8u
#define LH_PDELAY_TSTX_CNT_PD_ABANDONED  0x0CECu
#define LH_PDELAY_TSTX_NEXT_PD_SEQ       0x0CF0u
#define LH_PDELAY_SERVO_CNT_LINK         0x0CF4u
#define LH_PDELAY_SERVO_CNT_LINK_DROP    0x0CF8u
#define LH_PDELAY_TSTX_NEXT_PD_SEQ_MASK  0x0000FFFFu
/* end Peer delay */

#endif /* LH_TSU_REGS_H */
