// Shared widths, flit layout, link states, register rows and event records
package ptm_pkg;

  // flit geometry
  localparam int FLIT_BYTES = 256;
  localparam int BEAT_BYTES = 128;
  localparam int BEAT_W = 8 * BEAT_BYTES;
  localparam int SEQ_W = 8;
  localparam int RETRY_DEPTH = 64;
  localparam int DLLP_BITS = 32;
  localparam int SLOTS = 16;
  localparam int SLOT_W = 4;
  localparam int CLS_ROWS = 32;
  localparam int CLS_ROWS_PER_KIND = 16;
  localparam int TIMER_W = 16;
  localparam int CNT_W = 32;

  // byte positions in the flit
  localparam int HDR_BYTE = 0;
  localparam int SEQ_BYTE = 2;
  localparam int ACK_BYTE = 3;
  localparam int LO_MARKER_BYTE = 244;
  localparam int DLP_BYTE = 248;
  localparam int CRC_BYTE = 252;
  localparam int CRC_COVER_BYTES = 252;

  // header byte 0 bits
  localparam int HDR_DLP_FLAG_BIT = 4;
  localparam int HDR_NAK_BIT = 3;
  localparam int HDR_RSVD_BIT = 2;
  localparam int HDR_KIND_LSB = 0;
  localparam int MARKER_BIT = 31;

  // bit positions inside a beat vector
  localparam int B0_SEQ_LSB = 8 * SEQ_BYTE;
  localparam int B0_ACK_LSB = 8 * ACK_BYTE;
  localparam int B1_LO_MARKER_LSB = 8 * (LO_MARKER_BYTE - BEAT_BYTES);
  localparam int B1_DLP_LSB = 8 * (DLP_BYTE - BEAT_BYTES);
  localparam int B1_CRC_LSB = 8 * (CRC_BYTE - BEAT_BYTES);
  localparam int B1_CRC_COVER_W = 8 * (CRC_COVER_BYTES - BEAT_BYTES);

  typedef enum logic [1:0] {
    KIND_PAYLOAD = 2'd0,
    KIND_NOP     = 2'd1,
    KIND_RSVD2   = 2'd2,
    KIND_RSVD3   = 2'd3
  } ptm_kind_e;

  // rdi_pl_state_sts, rdi_lp_state_req and fdi_pl_state_sts encoding
  typedef enum logic [1:0] {
    LINK_RESET   = 2'd0,
    LINK_ACTIVE  = 2'd1,
    LINK_RETRAIN = 2'd2,
    LINK_ERROR   = 2'd3
  } ptm_link_e;

  // classification table row, as stored in PTM_DCLS(n)
  typedef struct packed {
    logic       valid;
    logic       replace;
    logic [3:0] slot;
    logic [7:0] mask;
    logic [7:0] match;
  } ptm_cls_row_t;

  localparam int DCLS_MATCH_LSB = 0;
  localparam int DCLS_MASK_LSB = 8;
  localparam int DCLS_SLOT_LSB = 16;
  localparam int DCLS_REPLACE_BIT = 24;
  localparam int DCLS_VALID_BIT = 31;

  typedef struct packed {
    logic              hit;
    logic [SLOT_W-1:0] slot;
    logic              replace;
  } ptm_cls_result_t;

  // timer and threshold settings
  typedef struct packed {
    logic [TIMER_W-1:0] ack_delay;
    logic [TIMER_W-1:0] nak_retry;
    logic [TIMER_W-1:0] replay_timeout;
    logic [TIMER_W-1:0] refresh;
    logic [7:0]         nak_run;
  } ptm_cfg_t;

  localparam logic [TIMER_W-1:0] ACK_DELAY_RESET = 16'd16;
  localparam logic [TIMER_W-1:0] NAK_RETRY_RESET = 16'd160;
  localparam logic [TIMER_W-1:0] REPLAY_TIMEOUT_RESET = 16'd240;
  localparam logic [TIMER_W-1:0] REFRESH_RESET = 16'd256;
  localparam logic [7:0] NAK_RUN_RESET = 8'd8;

  // event records, one per unit, counted and logged by the control unit
  typedef struct packed {
    logic       flit_in;
    logic       marker;
    logic       marker_flag_bad;
    logic       wrong_mode_flag;
    logic [2:0] flush_flits;
  } ptm_fdi_tx_ev_t;

  typedef struct packed {
    logic dllp_in;
    logic dllp_sent;
    logic replaced;
    logic drop_noreplace;
    logic drop_unclassified;
    logic drop_zero;
    logic drop_ofc_bit31;
    logic drop_ofc_change;
    logic nio_req;
  } ptm_dllp_tx_ev_t;

  typedef struct packed {
    logic             flit_new;
    logic             flit_replay;
    logic             flit_nop;
    logic             replay_start;
    logic             replay_timeout;
    logic             nak_rx;
    logic             nak_noop;
    logic             nak_retired;
    logic             ack_bad;
    logic             retrain_req;
    logic             replay_active;
    logic [6:0]       flush_flits;
    logic [SEQ_W-1:0] log_seq;
    logic [SEQ_W-1:0] log_ref;
  } ptm_retry_ev_t;

  typedef struct packed {logic flit_out;} ptm_rdi_tx_ev_t;

  typedef struct packed {
    logic             flit_good;
    logic             flit_accept;
    logic             crc_bad;
    logic             duplicate;
    logic             gbn_fill;
    logic             seq_gap;
    logic             out_of_window;
    logic             nop_seq_bad;
    logic             kind_rsvd;
    logic             nak_sched;
    logic             nak_retry;
    logic             partial_drop;
    logic             retrain_req;
    logic [SEQ_W-1:0] log_seq;
    logic [SEQ_W-1:0] log_ref;
  } ptm_rdi_rx_ev_t;

  typedef struct packed {
    logic dllp_fwd;
    logic marker_rx;
    logic replaced;
    logic drop_noreplace;
    logic drop_unclassified;
    logic flag_zero;
    logic lo_dlp_marker;
  } ptm_dlp_rx_ev_t;

  // counter index: register address is CNT_BASE + 4 * index
  typedef enum int {
    CNT_TX_FLIT_NEW,
    CNT_TX_FLIT_REPLAY,
    CNT_TX_FLIT_NOP,
    CNT_REPLAY,
    CNT_REPLAY_TIMEOUT,
    CNT_NAK_RX,
    CNT_NAK_NOOP,
    CNT_NAK_RETIRED,
    CNT_ACK_BAD,
    CNT_RETRAIN_TX,
    CNT_TX_FLUSH_FLITS,
    CNT_RX_FLIT_GOOD,
    CNT_RX_FLIT_ACCEPT,
    CNT_RX_CRC_BAD,
    CNT_RX_DUPLICATE,
    CNT_RX_GBN_FILL,
    CNT_RX_SEQ_GAP,
    CNT_RX_OUT_OF_WINDOW,
    CNT_RX_NOP_SEQ_BAD,
    CNT_RX_KIND_RSVD,
    CNT_RX_NAK_SCHED,
    CNT_RX_NAK_RETRY,
    CNT_RX_PARTIAL_DROP,
    CNT_RETRAIN_RX,
    CNT_DLLP_TX_IN,
    CNT_DLLP_TX_SENT,
    CNT_DLLP_TX_REPLACED,
    CNT_DLLP_TX_DROP_NOREPLACE,
    CNT_DLLP_TX_UNCLASSIFIED,
    CNT_DLLP_TX_ZERO,
    CNT_DLLP_TX_OFC_BIT31,
    CNT_DLLP_TX_OFC_CHANGE,
    CNT_NIO_REQ,
    CNT_DLLP_RX_FWD,
    CNT_DLLP_RX_REPLACED,
    CNT_DLLP_RX_DROP_NOREPLACE,
    CNT_DLLP_RX_UNCLASSIFIED,
    CNT_DLP_FLAG_ZERO,
    CNT_LO_DLP_MARKER,
    CNT_MARKER_RX,
    CNT_FDI_FLIT_IN,
    CNT_FDI_MARKER,
    CNT_FDI_MARKER_FLAG_BAD,
    CNT_FDI_WRONG_MODE,
    CNT_FDI_FLUSH_FLITS,
    CNT_RDI_FLIT_OUT,
    CNT_NUM
  } ptm_cnt_e;

  // error classes: bit n of ERR_STATUS and IRQ_EN, class field of ERR_LOG
  typedef enum int {
    ERR_RX_CRC,
    ERR_RX_SEQ_GAP,
    ERR_RX_OUT_OF_WINDOW,
    ERR_RX_NOP_SEQ,
    ERR_RX_KIND_RSVD,
    ERR_ACK_BAD,
    ERR_NAK_RETIRED,
    ERR_REPLAY_TIMEOUT,
    ERR_RETRAIN,
    ERR_DLLP_TX_UNCLASSIFIED,
    ERR_DLLP_TX_DROP,
    ERR_DLLP_TX_ZERO,
    ERR_DLLP_TX_OFC_BIT31,
    ERR_DLLP_TX_OFC_CHANGE,
    ERR_DLLP_RX_UNCLASSIFIED,
    ERR_DLLP_RX_DROP,
    ERR_DLP_FLAG_ZERO,
    ERR_LO_DLP_MARKER,
    ERR_FDI_MARKER_FLAG,
    ERR_FDI_WRONG_MODE,
    ERR_NUM
  } ptm_err_e;

  // register map
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_CTRL = 12'h004;
  localparam logic [11:0] REG_STATUS = 12'h008;
  localparam logic [11:0] REG_IRQ_EN = 12'h00C;
  localparam logic [11:0] REG_ERR_STATUS = 12'h010;
  localparam logic [11:0] REG_ERR_LOG = 12'h014;
  localparam logic [11:0] REG_ACK_DELAY = 12'h020;
  localparam logic [11:0] REG_NAK_RETRY = 12'h024;
  localparam logic [11:0] REG_REPLAY_TIMEOUT = 12'h028;
  localparam logic [11:0] REG_REFRESH = 12'h02C;
  localparam logic [11:0] REG_NAK_RUN = 12'h030;
  localparam logic [11:0] REG_CNT_BASE = 12'h100;
  localparam logic [11:0] REG_DCLS_BASE = 12'h200;
  localparam logic [31:0] PTM_ID_VALUE = 32'h5054_4D01;

  localparam int CTRL_LINK_EN_BIT = 0;
  localparam int CTRL_MODE_LO_BIT = 1;

  function automatic ptm_cls_row_t ptm_row_from_word(input logic [31:0] word);
    ptm_cls_row_t row;
    row.valid = word[DCLS_VALID_BIT];
    row.replace = word[DCLS_REPLACE_BIT];
    row.slot = word[DCLS_SLOT_LSB+:SLOT_W];
    row.mask = word[DCLS_MASK_LSB+:8];
    row.match = word[DCLS_MATCH_LSB+:8];
    return row;
  endfunction

  function automatic logic [31:0] ptm_word_from_row(input ptm_cls_row_t row);
    logic [31:0] word;
    word = '0;
    word[DCLS_VALID_BIT] = row.valid;
    word[DCLS_REPLACE_BIT] = row.replace;
    word[DCLS_SLOT_LSB+:SLOT_W] = row.slot;
    word[DCLS_MASK_LSB+:8] = row.mask;
    word[DCLS_MATCH_LSB+:8] = row.match;
    return word;
  endfunction

endpackage
