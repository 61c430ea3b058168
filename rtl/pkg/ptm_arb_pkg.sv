// Two-stack arbiter: stack bits, message codes, map rows, registers and event records
package ptm_arb_pkg;

  localparam int STACKS = 2;
  localparam int WEIGHT_W = 4;
  localparam int MAP_ROWS = 8;
  localparam int DLLP_QUEUE_DEPTH = 4;

  // arbiter bits in flit byte 0
  localparam int STACK_BIT = 7;
  localparam int MSG_BIT = 6;

  // message flits: code in byte 4, every other byte zero
  localparam int MSG_CODE_BYTE = 4;
  localparam int MSG_CODE_LSB = 8 * MSG_CODE_BYTE;
  localparam logic [7:0] MSG_ACTIVE = 8'h01;
  localparam logic [7:0] MSG_RESET = 8'h02;

  // map table row, as stored in PTM_ARB_MAP(n)
  typedef struct packed {
    logic       valid;
    logic       stack_id;
    logic       ofc;
    logic       replace;
    logic [3:0] reserved;
    logic [7:0] xor_value;
    logic [7:0] mask;
    logic [7:0] match;
  } ptm_map_row_t;

  localparam int MAP_MATCH_LSB = 0;
  localparam int MAP_MASK_LSB = 8;
  localparam int MAP_XOR_LSB = 16;
  localparam int MAP_REPLACE_BIT = 28;
  localparam int MAP_OFC_BIT = 29;
  localparam int MAP_STACK_BIT = 30;
  localparam int MAP_VALID_BIT = 31;

  typedef struct packed {
    logic       hit;
    logic       stack_id;
    logic       replace;
    logic [7:0] byte0;
  } ptm_map_result_t;

  // register offsets
  localparam logic [11:0] ARB_ID = 12'h000;
  localparam logic [11:0] ARB_CTRL = 12'h004;
  localparam logic [11:0] ARB_STATUS = 12'h008;
  localparam logic [11:0] ARB_IRQ_EN = 12'h00C;
  localparam logic [11:0] ARB_ERR_STATUS = 12'h010;
  localparam logic [11:0] ARB_WEIGHT = 12'h014;
  localparam logic [11:0] ARB_CNT_RX_UNMAPPED = 12'h040;
  localparam logic [11:0] ARB_CNT_RX_PARTIAL = 12'h044;
  localparam logic [11:0] ARB_MAP_BASE = 12'h080;
  localparam logic [11:0] ARB_CNT_BASE = 12'h100;
  localparam logic [11:0] ARB_CNT_STACK_STRIDE = 12'h080;
  localparam logic [31:0] ARB_ID_VALUE = 32'h5054_4D41;

  // STATUS fields
  localparam int STATUS_LINK_LSB = 0;
  localparam int STATUS_ACTIVE_LSB = 4;
  localparam int STATUS_SENT_LSB = 8;
  localparam int STATUS_GOT_LSB = 12;

  // WEIGHT fields
  localparam int WEIGHT_STRIDE = 8;
  localparam logic [WEIGHT_W-1:0] WEIGHT_RESET = 4'd1;

  // per-stack counters, at ARB_CNT_BASE + stack * ARB_CNT_STACK_STRIDE + 4 * index
  typedef enum int {
    CNT_FLIT_TX,
    CNT_FLIT_RX,
    CNT_FLIT_FLUSH,
    CNT_FLIT_RX_DROP,
    CNT_FLIT_BITS,
    CNT_MSG_TX,
    CNT_MSG_RX,
    CNT_MSG_BAD,
    CNT_DLLP_IN,
    CNT_DLLP_TX,
    CNT_DLLP_REPLACED,
    CNT_DLLP_MALFORMED,
    CNT_DLLP_UNMAPPED,
    CNT_DLLP_FULL,
    CNT_DLLP_OFC_CHANGE,
    CNT_DLLP_FLUSH,
    CNT_RX_DLLP_FWD,
    CNT_RX_DLLP_DROP,
    CNT_RX_DLLP_MALFORMED,
    STACK_CNT_NUM
  } ptm_arb_cnt_e;

  // ERR_STATUS bits: eight classes per stack, then the shared ones
  typedef enum int {
    ERR_DLLP_MALFORMED,
    ERR_DLLP_UNMAPPED,
    ERR_DLLP_FULL,
    ERR_DLLP_OFC_CHANGE,
    ERR_FLIT_BITS,
    ERR_MSG_BAD,
    ERR_RX_DROP,
    ERR_RX_DLLP_MALFORMED,
    STACK_ERR_NUM
  } ptm_arb_err_e;

  localparam int ERR_RX_UNMAPPED = 2 * STACK_ERR_NUM;
  localparam int ERR_RX_PARTIAL = 2 * STACK_ERR_NUM + 1;
  localparam int ERR_MAP_REFUSED = 2 * STACK_ERR_NUM + 2;
  localparam int ERR_NUM = 2 * STACK_ERR_NUM + 3;

  // event records, counted by the control unit
  typedef struct packed {
    logic       flit_in;
    logic       stack_bits;
    logic [1:0] flush_flits;
  } ptm_arb_ingress_ev_t;

  typedef struct packed {
    logic [STACKS-1:0] flit_sent;
    logic [STACKS-1:0] msg_sent;
    logic [STACKS-1:0] flit_cut;
  } ptm_arb_flit_tx_ev_t;

  typedef struct packed {
    logic [STACKS-1:0] dllp_in;
    logic [STACKS-1:0] dllp_sent;
    logic [STACKS-1:0] replaced;
    logic [STACKS-1:0] malformed;
    logic [STACKS-1:0] unmapped;
    logic [STACKS-1:0] full;
    logic [STACKS-1:0] ofc_change;
    logic [2:0]        flush_0;
    logic [2:0]        flush_1;
  } ptm_arb_dllp_tx_ev_t;

  typedef struct packed {
    logic [STACKS-1:0] flit_delivered;
    logic [STACKS-1:0] flit_dropped;
    logic [STACKS-1:0] dllp_forwarded;
    logic [STACKS-1:0] dllp_dropped;
    logic [STACKS-1:0] dllp_malformed;
    logic              dllp_unmapped;
    logic              partial;
  } ptm_arb_rx_ev_t;

endpackage
