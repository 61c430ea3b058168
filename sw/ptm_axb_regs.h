/* Patmos-D2D PCIe-to-AXI bridge register map */
#ifndef PTM_AXB_REGS_H
#define PTM_AXB_REGS_H

/* register offsets */
#define PTM_AXB_ID                 0x000u
#define PTM_AXB_CTRL               0x004u
#define PTM_AXB_STATUS             0x008u
#define PTM_AXB_IRQ_EN             0x00Cu
#define PTM_AXB_ERR_STATUS         0x010u
#define PTM_AXB_ERR_LOG            0x014u
#define PTM_AXB_ERR_LOG_HDR(n)     (0x018u + 4u * (unsigned)(n))
#define PTM_AXB_LEVELS0            0x028u
#define PTM_AXB_LEVELS1            0x02Cu
#define PTM_AXB_REQ_ID             0x030u
#define PTM_AXB_MPS                0x034u
#define PTM_AXB_MRRS               0x038u
#define PTM_AXB_RCB                0x03Cu
#define PTM_AXB_CPL_TIMEOUT        0x040u

#define PTM_AXB_WINDOWS            4u
#define PTM_AXB_OW_CTRL(n)         (0x100u + 0x20u * (unsigned)(n))
#define PTM_AXB_OW_SRC_LO(n)       (0x104u + 0x20u * (unsigned)(n))
#define PTM_AXB_OW_SRC_HI(n)       (0x108u + 0x20u * (unsigned)(n))
#define PTM_AXB_OW_DST_LO(n)       (0x10Cu + 0x20u * (unsigned)(n))
#define PTM_AXB_OW_DST_HI(n)       (0x110u + 0x20u * (unsigned)(n))
#define PTM_AXB_IW_CTRL(n)         (0x180u + 0x20u * (unsigned)(n))
#define PTM_AXB_IW_SRC_LO(n)       (0x184u + 0x20u * (unsigned)(n))
#define PTM_AXB_IW_SRC_HI(n)       (0x188u + 0x20u * (unsigned)(n))
#define PTM_AXB_IW_DST_LO(n)       (0x18Cu + 0x20u * (unsigned)(n))
#define PTM_AXB_IW_DST_HI(n)       (0x190u + 0x20u * (unsigned)(n))
#define PTM_AXB_CNT(n)             (0x200u + 4u * (unsigned)(n))

#define PTM_AXB_ID_VALUE           0x50544D42u

/* CTRL */
#define PTM_AXB_CTRL_ENABLE        (1u << 0)

/* STATUS */
#define PTM_AXB_STATUS_LINK_UP     (1u << 0)
#define PTM_AXB_STATUS_RX_EMPTY    (1u << 1)
#define PTM_AXB_STATUS_TAGS_SHIFT  8
#define PTM_AXB_STATUS_TAGS_MASK   (0x3Fu << PTM_AXB_STATUS_TAGS_SHIFT)
#define PTM_AXB_STATUS_QUAR_SHIFT  16
#define PTM_AXB_STATUS_QUAR_MASK   (0x3Fu << PTM_AXB_STATUS_QUAR_SHIFT)

/* ERR_LOG */
#define PTM_AXB_ERR_LOG_VALID      (1u << 31)
#define PTM_AXB_ERR_LOG_CLASS_MASK 0xFu

/* LEVELS0 and LEVELS1 */
#define PTM_AXB_LEVELS0_OB_POSTED(v) ((unsigned)(v) & 0xFFu)
#define PTM_AXB_LEVELS0_CPL(v)       (((unsigned)(v) >> 8) & 0x1FFu)
#define PTM_AXB_LEVELS0_IB_POSTED(v) (((unsigned)(v) >> 24) & 0xFFu)
#define PTM_AXB_LEVELS1_IB_CPL(v)    ((unsigned)(v) & 0xFFu)
#define PTM_AXB_LEVELS1_NP(v)        (((unsigned)(v) >> 8) & 0x1Fu)

/* MPS and MRRS codes, RCB */
#define PTM_AXB_SIZE_128           0u
#define PTM_AXB_SIZE_256           1u
#define PTM_AXB_SIZE_512           2u
#define PTM_AXB_RCB_64             0u
#define PTM_AXB_RCB_128            1u
#define PTM_AXB_CPL_TIMEOUT_RESET  16384u

/* window CTRL: outbound windows use all three flags, inbound ones the enable */
#define PTM_AXB_WIN_ENABLE         (1u << 0)
#define PTM_AXB_WIN_RO             (1u << 1)
#define PTM_AXB_WIN_NS             (1u << 2)
#define PTM_AXB_WIN_SIZE_SHIFT     8
#define PTM_AXB_WIN_SIZE_MASK      (0x3Fu << PTM_AXB_WIN_SIZE_SHIFT)
#define PTM_AXB_WIN_SIZE_MIN       12u
#define PTM_AXB_WIN_SIZE_MAX       47u
#define PTM_AXB_WIN_CTRL(log2_size, flags)                                    \
  ((((unsigned)(log2_size) & 0x3Fu) << PTM_AXB_WIN_SIZE_SHIFT) | (unsigned)(flags))

/* receive credits the bridge advertises */
#define PTM_AXB_RX_PH              32u
#define PTM_AXB_RX_PD              256u
#define PTM_AXB_RX_NPH             16u
#define PTM_AXB_RX_NPD             2u

/* error classes, bit n of ERR_STATUS and IRQ_EN */
enum ptm_axb_err {
  PTM_AXB_ERR_MALFORMED,
  PTM_AXB_ERR_UNSUPPORTED,
  PTM_AXB_ERR_POISONED,
  PTM_AXB_ERR_UNEXPECTED_CPL,
  PTM_AXB_ERR_CPL_TIMEOUT,
  PTM_AXB_ERR_CPL_STATUS,
  PTM_AXB_ERR_RX_OVERFLOW,
  PTM_AXB_ERR_M_AXI,
  PTM_AXB_ERR_S_DECODE,
  PTM_AXB_ERR_S_BURST,
  PTM_AXB_ERR_REFUSED,
  PTM_AXB_ERR_LINK_DOWN,
  PTM_AXB_ERR_NUM
};

/* counters, index n of PTM_AXB_CNT(n) */
enum ptm_axb_cnt {
  PTM_AXB_CNT_TX_MWR,
  PTM_AXB_CNT_TX_MRD,
  PTM_AXB_CNT_TX_CPL,
  PTM_AXB_CNT_RX_P,
  PTM_AXB_CNT_RX_NP,
  PTM_AXB_CNT_RX_CPL,
  PTM_AXB_CNT_TX_UR,
  PTM_AXB_CNT_TX_CA,
  PTM_AXB_CNT_RX_UR,
  PTM_AXB_CNT_RX_CA,
  PTM_AXB_CNT_MALFORMED,
  PTM_AXB_CNT_UNEXPECTED_CPL,
  PTM_AXB_CNT_CPL_TIMEOUT,
  PTM_AXB_CNT_POISONED,
  PTM_AXB_CNT_DROPPED_WR,
  PTM_AXB_CNT_RX_OVERFLOW,
  PTM_AXB_CNT_M_AXI_ERR,
  PTM_AXB_CNT_S_AXI_ERR,
  PTM_AXB_CNT_REFUSED,
  PTM_AXB_CNT_TX_DISCARD,
  PTM_AXB_CNT_RX_DISCARD,
  PTM_AXB_CNT_CPL_DISCARD,
  PTM_AXB_CNT_NUM
};

#endif
