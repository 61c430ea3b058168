/* Patmos-D2D adapter register map */
#ifndef PTM_REGS_H
#define PTM_REGS_H

/* register offsets */
#define PTM_ID                 0x000u
#define PTM_CTRL               0x004u
#define PTM_STATUS             0x008u
#define PTM_IRQ_EN             0x00Cu
#define PTM_ERR_STATUS         0x010u
#define PTM_ERR_LOG            0x014u
#define PTM_ACK_DELAY          0x020u
#define PTM_NAK_RETRY          0x024u
#define PTM_REPLAY_TIMEOUT     0x028u
#define PTM_REFRESH            0x02Cu
#define PTM_NAK_RUN            0x030u
#define PTM_CNT_BASE           0x100u
#define PTM_DCLS_BASE          0x200u

#define PTM_CNT(n)             (PTM_CNT_BASE + 4u * (unsigned)(n))
#define PTM_DCLS(n)            (PTM_DCLS_BASE + 4u * (unsigned)(n))

#define PTM_ID_VALUE           0x50544D01u

/* CTRL */
#define PTM_CTRL_LINK_EN       (1u << 0)
#define PTM_CTRL_MODE_LO       (1u << 1)

/* link states, as in STATUS and on the state signals */
#define PTM_LINK_RESET         0u
#define PTM_LINK_ACTIVE        1u
#define PTM_LINK_RETRAIN       2u
#define PTM_LINK_ERROR         3u

/* STATUS */
#define PTM_STATUS_PL_STATE_SHIFT    0
#define PTM_STATUS_PL_STATE_MASK     (3u << PTM_STATUS_PL_STATE_SHIFT)
#define PTM_STATUS_LINK_STATE_SHIFT  2
#define PTM_STATUS_LINK_STATE_MASK   (3u << PTM_STATUS_LINK_STATE_SHIFT)
#define PTM_STATUS_MODE_LO           (1u << 4)
#define PTM_STATUS_RETRAIN_REQ       (1u << 5)
#define PTM_STATUS_REPLAY_ACTIVE     (1u << 6)

/* ERR_LOG */
#define PTM_ERR_LOG_REF_SHIFT        0
#define PTM_ERR_LOG_REF_MASK         (0xFFu << PTM_ERR_LOG_REF_SHIFT)
#define PTM_ERR_LOG_SEQ_SHIFT        8
#define PTM_ERR_LOG_SEQ_MASK         (0xFFu << PTM_ERR_LOG_SEQ_SHIFT)
#define PTM_ERR_LOG_CLASS_SHIFT      16
#define PTM_ERR_LOG_CLASS_MASK       (0x1Fu << PTM_ERR_LOG_CLASS_SHIFT)
#define PTM_ERR_LOG_RX_RUN           (1u << 21)
#define PTM_ERR_LOG_VALID            (1u << 31)

/* timer and threshold fields, with their reset values */
#define PTM_TIMER_MASK               0xFFFFu
#define PTM_NAK_RUN_MASK             0xFFu
#define PTM_ACK_DELAY_RESET          16u
#define PTM_NAK_RETRY_RESET          160u
#define PTM_REPLAY_TIMEOUT_RESET     240u
#define PTM_REFRESH_RESET            256u
#define PTM_NAK_RUN_RESET            8u

/* classification rows: 0..15 for DLLPs, 16..31 for Optimized_Update_FCs */
#define PTM_DCLS_ROWS                32u
#define PTM_DCLS_OFC_FIRST           16u
#define PTM_DCLS_MATCH_SHIFT         0
#define PTM_DCLS_MATCH_MASK          (0xFFu << PTM_DCLS_MATCH_SHIFT)
#define PTM_DCLS_MASK_SHIFT          8
#define PTM_DCLS_MASK_MASK           (0xFFu << PTM_DCLS_MASK_SHIFT)
#define PTM_DCLS_SLOT_SHIFT          16
#define PTM_DCLS_SLOT_MASK           (0xFu << PTM_DCLS_SLOT_SHIFT)
#define PTM_DCLS_REPLACE             (1u << 24)
#define PTM_DCLS_VALID               (1u << 31)

#define PTM_DCLS_ROW(match, mask, slot, replace)                                \
  (PTM_DCLS_VALID | ((replace) ? PTM_DCLS_REPLACE : 0u) |                       \
   (((unsigned)(slot) << PTM_DCLS_SLOT_SHIFT) & PTM_DCLS_SLOT_MASK) |          \
   (((unsigned)(mask) << PTM_DCLS_MASK_SHIFT) & PTM_DCLS_MASK_MASK) |          \
   (((unsigned)(match) << PTM_DCLS_MATCH_SHIFT) & PTM_DCLS_MATCH_MASK))

/* counter indices, read at PTM_CNT(index) */
#define PTM_CNT_TX_FLIT_NEW              0
#define PTM_CNT_TX_FLIT_REPLAY           1
#define PTM_CNT_TX_FLIT_NOP              2
#define PTM_CNT_REPLAY                   3
#define PTM_CNT_REPLAY_TIMEOUT           4
#define PTM_CNT_NAK_RX                   5
#define PTM_CNT_NAK_NOOP                 6
#define PTM_CNT_NAK_RETIRED              7
#define PTM_CNT_ACK_BAD                  8
#define PTM_CNT_RETRAIN_TX               9
#define PTM_CNT_TX_FLUSH_FLITS           10
#define PTM_CNT_RX_FLIT_GOOD             11
#define PTM_CNT_RX_FLIT_ACCEPT           12
#define PTM_CNT_RX_CRC_BAD               13
#define PTM_CNT_RX_DUPLICATE             14
#define PTM_CNT_RX_GBN_FILL              15
#define PTM_CNT_RX_SEQ_GAP               16
#define PTM_CNT_RX_OUT_OF_WINDOW         17
#define PTM_CNT_RX_NOP_SEQ_BAD           18
#define PTM_CNT_RX_KIND_RSVD             19
#define PTM_CNT_RX_NAK_SCHED             20
#define PTM_CNT_RX_NAK_RETRY             21
#define PTM_CNT_RX_PARTIAL_DROP          22
#define PTM_CNT_RETRAIN_RX               23
#define PTM_CNT_DLLP_TX_IN               24
#define PTM_CNT_DLLP_TX_SENT             25
#define PTM_CNT_DLLP_TX_REPLACED         26
#define PTM_CNT_DLLP_TX_DROP_NOREPLACE   27
#define PTM_CNT_DLLP_TX_UNCLASSIFIED     28
#define PTM_CNT_DLLP_TX_ZERO             29
#define PTM_CNT_DLLP_TX_OFC_BIT31        30
#define PTM_CNT_DLLP_TX_OFC_CHANGE       31
#define PTM_CNT_NIO_REQ                  32
#define PTM_CNT_DLLP_RX_FWD              33
#define PTM_CNT_DLLP_RX_REPLACED         34
#define PTM_CNT_DLLP_RX_DROP_NOREPLACE   35
#define PTM_CNT_DLLP_RX_UNCLASSIFIED     36
#define PTM_CNT_DLP_FLAG_ZERO            37
#define PTM_CNT_LO_DLP_MARKER            38
#define PTM_CNT_MARKER_RX                39
#define PTM_CNT_FDI_FLIT_IN              40
#define PTM_CNT_FDI_MARKER               41
#define PTM_CNT_FDI_MARKER_FLAG_BAD      42
#define PTM_CNT_FDI_WRONG_MODE           43
#define PTM_CNT_FDI_FLUSH_FLITS          44
#define PTM_CNT_RDI_FLIT_OUT             45
#define PTM_CNT_NUM                      46

/* error classes: bit of ERR_STATUS and IRQ_EN, class field of ERR_LOG */
#define PTM_ERR_RX_CRC                   0
#define PTM_ERR_RX_SEQ_GAP               1
#define PTM_ERR_RX_OUT_OF_WINDOW         2
#define PTM_ERR_RX_NOP_SEQ               3
#define PTM_ERR_RX_KIND_RSVD             4
#define PTM_ERR_ACK_BAD                  5
#define PTM_ERR_NAK_RETIRED              6
#define PTM_ERR_REPLAY_TIMEOUT           7
#define PTM_ERR_RETRAIN                  8
#define PTM_ERR_DLLP_TX_UNCLASSIFIED     9
#define PTM_ERR_DLLP_TX_DROP             10
#define PTM_ERR_DLLP_TX_ZERO             11
#define PTM_ERR_DLLP_TX_OFC_BIT31        12
#define PTM_ERR_DLLP_TX_OFC_CHANGE       13
#define PTM_ERR_DLLP_RX_UNCLASSIFIED     14
#define PTM_ERR_DLLP_RX_DROP             15
#define PTM_ERR_DLP_FLAG_ZERO            16
#define PTM_ERR_LO_DLP_MARKER            17
#define PTM_ERR_FDI_MARKER_FLAG          18
#define PTM_ERR_FDI_WRONG_MODE           19
#define PTM_ERR_NUM                      20

#define PTM_ERR_BIT(class)               (1u << (class))

#endif
