/* Transaction-level reference model of one link direction, called over DPI */
#ifndef PTM_REF_H
#define PTM_REF_H

#include <stdint.h>

#define PTM_REF_FLIT_BYTES 256
#define PTM_REF_CRC_BYTES 252
#define PTM_REF_WORDS (PTM_REF_FLIT_BYTES / 4)
#define PTM_REF_WINDOW 64
#define PTM_REF_SLOTS 16
#define PTM_REF_ROWS 32
#define PTM_REF_LAT_BINS 8

/* Results of ptm_ref_wire_flit */
#define PTM_REF_WIRE_NEW 0
#define PTM_REF_WIRE_REPLAY_START 1
#define PTM_REF_WIRE_REPLAY 2
#define PTM_REF_WIRE_NOP 3
#define PTM_REF_FAIL (-1)

/* Receive decisions, one count each, in the order of ptm_ref_rx_counter */
enum ptm_ref_rx_e {
  PTM_REF_RX_CRC_BAD,
  PTM_REF_RX_GOOD,
  PTM_REF_RX_ACCEPT,
  PTM_REF_RX_DUPLICATE,
  PTM_REF_RX_GBN_FILL,
  PTM_REF_RX_SEQ_GAP,
  PTM_REF_RX_OUT_OF_WINDOW,
  PTM_REF_RX_NOP_SEQ_BAD,
  PTM_REF_RX_KIND_RSVD,
  PTM_REF_RX_NAK_SCHED,
  PTM_REF_RX_NAK_RETRY,
  PTM_REF_RX_NUM
};

/* Results of ptm_ref_rx_arrived, the table row a flit fell in */
#define PTM_REF_RX_NOP_CLOSE 16
#define PTM_REF_RX_NOP_AHEAD 17

/* Figures for ptm_ref_rx_nak */
#define PTM_REF_NAK_WIRE 0
#define PTM_REF_NAK_ALLOWANCE 1
#define PTM_REF_NAK_LAST_EVENT 2
#define PTM_REF_NAK_WITHDRAWN 3

/* Figures for ptm_ref_stat */
enum ptm_ref_stat_e {
  PTM_REF_STAT_TX_FLITS,
  PTM_REF_STAT_WIRE_NEW,
  PTM_REF_STAT_WIRE_REPLAY,
  PTM_REF_STAT_WIRE_NOP,
  PTM_REF_STAT_REPLAYS,
  PTM_REF_STAT_DELIVERED,
  PTM_REF_STAT_DLLP_OFFERED,
  PTM_REF_STAT_DLLP_WIRE,
  PTM_REF_STAT_DLLP_ARRIVED,
  PTM_REF_STAT_DLLP_DELIVERED,
  PTM_REF_STAT_MARKERS_TX,
  PTM_REF_STAT_MARKERS_RX,
  PTM_REF_STAT_PENDING,
  PTM_REF_STAT_REPLAYING,
  PTM_REF_STAT_RX_NEXT,
  PTM_REF_STAT_RX_ACCEPTED,
  PTM_REF_STAT_RX_NEXT_BEAT1,
  PTM_REF_STAT_NUM
};

/* Flits cross DPI as bit [2047:0]: word w holds bytes 4w..4w+3, byte 0 in bits 7:0. */
typedef uint32_t ptm_ref_word_t;

typedef struct ptm_ref ptm_ref_t;

#ifdef __cplusplus
extern "C" {
#endif

void *ptm_ref_new(const char *name);
void ptm_ref_set_mode(void *ref, int mode_lo);
void ptm_ref_set_row(void *ref, int row, uint32_t word);
int ptm_ref_classify(void *ref, int byte0, int ofc);
int ptm_ref_dcls(int n);
int ptm_ref_cnt(int n);
uint32_t ptm_ref_dcls_row(int match, int mask, int slot, int replace);

void ptm_ref_tx_link_up(void *ref, int session);
int ptm_ref_rx_link_up(void *ref, int session);

int ptm_ref_tx_flit(void *ref, const ptm_ref_word_t *bytes, int marker);
int ptm_ref_tx_dllp(void *ref, int slot, uint32_t dllp);
int ptm_ref_tx_ofc(void *ref, int slot, uint32_t dllp);
void ptm_ref_set_cycle(void *ref, int64_t cycle);

void ptm_ref_row_write(void *ref, int row, uint32_t data, int strobe, int64_t edge);
void ptm_ref_rows_reset(void *ref, int64_t edge);
void ptm_ref_store_accept(void *ref, uint32_t value, int ofc, int ofc_changed, int64_t accept_edge);
void ptm_ref_store_flush(void *ref, int64_t edge);
int64_t ptm_ref_store_count(void *ref, int which);

int ptm_ref_wire_flit(void *ref, const ptm_ref_word_t *flit, int64_t start_cycle, int *index);
int ptm_ref_arrived(void *ref, const ptm_ref_word_t *flit);
int ptm_ref_rx_flit(void *ref, const ptm_ref_word_t *bytes, ptm_ref_word_t *out);
int ptm_ref_rx_dllp(void *ref, uint32_t dllp, int ofc);
int ptm_ref_final(void *ref, int strict_dllp);
int ptm_ref_late_dllps(void *ref);

int ptm_ref_rx_counter(int which);
void ptm_ref_rx_reset(void *ref, int64_t cycle);
void ptm_ref_rx_state(void *ref, int state, int64_t cycle);
int ptm_ref_rx_arrived(void *ref, const ptm_ref_word_t *flit, int64_t cycle);
void ptm_ref_rx_nak_flit(void *ref, int done, int64_t cycle, int unloaded);
void ptm_ref_rx_nak_retry(void *ref, int period);
void ptm_ref_rx_clear(void *ref, int counter, int64_t cycle);
int64_t ptm_ref_rx_expected(void *ref, int which, int64_t read_cycle, int bound);
int64_t ptm_ref_rx_nak(void *ref, int which);

void ptm_ref_pair(void *first, void *second);
void ptm_ref_log_write(void *ref, int64_t edge);
void ptm_ref_log_fdi_flit(void *ref, const ptm_ref_word_t *flit, int64_t cycle);
void ptm_ref_log_replay(void *ref, int timeout, int first_seq, int64_t commit, int unloaded);
void ptm_ref_log_retrain(void *ref, int64_t request_edge);
int ptm_ref_log_check(void *ref, uint32_t value, int64_t setup);

const char *ptm_ref_message(void *ref);
int64_t ptm_ref_stat(void *ref, int which);
int64_t ptm_ref_latency_bin(void *ref, int bin);

uint32_t ptm_ref_crc(const ptm_ref_word_t *flit, int length);
int ptm_ref_crc_ok(const ptm_ref_word_t *flit);
uint32_t ptm_ref_crc_bitwise(const uint8_t *data, int length);
int ptm_ref_crc_selftest(int seed);

#ifdef __cplusplus
}
#endif

#endif
