/* Patmos-D2D two-stack arbiter register map */
#ifndef PTM_ARB_REGS_H
#define PTM_ARB_REGS_H

/* register offsets */
#define PTM_ARB_ID                 0x000u
#define PTM_ARB_CTRL               0x004u
#define PTM_ARB_STATUS             0x008u
#define PTM_ARB_IRQ_EN             0x00Cu
#define PTM_ARB_ERR_STATUS         0x010u
#define PTM_ARB_WEIGHT             0x014u
#define PTM_ARB_CNT_RX_UNMAPPED    0x040u
#define PTM_ARB_CNT_RX_PARTIAL     0x044u
#define PTM_ARB_MAP_BASE           0x080u
#define PTM_ARB_CNT_BASE           0x100u
#define PTM_ARB_CNT_STACK_STRIDE   0x080u

#define PTM_ARB_MAP(n)             (PTM_ARB_MAP_BASE + 4u * (unsigned)(n))
#define PTM_ARB_CNT(stack, k)                                                  \
  (PTM_ARB_CNT_BASE + PTM_ARB_CNT_STACK_STRIDE * (unsigned)(stack) + 4u * (unsigned)(k))

#define PTM_ARB_ID_VALUE           0x50544D41u
#define PTM_ARB_STACKS             2u
#define PTM_ARB_MAP_ROWS           8u

/* CTRL */
#define PTM_ARB_CTRL_EN(stack)     (1u << (stack))

/* STATUS */
#define PTM_ARB_STATUS_LINK_SHIFT  0
#define PTM_ARB_STATUS_LINK_MASK   (3u << PTM_ARB_STATUS_LINK_SHIFT)
#define PTM_ARB_STATUS_ACTIVE(stack) (1u << (4 + (stack)))
#define PTM_ARB_STATUS_SENT(stack)   (1u << (8 + (stack)))
#define PTM_ARB_STATUS_GOT(stack)    (1u << (12 + (stack)))

/* WEIGHT: 1 to 15 flits per turn, 0 is stored as 1 */
#define PTM_ARB_WEIGHT_SHIFT(stack) (8 * (stack))
#define PTM_ARB_WEIGHT_MASK(stack)  (0xFu << PTM_ARB_WEIGHT_SHIFT(stack))
#define PTM_ARB_WEIGHT_RESET        1u

/* map rows */
#define PTM_ARB_MAP_MATCH_SHIFT    0
#define PTM_ARB_MAP_MASK_SHIFT     8
#define PTM_ARB_MAP_XOR_SHIFT      16
#define PTM_ARB_MAP_REPLACE        (1u << 28)
#define PTM_ARB_MAP_OFC            (1u << 29)
#define PTM_ARB_MAP_STACK_SHIFT    30
#define PTM_ARB_MAP_VALID          (1u << 31)

#define PTM_ARB_MAP_ROW(stack, ofc, replace, match, mask, xor_value)          \
  (PTM_ARB_MAP_VALID | (((unsigned)(stack) & 1u) << PTM_ARB_MAP_STACK_SHIFT) |   \
   ((ofc) ? PTM_ARB_MAP_OFC : 0u) | ((replace) ? PTM_ARB_MAP_REPLACE : 0u) |     \
   (((unsigned)(xor_value) & 0xFFu) << PTM_ARB_MAP_XOR_SHIFT) |                 \
   (((unsigned)(mask) & 0xFFu) << PTM_ARB_MAP_MASK_SHIFT) |                     \
   (((unsigned)(match) & 0xFFu) << PTM_ARB_MAP_MATCH_SHIFT))

/* per-stack counters, index k of PTM_ARB_CNT(stack, k) */
enum ptm_arb_cnt {
  PTM_ARB_CNT_FLIT_TX,
  PTM_ARB_CNT_FLIT_RX,
  PTM_ARB_CNT_FLIT_FLUSH,
  PTM_ARB_CNT_FLIT_RX_DROP,
  PTM_ARB_CNT_FLIT_BITS,
  PTM_ARB_CNT_MSG_TX,
  PTM_ARB_CNT_MSG_RX,
  PTM_ARB_CNT_MSG_BAD,
  PTM_ARB_CNT_DLLP_IN,
  PTM_ARB_CNT_DLLP_TX,
  PTM_ARB_CNT_DLLP_REPLACED,
  PTM_ARB_CNT_DLLP_MALFORMED,
  PTM_ARB_CNT_DLLP_UNMAPPED,
  PTM_ARB_CNT_DLLP_FULL,
  PTM_ARB_CNT_DLLP_OFC_CHANGE,
  PTM_ARB_CNT_DLLP_FLUSH,
  PTM_ARB_CNT_RX_DLLP_FWD,
  PTM_ARB_CNT_RX_DLLP_DROP,
  PTM_ARB_CNT_RX_DLLP_MALFORMED,
  PTM_ARB_STACK_CNT_NUM
};

/* error classes: bit (class + 8 * stack) for the per-stack ones */
enum ptm_arb_err {
  PTM_ARB_ERR_DLLP_MALFORMED,
  PTM_ARB_ERR_DLLP_UNMAPPED,
  PTM_ARB_ERR_DLLP_FULL,
  PTM_ARB_ERR_DLLP_OFC_CHANGE,
  PTM_ARB_ERR_FLIT_BITS,
  PTM_ARB_ERR_MSG_BAD,
  PTM_ARB_ERR_RX_DROP,
  PTM_ARB_ERR_RX_DLLP_MALFORMED,
  PTM_ARB_STACK_ERR_NUM
};

#define PTM_ARB_ERR_BIT(stack, cls) (1u << ((unsigned)(cls) + PTM_ARB_STACK_ERR_NUM * (unsigned)(stack)))
#define PTM_ARB_ERR_RX_UNMAPPED    (1u << 16)
#define PTM_ARB_ERR_RX_PARTIAL     (1u << 17)
#define PTM_ARB_ERR_MAP_REFUSED    (1u << 18)
#define PTM_ARB_ERR_ALL            0x7FFFFu

/* message codes in byte 4 of a message flit */
#define PTM_ARB_MSG_ACTIVE         0x01u
#define PTM_ARB_MSG_RESET          0x02u

#endif
