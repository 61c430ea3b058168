/* Reference model of the Patmos-D2D link, one handle per direction */
#include "ptm_ref.h"

#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <zlib.h>

#include "ptm_regs.h"

/* A counter shows an event to a read whose setup phase is this many cycles after the transfer. */
#define PTM_REF_COUNT_LAG 16

/* Edges from the start edge of a flit to its commit point on an unloaded transmit path */
#define PTM_REF_START_TO_COMMIT 3

typedef struct {
  uint8_t bytes[PTM_REF_FLIT_BYTES];
  int dlp_fixed;
  int lo_marker;
} ptm_ref_flit_t;

typedef struct {
  ptm_ref_flit_t *flits;
  int64_t count;
  int64_t capacity;
  int mode_lo;
  int64_t wire_new;
  int64_t wire_last;
  int64_t delivered;
  int64_t *accept_beat1;
  int64_t accepted;
  int64_t accept_capacity;
  int cut;
} ptm_ref_session_t;

typedef struct {
  uint32_t value;
  int ofc;
  int replace;
  int64_t accept_cycle;
  int64_t wire_start;
  int64_t flits;
  int tx_session;
  int rx_session;
  int wire;
  int arrived;
  int delivered;
} ptm_ref_entry_t;

typedef struct {
  ptm_ref_entry_t *entries;
  int64_t count;
  int64_t capacity;
  int64_t last_wire;
  int64_t last_delivered;
} ptm_ref_slot_t;

typedef struct {
  int64_t cycle;
  int open;
} ptm_ref_event_t;

typedef struct {
  ptm_ref_event_t *items;
  int64_t count;
  int64_t capacity;
  int64_t cleared;
} ptm_ref_events_t;

/* The transmit DLLP store as the ports see it. Accepts and flushes wait in edge order until a
   commit point needs them, because a flit's DLP is known only when its beat 1 leaves. */
typedef struct {
  int64_t edge;
  int flush;
  uint32_t value;
  int ofc;
  int ofc_changed;
} ptm_ref_store_event_t;

typedef struct {
  int64_t edge;
  uint32_t word;
} ptm_ref_row_version_t;

typedef struct {
  ptm_ref_row_version_t *versions;
  int64_t count;
  int64_t capacity;
} ptm_ref_row_history_t;

typedef struct {
  uint32_t value[PTM_REF_SLOTS];
  int ofc[PTM_REF_SLOTS];
  int waiting[PTM_REF_SLOTS];
  int queue[PTM_REF_SLOTS];
  int length;
  ptm_ref_store_event_t *events;
  int64_t first;
  int64_t count;
  int64_t capacity;
  ptm_ref_row_history_t rows[PTM_REF_ROWS];
  int64_t replaced;
  int64_t dropped;
  int64_t picked;
} ptm_ref_store_t;

/* First-error log of one adapter. An entry may fire at any edge from earliest to latest, and an
   optional one may not fire at all. A field with a span of -1 may hold any value. */
typedef struct {
  int error_class;
  int seq;
  int seq_span;
  int ref;
  int ref_span;
  int rx_run;
  int64_t cause;
  int64_t earliest;
  int64_t latest;
  int optional;
  int pending;
} ptm_ref_log_entry_t;

typedef struct {
  int64_t edge;
  int expected;
} ptm_ref_expected_t;

typedef struct {
  int64_t edge;
  int seq;
  int valid;
} ptm_ref_nak_seen_t;

typedef struct {
  ptm_ref_log_entry_t *entries;
  int64_t count;
  int64_t capacity;
  int64_t written;
  int acked;
  int acked_unknown;
  ptm_ref_expected_t *history;
  int64_t history_count;
  int64_t history_capacity;
  ptm_ref_nak_seen_t naks[8];
  int nak_next;
} ptm_ref_log_t;

/* receive side of the adapter at the far end */
typedef struct {
  int state;
  int expected;
  int episode;
  int requested;
  int64_t request_first;
  int64_t request_last;
  int closing;
  int64_t close_edge;
  int64_t closing_first;
  int retry_armed;
  int64_t retry_first;
  int64_t retry_last;
  int nak_shown;
  int nak_period;
  int64_t nak_wire;
  int64_t nak_withdrawn;
  int64_t nak_allowance;
  int64_t nak_last_event;
  ptm_ref_events_t events[PTM_REF_RX_NUM];
} ptm_ref_rx_t;

/* A flit taken on RDI whose decision edge has not passed. If fdi_pl_state_sts shows Reset first,
   the flit must leave no trace, so we keep the receive state from just before it and the calls
   made since, and make them again without it. A change between Active and Retrain makes us
   decide it again from its kept bytes. */
#define PTM_REF_RX_CALLS 32

enum { RX_CALL_NAK_FLIT, RX_CALL_NAK_RETRY, RX_CALL_CLEAR, RX_CALL_SETTLE };

typedef struct {
  int kind;
  int64_t cycle;
  int first;
  int second;
} ptm_ref_rx_call_t;

typedef struct {
  int64_t beat1;
  uint8_t bytes[PTM_REF_FLIT_BYTES];
  int decision;
  ptm_ref_rx_t rx;
  int64_t log_first;
  int64_t log_end;
  int dllp_slot;
  int64_t dllp_entry;
  int dllp_arrived;
  int dllp_session;
  ptm_ref_rx_call_t calls[PTM_REF_RX_CALLS];
  int call_count;
} ptm_ref_undecided_t;

struct ptm_ref {
  char name[32];
  uint32_t rows[PTM_REF_ROWS];
  int mode_pending;
  int64_t cycle;

  ptm_ref_session_t *sessions;
  int session_count;
  int tx_session;
  int rx_session;

  ptm_ref_slot_t slots[PTM_REF_SLOTS];

  int64_t *starts;
  int64_t start_count;
  int64_t start_capacity;

  ptm_ref_rx_t rx;
  ptm_ref_undecided_t undecided;
  ptm_ref_store_t store;

  /* The handle of the other direction. Adapter X sends through handle X and receives through the
     other one, which also holds the log of X. */
  struct ptm_ref *partner;
  ptm_ref_log_t log;

  int64_t commit_last;
  int64_t commit_before;

  int64_t stats[PTM_REF_STAT_NUM];
  int64_t latency[PTM_REF_LAT_BINS];
  char message[600];
};

/* helpers */

static void log_add(ptm_ref_t *adapter_rx, int error_class, int seq, int seq_span, int ref,
                    int ref_span, int rx_run, int64_t cause, int64_t earliest, int64_t latest);
static void log_link_reset(ptm_ref_t *ref);
static void log_expected(ptm_ref_t *ref, int64_t edge, int expected);
static void log_ack(ptm_ref_t *ref, const uint8_t *bytes, int64_t cycle);
static void log_dlp(ptm_ref_t *ref, const uint8_t *bytes, int64_t cycle);

static int fail(ptm_ref_t *ref, const char *format, ...) {
  va_list args;
  int used = snprintf(ref->message, sizeof ref->message, "%s: ", ref->name);
  va_start(args, format);
  vsnprintf(ref->message + used, sizeof ref->message - used, format, args);
  va_end(args);
  return PTM_REF_FAIL;
}

static void *grow(void *items, int64_t *capacity, int64_t needed, size_t size) {
  if (needed <= *capacity) return items;
  int64_t next = *capacity ? *capacity : 64;
  while (next < needed) next *= 2;
  void *bigger = realloc(items, (size_t)next * size);
  if (!bigger) {
    fprintf(stderr, "ptm_ref: out of memory\n");
    exit(2);
  }
  memset((char *)bigger + (size_t)*capacity * size, 0, (size_t)(next - *capacity) * size);
  *capacity = next;
  return bigger;
}

static void unpack(const ptm_ref_word_t *words, uint8_t *bytes) {
  for (int i = 0; i < PTM_REF_FLIT_BYTES; i++) bytes[i] = (uint8_t)(words[i / 4] >> (8 * (i % 4)));
}

static void pack(const uint8_t *bytes, ptm_ref_word_t *words) {
  for (int w = 0; w < PTM_REF_WORDS; w++)
    words[w] = (uint32_t)bytes[4 * w] | (uint32_t)bytes[4 * w + 1] << 8 |
               (uint32_t)bytes[4 * w + 2] << 16 | (uint32_t)bytes[4 * w + 3] << 24;
}

static uint32_t le32(const uint8_t *bytes) {
  return (uint32_t)bytes[0] | (uint32_t)bytes[1] << 8 | (uint32_t)bytes[2] << 16 |
         (uint32_t)bytes[3] << 24;
}

static ptm_ref_session_t *session(ptm_ref_t *ref, int id) {
  if (id < 0) return NULL;
  if (id >= ref->session_count) {
    ptm_ref_session_t *more =
        (ptm_ref_session_t *)realloc(ref->sessions, (size_t)(id + 1) * sizeof *more);
    if (!more) exit(2);
    memset(more + ref->session_count, 0, (size_t)(id + 1 - ref->session_count) * sizeof *more);
    for (int i = ref->session_count; i <= id; i++) {
      more[i].wire_last = -1;
      more[i].mode_lo = -1;
    }
    ref->sessions = more;
    ref->session_count = id + 1;
  }
  return &ref->sessions[id];
}

/* CRC-32 */

uint32_t ptm_ref_crc_bitwise(const uint8_t *data, int length) {
  uint32_t crc = 0xFFFFFFFFu;
  for (int i = 0; i < length; i++) {
    crc ^= data[i];
    for (int bit = 0; bit < 8; bit++) crc = (crc >> 1) ^ (0xEDB88320u & (0u - (crc & 1u)));
  }
  return ~crc;
}

static uint32_t zlib_crc(const uint8_t *data, int length) {
  return (uint32_t)crc32(crc32(0L, Z_NULL, 0), data, (uInt)length);
}

uint32_t ptm_ref_crc(const ptm_ref_word_t *flit, int length) {
  uint8_t bytes[PTM_REF_FLIT_BYTES];
  unpack(flit, bytes);
  if (length > PTM_REF_FLIT_BYTES) length = PTM_REF_FLIT_BYTES;
  return zlib_crc(bytes, length);
}

static int crc_ok(const uint8_t *bytes) {
  return zlib_crc(bytes, PTM_REF_CRC_BYTES) == le32(bytes + PTM_REF_CRC_BYTES);
}

int ptm_ref_crc_ok(const ptm_ref_word_t *flit) {
  uint8_t bytes[PTM_REF_FLIT_BYTES];
  unpack(flit, bytes);
  return crc_ok(bytes);
}

static uint64_t next_random(uint64_t *state) {
  *state ^= *state << 13;
  *state ^= *state >> 7;
  *state ^= *state << 17;
  return *state;
}

static int crc_compare(const uint8_t *data, int length, const char *what) {
  uint32_t ours = ptm_ref_crc_bitwise(data, length);
  uint32_t theirs = zlib_crc(data, length);
  if (ours == theirs) return 0;
  printf("ptm_ref: CRC of %s (%d bytes) is %08x, zlib gives %08x\n", what, length, ours, theirs);
  return 1;
}

int ptm_ref_crc_selftest(int seed) {
  uint8_t buffer[PTM_REF_FLIT_BYTES + 64];
  uint64_t state = 0x9E3779B97F4A7C15ull ^ (uint64_t)(uint32_t)seed;
  int errors = 0;

  /* check value of the standard */
  if (ptm_ref_crc_bitwise((const uint8_t *)"123456789", 9) != 0xCBF43926u) {
    printf("ptm_ref: CRC of \"123456789\" is not cbf43926\n");
    errors++;
  }

  /* random buffers of random length */
  for (int run = 0; run < 2000; run++) {
    int length = (int)(next_random(&state) % sizeof buffer);
    for (int i = 0; i < length; i++) buffer[i] = (uint8_t)next_random(&state);
    errors += crc_compare(buffer, length, "a random buffer");
  }

  /* fixed patterns over the flit body */
  memset(buffer, 0, PTM_REF_CRC_BYTES);
  errors += crc_compare(buffer, PTM_REF_CRC_BYTES, "all zeros");
  memset(buffer, 0xFF, PTM_REF_CRC_BYTES);
  errors += crc_compare(buffer, PTM_REF_CRC_BYTES, "all ones");
  for (int bit = 0; bit < 8 * PTM_REF_CRC_BYTES; bit++) {
    memset(buffer, 0, PTM_REF_CRC_BYTES);
    buffer[bit / 8] = (uint8_t)(1u << (bit % 8));
    errors += crc_compare(buffer, PTM_REF_CRC_BYTES, "a single set bit");
    memset(buffer, 0xFF, PTM_REF_CRC_BYTES);
    buffer[bit / 8] ^= (uint8_t)(1u << (bit % 8));
    errors += crc_compare(buffer, PTM_REF_CRC_BYTES, "a single clear bit");
  }
  for (int i = 0; i < PTM_REF_CRC_BYTES; i++) buffer[i] = (uint8_t)i;
  errors += crc_compare(buffer, PTM_REF_CRC_BYTES, "a counting flit body");
  return errors;
}

/* configuration */

void *ptm_ref_new(const char *name) {
  ptm_ref_t *ref = (ptm_ref_t *)calloc(1, sizeof *ref);
  if (!ref) exit(2);
  snprintf(ref->name, sizeof ref->name, "%s", name);
  ref->tx_session = -1;
  ref->rx_session = -1;
  for (int s = 0; s < PTM_REF_SLOTS; s++) {
    ref->slots[s].last_wire = -1;
    ref->slots[s].last_delivered = -1;
  }
  ptm_ref_rx_reset(ref, 0);
  return ref;
}

void ptm_ref_set_mode(void *handle, int mode_lo) { ((ptm_ref_t *)handle)->mode_pending = mode_lo; }

void ptm_ref_set_row(void *handle, int row, uint32_t word) {
  ptm_ref_t *ref = (ptm_ref_t *)handle;
  if (row >= 0 && row < PTM_REF_ROWS) ref->rows[row] = word;
}

void ptm_ref_set_cycle(void *handle, int64_t cycle) { ((ptm_ref_t *)handle)->cycle = cycle; }

int ptm_ref_dcls(int n) { return (int)PTM_DCLS(n); }

int ptm_ref_cnt(int n) { return (int)PTM_CNT(n); }

uint32_t ptm_ref_dcls_row(int match, int mask, int slot, int replace) {
  return PTM_DCLS_ROW(match, mask, slot, replace);
}

/* Returns -1 on a miss, else slot | replace << 8 | row << 16. */
int ptm_ref_classify(void *handle, int byte0, int ofc) {
  ptm_ref_t *ref = (ptm_ref_t *)handle;
  int first = ofc ? PTM_REF_ROWS / 2 : 0;
  for (int row = first; row < first + PTM_REF_ROWS / 2; row++) {
    uint32_t word = ref->rows[row];
    uint32_t match = word & 0xFF;
    uint32_t mask = (word >> 8) & 0xFF;
    if (!(word >> 31)) continue;
    if (((uint32_t)byte0 & mask) == (match & mask))
      return (int)((word >> 16) & 0xF) | (int)((word >> 24) & 1) << 8 | row << 16;
  }
  return -1;
}

/* sessions */

void ptm_ref_tx_link_up(void *handle, int id) {
  ptm_ref_t *ref = (ptm_ref_t *)handle;
  ptm_ref_session_t *link = session(ref, id);
  ref->tx_session = id;
  if (link->mode_lo < 0) link->mode_lo = ref->mode_pending;
}

/* Every flit accepted in the session that ended must have been delivered, unless rst_n cut it. */
int ptm_ref_rx_link_up(void *handle, int id) {
  ptm_ref_t *ref = (ptm_ref_t *)handle;
  ptm_ref_session_t *last = session(ref, ref->rx_session);
  int result = 0;
  if (last && !last->cut && last->delivered != last->accepted)
    result = fail(ref, "link session %d accepted %lld flits and delivered %lld on FDI",
                  ref->rx_session, (long long)last->accepted, (long long)last->delivered);
  ptm_ref_session_t *link = session(ref, id);
  ref->rx_session = id;
  if (link->mode_lo < 0) link->mode_lo = ref->mode_pending;
  return result;
}

/* transmit side */

int ptm_ref_tx_flit(void *handle, const ptm_ref_word_t *bytes, int marker) {
  ptm_ref_t *ref = (ptm_ref_t *)handle;
  ptm_ref_session_t *link = session(ref, ref->tx_session);
  if (!link) return fail(ref, "flit accepted on FDI before the first link-up");
  link->flits = (ptm_ref_flit_t *)grow(link->flits, &link->capacity, link->count + 1,
                                       sizeof *link->flits);
  ptm_ref_flit_t *flit = &link->flits[link->count];
  unpack(bytes, flit->bytes);
  if (link->mode_lo) {
    flit->dlp_fixed = 0;
    flit->lo_marker = flit->bytes[247] >> 7;
  } else {
    flit->dlp_fixed = (flit->bytes[0] >> 4 & 1) && (flit->bytes[251] >> 7);
    flit->lo_marker = 0;
  }

  /* a marker the protocol layer meant to send must show in the flit as the active mode reads it */
  if (marker && !flit->dlp_fixed && !flit->lo_marker && !(flit->bytes[0] >> 4 & 1))
    return fail(ref, "flit %lld was sent as a marker flit but carries no marker",
                (long long)link->count);
  if (flit->dlp_fixed || flit->lo_marker) ref->stats[PTM_REF_STAT_MARKERS_TX]++;
  ref->stats[PTM_REF_STAT_TX_FLITS]++;
  return (int)link->count++;
}

static int tx_dllp(ptm_ref_t *ref, int slot, uint32_t dllp, int ofc) {
  int found = ptm_ref_classify(ref, (int)(dllp & 0xFF), ofc);
  if (found < 0 || (found & 0xF) != slot)
    return fail(ref, "DLLP %08x ofc %d offered for slot %d, the table gives %d", dllp, ofc, slot,
                found < 0 ? -1 : found & 0xF);
  ptm_ref_slot_t *store = &ref->slots[slot];
  store->entries = (ptm_ref_entry_t *)grow(store->entries, &store->capacity, store->count + 1,
                                           sizeof *store->entries);
  ptm_ref_entry_t *entry = &store->entries[store->count];
  entry->value = dllp;
  entry->ofc = ofc;
  entry->replace = found >> 8 & 1;
  entry->accept_cycle = ref->cycle;
  entry->tx_session = ref->tx_session;
  ref->stats[PTM_REF_STAT_DLLP_OFFERED]++;
  return (int)store->count++;
}

int ptm_ref_tx_dllp(void *handle, int slot, uint32_t dllp) {
  return tx_dllp((ptm_ref_t *)handle, slot, dllp, 0);
}

int ptm_ref_tx_ofc(void *handle, int slot, uint32_t dllp) {
  return tx_dllp((ptm_ref_t *)handle, slot, dllp, 1);
}

/* DLLP lookup by value, newest first */

static int64_t find_entry(ptm_ref_t *ref, uint32_t dllp, int ofc, int *slot_out) {
  int found = ptm_ref_classify(ref, (int)(dllp & 0xFF), ofc);
  if (found < 0) return -2;
  int slot = found & 0xF;
  ptm_ref_slot_t *store = &ref->slots[slot];
  *slot_out = slot;
  for (int64_t j = store->count - 1; j >= 0; j--)
    if (store->entries[j].value == dllp && store->entries[j].ofc == ofc) return j;
  return -1;
}

/* exact DLLP store */

static uint32_t row_at(const ptm_ref_row_history_t *history, int64_t accept_edge) {
  for (int64_t i = history->count - 1; i >= 0; i--)
    if (history->versions[i].edge < accept_edge) return history->versions[i].word;
  return 0;
}

/* A row write whose access phase ends at edge W is seen by classifications from edge W + 1. */
void ptm_ref_row_write(void *handle, int row, uint32_t data, int strobe, int64_t edge) {
  ptm_ref_store_t *store = &((ptm_ref_t *)handle)->store;
  if (row < 0 || row >= PTM_REF_ROWS) return;
  ptm_ref_row_history_t *history = &store->rows[row];
  uint32_t word = row_at(history, INT64_MAX);
  for (int lane = 0; lane < 4; lane++)
    if (strobe >> lane & 1) word = (word & ~(0xFFu << 8 * lane)) | (data & 0xFFu << 8 * lane);
  word &= PTM_DCLS_VALID | PTM_DCLS_REPLACE | PTM_DCLS_SLOT_MASK | PTM_DCLS_MASK_MASK |
          PTM_DCLS_MATCH_MASK;
  history->versions = (ptm_ref_row_version_t *)grow(history->versions, &history->capacity,
                                                    history->count + 1, sizeof *history->versions);
  history->versions[history->count].edge = edge;
  history->versions[history->count].word = word;
  history->count++;
}

void ptm_ref_rows_reset(void *handle, int64_t edge) {
  for (int row = 0; row < PTM_REF_ROWS; row++) {
    ptm_ref_row_history_t *history = &((ptm_ref_t *)handle)->store.rows[row];
    if (row_at(history, INT64_MAX) != 0) ptm_ref_row_write(handle, row, 0, 0xF, edge);
  }
}

static void store_push(ptm_ref_store_t *store, const ptm_ref_store_event_t *event) {
  if (store->first > 4096 && store->first * 2 > store->count) {
    memmove(store->events, store->events + store->first,
            (size_t)(store->count - store->first) * sizeof *store->events);
    store->count -= store->first;
    store->first = 0;
  }
  store->events = (ptm_ref_store_event_t *)grow(store->events, &store->capacity,
                                                store->count + 1, sizeof *store->events);
  store->events[store->count++] = *event;
}

/* the last beat of a DLLP was sampled at edge accept_edge - 1 */
void ptm_ref_store_accept(void *handle, uint32_t value, int ofc, int ofc_changed,
                          int64_t accept_edge) {
  ptm_ref_t *ref = (ptm_ref_t *)handle;
  ptm_ref_store_event_t event = {accept_edge, 0, value, ofc, ofc_changed};
  store_push(&ref->store, &event);

  /* the drop classes that need no slot state, checked in the cycle before the accept edge */
  int error_class = -1;
  if (ofc_changed)
    error_class = PTM_ERR_DLLP_TX_OFC_CHANGE;
  else if (value == 0)
    error_class = PTM_ERR_DLLP_TX_ZERO;
  else if (ofc && value >> 31)
    error_class = PTM_ERR_DLLP_TX_OFC_BIT31;
  else {
    int first = ofc ? PTM_REF_ROWS / 2 : 0;
    error_class = PTM_ERR_DLLP_TX_UNCLASSIFIED;
    for (int row = first; row < first + PTM_REF_ROWS / 2; row++) {
      uint32_t word = row_at(&ref->store.rows[row], accept_edge);
      uint32_t mask = word >> 8 & 0xFF;
      if ((word & PTM_DCLS_VALID) && (value & mask) == (word & 0xFF & mask)) error_class = -1;
    }
  }
  if (error_class >= 0 && ref->partner)
    log_add(ref->partner, error_class, 0, 0, 0, 0, 0, accept_edge - 1, accept_edge, accept_edge);
}

/* the link state is Reset in the cycle that ends at this edge */
void ptm_ref_store_flush(void *handle, int64_t edge) {
  ptm_ref_store_event_t event = {edge, 1, 0, 0, 0};
  store_push(&((ptm_ref_t *)handle)->store, &event);
}

static void store_apply(ptm_ref_t *ref, const ptm_ref_store_event_t *event) {
  ptm_ref_store_t *store = &ref->store;
  if (event->flush) {
    memset(store->waiting, 0, sizeof store->waiting);
    store->length = 0;
    return;
  }
  if (event->ofc_changed || event->value == 0 || (event->ofc && event->value >> 31)) return;
  int first = event->ofc ? PTM_REF_ROWS / 2 : 0;
  for (int row = first; row < first + PTM_REF_ROWS / 2; row++) {
    uint32_t word = row_at(&store->rows[row], event->edge);
    uint32_t match = word & 0xFF;
    uint32_t mask = word >> 8 & 0xFF;
    if (!(word & PTM_DCLS_VALID) || ((event->value & mask) != (match & mask))) continue;
    int slot = (int)(word >> 16 & 0xF);
    if (!store->waiting[slot]) {
      store->waiting[slot] = 1;
      store->queue[store->length++] = slot;
    } else if (word & PTM_DCLS_REPLACE) {
      store->replaced++;
    } else {
      store->dropped++;
      if (ref->partner)
        log_add(ref->partner, PTM_ERR_DLLP_TX_DROP, 0, 0, 0, 0, 0, event->edge - 1, event->edge,
                event->edge);
      return;
    }
    store->value[slot] = event->value;
    store->ofc[slot] = event->ofc;
    return;
  }
}

/* Brings the store to the edge just before a commit point, or to the end of the run. */
static void store_advance(ptm_ref_t *ref, int64_t commit) {
  ptm_ref_store_t *store = &ref->store;
  while (store->first < store->count) {
    ptm_ref_store_event_t *event = &store->events[store->first];
    if (event->flush ? event->edge > commit : event->edge > commit - 1) break;
    store_apply(ref, event);
    store->first++;
  }
}

/* The flit committed at this edge takes the head of the queue, or a NOP DLLP. */
static int store_pick(ptm_ref_t *ref, const uint8_t *bytes, int64_t commit) {
  ptm_ref_store_t *store = &ref->store;
  uint32_t expected = 0;
  int expected_flag = 0;
  store_advance(ref, commit);
  if (store->length > 0) {
    int slot = store->queue[0];
    expected = store->value[slot];
    expected_flag = store->ofc[slot];
    store->waiting[slot] = 0;
    memmove(store->queue, store->queue + 1, (size_t)(store->length - 1) * sizeof *store->queue);
    store->length--;
    store->picked++;
  }
  int flag = bytes[0] >> 4 & 1;
  uint32_t dlp = le32(bytes + 248);
  if (flag != expected_flag || dlp != expected)
    return fail(ref,
                "flit committed at edge %lld carries DLP %08x flag %d, the store gives %08x flag "
                "%d with %d slots waiting",
                (long long)commit, dlp, flag, expected, expected_flag, store->length);
  return 0;
}

int64_t ptm_ref_store_count(void *handle, int which) {
  ptm_ref_store_t *store = &((ptm_ref_t *)handle)->store;
  store_advance((ptm_ref_t *)handle, INT64_MAX);
  switch (which) {
    case 0: return store->picked;
    case 1: return store->replaced;
    case 2: return store->dropped;
    default: return -1;
  }
}

/* flits leaving the transmitter on RDI */

static void wire_start(ptm_ref_t *ref, int64_t cycle) {
  ref->starts =
      (int64_t *)grow(ref->starts, &ref->start_capacity, ref->start_count + 1, sizeof *ref->starts);
  ref->starts[ref->start_count++] = cycle;
}

static int64_t starts_after(ptm_ref_t *ref, int64_t from, int64_t to) {
  int64_t low = 0, high = ref->start_count, count = 0;
  while (low < high) {
    int64_t middle = (low + high) / 2;
    if (ref->starts[middle] <= from)
      low = middle + 1;
    else
      high = middle;
  }
  for (int64_t i = low; i < ref->start_count && ref->starts[i] <= to; i++) count++;
  return count;
}

static int wire_dlp(ptm_ref_t *ref, const uint8_t *bytes, int64_t start_cycle) {
  int flag = bytes[0] >> 4 & 1;
  uint32_t dlp = le32(bytes + 248);
  int slot = 0;

  if (!flag && dlp == 0) return 0;
  if (flag && dlp == 0) return fail(ref, "DLP flag set over an all-zero DLP");
  if (flag && dlp >> 31) return fail(ref, "Optimized_Update_FC %08x with bit 31 set", dlp);

  int64_t j = find_entry(ref, dlp, flag, &slot);
  if (j == -2) return fail(ref, "unclassified DLLP %08x ofc %d on the wire", dlp, flag);
  if (j < 0) return fail(ref, "DLLP %08x ofc %d on the wire was never accepted", dlp, flag);

  ptm_ref_slot_t *store = &ref->slots[slot];
  if (j <= store->last_wire)
    return fail(ref, "slot %d sent DLLP %08x (accepted #%lld) after #%lld", slot, dlp,
                (long long)j, (long long)store->last_wire);

  ptm_ref_entry_t *entry = &store->entries[j];
  int64_t flits = starts_after(ref, entry->accept_cycle, start_cycle);
  ref->latency[flits < PTM_REF_LAT_BINS - 1 ? flits : PTM_REF_LAT_BINS - 1]++;
  entry->wire_start = start_cycle;
  entry->flits = flits;
  store->last_wire = j;
  entry->wire = 1;
  ref->stats[PTM_REF_STAT_DLLP_WIRE]++;
  return 0;
}

int ptm_ref_wire_flit(void *handle, const ptm_ref_word_t *words, int64_t start_cycle, int *index) {
  ptm_ref_t *ref = (ptm_ref_t *)handle;
  ptm_ref_session_t *link = session(ref, ref->tx_session);
  uint8_t bytes[PTM_REF_FLIT_BYTES];
  unpack(words, bytes);
  *index = -1;
  ref->commit_before = ref->commit_last;
  ref->commit_last = start_cycle - 1;

  if (!link) return fail(ref, "flit on RDI before the first link-up");
  if (!crc_ok(bytes))
    return fail(ref, "CRC %08x on the wire, zlib gives %08x", le32(bytes + PTM_REF_CRC_BYTES),
                zlib_crc(bytes, PTM_REF_CRC_BYTES));
  if (bytes[0] >> 2 & 1) return fail(ref, "reserved header bit 2 is set");

  int kind = bytes[0] & 3;
  int seq = bytes[2];

  /* adapter NOP flit */
  if (kind == 1) {
    int last = (int)((link->wire_new - 1) & 0xFF);
    if (seq != last) return fail(ref, "NOP flit with SEQ %d, the last assigned is %d", seq, last);
    if (bytes[0] & 0xE0 || bytes[1]) return fail(ref, "NOP flit with protocol bits set");
    for (int b = 4; b < 248; b++)
      if (bytes[b]) return fail(ref, "NOP flit with payload byte %d = %02x", b, bytes[b]);
    wire_start(ref, start_cycle);
    if (store_pick(ref, bytes, start_cycle - 1)) return PTM_REF_FAIL;
    if (wire_dlp(ref, bytes, start_cycle)) return PTM_REF_FAIL;
    ref->stats[PTM_REF_STAT_WIRE_NOP]++;
    return PTM_REF_WIRE_NOP;
  }
  if (kind != 0) return fail(ref, "reserved flit kind %d on the wire", kind);

  /* payload flit: new or replayed */
  int64_t i;
  int result;
  if (link->wire_new < link->count && seq == (int)(link->wire_new & 0xFF)) {
    i = link->wire_new++;
    result = PTM_REF_WIRE_NEW;
    if (i >= link->delivered + PTM_REF_WINDOW)
      return fail(ref, "new flit %lld sent with only %lld delivered, more than %d unacked",
                  (long long)i, (long long)link->delivered, PTM_REF_WINDOW);
    ref->stats[PTM_REF_STAT_WIRE_NEW]++;
  } else {
    i = -1;
    for (int64_t back = link->wire_new - 1; back >= 0 && back >= link->wire_new - PTM_REF_WINDOW;
         back--)
      if ((back & 0xFF) == seq) {
        i = back;
        break;
      }
    if (i < 0)
      return fail(ref, "payload SEQ %d is neither the next new flit (%lld) nor in the window",
                  seq, (long long)link->wire_new);
    result = i <= link->wire_last ? PTM_REF_WIRE_REPLAY_START : PTM_REF_WIRE_REPLAY;
    ref->stats[PTM_REF_STAT_WIRE_REPLAY]++;
    if (result == PTM_REF_WIRE_REPLAY_START) ref->stats[PTM_REF_STAT_REPLAYS]++;
  }

  /* A replay may skip flits only once the far side has them, since only an ack retires them. */
  if (i > link->wire_last + 1 && i > link->delivered)
    return fail(ref, "flit %lld follows flit %lld, but only %lld were delivered", (long long)i,
                (long long)link->wire_last, (long long)link->delivered);
  link->wire_last = i;
  *index = (int)i;

  /* content against the flit the protocol layer gave */
  const uint8_t *sent = link->flits[i].bytes;
  if (!link->flits[i].dlp_fixed) wire_start(ref, start_cycle);
  if ((bytes[0] & 0xE0) != (sent[0] & 0xE0) || bytes[1] != sent[1])
    return fail(ref, "flit %lld SEQ %d: protocol header bits differ", (long long)i, seq);
  for (int b = 4; b < 248; b++)
    if (bytes[b] != sent[b])
      return fail(ref, "flit %lld SEQ %d: byte %d is %02x, sent %02x", (long long)i, seq, b,
                  bytes[b], sent[b]);
  if (link->flits[i].dlp_fixed) {
    if (!(bytes[0] >> 4 & 1) || memcmp(bytes + 248, sent + 248, 4))
      return fail(ref, "flit %lld SEQ %d lost its Flit_Marker", (long long)i, seq);
  } else if (store_pick(ref, bytes, start_cycle - 1) || wire_dlp(ref, bytes, start_cycle)) {
    return PTM_REF_FAIL;
  }
  return result;
}

/* flits crossing the channel with a good CRC */

int ptm_ref_arrived(void *handle, const ptm_ref_word_t *words) {
  ptm_ref_t *ref = (ptm_ref_t *)handle;
  uint8_t bytes[PTM_REF_FLIT_BYTES];
  int slot = 0;
  unpack(words, bytes);
  if (!crc_ok(bytes)) return 0;
  int flag = bytes[0] >> 4 & 1;
  uint32_t dlp = le32(bytes + 248);
  if (dlp == 0 || (flag && dlp >> 31)) return 1;
  int64_t j = find_entry(ref, dlp, flag, &slot);
  if (j >= 0) {
    ptm_ref_entry_t *entry = &ref->slots[slot].entries[j];
    ptm_ref_undecided_t *flit = &ref->undecided;
    if (flit->beat1 >= 0 && flit->dllp_slot < 0) {
      flit->dllp_slot = slot;
      flit->dllp_entry = j;
      flit->dllp_arrived = entry->arrived;
      flit->dllp_session = entry->rx_session;
    }
    if (!entry->arrived) ref->stats[PTM_REF_STAT_DLLP_ARRIVED]++;
    entry->arrived = 1;
    entry->rx_session = ref->rx_session;
  }
  return 1;
}

/* receive side */

static void cleaned(const ptm_ref_flit_t *flit, uint8_t *expected) {
  memcpy(expected, flit->bytes, PTM_REF_FLIT_BYTES);
  expected[0] &= 0xF0;
  expected[2] = 0;
  expected[3] = 0;
  memset(expected + PTM_REF_CRC_BYTES, 0, 4);
  if (!flit->dlp_fixed) {
    expected[0] &= (uint8_t)~0x10;
    memset(expected + 248, 0, 4);
  }
}

int ptm_ref_rx_flit(void *handle, const ptm_ref_word_t *words, ptm_ref_word_t *out) {
  ptm_ref_t *ref = (ptm_ref_t *)handle;
  ptm_ref_session_t *link = session(ref, ref->rx_session);
  uint8_t bytes[PTM_REF_FLIT_BYTES];
  uint8_t expected[PTM_REF_FLIT_BYTES];
  unpack(words, bytes);
  memset(out, 0, PTM_REF_FLIT_BYTES);

  if (!link) return fail(ref, "flit delivered on FDI before the first link-up");
  int64_t i = link->delivered;
  if (i >= link->accepted)
    return fail(ref, "flit %lld delivered on FDI, but only %lld were accepted in this link session",
                (long long)i, (long long)link->accepted);
  if (i >= link->count)
    return fail(ref, "flit delivered on FDI but only %lld were sent in this link session",
                (long long)link->count);
  cleaned(&link->flits[i], expected);
  pack(expected, out);
  if (memcmp(bytes, expected, PTM_REF_FLIT_BYTES)) {
    for (int64_t other = i - PTM_REF_WINDOW; other < i + PTM_REF_WINDOW; other++) {
      uint8_t candidate[PTM_REF_FLIT_BYTES];
      if (other < 0 || other >= link->count || other == i) continue;
      cleaned(&link->flits[other], candidate);
      if (!memcmp(bytes, candidate, PTM_REF_FLIT_BYTES)) {
        link->delivered = other + 1;
        return fail(ref, "delivered flit %lld where flit %lld was next (%s)", (long long)other,
                    (long long)i, other < i ? "duplicate" : "flits lost");
      }
    }
    int first = 0;
    while (bytes[first] == expected[first]) first++;
    link->delivered++;
    return fail(ref, "delivered flit %lld differs from byte %d on (%02x, expected %02x)",
                (long long)i, first, bytes[first], expected[first]);
  }
  if (link->flits[i].dlp_fixed || link->flits[i].lo_marker) ref->stats[PTM_REF_STAT_MARKERS_RX]++;
  ref->stats[PTM_REF_STAT_DELIVERED]++;
  link->delivered++;
  return (int)i;
}

int ptm_ref_rx_dllp(void *handle, uint32_t dllp, int ofc) {
  ptm_ref_t *ref = (ptm_ref_t *)handle;
  int slot = 0;
  if (dllp == 0) return fail(ref, "NOP DLLP on pl_dllp");
  if (ofc && dllp >> 31) return fail(ref, "Flit_Marker %08x forwarded on pl_dllp", dllp);
  int64_t j = find_entry(ref, dllp, ofc, &slot);
  if (j == -2) return fail(ref, "unclassified DLLP %08x ofc %d on pl_dllp", dllp, ofc);
  if (j < 0) return fail(ref, "DLLP %08x ofc %d on pl_dllp was never accepted", dllp, ofc);
  ptm_ref_slot_t *store = &ref->slots[slot];
  ptm_ref_entry_t *entry = &store->entries[j];
  if (!entry->arrived)
    return fail(ref, "DLLP %08x on pl_dllp never crossed the link in a good flit", dllp);
  if (j <= store->last_delivered)
    return fail(ref, "pl_dllp slot %d gave DLLP %08x (#%lld) after #%lld", slot, dllp,
                (long long)j, (long long)store->last_delivered);
  store->last_delivered = j;
  entry->delivered = 1;
  ref->stats[PTM_REF_STAT_DLLP_DELIVERED]++;
  return (int)j;
}

/* end of run */

int ptm_ref_final(void *handle, int strict_dllp) {
  ptm_ref_t *ref = (ptm_ref_t *)handle;
  ptm_ref_session_t *tx = session(ref, ref->tx_session);
  ptm_ref_session_t *rx = session(ref, ref->rx_session);
  if (!tx || tx != rx) return fail(ref, "the two ends ended in different link sessions");
  if (rx->delivered != tx->count)
    return fail(ref, "%lld of %lld flits of the last link session were delivered",
                (long long)rx->delivered, (long long)tx->count);

  /* Whatever else was dropped, the newest value of a replacing slot must come out at both ends,
     unless a link reset flushed it. */
  for (int s = 0; s < PTM_REF_SLOTS; s++) {
    ptm_ref_slot_t *store = &ref->slots[s];
    if (store->count == 0) continue;
    ptm_ref_entry_t *newest = &store->entries[store->count - 1];
    if (!newest->replace || newest->tx_session != ref->tx_session) continue;
    if (!newest->wire)
      return fail(ref, "slot %d never sent its newest DLLP %08x", s, newest->value);
    if (newest->arrived && newest->rx_session == ref->rx_session && !newest->delivered)
      return fail(ref, "hold %d never delivered its newest DLLP %08x", s, newest->value);
  }
  if (!strict_dllp) return 0;

  for (int s = 0; s < PTM_REF_SLOTS; s++) {
    ptm_ref_slot_t *store = &ref->slots[s];
    int64_t newest_wire = -1, newest_delivered = -1;
    for (int64_t j = store->count - 1; j >= 0; j--) {
      ptm_ref_entry_t *entry = &store->entries[j];
      if (!entry->wire && !(newest_wire > j && store->entries[newest_wire].replace))
        return fail(ref, "slot %d never sent DLLP %08x (#%lld)", s, entry->value, (long long)j);
      if (entry->arrived && !entry->delivered &&
          !(newest_delivered > j && store->entries[newest_delivered].replace))
        return fail(ref, "slot %d never delivered DLLP %08x (#%lld)", s, entry->value,
                    (long long)j);
      if (entry->wire && newest_wire < 0) newest_wire = j;
      if (entry->delivered && newest_delivered < 0) newest_delivered = j;
    }
  }
  return 0;
}

/* DLLPs that took more than two flits although they found their slot empty and nothing older
   waiting. A flit started at cycle c was picked at the edge before c. */
int ptm_ref_late_dllps(void *handle) {
  ptm_ref_t *ref = (ptm_ref_t *)handle;
  int late = 0;
  for (int s = 0; s < PTM_REF_SLOTS; s++) {
    ptm_ref_slot_t *store = &ref->slots[s];
    for (int64_t k = 0; k < store->count; k++) {
      ptm_ref_entry_t *entry = &store->entries[k];
      int excused = 0;
      if (!entry->wire || entry->flits <= 2) continue;
      if (k > 0 && !store->entries[k - 1].wire) continue;
      for (int t = 0; t < PTM_REF_SLOTS && !excused; t++) {
        ptm_ref_slot_t *other = &ref->slots[t];
        for (int64_t j = 0; j < other->count && !excused; j++) {
          ptm_ref_entry_t *older = &other->entries[j];
          if (older == entry || older->accept_cycle >= entry->accept_cycle) continue;
          if (older->wire && older->wire_start >= entry->accept_cycle + 2) excused = 1;
          if (!older->wire && j + 1 < other->count &&
              other->entries[j + 1].accept_cycle > entry->accept_cycle)
            excused = 1;
        }
      }
      if (!excused) {
        if (!late)
          printf("ptm_ref: %s: DLLP %08x accepted at cycle %lld took %lld flits (flit started at "
                 "cycle %lld)\n",
                 ref->name, entry->value, (long long)entry->accept_cycle, (long long)entry->flits,
                 (long long)entry->wire_start);
        late++;
      }
    }
  }
  fflush(stdout);
  return late;
}

/* receive decisions of the far adapter, from the flits at its RDI input */

static const int rx_counters[PTM_REF_RX_NUM] = {
    PTM_CNT_RX_CRC_BAD,       PTM_CNT_RX_FLIT_GOOD,   PTM_CNT_RX_FLIT_ACCEPT, PTM_CNT_RX_DUPLICATE,
    PTM_CNT_RX_GBN_FILL,      PTM_CNT_RX_SEQ_GAP,     PTM_CNT_RX_OUT_OF_WINDOW,
    PTM_CNT_RX_NOP_SEQ_BAD,   PTM_CNT_RX_KIND_RSVD,   PTM_CNT_RX_NAK_SCHED,
    PTM_CNT_RX_NAK_RETRY};

int ptm_ref_rx_counter(int which) {
  return which >= 0 && which < PTM_REF_RX_NUM ? rx_counters[which] : -1;
}

static void rx_count(ptm_ref_rx_t *rx, int which, int64_t cycle) {
  ptm_ref_events_t *log = &rx->events[which];
  log->items =
      (ptm_ref_event_t *)grow(log->items, &log->capacity, log->count + 1, sizeof *log->items);
  log->items[log->count].cycle = cycle;
  log->items[log->count].open = 0;
  log->count++;
}

/* events from first to last, the open ones only if asked */
static int64_t rx_between(const ptm_ref_events_t *log, int64_t first, int64_t last, int with_open) {
  int64_t found = 0;
  for (int64_t i = log->count - 1; i >= 0 && log->items[i].cycle >= first; i--)
    if (log->items[i].cycle <= last && (with_open || !log->items[i].open)) found++;
  return found;
}

void ptm_ref_rx_reset(void *handle, int64_t cycle) {
  ptm_ref_t *ref = (ptm_ref_t *)handle;
  ptm_ref_rx_t *rx = &ref->rx;
  ptm_ref_session_t *link = session(ref, ref->rx_session);
  if (link) link->cut = 1;
  ref->undecided.beat1 = -1;
  for (int i = 0; i < PTM_REF_RX_NUM; i++) {
    rx->events[i].count = 0;
    rx->events[i].cleared = cycle;
  }
  rx->state = PTM_LINK_RESET;
  rx->expected = 0;
  rx->episode = 0;
  rx->requested = 0;
  rx->closing = 0;
  rx->retry_armed = 0;
  rx->nak_shown = 0;
  rx->nak_period = PTM_NAK_RETRY_RESET;
  rx->nak_wire = 0;
  rx->nak_withdrawn = 0;
  rx->nak_allowance = 0;
  rx->nak_last_event = cycle;
  ref->log.count = 0;
  ref->log.written = cycle;
  log_link_reset(ref);
}

/* Nak requests and retries. A request made at an edge from request_first to request_last is
   carried by the first flit started after it. On an unloaded path a flit started at its commit
   point minus three, otherwise at any edge from the request on up to that point. The retry timer
   runs from that start edge, so a retry falls between retry_first and retry_last. */

/* A retry whose last possible edge has passed while the episode stayed open was made. */
static void rx_settle(ptm_ref_rx_t *rx, int64_t cycle) {
  if (rx->retry_armed && rx->retry_last < cycle) {
    rx_count(rx, PTM_REF_RX_NAK_RETRY, rx->retry_last);
    rx->retry_armed = 0;
    rx->requested = 1;
    rx->request_first = rx->retry_first;
    rx->request_last = rx->retry_last;
  }

  /* A flit started by the close edge shows within four edges of it on an unloaded path. */
  if (rx->closing && rx->close_edge + PTM_REF_START_TO_COMMIT + 1 < cycle) {
    rx->nak_allowance++;
    rx->closing = 0;
  }
}

/* The episode closes at this edge. A retry that may fall at or after it may not be made, and a
   request still waiting at it is withdrawn unless a flit started at that edge or before. */
static void rx_close(ptm_ref_rx_t *rx, int64_t edge) {
  if (!rx->episode) return;
  if (rx->retry_armed && rx->retry_first < edge) {
    rx_count(rx, PTM_REF_RX_NAK_RETRY, rx->retry_last);
    rx->events[PTM_REF_RX_NAK_RETRY].items[rx->events[PTM_REF_RX_NAK_RETRY].count - 1].open = 1;
    rx->nak_allowance++;
  }
  rx->retry_armed = 0;

  /* rx_settle has made every request that falls before the close */
  if (rx->requested) {
    rx->closing = 1;
    rx->close_edge = edge;
    rx->closing_first = rx->request_first;
  }
  rx->requested = 0;
  rx->episode = 0;
}

static void rx_schedule(ptm_ref_rx_t *rx, int64_t cycle) {
  if (rx->episode || rx->state != PTM_LINK_ACTIVE) return;
  rx_count(rx, PTM_REF_RX_NAK_SCHED, cycle);
  rx->episode = 1;
  rx->requested = 1;
  rx->request_first = cycle + 2;
  rx->request_last = cycle + 2;
}

static void rx_state(ptm_ref_t *ref, int state, int64_t cycle) {
  ptm_ref_rx_t *rx = &ref->rx;
  if (state == rx->state) return;
  rx_settle(rx, cycle);
  if (rx->state == PTM_LINK_ACTIVE) rx_close(rx, cycle);

  /* Reset flushes the output buffer, so a Nak flit already started never leaves. */
  if (state == PTM_LINK_RESET) {
    rx->nak_withdrawn += rx->nak_shown + rx->closing;
    rx->nak_shown = 0;
    rx->closing = 0;
    rx->expected = 0;
    log_link_reset(ref);
  }
  rx->state = state;
}

/* undecided flit */

static void rx_note(ptm_ref_t *ref, int kind, int64_t cycle, int first, int second) {
  ptm_ref_undecided_t *flit = &ref->undecided;
  if (flit->beat1 < 0) return;
  if (kind == RX_CALL_SETTLE && flit->call_count > 0 &&
      flit->calls[flit->call_count - 1].kind == RX_CALL_SETTLE) {
    ptm_ref_rx_call_t *last = &flit->calls[flit->call_count - 1];
    if (cycle > last->cycle) last->cycle = cycle;
    return;
  }
  if (flit->call_count == PTM_REF_RX_CALLS) {
    fprintf(stderr, "ptm_ref: %s: more than %d calls before the decision edge of a flit\n",
            ref->name, PTM_REF_RX_CALLS);
    exit(2);
  }
  ptm_ref_rx_call_t *call = &flit->calls[flit->call_count++];
  call->kind = kind;
  call->cycle = cycle;
  call->first = first;
  call->second = second;
}

/* The link state has not shown Reset up to this edge. */
static void rx_decided(ptm_ref_t *ref, int64_t edge) {
  if (ref->undecided.beat1 >= 0 && edge >= ref->undecided.beat1 + 2) ref->undecided.beat1 = -1;
}

static void rx_nak_flit(ptm_ref_t *ref, int done, int64_t cycle, int unloaded);
static void rx_clear(ptm_ref_t *ref, int counter, int64_t cycle);

/* A flit whose beat 1 was sampled at one of the two edges before this one loses its counts and
   effects. With drop set, as when fdi_pl_state_sts shows Reset in the cycle that ends at this
   edge, its DLLP goes too. A flit that is only decided again keeps it. */
static void rx_take_back(ptm_ref_t *ref, int64_t edge, int drop) {
  ptm_ref_undecided_t *flit = &ref->undecided;
  ptm_ref_rx_t *rx = &ref->rx;
  ptm_ref_log_t *log = &ref->log;
  ptm_ref_events_t now[PTM_REF_RX_NUM];
  if (flit->beat1 < edge - 2) {
    flit->beat1 = -1;
    return;
  }
  flit->beat1 = -1;

  /* receive state and counts from before the flit, then the calls made since */
  memcpy(now, rx->events, sizeof now);
  *rx = flit->rx;
  for (int i = 0; i < PTM_REF_RX_NUM; i++) {
    rx->events[i].items = now[i].items;
    rx->events[i].capacity = now[i].capacity;
  }
  for (int i = 0; i < flit->call_count; i++) {
    const ptm_ref_rx_call_t *call = &flit->calls[i];
    switch (call->kind) {
      case RX_CALL_NAK_FLIT: rx_nak_flit(ref, call->first, call->cycle, call->second); break;
      case RX_CALL_NAK_RETRY: rx->nak_period = call->first; break;
      case RX_CALL_CLEAR: rx_clear(ref, call->first, call->cycle); break;
      default: rx_settle(rx, call->cycle); break;
    }
  }

  /* its log entries, its DLLP and its place among the flits to deliver */
  memmove(log->entries + flit->log_first, log->entries + flit->log_end,
          (size_t)(log->count - flit->log_end) * sizeof *log->entries);
  log->count -= flit->log_end - flit->log_first;
  if (drop && flit->dllp_slot >= 0) {
    ptm_ref_entry_t *entry = &ref->slots[flit->dllp_slot].entries[flit->dllp_entry];
    if (!flit->dllp_arrived && entry->arrived) ref->stats[PTM_REF_STAT_DLLP_ARRIVED]--;
    entry->arrived = flit->dllp_arrived;
    entry->rx_session = flit->dllp_session;
  }
  ptm_ref_session_t *link = session(ref, ref->rx_session);
  if (flit->decision == PTM_REF_RX_ACCEPT && link) link->accepted--;
}

static int rx_arrive(ptm_ref_t *ref, const uint8_t *bytes, int64_t cycle);

void ptm_ref_rx_state(void *handle, int state, int64_t cycle) {
  ptm_ref_t *ref = (ptm_ref_t *)handle;
  ptm_ref_undecided_t *flit = &ref->undecided;
  if (state == PTM_LINK_ERROR) state = PTM_LINK_RESET;
  if (state == PTM_LINK_RESET) {
    rx_take_back(ref, cycle, 1);
  } else if (flit->beat1 >= 0 && flit->beat1 >= cycle - 2 &&
             (state == PTM_LINK_ACTIVE) != (ref->rx.state == PTM_LINK_ACTIVE)) {
    /* A flit whose beat 1 was sampled at one of the two edges before is decided in a cycle of
       the new state, where the Nak state is closed outside Active and a Nak is scheduled only in
       Active. It is taken back and decided again after the change. */
    uint8_t bytes[PTM_REF_FLIT_BYTES];
    int64_t beat1 = flit->beat1;
    memcpy(bytes, flit->bytes, sizeof bytes);
    rx_take_back(ref, cycle, 0);
    rx_state(ref, state, cycle);
    rx_arrive(ref, bytes, beat1);
    return;
  } else {
    rx_decided(ref, cycle);
  }
  rx_state(ref, state, cycle);
}

static int rx_decide(ptm_ref_t *ref, const uint8_t *bytes, int64_t cycle) {
  ptm_ref_rx_t *rx = &ref->rx;
  int64_t decision = cycle + 2;

  if (!crc_ok(bytes)) {
    rx_count(rx, PTM_REF_RX_CRC_BAD, cycle);
    rx_schedule(rx, cycle);
    log_add(ref, PTM_ERR_RX_CRC, bytes[2], 0, rx->expected, 0, 0, cycle, decision, decision);
    return PTM_REF_RX_CRC_BAD;
  }
  rx_count(rx, PTM_REF_RX_GOOD, cycle);

  int kind = bytes[0] & 3;
  int ahead = (bytes[2] - rx->expected) & 0xFF;
  if (kind < 2) {
    log_ack(ref, bytes, cycle);
    log_dlp(ref, bytes, cycle);
  }
  int error_class = -1;
  if (kind == 0 && ahead > 0 && ahead < PTM_REF_WINDOW && !rx->episode)
    error_class = PTM_ERR_RX_SEQ_GAP;
  else if (kind == 0 && ahead >= PTM_REF_WINDOW && ahead < 256 - PTM_REF_WINDOW)
    error_class = PTM_ERR_RX_OUT_OF_WINDOW;
  else if (kind == 1 && ahead >= PTM_REF_WINDOW && ahead < 255)
    error_class = PTM_ERR_RX_NOP_SEQ;
  else if (kind > 1)
    error_class = PTM_ERR_RX_KIND_RSVD;
  if (error_class >= 0)
    log_add(ref, error_class, bytes[2], 0, rx->expected, 0, 0, cycle, decision, decision);

  if (kind == 0) {
    if (ahead == 0) {
      rx_count(rx, PTM_REF_RX_ACCEPT, cycle);
      rx->expected = (rx->expected + 1) & 0xFF;
      log_expected(ref, decision, rx->expected);
      rx_close(rx, decision);
      return PTM_REF_RX_ACCEPT;
    }
    if (ahead >= 256 - PTM_REF_WINDOW) {
      rx_count(rx, PTM_REF_RX_DUPLICATE, cycle);
      return PTM_REF_RX_DUPLICATE;
    }
    if (ahead < PTM_REF_WINDOW && rx->episode) {
      rx_count(rx, PTM_REF_RX_GBN_FILL, cycle);
      return PTM_REF_RX_GBN_FILL;
    }
    int which = ahead < PTM_REF_WINDOW ? PTM_REF_RX_SEQ_GAP : PTM_REF_RX_OUT_OF_WINDOW;
    rx_count(rx, which, cycle);
    rx_schedule(rx, cycle);
    return which;
  }
  if (kind == 1) {
    if (ahead == 255) {
      rx_close(rx, decision);
      return PTM_REF_RX_NOP_CLOSE;
    }
    if (ahead < PTM_REF_WINDOW) {
      rx_schedule(rx, cycle);
      return PTM_REF_RX_NOP_AHEAD;
    }
    rx_count(rx, PTM_REF_RX_NOP_SEQ_BAD, cycle);
    return PTM_REF_RX_NOP_SEQ_BAD;
  }
  rx_count(rx, PTM_REF_RX_KIND_RSVD, cycle);
  return PTM_REF_RX_KIND_RSVD;
}

/* Decides a flit whose beat 1 was sampled at this edge, with the receive state as it now stands. */
static int rx_arrive(ptm_ref_t *ref, const uint8_t *bytes, int64_t cycle) {
  ptm_ref_undecided_t *flit = &ref->undecided;
  ptm_ref_session_t *link = session(ref, ref->rx_session);
  rx_decided(ref, cycle);
  rx_settle(&ref->rx, cycle);

  flit->beat1 = cycle;
  memcpy(flit->bytes, bytes, sizeof flit->bytes);
  flit->rx = ref->rx;
  flit->log_first = ref->log.count;
  flit->call_count = 0;
  flit->decision = rx_decide(ref, bytes, cycle);
  flit->log_end = ref->log.count;

  if (flit->decision == PTM_REF_RX_ACCEPT && link) {
    link->accept_beat1 = (int64_t *)grow(link->accept_beat1, &link->accept_capacity,
                                         link->accepted + 1, sizeof *link->accept_beat1);
    link->accept_beat1[link->accepted++] = cycle;
  }
  return flit->decision;
}

/* A new flit has no DLLP found yet, while one decided again keeps the DLLP it had. */
int ptm_ref_rx_arrived(void *handle, const ptm_ref_word_t *words, int64_t cycle) {
  ptm_ref_t *ref = (ptm_ref_t *)handle;
  uint8_t bytes[PTM_REF_FLIT_BYTES];
  unpack(words, bytes);
  ref->undecided.dllp_slot = -1;
  return rx_arrive(ref, bytes, cycle);
}

/* A Nak flit of the far adapter shows on its RDI output (done 0) or leaves it (done 1). Beat 0
   first shows in the cycle after its commit point. */
static void rx_nak_flit(ptm_ref_t *ref, int done, int64_t cycle, int unloaded) {
  ptm_ref_rx_t *rx = &ref->rx;
  int64_t start_last = cycle - 1 - PTM_REF_START_TO_COMMIT;
  int64_t start_first;
  if (cycle > rx->nak_last_event) rx->nak_last_event = cycle;
  if (done) {
    rx->nak_wire++;
    rx->nak_shown = 0;
    return;
  }
  rx_settle(rx, cycle);
  rx->nak_shown = 1;

  /* The flit of a request that met the close of its episode. The model learns of a close two
     edges ahead, so this flit may have started before it, and its retry timer then ran until
     the close. */
  if (rx->closing) {
    start_first = unloaded ? start_last : rx->closing_first + 1;
    rx->closing = 0;
    if (start_last <= rx->close_edge) {
      if (rx->nak_period > 0 && start_first + rx->nak_period < rx->close_edge) {
        rx_count(rx, PTM_REF_RX_NAK_RETRY, start_last + rx->nak_period);
        if (start_last + rx->nak_period >= rx->close_edge) {
          rx->events[PTM_REF_RX_NAK_RETRY].items[rx->events[PTM_REF_RX_NAK_RETRY].count - 1].open =
              1;
          rx->nak_allowance++;
        } else {
          rx->closing = 1;
          rx->closing_first = start_first + rx->nak_period;
        }
      }
      return;
    }
    if (unloaded)
      rx->nak_withdrawn++;
    else
      rx->nak_allowance++;
  }
  if (!rx->requested) return;
  start_first = unloaded ? start_last : rx->request_first + 1;
  rx->requested = 0;
  if (rx->episode && rx->nak_period > 0) {
    rx->retry_armed = 1;
    rx->retry_first = start_first + rx->nak_period;
    rx->retry_last = start_last + rx->nak_period;
  }
}

void ptm_ref_rx_nak_flit(void *handle, int done, int64_t cycle, int unloaded) {
  rx_note((ptm_ref_t *)handle, RX_CALL_NAK_FLIT, cycle, done, unloaded);
  rx_nak_flit((ptm_ref_t *)handle, done, cycle, unloaded);
}

void ptm_ref_rx_nak_retry(void *handle, int period) {
  rx_note((ptm_ref_t *)handle, RX_CALL_NAK_RETRY, 0, period, 0);
  ((ptm_ref_t *)handle)->rx.nak_period = period;
}

static void rx_clear(ptm_ref_t *ref, int counter, int64_t cycle) {
  ptm_ref_rx_t *rx = &ref->rx;
  for (int i = 0; i < PTM_REF_RX_NUM; i++) {
    if (rx_counters[i] != counter) continue;
    rx->events[i].cleared = cycle;
    if (i == PTM_REF_RX_NAK_SCHED || i == PTM_REF_RX_NAK_RETRY) {
      rx->nak_wire = 0;
      rx->nak_withdrawn = 0;
      rx->nak_allowance = 0;
    }
  }
}

void ptm_ref_rx_clear(void *handle, int counter, int64_t cycle) {
  rx_note((ptm_ref_t *)handle, RX_CALL_CLEAR, cycle, counter, 0);
  rx_clear((ptm_ref_t *)handle, counter, cycle);
}

/* Bounds on a counter read with its setup phase at read_cycle (bound 0 and 1). Events within the
   counter lag of the read or of the last clear may or may not show, and so may open ones. Bound 2
   gives the events within the lag of the read. */
int64_t ptm_ref_rx_expected(void *handle, int which, int64_t read_cycle, int bound) {
  ptm_ref_rx_t *rx = &((ptm_ref_t *)handle)->rx;
  if (which < 0 || which >= PTM_REF_RX_NUM) return -1;
  rx_note((ptm_ref_t *)handle, RX_CALL_SETTLE, read_cycle, 0, 0);
  rx_settle(rx, read_cycle);
  const ptm_ref_events_t *log = &rx->events[which];
  if (bound == 2) return rx_between(log, read_cycle - PTM_REF_COUNT_LAG + 1, read_cycle, 1);
  if (bound) return rx_between(log, log->cleared - PTM_REF_COUNT_LAG, read_cycle, 1);
  return rx_between(log, log->cleared, read_cycle - PTM_REF_COUNT_LAG, 0);
}

int64_t ptm_ref_rx_nak(void *handle, int which) {
  ptm_ref_rx_t *rx = &((ptm_ref_t *)handle)->rx;
  switch (which) {
    case PTM_REF_NAK_WIRE: return rx->nak_wire + rx->nak_shown;
    case PTM_REF_NAK_ALLOWANCE: return rx->nak_allowance;
    case PTM_REF_NAK_LAST_EVENT: return rx->nak_last_event;
    case PTM_REF_NAK_WITHDRAWN: return rx->nak_withdrawn;
    default: return -1;
  }
}

/* first-error log of each adapter, from the events at its ports */

/* Flits that an adapter may have started but not yet sent whole on RDI: the output buffer and the
   output register. Only a corrupted ACK_SEQ can name one of them. */
#define PTM_REF_UNSEEN_FLITS 6

/* How far back a timeout may have fired before its replay left a loaded transmit path */
#define PTM_REF_LOADED_REACH 1024

static void log_add(ptm_ref_t *adapter_rx, int error_class, int seq, int seq_span, int ref,
                    int ref_span, int rx_run, int64_t cause, int64_t earliest, int64_t latest) {
  ptm_ref_log_t *log = &adapter_rx->log;
  log->entries = (ptm_ref_log_entry_t *)grow(log->entries, &log->capacity, log->count + 1,
                                             sizeof *log->entries);
  ptm_ref_log_entry_t *entry = &log->entries[log->count++];
  entry->error_class = error_class;
  entry->seq = seq & 0xFF;
  entry->seq_span = seq_span;
  entry->ref = ref & 0xFF;
  entry->ref_span = ref_span;
  entry->rx_run = rx_run;
  entry->cause = cause;
  entry->earliest = earliest;
  entry->latest = latest;
  entry->optional = 0;
  entry->pending = 0;
}

/* link state Reset or rst_n */
static void log_link_reset(ptm_ref_t *ref) {
  ptm_ref_log_t *log = &ref->log;
  log->acked = 0xFF;
  log->acked_unknown = 0;
  log->history_count = 0;
  memset(log->naks, 0, sizeof log->naks);
}

static void log_expected(ptm_ref_t *ref, int64_t edge, int expected) {
  ptm_ref_log_t *log = &ref->log;
  log->history = (ptm_ref_expected_t *)grow(log->history, &log->history_capacity,
                                            log->history_count + 1, sizeof *log->history);
  log->history[log->history_count].edge = edge;
  log->history[log->history_count].expected = expected;
  log->history_count++;
}

/* the expected sequence before the changes of the cycle that ends at this edge */
static int log_expected_at(const ptm_ref_log_t *log, int64_t edge) {
  for (int64_t i = log->history_count - 1; i >= 0; i--)
    if (log->history[i].edge < edge) return log->history[i].expected;
  return 0;
}

/* The ack fields of a CRC-good flit act at edge B + 3. acked follows the acks the far side sent.
   An ACK_SEQ beyond the flits seen on RDI but within the unseen ones may or may not be valid, and
   the model then gives up acked until the next link Reset. */
static void log_ack(ptm_ref_t *ref, const uint8_t *bytes, int64_t cycle) {
  ptm_ref_log_t *log = &ref->log;
  ptm_ref_t *tx = ref->partner;
  ptm_ref_session_t *link = tx ? session(tx, tx->tx_session) : NULL;
  int next = link ? (int)(link->wire_new & 0xFF) : 0;
  int a = bytes[3];
  int nak = bytes[0] >> 3 & 1;
  int64_t edge = cycle + 3;
  int seen = (next - 1 - log->acked) & 0xFF;
  int r = (a - log->acked) & 0xFF;
  int reach = seen + PTM_REF_UNSEEN_FLITS;
  int retired = nak && r >= 256 - PTM_REF_WINDOW;

  if (log->acked_unknown) {
    log_add(ref, PTM_ERR_ACK_BAD, a, 0, 0, -1, 0, cycle, edge, edge);
    log->entries[log->count - 1].optional = 1;
    if (nak) {
      log_add(ref, PTM_ERR_NAK_RETIRED, a, 0, 0, -1, 0, cycle, edge, edge);
      log->entries[log->count - 1].optional = 1;
    }
    return;
  }
  if (retired) {
    log_add(ref, PTM_ERR_NAK_RETIRED, a, 0, log->acked, 0, 0, cycle, edge, edge);
  } else if (r > reach) {
    log_add(ref, PTM_ERR_ACK_BAD, a, 0, log->acked, 0, 0, cycle, edge, edge);
    return;
  } else if (r > seen) {
    log_add(ref, PTM_ERR_ACK_BAD, a, 0, log->acked, 0, 0, cycle, edge, edge);
    log->entries[log->count - 1].optional = 1;
    log->acked_unknown = 1;
    return;
  }
  if (nak) {
    ptm_ref_nak_seen_t *seen_nak = &log->naks[log->nak_next];
    seen_nak->edge = cycle;
    seen_nak->seq = retired ? log->acked + 1 : a + 1;
    seen_nak->valid = 1;
    log->nak_next = (log->nak_next + 1) % (int)(sizeof log->naks / sizeof log->naks[0]);
  }
  if (!retired) log->acked = a;
}

/* DLP receive raises its classes after the decision edge, within the lag of the log. */
static void log_dlp(ptm_ref_t *ref, const uint8_t *bytes, int64_t cycle) {
  ptm_ref_session_t *link = session(ref, ref->rx_session);
  ptm_ref_t *own = ref->partner;
  int flag = bytes[0] >> 4 & 1;
  uint32_t dlp = le32(bytes + 248);
  int error_class = -1;
  if (!flag && dlp == 0) return;
  if (flag && dlp == 0) {
    error_class = PTM_ERR_DLP_FLAG_ZERO;
  } else if (flag && dlp >> 31) {
    if (link && link->mode_lo == 1) error_class = PTM_ERR_LO_DLP_MARKER;
  } else if (own) {
    int first = flag ? PTM_REF_ROWS / 2 : 0;
    error_class = PTM_ERR_DLLP_RX_UNCLASSIFIED;
    for (int row = first; row < first + PTM_REF_ROWS / 2; row++) {
      uint32_t word = row_at(&own->store.rows[row], cycle + 2);
      uint32_t mask = word >> 8 & 0xFF;
      if ((word & PTM_DCLS_VALID) && (dlp & mask) == (word & 0xFF & mask)) error_class = -1;
    }
  }
  if (error_class >= 0)
    log_add(ref, error_class, 0, 0, 0, 0, 0, cycle, cycle + 2, cycle + PTM_REF_COUNT_LAG - 1);
}

void ptm_ref_pair(void *first, void *second) {
  ((ptm_ref_t *)first)->partner = (ptm_ref_t *)second;
  ((ptm_ref_t *)second)->partner = (ptm_ref_t *)first;
}

/* Any write to ERR_LOG clears it. The access phase ends at this edge. */
void ptm_ref_log_write(void *handle, int64_t edge) { ((ptm_ref_t *)handle)->log.written = edge; }

/* A flit whose beat 1 transferred on FDI transmit at this edge */
void ptm_ref_log_fdi_flit(void *handle, const ptm_ref_word_t *words, int64_t cycle) {
  ptm_ref_t *tx = (ptm_ref_t *)handle;
  ptm_ref_session_t *link = session(tx, tx->tx_session);
  uint8_t bytes[PTM_REF_FLIT_BYTES];
  int error_class = -1;
  unpack(words, bytes);
  if (!link || !tx->partner || !(bytes[0] >> 4 & 1)) return;
  if (link->mode_lo == 1)
    error_class = PTM_ERR_FDI_WRONG_MODE;
  else if (!(bytes[251] >> 7))
    error_class = PTM_ERR_FDI_MARKER_FLAG;
  if (error_class >= 0)
    log_add(tx->partner, error_class, 0, 0, 0, 0, 0, cycle, cycle, cycle + PTM_REF_COUNT_LAG - 1);
}

/* The first flit of a replay left the transmitter with its commit point at this edge. On an
   unloaded path with no flit committed two edges before, the timeout fired at commit - 4 and no
   new flit started in that cycle. Otherwise the last new flit may have started in it. */
void ptm_ref_log_replay(void *handle, int timeout, int first_seq, int64_t commit, int unloaded) {
  ptm_ref_t *tx = (ptm_ref_t *)handle;
  ptm_ref_t *rx = tx->partner;
  ptm_ref_session_t *link = session(tx, tx->tx_session);
  if (!rx || !link) return;
  ptm_ref_log_t *log = &rx->log;
  int last_new = (int)((link->wire_new - 1) & 0xFF);
  int tight = unloaded && tx->commit_before < commit - 2;

  for (int64_t i = log->count - 1; i >= 0 && log->entries[i].cause > commit - 4096; i--) {
    ptm_ref_log_entry_t *entry = &log->entries[i];
    if (!entry->pending) continue;
    int exact = unloaded && commit == entry->cause + 7;
    entry->ref = exact ? last_new : (last_new - 1) & 0xFF;
    entry->ref_span = exact ? 0 : 1;
    entry->pending = 0;
  }
  if (!timeout) return;
  if (tight)
    log_add(rx, PTM_ERR_REPLAY_TIMEOUT, first_seq, 0, last_new, 0, 0, commit - 4, commit - 4,
            commit - 4);
  else if (unloaded)
    log_add(rx, PTM_ERR_REPLAY_TIMEOUT, first_seq, 0, last_new - 1, 1, 0, commit - 5, commit - 5,
            commit - 4);
  else
    log_add(rx, PTM_ERR_REPLAY_TIMEOUT, first_seq, -1, last_new - 1, 1, 0,
            commit - PTM_REF_LOADED_REACH, commit - PTM_REF_LOADED_REACH, commit - 4);
}

/* rdi_lp_state_req shows Retrain after this edge, so the request fired at the edge before. A Nak
   whose beat 1 came four edges earlier makes it the Nak run's, and an open Nak episode makes it
   the retry run's. Without the Nak-run count the model cannot tell which one reached NAK_RUN when
   both fit, so either entry may be logged. With neither, a replay timeout made it, and class 7 of
   the same cycle is logged instead. */
void ptm_ref_log_retrain(void *handle, int64_t request_edge) {
  ptm_ref_t *ref = (ptm_ref_t *)handle;
  ptm_ref_log_t *log = &ref->log;
  int64_t fire = request_edge - 1;
  int found = 0;
  for (int i = 0; i < (int)(sizeof log->naks / sizeof log->naks[0]); i++) {
    ptm_ref_nak_seen_t *nak = &log->naks[i];
    if (!nak->valid || nak->edge + 4 != request_edge) continue;
    log_add(ref, PTM_ERR_RETRAIN, nak->seq, 0, 0, -1, 0, nak->edge, fire, fire);
    log->entries[log->count - 1].pending = 1;
    found = 1;
  }
  if (ref->rx.episode) {
    int expected = log_expected_at(log, fire);
    log_add(ref, PTM_ERR_RETRAIN, expected - 1, 0, expected, 0, 1, fire, fire, fire);
    found = 1;
  }
  if (!found) log_add(ref, PTM_ERR_RETRAIN, 0, -1, 0, -1, 0, fire, fire, fire);
}

static int log_fits(const ptm_ref_log_entry_t *entry, uint32_t value) {
  int seq = value >> 8 & 0xFF;
  int ref = value & 0xFF;
  if (value >> 31 != 1 || (int)(value >> 16 & 0x1F) != entry->error_class) return 0;
  if ((int)(value >> 21 & 1) != entry->rx_run || (value & 0x7FC00000u) != 0) return 0;
  if (entry->seq_span >= 0 && ((seq - entry->seq) & 0xFF) > entry->seq_span) return 0;
  if (entry->pending) return 1;
  return entry->ref_span < 0 || ((ref - entry->ref) & 0xFF) <= entry->ref_span;
}

static int log_precedes(const ptm_ref_log_entry_t *first, const ptm_ref_log_entry_t *other) {
  return first->latest < other->earliest ||
         (first->latest == other->earliest && first->error_class < other->error_class);
}

/* Judges ERR_LOG as read with its setup phase in the cycle ending at edge setup. Returns 0 for a
   single allowed value, 2 for a value within a set of several, 1 when an entry that may be the
   first is still within the lag of the read, and PTM_REF_FAIL otherwise. */
int ptm_ref_log_check(void *handle, uint32_t value, int64_t setup) {
  ptm_ref_t *ref = (ptm_ref_t *)handle;
  ptm_ref_log_t *log = &ref->log;
  int64_t written = log->written;
  int64_t start = log->count;
  int possible = 0;
  int fits = 0;
  int empty_allowed = 1;
  char list[300] = "";
  size_t used = 0;

  while (start > 0 && log->entries[start - 1].latest >= written - PTM_REF_LOADED_REACH) start--;

  for (int64_t i = start; i < log->count; i++) {
    const ptm_ref_log_entry_t *entry = &log->entries[i];
    int certain = !entry->optional && entry->earliest >= written && entry->latest < setup &&
                  entry->cause + PTM_REF_COUNT_LAG <= setup;
    if (certain) empty_allowed = 0;
  }
  for (int64_t i = start; i < log->count; i++) {
    const ptm_ref_log_entry_t *entry = &log->entries[i];
    int dominated = 0;
    if (entry->latest < written || entry->earliest >= setup) continue;
    for (int64_t j = start; j < log->count && !dominated; j++) {
      const ptm_ref_log_entry_t *other = &log->entries[j];
      dominated = j != i && !other->optional && other->earliest >= written &&
                  other->latest < setup && other->cause + PTM_REF_COUNT_LAG <= setup &&
                  log_precedes(other, entry);
    }
    if (dominated) continue;
    if (entry->cause + PTM_REF_COUNT_LAG > setup || entry->latest >= setup) return 1;
    possible++;
    if (log_fits(entry, value)) fits = 1;
    if (used < sizeof list - 40)
      used += (size_t)snprintf(list + used, sizeof list - used, " class %d seq %d%s ref %d%s%s",
                               entry->error_class, entry->seq, entry->seq_span ? "+" : "",
                               entry->ref, entry->ref_span || entry->pending ? "+" : "",
                               entry->rx_run ? " rx_run" : "");
  }
  if (value == 0 && empty_allowed) return possible ? 2 : 0;
  if (fits) return possible + empty_allowed > 1 ? 2 : 0;
  return fail(ref, "ERR_LOG %08x, the model allows%s%s", value, empty_allowed ? " 0" : "",
              possible ? list : " no entry");
}

const char *ptm_ref_message(void *handle) { return ((ptm_ref_t *)handle)->message; }

int64_t ptm_ref_stat(void *handle, int which) {
  ptm_ref_t *ref = (ptm_ref_t *)handle;
  if (which == PTM_REF_STAT_RX_NEXT) {
    ptm_ref_session_t *rx = session(ref, ref->rx_session);
    return rx ? rx->delivered : 0;
  }
  if (which == PTM_REF_STAT_RX_ACCEPTED || which == PTM_REF_STAT_RX_NEXT_BEAT1) {
    ptm_ref_session_t *rx = session(ref, ref->rx_session);
    if (which == PTM_REF_STAT_RX_ACCEPTED) return rx ? rx->accepted : 0;
    return rx && rx->delivered < rx->accepted ? rx->accept_beat1[rx->delivered] : -1;
  }
  if (which == PTM_REF_STAT_REPLAYING) {
    ptm_ref_session_t *tx = session(ref, ref->tx_session);
    return tx && tx->wire_last < tx->wire_new - 1;
  }
  if (which == PTM_REF_STAT_PENDING) {
    ptm_ref_session_t *tx = session(ref, ref->tx_session);
    ptm_ref_session_t *rx = session(ref, ref->rx_session);
    if (!tx || tx != rx) return -1;
    return tx->count - rx->delivered;
  }
  return which >= 0 && which < PTM_REF_STAT_NUM ? ref->stats[which] : 0;
}

int64_t ptm_ref_latency_bin(void *handle, int bin) {
  ptm_ref_t *ref = (ptm_ref_t *)handle;
  return bin >= 0 && bin < PTM_REF_LAT_BINS ? ref->latency[bin] : 0;
}
