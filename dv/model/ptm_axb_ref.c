/* Transaction-level reference model of the PCIe-to-AXI bridge */
#include "ptm_axb_ref.h"

#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "ptm_axb_regs.h"

#define DATA_WORDS PTM_AXB_REF_DATA_WORDS
#define HDR_WORDS PTM_AXB_REF_HDR_WORDS
#define LINE 32
#define PAGE 4096
#define TAGS 32
#define COUNTERS PTM_AXB_CNT_NUM
#define ERRORS PTM_AXB_ERR_NUM
#define MESSAGE_LEN 8192
#define NEVER INT64_MAX
#define COPIES_MAX 8
#define CPL_MAX 72
#define FORKS_MAX 16

/* A counter, error bit or log entry may change up to this many edges after its event. */
#define EVENT_SLACK 3
/* Credits returned "at once" are due within this many edges of the TLP's last beat. */
#define AT_ONCE 4
/* A completion timeout tick may meet a completion two edges either side. */
#define TICK_SLACK 2
/* Discarded outbound TLPs are counted as they drain, up to this many edges after the link-down
   edge. */
#define DISCARD_DRAIN 130
/* Edges after a link change during which an AXI request may be refused or taken. */
#define LINK_SLACK 2

/* TLP classes on tl_tx */
enum { CLS_P, CLS_NP, CLS_CPL, CLS_NUM };

/* transmit credit types, the order of tl_tx_fc_inf */
enum { FC_PH, FC_PD, FC_NPH, FC_NPD, FC_CPLH, FC_CPLD, FC_NUM };

/* receive credit types returned on tl_rx_ret_* */
enum { RX_PH, RX_PD, RX_NPH, RX_NPD, RX_NUM };

/* AXI responses */
enum { RESP_OKAY = 0, RESP_EXOKAY = 1, RESP_SLVERR = 2, RESP_DECERR = 3 };

/* state of one byte of an outbound read burst */
enum { BYTE_PENDING, BYTE_OKAY, BYTE_SLVERR, BYTE_DECERR, BYTE_EITHER, BYTE_STAGE };

/* completion status */
enum { CPL_SC = 0, CPL_UR = 1, CPL_CA = 4 };

/* event states */
enum { EV_CERTAIN, EV_MAYBE, EV_CANCELLED };

/* expected TLP states */
enum { TLP_WAITING, TLP_READY, TLP_SENT, TLP_DISCARDED };

/* inbound request kinds */
enum { IB_READ, IB_FLUSH, IB_UR_MEM, IB_UR_OTHER };

/* growable arrays */
#define VEC(type) \
  struct {        \
    type *at;     \
    int64_t n;    \
    int64_t cap;  \
  }
#define VEC_PUSH(v, item)                                                   \
  do {                                                                      \
    if ((v).n == (v).cap) {                                                 \
      (v).cap = (v).cap ? 2 * (v).cap : 16;                                 \
      (v).at = realloc((v).at, (size_t)(v).cap * sizeof(*(v).at));          \
      if (!(v).at) abort();                                                 \
    }                                                                       \
    (v).at[(v).n++] = (item);                                               \
  } while (0)
#define VEC_FREE(v) \
  do {              \
    free((v).at);   \
    (v).at = NULL;  \
    (v).n = 0;      \
    (v).cap = 0;    \
  } while (0)

/* one counter or error event */
typedef struct {
  int64_t t;
  int fuzz;
  int late;
  int state;
  int counter;
  int error;
  int logged;
  uint32_t hdr[HDR_WORDS];
} event_t;

/* register values that requests take at their acceptance */
typedef struct {
  uint32_t ctrl;
  uint32_t req_id;
  uint32_t mps;
  uint32_t mrrs;
  uint32_t rcb;
  uint32_t ow[4][5];
  uint32_t iw[4][5];
} cfg_t;

typedef struct {
  int64_t t;
  cfg_t cfg;
} cfg_version_t;

typedef struct {
  int hit;
  int index;
  int ro;
  int ns;
  uint64_t base;
  uint64_t mask;
} window_t;

/* one expected TLP on tl_tx */
typedef struct {
  int cls;
  uint32_t hdr[HDR_WORDS];
  uint32_t hdr_mask[HDR_WORDS];
  int dws;
  uint8_t *data;
  uint8_t *enable;
  int state;
  int ro;
  int64_t p_bound;
  int64_t t_ready;
  int session;
  int maybe;
  int owner;
  int part;
  int64_t p_seq;
  int event_discard;
} tlp_t;

/* one outbound AXI write burst */
typedef struct {
  int id;
  uint64_t addr;
  int len;
  int size;
  int64_t t_aw;
  int resp;
  int maybe_refused;
  int refused_event;
  int refuse_discard_events;
  int session;
  window_t win;
  cfg_t cfg;
  int beats;
  int64_t t_last_w;
  int open_tlp;
  uint64_t open_end;
  int tlp_first;
  int tlp_count;
  int64_t p_seq_end;
  int b_done;
} wburst_t;

/* one outbound AXI read burst */
typedef struct {
  int id;
  uint64_t addr;
  int len;
  int size;
  int64_t t_ar;
  int resp;
  int maybe_refused;
  int refused_event;
  int session;
  uint64_t first;
  uint64_t last;
  uint8_t *data;
  uint8_t *state;
  int32_t *cpl;
  int beats_done;
  int mrd_first;
  int mrd_count;
  int alive_mrds;
} rburst_t;

/* one outbound MRd */
typedef struct {
  int burst;
  uint64_t first;
  uint64_t last;
  uint64_t pcie;
  int tlp;
  int tag;
  int64_t t_sent;
  uint64_t next;
  int done;
  int timed_out;
  int64_t timeout_tick;
  uint64_t timeout_next;
  int timeout_event;
  int ticks;
  int64_t t_final;
} mrd_t;

/* one completion received for an outbound read, for the R ordering gate */
typedef struct {
  int64_t t;
  int64_t posted_before;
  int ro;
} cpl_rx_t;

/* the free list of tags, each entry returned within [t_lo, t_hi] */
typedef struct {
  int tag;
  int64_t t_lo;
  int64_t t_hi;
  int64_t seq;
  int loose;
} free_tag_t;

/* one inbound posted TLP, in arrival order */
typedef struct {
  int64_t t_arrive;
  int64_t t_done;
  int axi;
  int session;
  uint64_t axi_addr;
  int window;
  int dws;
  int beats;
  uint8_t *data;
  uint8_t *strobe;
  int aw_done;
  int64_t t_aw;
  int w_beats;
  int64_t t_last_w;
  int b_done;
  int discarded;
  int maybe_discard;
  int discard_event;
} ib_write_t;

/* one inbound non-posted TLP, in arrival order */
typedef struct {
  int kind;
  int session;
  int64_t t_arrive;
  uint32_t rx_hdr[HDR_WORDS];
  int req_id;
  int tag;
  int tc;
  int ro;
  int ns;
  int dws;
  int fbe;
  int lbe;
  uint64_t pcie;
  uint64_t axi_addr;
  int beats;
  int64_t posted_before;
  uint32_t cpl_id;
  int mps;
  int rcb;
  int byte_count;
  int first_offset;
  int ar_done;
  int64_t t_ar;
  int r_beats;
  int r_error;
  uint8_t *data;
  int cpl_tlp[CPL_MAX];
  int cpl_count;
  int cpl_planned;
  int64_t *cpl_end;
  int cpl_sent;
  int finished;
  int discarded;
  int maybe_discard;
  int discard_event;
  int lost_cpl;
} ib_read_t;

/* a receive credit that may be returned from t_lo and must be by t_hi */
typedef struct {
  int64_t t_lo;
  int64_t t_hi;
  int amount;
} credit_t;

typedef VEC(credit_t) credit_vec_t;

/* the open MWr of the burst being walked */
#define OPEN_MAX 128

typedef struct {
  int open;
  uint64_t addr;
  int dws;
  int be[OPEN_MAX];
  uint8_t data[OPEN_MAX * 4];
  int narrow_valid;
  uint64_t narrow_dw;
  int narrow_be;
} builder_t;

/* a request whose register values were free, open until it has run its course */
enum { FORK_W, FORK_R, FORK_RX };

typedef struct {
  int kind;
  int64_t a;
  int64_t b;
  int64_t c;
  int64_t t;
} fork_t;

enum { REPLAY_AW, REPLAY_AR, REPLAY_RX };

typedef struct {
  char message[MESSAGE_LEN];
  int trace;
  int id_mask;
  int64_t now;
  int64_t t_reset;

  /* registers */
  VEC(cfg_version_t) cfgs;
  uint32_t irq_en;
  int64_t t_irq_en;
  uint32_t irq_en_before;
  uint32_t cpl_timeout;
  int64_t next_tick;
  int64_t recent_tick[4];
  int recent_ticks;
  int tick_exact;
  int64_t err_clear[ERRORS];
  int64_t err_clear_before[ERRORS];
  int64_t cnt_clear[COUNTERS];
  int64_t log_clear;
  int log_seen;
  uint32_t log_value[5];
  VEC(event_t) events;

  /* link */
  int link_up;
  int64_t t_down;
  int64_t t_up;
  int session;
  int ever_down;
  int ever_up;
  int purge_pending;
  int64_t rx_low_due;

  /* transmit */
  VEC(tlp_t) tlps;
  VEC(int) queue[CLS_NUM];
  int64_t head[CLS_NUM];
  int64_t p_created;
  int64_t p_left;
  int64_t p_bound_by_b;
  int fc_consumed[FC_NUM];
  int tx_busy;
  int tx_tlp;
  int tx_beat;
  int tx_beats;
  int64_t tx_sop_edge;
  int tx_bad;

  /* outbound writes */
  VEC(wburst_t) wbursts;
  int64_t w_head;
  int64_t b_head;
  VEC(uint32_t) wbeat_data;
  VEC(uint32_t) wbeat_strb;
  VEC(int64_t) wbeat_t;
  int64_t wbeat_used;
  builder_t builder;

  /* outbound reads */
  VEC(rburst_t) rbursts;
  int64_t r_head;
  VEC(mrd_t) mrds;
  int tag_owner[TAGS];
  int quarantine[TAGS];
  int quarantine_mrd[TAGS];
  int64_t quarantine_tick[TAGS];
  VEC(free_tag_t) free_tags;
  int64_t free_seq;
  VEC(cpl_rx_t) cpls;

  /* inbound */
  VEC(ib_write_t) ibw;
  int64_t ibw_aw_head;
  int64_t ibw_w_head;
  int64_t ibw_b_head;
  int last_window;
  int64_t posted_count;
  VEC(int64_t) posted_done_max;
  int64_t posted_done_prefix;
  VEC(ib_read_t) ibr;
  int64_t ibr_ar_head;
  int64_t ibr_r_head;
  int64_t ibr_cpl_head;

  /* receive */
  int rx_active;
  int rx_session;
  int rx_bad;
  int rx_beats;
  int64_t rx_sop_edge;
  uint32_t rx_hdr[HDR_WORDS];
  VEC(uint32_t) rx_data;
  int rx_out[RX_NUM];
  int64_t rx_ret_before_sop[RX_NUM];
  int64_t rx_returned[RX_NUM];
  credit_vec_t credit_lo[RX_NUM];
  credit_vec_t credit_hi[RX_NUM];
  int64_t credit_lo_next[RX_NUM];
  int64_t credit_lo_sum[RX_NUM];
  int64_t credit_lo_time[RX_NUM];
  int64_t credit_hi_next[RX_NUM];
  int64_t credit_hi_sum[RX_NUM];
  int64_t credits_ignore_until;

  /* observed levels */
  int rx_empty;
  int64_t t_rx_empty;
  int irq_seen;

  /* A request that may see either value of a register written at its edge runs in two copies
     of the model, and the observations decide between them. */
  int failed;
  int reported;
  int choice;
  struct holder *holder;
  fork_t forks[FORKS_MAX];
  int fork_count;
} model_t;

static const int rx_credit_limit[RX_NUM] = {PTM_AXB_RX_PH, PTM_AXB_RX_PD, PTM_AXB_RX_NPH,
                                            PTM_AXB_RX_NPD};

/* a call to run again on a new copy, with the other register value */
typedef struct {
  model_t *m;
  int kind;
  int64_t t;
  int64_t t_sop;
  int id;
  uint64_t addr;
  int len;
  int size;
  int burst;
  int lock;
  uint32_t hdr[HDR_WORDS];
  uint32_t *words;
  int beats;
} replay_t;

typedef struct holder {
  model_t *copy[COPIES_MAX];
  int copies;
  replay_t replay[COPIES_MAX];
  int replays;
} holder_t;

/* messages */

static void fail(model_t *m, const char *format, ...) {
  size_t used = strlen(m->message);
  va_list args;
  if (used + 2 >= MESSAGE_LEN) return;
  if (used) m->message[used++] = '\n';
  va_start(args, format);
  vsnprintf(m->message + used, MESSAGE_LEN - used, format, args);
  va_end(args);
  m->failed = 1;
}

static void trace(model_t *m, const char *format, ...) {
  va_list args;
  if (!m->trace) return;
  fprintf(stderr, "axb_ref @%lld: ", (long long)m->now);
  va_start(args, format);
  vfprintf(stderr, format, args);
  va_end(args);
  fputc('\n', stderr);
}

static void begin(model_t *m) {
  if (m->reported) {
    m->message[0] = 0;
    m->reported = 0;
  }
}

static int end(model_t *m) {
  int result = m->failed;
  m->failed = 0;
  if (result) m->reported = 1;
  return result;
}

/* small helpers */

static uint64_t min_u64(uint64_t a, uint64_t b) { return a < b ? a : b; }
static int64_t max_i64(int64_t a, int64_t b) { return a > b ? a : b; }

static int lane_byte(const uint32_t *data, int lane) {
  return (int)((data[lane / 4] >> (8 * (lane % 4))) & 0xFFu);
}

static int worst_resp(int a, int b) {
  static const int rank[4] = {0, 0, 1, 2};
  return rank[a] >= rank[b] ? a : b;
}

static const char *resp_name(int resp) {
  static const char *names[4] = {"OKAY", "EXOKAY", "SLVERR", "DECERR"};
  return names[resp & 3];
}

static void *copy_bytes(const void *from, size_t size) {
  void *to;
  if (!from) return NULL;
  to = malloc(size ? size : 1);
  if (!to) abort();
  memcpy(to, from, size);
  return to;
}

static int credits_of(int dws) { return (dws + 3) / 4; }

static int length_dws(uint32_t dw0) {
  int length = (int)(dw0 & 0x3FFu);
  return length ? length : 1024;
}

/* counters, error bits and the error log */

static int add_event(model_t *m, int counter, int error, const uint32_t *hdr, int64_t t,
                     int fuzz, int state) {
  event_t e;
  memset(&e, 0, sizeof e);
  e.t = t;
  e.fuzz = fuzz;
  e.state = state;
  e.counter = counter;
  e.error = error;
  e.logged = hdr != NULL;
  if (counter == PTM_AXB_CNT_TX_DISCARD) e.late = DISCARD_DRAIN;
  if (hdr) memcpy(e.hdr, hdr, sizeof e.hdr);
  VEC_PUSH(m->events, e);
  trace(m, "event counter %d error %d at %lld%s", counter, error, (long long)t,
        state == EV_MAYBE ? " (maybe)" : "");
  return (int)(m->events.n - 1);
}

static int count_event(model_t *m, int counter, int error, int64_t t) {
  return add_event(m, counter, error, NULL, t, 0, EV_CERTAIN);
}

static int log_event(model_t *m, int counter, int error, const uint32_t *hdr, int64_t t) {
  return add_event(m, counter, error, hdr, t, 0, EV_CERTAIN);
}

static void settle_event(model_t *m, int id, int happened) {
  if (id < 0) return;
  m->events.at[id].state = happened ? EV_CERTAIN : EV_CANCELLED;
}

/* the last edge at which an event may still land */
static int64_t latest(const event_t *e) { return e->t + e->fuzz + e->late + EVENT_SLACK; }

/* whether an event lands after a clear at edge tc: 1 surely, 0 surely not, -1 either */
static int after_clear(const event_t *e, int64_t tc) {
  if (tc < 0) return 1;
  if (e->t - e->fuzz > tc) return 1;
  if (latest(e) < tc) return 0;
  return -1;
}

/* whether an event shows in a register read whose access phase ends at edge tr */
static int visible_at(const event_t *e, int64_t tr) {
  if (latest(e) <= tr - 2) return 1;
  if (e->t - e->fuzz <= tr - 1) return -1;
  return 0;
}

static void counter_range(const model_t *m, int n, int64_t tr, uint64_t *lo, uint64_t *hi) {
  int64_t i;
  *lo = 0;
  *hi = 0;
  for (i = 0; i < m->events.n; i++) {
    const event_t *e = &m->events.at[i];
    int after, visible;
    if (e->counter != n || e->state == EV_CANCELLED) continue;
    after = after_clear(e, m->cnt_clear[n]);
    visible = visible_at(e, tr);
    if (!after || !visible) continue;
    if (after == 1 && visible == 1 && e->state == EV_CERTAIN) (*lo)++;
    (*hi)++;
  }
  if (*lo > 0xFFFFFFFFu) *lo = 0xFFFFFFFFu;
  if (*hi > 0xFFFFFFFFu) *hi = 0xFFFFFFFFu;
}

/* bits surely set and bits possibly set in ERR_STATUS */
static void err_range(const model_t *m, int64_t tr, const int64_t *clears, uint32_t *sure,
                      uint32_t *maybe) {
  int64_t i;
  *sure = 0;
  *maybe = 0;
  for (i = 0; i < m->events.n; i++) {
    const event_t *e = &m->events.at[i];
    int after, visible;
    if (e->error < 0 || e->state == EV_CANCELLED) continue;
    after = after_clear(e, clears[e->error]);
    visible = visible_at(e, tr);
    if (!after || !visible) continue;
    if (after == 1 && visible == 1 && e->state == EV_CERTAIN) *sure |= 1u << e->error;
    *maybe |= 1u << e->error;
  }
}

/* the log holds the first logged event after its clear; every event that may come first is a
   candidate, and a read that matches one fixes it */
static int log_candidate(const model_t *m, int64_t i, int64_t tr) {
  const event_t *e = &m->events.at[i];
  return e->logged && e->state != EV_CANCELLED && after_clear(e, m->log_clear) &&
         visible_at(e, tr);
}

static int64_t log_first_sure(const model_t *m, int64_t tr) {
  int64_t i;
  for (i = 0; i < m->events.n; i++) {
    const event_t *e = &m->events.at[i];
    if (e->logged && e->state == EV_CERTAIN && after_clear(e, m->log_clear) == 1 &&
        visible_at(e, tr) == 1)
      return i;
  }
  return -1;
}

static uint32_t log_word(const event_t *e, int k) {
  if (k == 0) return 0x80000000u | (uint32_t)e->error;
  return e->hdr[k - 1];
}

/* whether an entry agrees with every nonzero word read from the log since its clear */
static int log_matches(const model_t *m, const event_t *e) {
  int k;
  for (k = 0; k < 5; k++)
    if ((m->log_seen & (1 << k)) && log_word(e, k) != m->log_value[k]) return 0;
  return 1;
}

/* A read at tr may show any candidate that may come before the first sure entry and agrees
   with the earlier reads, or an empty log while no entry is sure. */
static int log_accepts(model_t *m, int64_t tr, int k, uint32_t value) {
  int64_t first = log_first_sure(m, tr), i;
  int seen = m->log_seen;
  uint32_t before = m->log_value[k];
  if (value == 0 && first < 0) return 1;
  m->log_seen |= 1 << k;
  m->log_value[k] = value;
  for (i = 0; i < m->events.n; i++) {
    const event_t *e = &m->events.at[i];
    if (!log_candidate(m, i, tr)) continue;
    if (first >= 0 && e->t - e->fuzz > latest(&m->events.at[first])) continue;
    if (log_matches(m, e)) {
      if (value == 0) m->log_seen = seen;
      return 1;
    }
  }
  m->log_seen = seen;
  m->log_value[k] = before;
  return 0;
}

static uint32_t do_counter(model_t *m, int n) {
  uint64_t lo, hi;
  if (n < 0 || n >= COUNTERS) return 0;
  counter_range(m, n, NEVER / 2, &lo, &hi);
  return (uint32_t)hi;
}

static uint32_t do_err_status(model_t *m) {
  uint32_t sure, maybe;
  err_range(m, NEVER / 2, m->err_clear, &sure, &maybe);
  return maybe;
}

static uint32_t do_err_log(model_t *m, int k) {
  int64_t first, i;
  if (k < 0 || k > 4) return 0;
  first = log_first_sure(m, NEVER / 2);
  for (i = 0; i < m->events.n; i++) {
    const event_t *e = &m->events.at[i];
    if (!log_candidate(m, i, NEVER / 2) || !log_matches(m, e)) continue;
    if (first >= 0 && e->t - e->fuzz > latest(&m->events.at[first])) continue;
    if (m->log_seen || e->state == EV_CERTAIN) return log_word(e, k);
  }
  return first < 0 ? 0 : log_word(&m->events.at[first], k);
}

/* registers */

static const cfg_t *cfg_now(const model_t *m) { return &m->cfgs.at[m->cfgs.n - 1].cfg; }

static int size_bytes(uint32_t code) { return 128 << (code & 3); }

/* The values a request accepted at t may see: a register write at t or t - 1 leaves it free to
   see the old or the new one. The first is the new value from t - 1 on. */
static int cfg_choices(const model_t *m, int64_t t, const cfg_t **first, const cfg_t **second) {
  int64_t i = m->cfgs.n - 1;
  while (i > 0 && m->cfgs.at[i].t > t) i--;
  *first = *second = &m->cfgs.at[i].cfg;
  if (i == 0 || m->cfgs.at[i].t < t - 1) return 1;
  if (m->cfgs.at[i].t == t) *first = &m->cfgs.at[i - 1].cfg;
  else *second = &m->cfgs.at[i - 1].cfg;
  return 2;
}

static model_t *clone_model(const model_t *src);

static void add_fork(model_t *m, const fork_t *f) {
  if (m->fork_count < FORKS_MAX) m->forks[m->fork_count++] = *f;
}

/* This copy takes the first value. While there is room, a new copy repeats the call with the
   second, and the observations keep the copy that matches. */
static const cfg_t *choose_cfg(model_t *m, const cfg_t *first, const cfg_t *second,
                               const replay_t *call, const fork_t *f) {
  holder_t *h = (holder_t *)m->holder;
  model_t *other;
  if (m->choice == 1) return second;
  if (!h || h->copies + h->replays >= COPIES_MAX) return first;
  add_fork(m, f);
  other = clone_model(m);
  h->replay[h->replays] = *call;
  h->replay[h->replays].m = other;
  h->replays++;
  trace(m, "register race: a second copy takes the other value");
  return first;
}

/* A register write races an AW or AR: fork the model on the two values the request may see. */
static const cfg_t *choose_burst_cfg(model_t *m, const cfg_t *first, const cfg_t *second,
                                     int replay_kind, int fork_kind, int64_t index, int64_t t,
                                     int id, uint64_t addr, int len, int size, int burst,
                                     int lock) {
  replay_t call;
  fork_t f;
  memset(&call, 0, sizeof call);
  memset(&f, 0, sizeof f);
  call.kind = replay_kind;
  call.t = t;
  call.id = id;
  call.addr = addr;
  call.len = len;
  call.size = size;
  call.burst = burst;
  call.lock = lock;
  f.kind = fork_kind;
  f.a = index;
  return choose_cfg(m, first, second, &call, &f);
}


static int crosses(uint64_t first, uint64_t last, uint32_t code_a, uint32_t code_b) {
  uint64_t block = (uint64_t)size_bytes(code_a < code_b ? code_a : code_b);
  return code_a != code_b && first / block != last / block;
}

static int window_size(uint32_t ctrl) {
  int s = (int)((ctrl >> PTM_AXB_WIN_SIZE_SHIFT) & 0x3Fu);
  if (!(ctrl & PTM_AXB_WIN_ENABLE) || s < (int)PTM_AXB_WIN_SIZE_MIN ||
      s > (int)PTM_AXB_WIN_SIZE_MAX)
    return 0;
  return s;
}

static window_t ob_window(const cfg_t *c, uint64_t first, uint64_t last) {
  window_t w;
  int n;
  memset(&w, 0, sizeof w);
  for (n = 0; n < 4; n++) {
    int s = window_size(c->ow[n][0]);
    uint64_t src, mask;
    if (!s) continue;
    mask = (1ull << s) - 1;
    src = ((uint64_t)(c->ow[n][2] & 0xFFFFu) << 32) | (c->ow[n][1] & 0xFFFFF000u);
    if (((first ^ src) & ~mask & 0xFFFFFFFFFFFFull) != 0) continue;
    if (((last ^ src) & ~mask & 0xFFFFFFFFFFFFull) != 0) return w;
    w.hit = 1;
    w.index = n;
    w.ro = (c->ow[n][0] & PTM_AXB_WIN_RO) != 0;
    w.ns = (c->ow[n][0] & PTM_AXB_WIN_NS) != 0;
    w.mask = mask;
    w.base = (((uint64_t)c->ow[n][4] << 32) | (c->ow[n][3] & 0xFFFFF000u)) & ~mask;
    return w;
  }
  return w;
}

static window_t ib_window(const cfg_t *c, uint64_t first, uint64_t last) {
  window_t w;
  int n;
  memset(&w, 0, sizeof w);
  for (n = 0; n < 4; n++) {
    int s = window_size(c->iw[n][0]);
    uint64_t src, mask;
    if (!s) continue;
    mask = (1ull << s) - 1;
    src = ((uint64_t)c->iw[n][2] << 32) | (c->iw[n][1] & 0xFFFFF000u);
    if (((first ^ src) & ~mask) != 0) continue;
    if (((last ^ src) & ~mask) != 0) return w;
    w.hit = 1;
    w.index = n;
    w.mask = mask;
    w.base = ((((uint64_t)c->iw[n][4] & 0xFFFFu) << 32) | (c->iw[n][3] & 0xFFFFF000u)) & ~mask;
    return w;
  }
  return w;
}

static uint64_t translate(const window_t *w, uint64_t addr) { return w->base | (addr & w->mask); }

/* register map: 0 outside it, else 1 */
static int in_map(int addr) {
  int offset;
  if (addr & 3) return 0;
  if (addr <= 0x040) return 1;
  if (addr >= 0x100 && addr < 0x200) {
    offset = addr & 0x1F;
    return offset <= 0x10;
  }
  return addr >= 0x200 && addr < 0x200 + 4 * COUNTERS;
}

static const uint32_t ow_masks[5] = {0x3F07u, 0xFFFFF000u, 0xFFFFu, 0xFFFFF000u, 0xFFFFFFFFu};
static const uint32_t iw_masks[5] = {0x3F01u, 0xFFFFF000u, 0xFFFFFFFFu, 0xFFFFF000u, 0xFFFFu};

static uint32_t merge_strobes(uint32_t old, uint32_t data, int strobe, uint32_t mask) {
  uint32_t lanes = 0;
  int i;
  for (i = 0; i < 4; i++)
    if (strobe & (1 << i)) lanes |= 0xFFu << (8 * i);
  return ((old & ~lanes) | (data & lanes)) & mask;
}

static void release_quarantine_all(model_t *m, int64_t lo, int64_t hi);
static void advance(model_t *m, int64_t t);

static int do_apb_write(model_t *m, int64_t t, int addr, uint32_t data, int strb,
                        int pslverr) {
  cfg_t c;
  int changed = 0;
  int want_err = !in_map(addr);
  begin(m);
  advance(m, t);
  if (pslverr != want_err)
    fail(m, "APB write 0x%03X: pslverr %d, expected %d", addr, pslverr, want_err);
  if (want_err) return end(m);
  c = *cfg_now(m);
  if (addr == PTM_AXB_CTRL) {
    c.ctrl = merge_strobes(c.ctrl, data, strb, 1u);
    changed = 1;
  } else if (addr == PTM_AXB_IRQ_EN) {
    m->irq_en_before = m->irq_en;
    m->t_irq_en = t;
    m->irq_en = merge_strobes(m->irq_en, data, strb, 0xFFFu);
  } else if (addr == PTM_AXB_ERR_STATUS) {
    uint32_t clear = merge_strobes(0, data, strb, 0xFFFu);
    int bit;
    for (bit = 0; bit < ERRORS; bit++)
      if (clear & (1u << bit)) {
        m->err_clear_before[bit] = m->err_clear[bit];
        m->err_clear[bit] = t;
      }
  } else if (addr == PTM_AXB_ERR_LOG) {
    m->log_clear = t;
    m->log_seen = 0;
  } else if (addr == PTM_AXB_REQ_ID) {
    c.req_id = merge_strobes(c.req_id, data, strb, 0xFFFFu);
    changed = 1;
  } else if (addr == PTM_AXB_MPS || addr == PTM_AXB_MRRS) {
    uint32_t *field = addr == PTM_AXB_MPS ? &c.mps : &c.mrrs;
    uint32_t value = merge_strobes(*field, data, strb, 3u);
    if (value != 3) *field = value;
    changed = 1;
  } else if (addr == PTM_AXB_RCB) {
    c.rcb = merge_strobes(c.rcb, data, strb, 1u);
    changed = 1;
  } else if (addr == PTM_AXB_CPL_TIMEOUT) {
    m->cpl_timeout = merge_strobes(m->cpl_timeout, data, strb, 0xFFFFFFu);
    m->tick_exact = 1;
    if (m->cpl_timeout) {
      m->next_tick = t + m->cpl_timeout;
    } else {
      m->next_tick = NEVER;
      release_quarantine_all(m, t, t + TICK_SLACK);
    }
  } else if (addr >= 0x100 && addr < 0x180) {
    int n = (addr - 0x100) / 0x20, k = (addr & 0x1F) / 4;
    c.ow[n][k] = merge_strobes(c.ow[n][k], data, strb, ow_masks[k]);
    changed = 1;
  } else if (addr >= 0x180 && addr < 0x200) {
    int n = (addr - 0x180) / 0x20, k = (addr & 0x1F) / 4;
    c.iw[n][k] = merge_strobes(c.iw[n][k], data, strb, iw_masks[k]);
    changed = 1;
  } else if (addr >= 0x200) {
    m->cnt_clear[(addr - 0x200) / 4] = t;
  }
  if (changed) {
    cfg_version_t v;
    v.t = t;
    v.cfg = c;
    VEC_PUSH(m->cfgs, v);
  }
  trace(m, "APB write 0x%03X = 0x%08X strb %X", addr, data, strb);
  return end(m);
}

/* expected TLPs */

static int new_tlp(model_t *m, int cls, int dws, int session) {
  tlp_t tlp;
  memset(&tlp, 0, sizeof tlp);
  tlp.cls = cls;
  tlp.dws = dws;
  tlp.session = session;
  tlp.event_discard = -1;
  tlp.owner = -1;
  if (dws) {
    tlp.data = calloc((size_t)dws * 4, 1);
    tlp.enable = calloc((size_t)dws * 4, 1);
    if (!tlp.data || !tlp.enable) abort();
  }
  tlp.hdr_mask[0] = tlp.hdr_mask[1] = tlp.hdr_mask[2] = tlp.hdr_mask[3] = 0xFFFFFFFFu;
  VEC_PUSH(m->tlps, tlp);
  return (int)(m->tlps.n - 1);
}

static void request_hdr(tlp_t *tlp, int with_data, int ro, int ns, int dws, uint32_t req_id,
                        int tag, int lbe, int fbe, uint64_t addr) {
  int wide = (addr >> 32) != 0;
  tlp->hdr[0] = ((uint32_t)((with_data ? 2 : 0) | wide) << 29) | ((uint32_t)ro << 13) |
                ((uint32_t)ns << 12) | ((uint32_t)dws & 0x3FFu);
  tlp->hdr[1] = (req_id << 16) | ((uint32_t)tag << 8) | ((uint32_t)lbe << 4) | (uint32_t)fbe;
  if (wide) {
    tlp->hdr[2] = (uint32_t)(addr >> 32);
    tlp->hdr[3] = (uint32_t)addr & ~3u;
  } else {
    tlp->hdr[2] = (uint32_t)addr & ~3u;
    tlp->hdr[3] = 0;
    tlp->hdr_mask[3] = 0;
  }
}

static void completion_hdr(tlp_t *tlp, int dws, int tc, int ro, int ns, uint32_t cpl_id,
                           int status, int byte_count, int req_id, int tag, int lower) {
  tlp->hdr[0] = ((uint32_t)(dws ? 2 : 0) << 29) | (0x0Au << 24) | ((uint32_t)tc << 20) |
                ((uint32_t)ro << 13) | ((uint32_t)ns << 12) | ((uint32_t)dws & 0x3FFu);
  tlp->hdr[1] = (cpl_id << 16) | ((uint32_t)status << 13) | ((uint32_t)byte_count & 0xFFFu);
  tlp->hdr[2] = ((uint32_t)req_id << 16) | ((uint32_t)tag << 8) | ((uint32_t)lower & 0x7Fu);
  tlp->hdr[3] = 0;
  tlp->hdr_mask[3] = 0;
}

static void discard_tlp(model_t *m, int index, int64_t t, int maybe) {
  tlp_t *tlp = &m->tlps.at[index];
  if (tlp->state == TLP_SENT || tlp->state == TLP_DISCARDED) return;
  tlp->state = TLP_DISCARDED;
  tlp->event_discard = add_event(m, PTM_AXB_CNT_TX_DISCARD, PTM_AXB_ERR_LINK_DOWN, NULL, t, 0,
                                 maybe ? EV_MAYBE : EV_CERTAIN);
  trace(m, "TLP %d (class %d) discarded", index, tlp->cls);
}

/* a TLP of a session that the link has ended is discarded once D + 1 has passed */
static int session_dead(const model_t *m, int session) { return session < m->session; }

static void queue_tlp(model_t *m, int index, int64_t t_ready) {
  tlp_t *tlp = &m->tlps.at[index];
  tlp->t_ready = t_ready;
  tlp->state = TLP_READY;
  if (tlp->cls == CLS_P) tlp->p_seq = m->p_created++;
  if (tlp->cls != CLS_CPL) VEC_PUSH(m->queue[tlp->cls], index);
  if (session_dead(m, tlp->session) && m->now > m->t_down + 1)
    discard_tlp(m, index, m->now, tlp->maybe);
}

/* outbound writes: the DW walk */

static int first_be_ok(int be) { return be == 0xF || be == 0xE || be == 0xC || be == 0x8; }
static int last_be_ok(int be) { return be == 0x1 || be == 0x3 || be == 0x7 || be == 0xF; }

static int be_rules_ok(uint64_t addr, int dws, const int *be) {
  int i;
  if (dws == 1) return be[0] != 0;
  if (dws == 2 && !(addr & 4)) return be[0] != 0 && be[1] != 0;
  if (!first_be_ok(be[0]) || !last_be_ok(be[dws - 1])) return 0;
  for (i = 1; i < dws - 1; i++)
    if (be[i] != 0xF) return 0;
  return 1;
}

static void close_write_tlp(model_t *m, wburst_t *w) {
  int index, i;
  tlp_t *tlp;
  uint64_t pcie;
  int fbe, lbe;
  if (!m->builder.open) return;
  m->builder.open = 0;
  index = new_tlp(m, CLS_P, m->builder.dws, w->session);
  tlp = &m->tlps.at[index];
  pcie = translate(&w->win, m->builder.addr);
  fbe = m->builder.be[0];
  lbe = m->builder.dws == 1 ? 0 : m->builder.be[m->builder.dws - 1];
  request_hdr(tlp, 1, w->win.ro, w->win.ns, m->builder.dws, w->cfg.req_id, 0, lbe, fbe, pcie);
  for (i = 0; i < m->builder.dws * 4; i++) {
    tlp->data[i] = m->builder.data[i];
    tlp->enable[i] = (m->builder.be[i / 4] >> (i % 4)) & 1;
  }
  tlp->owner = (int)(w - m->wbursts.at);
  tlp->part = w->tlp_count;
  tlp->maybe = w->maybe_refused;
  if (w->tlp_count == 0) w->tlp_first = index;
  w->tlp_count++;
  trace(m, "MWr expected: %d DW at 0x%llx, BE %X/%X", m->builder.dws, (unsigned long long)pcie,
        fbe, lbe);
  queue_tlp(m, index, m->now);
}

static int joins(const model_t *m, const wburst_t *w, uint64_t addr, int be) {
  int mps = size_bytes(w->cfg.mps);
  int trial[OPEN_MAX + 1];
  if (!m->builder.open || m->builder.dws >= OPEN_MAX) return 0;
  if (addr != m->builder.addr + 4ull * (uint64_t)m->builder.dws) return 0;
  if (addr % PAGE == 0 || addr % (uint64_t)mps == 0) return 0;
  memcpy(trial, m->builder.be, sizeof(int) * (size_t)m->builder.dws);
  trial[m->builder.dws] = be;
  return be_rules_ok(m->builder.addr, m->builder.dws + 1, trial);
}

static void start_tlp(model_t *m, uint64_t addr, int be, const uint8_t *bytes) {
  int i;
  m->builder.open = 1;
  m->builder.addr = addr;
  m->builder.dws = 1;
  m->builder.be[0] = be;
  for (i = 0; i < 4; i++) m->builder.data[i] = bytes[i];
}

/* one DW's share of one beat: its address, the bytes of the beat in it, their strobes */
static void walk_dw(model_t *m, wburst_t *w, uint64_t addr, int be, const uint8_t *bytes,
                    int narrow) {
  int i;
  uint64_t last_dw = m->builder.addr + 4ull * (uint64_t)(m->builder.dws - 1);
  if (narrow && m->builder.open && addr == last_dw) {
    int merged = m->builder.be[m->builder.dws - 1] | be;
    int trial[OPEN_MAX];
    if (!be) return;
    memcpy(trial, m->builder.be, sizeof(int) * (size_t)m->builder.dws);
    trial[m->builder.dws - 1] = merged;
    if (be_rules_ok(m->builder.addr, m->builder.dws, trial)) {
      m->builder.be[m->builder.dws - 1] = merged;
      for (i = 0; i < 4; i++)
        if (be & (1 << i)) m->builder.data[4 * (m->builder.dws - 1) + i] = bytes[i];
      return;
    }
    close_write_tlp(m, w);
    start_tlp(m, addr, be, bytes);
    return;
  }
  if (!be) {
    if (!narrow) close_write_tlp(m, w);
    return;
  }
  if (joins(m, w, addr, be)) {
    m->builder.be[m->builder.dws] = be;
    for (i = 0; i < 4; i++) m->builder.data[4 * m->builder.dws + i] = bytes[i];
    m->builder.dws++;
    return;
  }
  close_write_tlp(m, w);
  start_tlp(m, addr, be, bytes);
}

/* close the open TLP as soon as no later byte of the burst can join it */
static void close_if_final(model_t *m, wburst_t *w, uint64_t beat_end) {
  uint64_t end;
  int mps = size_bytes(w->cfg.mps);
  int trial[OPEN_MAX + 1];
  if (!m->builder.open) return;
  end = m->builder.addr + 4ull * (uint64_t)m->builder.dws;
  if (beat_end < end) return;
  if (end % PAGE == 0 || end % (uint64_t)mps == 0 || m->builder.dws >= OPEN_MAX) {
    close_write_tlp(m, w);
    return;
  }
  memcpy(trial, m->builder.be, sizeof(int) * (size_t)m->builder.dws);
  trial[m->builder.dws] = 0xF;
  if (!be_rules_ok(m->builder.addr, m->builder.dws + 1, trial)) close_write_tlp(m, w);
}

static void write_beat(model_t *m, wburst_t *w, const uint32_t *data, uint32_t strb, int k) {
  uint64_t bytes = 1ull << w->size;
  uint64_t aligned = w->addr & ~(bytes - 1);
  uint64_t start = k == 0 ? w->addr : aligned + (uint64_t)k * bytes;
  uint64_t stop = aligned + (uint64_t)(k + 1) * bytes;
  uint64_t dw;
  int narrow = w->size < 2;
  for (dw = start & ~3ull; dw < stop; dw += 4) {
    uint8_t value[4] = {0, 0, 0, 0};
    int be = 0, i;
    for (i = 0; i < 4; i++) {
      uint64_t a = dw + (uint64_t)i;
      int lane = (int)(a % LINE);
      if (a < start || a >= stop) continue;
      value[i] = (uint8_t)lane_byte(data, lane);
      if (strb & (1u << lane)) be |= 1 << i;
    }
    walk_dw(m, w, dw, be, value, narrow);
    if (narrow) {
      /* a DW shared by narrow beats has no strobe once its last byte passed without one */
      if (!m->builder.narrow_valid || m->builder.narrow_dw != dw) {
        m->builder.narrow_valid = 1;
        m->builder.narrow_dw = dw;
        m->builder.narrow_be = 0;
      }
      m->builder.narrow_be |= be;
      if (stop >= dw + 4 && !m->builder.narrow_be) close_write_tlp(m, w);
    }
  }
  close_if_final(m, w, stop);
}

/* whether a tl_rx beat at t is taken, from the edge after the one that samples the link up to
   the one that samples it down */
static int link_at(const model_t *m, int64_t t) {
  if (m->link_up) return t > m->t_up;
  return m->ever_up && t <= m->t_down;
}

/* refusal by link state of a request accepted at t: 0 no, 1 yes, -1 either */
static int refusal(const model_t *m, int64_t t) {
  if (!m->ever_up) return 1;
  if (m->link_up) return t <= m->t_up + LINK_SLACK ? -1 : 0;
  return t <= m->t_down + 1 ? -1 : 1;
}

static void take_w_beats(model_t *m);

static int check_burst(int burst, int size) {
  return burst == 1 && size <= 5 ? RESP_OKAY : RESP_SLVERR;
}

static int same_window(const window_t *a, const window_t *b) {
  return a->hit == b->hit && (!a->hit || (a->index == b->index && a->ro == b->ro &&
                                          a->ns == b->ns && a->base == b->base &&
                                          a->mask == b->mask));
}

/* whether two register values give an outbound burst different outcomes (reads split at MRRS,
   writes at MPS) */
static int request_differs(const cfg_t *a, const cfg_t *b, uint64_t first, uint64_t last,
                           int read) {
  window_t wa = ob_window(a, first, last), wb = ob_window(b, first, last);
  if ((a->ctrl ^ b->ctrl) & PTM_AXB_CTRL_ENABLE) return 1;
  if (!same_window(&wa, &wb)) return 1;
  if (!wa.hit) return 0;
  if (a->req_id != b->req_id) return 1;
  return read ? crosses(first, last, a->mrrs, b->mrrs) : crosses(first, last, a->mps, b->mps);
}

static void do_s_aw(model_t *m, int64_t t, int id, uint64_t addr, int len, int size,
                    int burst, int lock) {
  wburst_t w;
  const cfg_t *c, *other;
  int refuse;
  uint64_t last;
  begin(m);
  advance(m, t);
  memset(&w, 0, sizeof w);
  w.id = id & m->id_mask;
  w.addr = addr & 0xFFFFFFFFFFFFull;
  w.len = len;
  w.size = size;
  w.t_aw = t;
  w.t_last_w = -1;
  w.refused_event = -1;
  w.session = m->session;
  last = (w.addr & ~((1ull << size) - 1)) + (uint64_t)(len + 1) * (1ull << size) - 1;
  if (cfg_choices(m, t, &c, &other) == 2 && request_differs(c, other, w.addr, last, 0)) {
    c = choose_burst_cfg(m, c, other, REPLAY_AW, FORK_W, (int64_t)m->wbursts.n, t, id, addr, len,
                         size, burst, lock);
  }
  w.cfg = *c;
  refuse = (c->ctrl & PTM_AXB_CTRL_ENABLE) ? refusal(m, t) : 1;
  if (refuse == 1) {
    w.resp = RESP_SLVERR;
    w.refused_event = count_event(m, PTM_AXB_CNT_REFUSED, PTM_AXB_ERR_REFUSED, t);
  } else if (check_burst(burst, size) != RESP_OKAY) {
    w.resp = RESP_SLVERR;
    count_event(m, PTM_AXB_CNT_S_AXI_ERR, PTM_AXB_ERR_S_BURST, t);
  } else {
    w.win = ob_window(c, w.addr, last);
    if (!w.win.hit) {
      w.resp = RESP_DECERR;
      count_event(m, PTM_AXB_CNT_S_AXI_ERR, PTM_AXB_ERR_S_DECODE, t);
    } else if (refuse < 0) {
      /* either refused, or accepted: then sent if the link is up, discarded if it went down */
      w.resp = RESP_OKAY;
      w.maybe_refused = 1;
      w.refused_event = add_event(m, PTM_AXB_CNT_REFUSED, PTM_AXB_ERR_REFUSED, NULL, t, 0,
                                  EV_MAYBE);
      if (!m->link_up) w.session = m->session - 1;
    }
  }
  VEC_PUSH(m->wbursts, w);
  trace(m, "s_axi AW id %d addr 0x%llx len %d size %d burst %d: resp %s%s", id,
        (unsigned long long)addr, len, size, burst, resp_name(w.resp),
        w.maybe_refused ? " or SLVERR" : "");
  take_w_beats(m);
  m->now = t;
}

/* W beats may come before their AW, so they wait here for it. The burst length comes from awlen
   and wlast is not used. */
static void take_w_beats(model_t *m) {
  while (m->w_head < m->wbursts.n && m->wbeat_used < m->wbeat_t.n) {
    wburst_t *w = &m->wbursts.at[m->w_head];
    int64_t i = m->wbeat_used;
    int64_t t_beat = max_i64(m->wbeat_t.at[i], w->t_aw);
    if (w->resp == RESP_OKAY) {
      m->now = t_beat;
      write_beat(m, w, &m->wbeat_data.at[i * DATA_WORDS], m->wbeat_strb.at[i], w->beats);
    }
    w->beats++;
    m->wbeat_used++;
    if (w->beats == w->len + 1) {
      w->t_last_w = t_beat;
      m->now = t_beat;
      if (w->resp == RESP_OKAY) close_write_tlp(m, w);
      m->builder.narrow_valid = 0;
      w->p_seq_end = m->p_created;
      m->w_head++;
    }
  }
}

static void do_s_w(model_t *m, int64_t t, const uint32_t *data, uint32_t strb, int last) {
  int i;
  (void)last;
  begin(m);
  advance(m, t);
  for (i = 0; i < DATA_WORDS; i++) VEC_PUSH(m->wbeat_data, data[i]);
  VEC_PUSH(m->wbeat_strb, strb);
  VEC_PUSH(m->wbeat_t, t);
  take_w_beats(m);
  m->now = t;
}

/* the TLPs of a write burst, which may be interleaved with other TLPs */
static tlp_t *burst_tlp(model_t *m, const wburst_t *w, int64_t *cursor) {
  int64_t burst = w - m->wbursts.at;
  if (*cursor < w->tlp_first) *cursor = w->tlp_first;
  for (; *cursor < m->tlps.n; (*cursor)++) {
    tlp_t *tlp = &m->tlps.at[*cursor];
    if (tlp->cls == CLS_P && tlp->owner == burst) {
      (*cursor)++;
      return tlp;
    }
  }
  return NULL;
}

static void settle_write_refusal(model_t *m, wburst_t *w, int refused) {
  int i;
  int64_t cursor = 0;
  if (!w->maybe_refused) return;
  w->maybe_refused = 0;
  settle_event(m, w->refused_event, refused);
  for (i = 0; i < w->tlp_count; i++) {
    tlp_t *tlp = burst_tlp(m, w, &cursor);
    if (!tlp) break;
    tlp->maybe = 0;
    if (refused) {
      if (tlp->event_discard >= 0) settle_event(m, tlp->event_discard, 0);
      tlp->state = TLP_DISCARDED;
    } else if (tlp->event_discard >= 0) {
      settle_event(m, tlp->event_discard, 1);
    }
  }
  if (refused) w->resp = RESP_SLVERR;
}

static int do_s_b(model_t *m, int64_t t, int id, int resp) {
  wburst_t *w;
  begin(m);
  advance(m, t);
  if (m->b_head >= m->wbursts.n) {
    fail(m, "s_axi B id %d %s with no write burst waiting for it", id, resp_name(resp));
    return end(m);
  }
  w = &m->wbursts.at[m->b_head++];
  if (w->t_last_w < 0 || w->t_last_w >= t)
    fail(m, "s_axi B id %d at edge %lld before the last W beat of its burst (AW 0x%llx)", id,
         (long long)t, (unsigned long long)w->addr);
  if (w->maybe_refused && (resp == RESP_SLVERR || resp == RESP_OKAY))
    settle_write_refusal(m, w, resp == RESP_SLVERR);
  if ((id & m->id_mask) != w->id || resp != w->resp)
    fail(m, "s_axi B: id %d %s, expected id %d %s (burst at 0x%llx len %d size %d)", id,
         resp_name(resp), w->id, resp_name(w->resp), (unsigned long long)w->addr, w->len,
         w->size);
  w->b_done = 1;
  if (w->resp == RESP_OKAY && w->p_seq_end > m->p_bound_by_b) m->p_bound_by_b = w->p_seq_end;
  return end(m);
}

/* outbound reads */

static void read_resp_all(rburst_t *r, int resp) {
  uint64_t i, n = r->last - r->first + 1;
  for (i = 0; i < n; i++) r->state[i] = resp == RESP_DECERR ? BYTE_DECERR : BYTE_SLVERR;
}

static void do_s_ar(model_t *m, int64_t t, int id, uint64_t addr, int len, int size,
                    int burst, int lock) {
  rburst_t r;
  const cfg_t *c, *other;
  window_t win;
  int refuse;
  uint64_t n, a;
  int64_t index;
  begin(m);
  advance(m, t);
  memset(&r, 0, sizeof r);
  r.id = id & m->id_mask;
  r.addr = addr & 0xFFFFFFFFFFFFull;
  r.len = len;
  r.size = size;
  r.t_ar = t;
  r.refused_event = -1;
  r.session = m->session;
  r.first = r.addr;
  r.last = (r.addr & ~((1ull << size) - 1)) + (uint64_t)(len + 1) * (1ull << size) - 1;
  if (r.last < r.first) r.last = r.first;
  n = r.last - r.first + 1;
  r.data = calloc(n, 1);
  r.state = calloc(n, 1);
  r.cpl = malloc(n * sizeof(int32_t));
  if (!r.data || !r.state || !r.cpl) abort();
  memset(r.cpl, 0xFF, n * sizeof(int32_t));
  if (cfg_choices(m, t, &c, &other) == 2 && request_differs(c, other, r.first, r.last, 1)) {
    c = choose_burst_cfg(m, c, other, REPLAY_AR, FORK_R, (int64_t)m->rbursts.n, t, id, addr, len,
                         size, burst, lock);
  }
  refuse = (c->ctrl & PTM_AXB_CTRL_ENABLE) ? refusal(m, t) : 1;
  win = ob_window(c, r.first, r.last);
  r.mrd_first = (int)m->mrds.n;
  index = m->rbursts.n;
  if (refuse == 1) {
    r.resp = RESP_SLVERR;
    r.refused_event = count_event(m, PTM_AXB_CNT_REFUSED, PTM_AXB_ERR_REFUSED, t);
  } else if (check_burst(burst, size) != RESP_OKAY) {
    r.resp = RESP_SLVERR;
    count_event(m, PTM_AXB_CNT_S_AXI_ERR, PTM_AXB_ERR_S_BURST, t);
  } else if (!win.hit) {
    r.resp = RESP_DECERR;
    count_event(m, PTM_AXB_CNT_S_AXI_ERR, PTM_AXB_ERR_S_DECODE, t);
  } else {
    int mrrs = size_bytes(c->mrrs);
    r.resp = RESP_OKAY;
    if (refuse < 0) {
      r.maybe_refused = 1;
      r.refused_event = add_event(m, PTM_AXB_CNT_REFUSED, PTM_AXB_ERR_REFUSED, NULL, t, 0,
                                  EV_MAYBE);
      if (!m->link_up) r.session = m->session - 1;
    }
    for (a = r.first; a <= r.last;) {
      uint64_t stop = min_u64(r.last, (a | (PAGE - 1)));
      mrd_t q;
      tlp_t *tlp;
      int index_tlp, dws, fbe = 0, lbe = 0, i;
      stop = min_u64(stop, a | (uint64_t)(mrrs - 1));
      memset(&q, 0, sizeof q);
      q.burst = (int)index;
      q.first = a;
      q.last = stop;
      q.next = a;
      q.tag = -1;
      q.t_sent = -1;
      q.timeout_event = -1;
      q.t_final = -1;
      q.pcie = translate(&win, a);
      dws = (int)((stop >> 2) - (a >> 2) + 1);
      for (i = 0; i < 4; i++) {
        uint64_t first_dw = a & ~3ull, last_dw = stop & ~3ull;
        if (first_dw + (uint64_t)i >= a && first_dw + (uint64_t)i <= stop) fbe |= 1 << i;
        if (dws > 1 && last_dw + (uint64_t)i <= stop) lbe |= 1 << i;
      }
      index_tlp = new_tlp(m, CLS_NP, 0, r.session);
      tlp = &m->tlps.at[index_tlp];
      request_hdr(tlp, 0, win.ro, win.ns, dws, c->req_id, 0, lbe, fbe, q.pcie);
      tlp->hdr_mask[1] &= ~0xFF00u;
      tlp->p_bound = m->p_bound_by_b;
      tlp->owner = (int)m->mrds.n;
      tlp->maybe = r.maybe_refused;
      q.tlp = index_tlp;
      VEC_PUSH(m->mrds, q);
      r.mrd_count++;
      r.alive_mrds++;
      m->now = t;
      queue_tlp(m, index_tlp, t);
      trace(m, "MRd expected: %d DW at 0x%llx BE %X/%X", dws, (unsigned long long)q.pcie, fbe,
            lbe);
      a = stop + 1;
    }
  }
  if (r.resp != RESP_OKAY) read_resp_all(&r, r.resp);
  VEC_PUSH(m->rbursts, r);
  trace(m, "s_axi AR id %d addr 0x%llx len %d size %d burst %d: %s, %d MRd", id,
        (unsigned long long)addr, len, size, burst, resp_name(r.resp), r.mrd_count);
}

/* the rest of a request's bytes end with a response; bytes that arrived stay */
static void end_request(model_t *m, mrd_t *q, int state) {
  rburst_t *r = &m->rbursts.at[q->burst];
  uint64_t a;
  for (a = q->next; a <= q->last; a++)
    if (r->state[a - r->first] == BYTE_PENDING) r->state[a - r->first] = (uint8_t)state;
  q->next = q->last + 1;
  q->done = 1;
}

/* tags */

static void free_tag(model_t *m, int tag, int64_t lo, int64_t hi) {
  free_tag_t f;
  f.tag = tag;
  f.t_lo = lo;
  f.t_hi = hi;
  f.seq = m->free_seq++;
  f.loose = 0;
  VEC_PUSH(m->free_tags, f);
  m->quarantine[tag] = 0;
  trace(m, "tag %d to the free list [%lld, %lld]", tag, (long long)lo, (long long)hi);
}

static void release_quarantine_all(model_t *m, int64_t lo, int64_t hi) {
  int tag;
  for (tag = 0; tag < TAGS; tag++)
    if (m->quarantine[tag]) free_tag(m, tag, lo, hi);
}

static int surely_before(const free_tag_t *a, const free_tag_t *b) {
  if (a->t_hi < b->t_lo) return 1;
  return a->t_lo == a->t_hi && b->t_lo == b->t_hi && a->t_hi <= b->t_lo && a->seq < b->seq;
}

/* FIFO order of the free list, where the order of returns is known */
static int take_tag(model_t *m, int tag, int64_t t) {
  int64_t i, j, at = -1;
  for (i = 0; i < m->free_tags.n; i++)
    if (m->free_tags.at[i].tag == tag) at = i;
  if (at < 0) {
    fail(m, "MRd with tag %d, which is %s", tag,
         tag >= TAGS                ? "above 31"
         : m->quarantine[tag]       ? "in quarantine"
         : m->tag_owner[tag] >= 0   ? "outstanding"
                                    : "not on the free list");
    return 0;
  }
  if (m->free_tags.at[at].t_lo > t) {
    fail(m, "MRd with tag %d at edge %lld before the tag was returned (edge %lld)", tag,
         (long long)t, (long long)m->free_tags.at[at].t_lo);
  }
  for (j = 0; j < m->free_tags.n; j++)
    if (j != at && surely_before(&m->free_tags.at[j], &m->free_tags.at[at])) {
      fail(m, "MRd with tag %d, expected tag %d first (FIFO order of the free list)", tag,
           m->free_tags.at[j].tag);
      break;
    }
  for (j = at; j + 1 < m->free_tags.n; j++) m->free_tags.at[j] = m->free_tags.at[j + 1];
  m->free_tags.n--;
  return 1;
}

/* completion timeout ticks */

/* the timeouts of one tick are counted one per cycle, so the k-th may land k edges later */
static void time_out(model_t *m, int tag, int64_t when, int k) {
  mrd_t *q = &m->mrds.at[m->tag_owner[tag]];
  q->timed_out = 1;
  q->timeout_tick = when;
  q->timeout_next = q->next;
  q->timeout_event = add_event(m, PTM_AXB_CNT_CPL_TIMEOUT, PTM_AXB_ERR_CPL_TIMEOUT, NULL, when,
                               TICK_SLACK, EV_CERTAIN);
  m->events.at[q->timeout_event].late = k;
  end_request(m, q, BYTE_SLVERR);
  m->quarantine[tag] = 1;
  m->quarantine_tick[tag] = when;
  m->quarantine_mrd[tag] = m->tag_owner[tag];
  m->tag_owner[tag] = -1;
  trace(m, "tag %d timed out", tag);
}

static void tick(model_t *m, int64_t when) {
  int tag, k = 0;
  trace(m, "timeout tick at %lld", (long long)when);
  m->recent_tick[m->recent_ticks++ % 4] = when;
  for (tag = 0; tag < TAGS; tag++)
    if (m->quarantine[tag] && m->quarantine_tick[tag] < when)
      free_tag(m, tag, when - TICK_SLACK, when + TICK_SLACK);
  for (tag = 0; tag < TAGS; tag++) {
    mrd_t *q;
    if (m->tag_owner[tag] < 0) continue;
    q = &m->mrds.at[m->tag_owner[tag]];
    if (q->t_sent < 0 || q->t_sent >= when) continue;
    if (++q->ticks >= 2) time_out(m, tag, when, k++);
  }
}

/* ticks run up to two edges ahead of the calls, so an MRd sent now may have seen one already */
static void ticks_since(model_t *m, int tag, int64_t sent) {
  mrd_t *q = &m->mrds.at[m->tag_owner[tag]];
  int k, n = m->recent_ticks < 4 ? m->recent_ticks : 4;
  int64_t last = -1;
  for (k = 0; k < n; k++)
    if (m->recent_tick[k] > sent) {
      q->ticks++;
      if (m->recent_tick[k] > last) last = m->recent_tick[k];
    }
  if (q->ticks >= 2) time_out(m, tag, last, TAGS - 1);
}

static void purge_dead(model_t *m);
static void check_credit_deadlines(model_t *m, int64_t t);
static int inbound_work(model_t *m, int axi_only, int64_t seen);
static int inbound_pending(model_t *m);
static void settle_discards(model_t *m);

static void advance(model_t *m, int64_t t) {
  if (t < m->now) fail(m, "call at edge %lld after one at edge %lld (bench)", (long long)t,
                       (long long)m->now);
  while (m->cpl_timeout && m->next_tick <= t + TICK_SLACK) {
    tick(m, m->next_tick);
    m->next_tick += m->cpl_timeout;
  }
  m->now = t;
  if (m->ever_down && t > m->t_down + 1) purge_dead(m);
  if (m->rx_low_due && t > m->rx_low_due) {
    if (m->rx_empty && m->t_rx_empty <= m->rx_low_due)
      fail(m, "tl_rx_buffers_empty still high at edge %lld after the link went down at edge %lld "
              "with inbound requests in flight",
           (long long)m->rx_low_due, (long long)m->t_down);
    m->rx_low_due = 0;
  }
  check_credit_deadlines(m, t);
}

/* s_axi R */

static int posted_done_before(model_t *m, int64_t count, int64_t t);

static int do_s_r(model_t *m, int64_t t, int id, const uint32_t *data, int resp, int last) {
  rburst_t *r;
  uint64_t bytes, aligned, start, stop, a;
  int lo = RESP_OKAY, hi = RESP_OKAY, k, pending = 0, mismatch = 0;
  begin(m);
  advance(m, t);
  if (m->r_head >= m->rbursts.n) {
    fail(m, "s_axi R beat id %d with no read burst waiting for it", id);
    return end(m);
  }
  r = &m->rbursts.at[m->r_head];
  k = r->beats_done;
  bytes = 1ull << r->size;
  aligned = r->addr & ~(bytes - 1);
  start = k == 0 ? r->addr : aligned + (uint64_t)k * bytes;
  stop = aligned + (uint64_t)(k + 1) * bytes - 1;
  if (r->maybe_refused) {
    int any_sent = 0, i;
    for (i = 0; i < r->mrd_count; i++)
      if (m->mrds.at[r->mrd_first + i].t_sent >= 0) any_sent = 1;
    if (!any_sent && resp == RESP_SLVERR) {
      /* R cannot tell a refusal from a request accepted at D or D + 1 and then discarded, so
         the counts stay free */
      for (i = 0; i < r->mrd_count; i++) {
        mrd_t *q = &m->mrds.at[r->mrd_first + i];
        m->tlps.at[q->tlp].state = TLP_DISCARDED;
        q->done = 1;
      }
      read_resp_all(r, RESP_SLVERR);
      if (!session_dead(m, r->session)) settle_event(m, r->refused_event, 1);
    } else {
      settle_event(m, r->refused_event, 0);
    }
    r->maybe_refused = 0;
  }
  for (a = start; a <= stop; a++) {
    uint8_t s = r->state[a - r->first];
    int c = r->cpl[a - r->first];
    if (s == BYTE_PENDING) pending = 1;
    if (s == BYTE_DECERR) lo = hi = worst_resp(hi, RESP_DECERR);
    if (s == BYTE_SLVERR) {
      lo = worst_resp(lo, RESP_SLVERR);
      hi = worst_resp(hi, RESP_SLVERR);
    }
    if (s == BYTE_EITHER) hi = worst_resp(hi, RESP_SLVERR);
    if ((s == BYTE_OKAY || s == BYTE_EITHER) && c >= 0) {
      const cpl_rx_t *cp = &m->cpls.at[c];
      if (cp->t >= t) {
        fail(m, "s_axi R beat %d of burst at 0x%llx at edge %lld carries a completion received "
                "at edge %lld", k, (unsigned long long)r->addr, (long long)t, (long long)cp->t);
        c = -1;
      } else if (!cp->ro && !posted_done_before(m, cp->posted_before, t) && s == BYTE_OKAY) {
        fail(m, "s_axi R beat %d of burst at 0x%llx at edge %lld passes an inbound posted write "
                "(completion received at edge %lld after %lld posted TLPs)", k,
             (unsigned long long)r->addr, (long long)t, (long long)cp->t,
             (long long)cp->posted_before);
        c = -1;
      }
    }
  }
  if (r->resp != RESP_OKAY) lo = hi = r->resp;
  if (pending) {
    fail(m, "s_axi R beat %d of burst at 0x%llx (id %d) before all its bytes arrived", k,
         (unsigned long long)r->addr, r->id);
  } else {
    int ok_resp = resp == lo || resp == hi ||
                  (lo == RESP_OKAY && hi == RESP_DECERR && resp == RESP_SLVERR);
    if (!ok_resp)
      fail(m, "s_axi R beat %d of burst at 0x%llx: rresp %s, expected %s%s%s", k,
           (unsigned long long)r->addr, resp_name(resp), resp_name(lo), lo != hi ? " or " : "",
           lo != hi ? resp_name(hi) : "");
    if (resp != RESP_OKAY) {
      int lane;
      for (lane = 0; lane < LINE && !mismatch; lane++)
        if (lane_byte(data, lane)) {
          fail(m, "s_axi R beat %d of burst at 0x%llx: rresp %s with rdata lane %d 0x%02X, "
                  "expected 0", k, (unsigned long long)r->addr, resp_name(resp), lane,
               lane_byte(data, lane));
          mismatch = 1;
        }
    }
    for (a = start; a <= stop; a++) {
      uint8_t s = r->state[a - r->first];
      int seen = lane_byte(data, (int)(a % LINE));
      int want = r->data[a - r->first];
      int check = resp == RESP_OKAY && (s == BYTE_OKAY || s == BYTE_EITHER);
      if (check && seen != want && !mismatch) {
        fail(m, "s_axi R beat %d of burst at 0x%llx: byte at 0x%llx is 0x%02X, expected 0x%02X",
             k, (unsigned long long)r->addr, (unsigned long long)a, seen, want);
        mismatch = 1;
      }
      if (s == BYTE_EITHER) r->state[a - r->first] = resp == RESP_OKAY ? BYTE_OKAY : BYTE_SLVERR;
    }
  }
  if ((id & m->id_mask) != r->id || last != (k == r->len))
    fail(m, "s_axi R beat %d: id %d last %d, expected id %d last %d", k, id, last, r->id,
         k == r->len);
  r->beats_done++;
  if (r->beats_done == r->len + 1) m->r_head++;
  return end(m);
}

/* tl_tx */

static int next_queued(model_t *m, int cls) {
  while (m->head[cls] < m->queue[cls].n) {
    int index = m->queue[cls].at[m->head[cls]];
    int state = m->tlps.at[index].state;
    if (state != TLP_SENT && state != TLP_DISCARDED) return index;
    m->head[cls]++;
    if (cls == CLS_P) m->p_left = m->tlps.at[index].p_seq + 1;
  }
  return -1;
}

static int hdr_matches(const tlp_t *want, const uint32_t *hdr) {
  int i;
  for (i = 0; i < HDR_WORDS; i++)
    if ((hdr[i] & want->hdr_mask[i]) != (want->hdr[i] & want->hdr_mask[i])) return 0;
  return 1;
}

static void describe_hdr(char *out, size_t size, const uint32_t *hdr) {
  snprintf(out, size, "%08X %08X %08X %08X", hdr[0], hdr[1], hdr[2], hdr[3]);
}

static int credit_ok(int limit, int consumed, int need, int bits) {
  int mod = 1 << bits;
  int v = ((limit - (consumed + need)) % mod + mod) % mod;
  return v <= mod / 2;
}

static void check_credits(model_t *m, int cls, int dws, const int *limit, int inf) {
  static const char *names[FC_NUM] = {"PH", "PD", "NPH", "NPD", "CplH", "CplD"};
  int header = cls == CLS_P ? FC_PH : cls == CLS_NP ? FC_NPH : FC_CPLH;
  int data = header + 1;
  int need_data = credits_of(dws);
  if (!(inf & (1 << header)) && !credit_ok(limit[header], m->fc_consumed[header], 1, 8))
    fail(m, "TLP started without %s credit (limit %d, consumed %d)", names[header],
         limit[header], m->fc_consumed[header]);
  if (need_data && !(inf & (1 << data)) &&
      !credit_ok(limit[data], m->fc_consumed[data], need_data, 12))
    fail(m, "TLP started without %d %s credits (limit %d, consumed %d)", need_data, names[data],
         limit[data], m->fc_consumed[data]);
  m->fc_consumed[header] = (m->fc_consumed[header] + 1) & 0xFF;
  m->fc_consumed[data] = (m->fc_consumed[data] + need_data) & 0xFFF;
}

static void settle_read_refusal(model_t *m, rburst_t *r, int refused);

/* a P or NP TLP: the head of its queue, skipping requests whose refusal is still open */
static int match_queue(model_t *m, int cls, const uint32_t *hdr) {
  for (;;) {
    int index = next_queued(m, cls);
    tlp_t *want;
    if (index < 0) return -1;
    want = &m->tlps.at[index];
    if (hdr_matches(want, hdr)) {
      if (want->maybe && cls == CLS_P) settle_write_refusal(m, &m->wbursts.at[want->owner], 0);
      if (want->maybe && cls == CLS_NP)
        settle_read_refusal(m, &m->rbursts.at[m->mrds.at[want->owner].burst], 0);
      return index;
    }
    if (!want->maybe) return index;
    if (cls == CLS_P) settle_write_refusal(m, &m->wbursts.at[want->owner], 1);
    else settle_read_refusal(m, &m->rbursts.at[m->mrds.at[want->owner].burst], 1);
  }
}

static int ib_no_axi(const ib_read_t *e) { return e->kind != IB_READ; }

static int ib_remaining(const ib_read_t *e) {
  return !e->discarded && !e->finished && e->cpl_sent < e->cpl_planned;
}

/* Completions of AXI reads keep request order among themselves, and so do UR and flush
   completions, which may pass earlier AXI reads but never a later one. */
static int match_completion(model_t *m, const uint32_t *hdr, int64_t t, int64_t *entry) {
  int64_t i;
  int axi_blocked = 0, noaxi_blocked = 0;
  char text[64];
  while (m->ibr_cpl_head < m->ibr.n && !ib_remaining(&m->ibr.at[m->ibr_cpl_head]))
    m->ibr_cpl_head++;
  for (i = m->ibr_cpl_head; i < m->ibr.n; i++) {
    ib_read_t *e = &m->ibr.at[i];
    int noaxi = ib_no_axi(e);
    if (!ib_remaining(e)) continue;
    if ((noaxi && noaxi_blocked) || (!noaxi && (axi_blocked || noaxi_blocked))) continue;
    if (e->cpl_sent < e->cpl_count) {
      tlp_t *want = &m->tlps.at[e->cpl_tlp[e->cpl_sent]];
      if (hdr_matches(want, hdr)) {
        *entry = i;
        return e->cpl_tlp[e->cpl_sent];
      }
    } else if ((int)((hdr[2] >> 16) & 0xFFFF) == e->req_id &&
               (int)((hdr[2] >> 8) & 0xFF) == e->tag) {
      fail(m, "completion for requester 0x%04X tag %d at edge %lld before its data arrived",
           e->req_id, e->tag, (long long)t);
    }
    if (noaxi) noaxi_blocked = 1;
    else axi_blocked = 1;
    if (axi_blocked && noaxi_blocked) break;
  }
  describe_hdr(text, sizeof text, hdr);
  fail(m, "completion %s matches no completion that may go next", text);
  for (i = m->ibr_cpl_head; i < m->ibr.n && i < m->ibr_cpl_head + 4; i++) {
    ib_read_t *e = &m->ibr.at[i];
    if (!ib_remaining(e)) continue;
    if (e->cpl_sent < e->cpl_count) {
      describe_hdr(text, sizeof text, m->tlps.at[e->cpl_tlp[e->cpl_sent]].hdr);
      fail(m, "  request %lld (requester 0x%04X tag %d) next: %s", (long long)i, e->req_id,
           e->tag, text);
    } else {
      fail(m, "  request %lld (requester 0x%04X tag %d) waits for data", (long long)i,
           e->req_id, e->tag);
    }
  }
  return -1;
}

static void ib_cpl_sent(model_t *m, int64_t entry, int64_t t);

static int do_tx_beat(model_t *m, int64_t t, int sop, int eop, const uint32_t *hdr,
                      const uint32_t *data, int fc_ph, int fc_pd, int fc_nph, int fc_npd,
                      int fc_cplh, int fc_cpld, int fc_inf) {
  int limit[FC_NUM];
  int i;
  begin(m);
  advance(m, t);
  limit[FC_PH] = fc_ph;
  limit[FC_PD] = fc_pd;
  limit[FC_NPH] = fc_nph;
  limit[FC_NPD] = fc_npd;
  limit[FC_CPLH] = fc_cplh;
  limit[FC_CPLD] = fc_cpld;
  if (sop) {
    int fmt = (int)(hdr[0] >> 29), type = (int)((hdr[0] >> 24) & 0x1F);
    int cls, index = -1, dws;
    int64_t entry = -1;
    char text[64];
    if (m->tx_busy) fail(m, "tl_tx sop at edge %lld inside a TLP", (long long)t);
    m->tx_busy = 1;
    m->tx_tlp = -1;
    m->tx_beat = 0;
    m->tx_sop_edge = t;
    if (type == 0 && (fmt == 2 || fmt == 3)) cls = CLS_P;
    else if (type == 0 && (fmt == 0 || fmt == 1)) cls = CLS_NP;
    else if (type == 0x0A && (fmt == 0 || fmt == 2)) cls = CLS_CPL;
    else {
      describe_hdr(text, sizeof text, hdr);
      fail(m, "tl_tx TLP %s is no type the bridge sends", text);
      m->tx_beats = 1;
      goto beat;
    }
    dws = (fmt & 2) ? length_dws(hdr[0]) : 0;
    m->tx_beats = dws ? (dws + 7) / 8 : 1;
    if (!m->link_up && t > m->t_down + 1)
      fail(m, "tl_tx sop at edge %lld while the link is down (edge %lld)", (long long)t,
           (long long)m->t_down);
    /* the limits fall back when the link goes down, and a TLP started before that is not
       checked against them */
    if (m->link_up || t < m->t_down) check_credits(m, cls, dws, limit, fc_inf);
    count_event(m, cls == CLS_P ? PTM_AXB_CNT_TX_MWR : cls == CLS_NP ? PTM_AXB_CNT_TX_MRD
                                                                     : PTM_AXB_CNT_TX_CPL,
                -1, t);
    if (cls == CLS_CPL) {
      int status = (int)((hdr[1] >> 13) & 7);
      if (status == CPL_UR) count_event(m, PTM_AXB_CNT_TX_UR, -1, t);
      if (status == CPL_CA) count_event(m, PTM_AXB_CNT_TX_CA, -1, t);
      index = match_completion(m, hdr, t, &entry);
    } else {
      index = match_queue(m, cls, hdr);
      if (index < 0 && cls == CLS_P && m->builder.open && m->w_head < m->wbursts.n) {
        /* the bridge may close a TLP before the model sees the DW that ends it */
        wburst_t *w = &m->wbursts.at[m->w_head];
        close_write_tlp(m, w);
        index = match_queue(m, cls, hdr);
      }
    }
    describe_hdr(text, sizeof text, hdr);
    if (index < 0) {
      if (cls != CLS_CPL) fail(m, "tl_tx %s %s not expected", cls == CLS_P ? "MWr" : "MRd", text);
      goto beat;
    }
    {
      tlp_t *want = &m->tlps.at[index];
      char wanted[64];
      if (cls == CLS_NP && m->mrds.at[want->owner].tag >= 0) {
        mrd_t *q = &m->mrds.at[want->owner];
        q->t_sent = t;
        if (m->tag_owner[q->tag] == want->owner) ticks_since(m, q->tag, t);
      } else if (cls == CLS_NP && take_tag(m, (int)((hdr[1] >> 8) & 0xFF), t)) {
        int tag = (int)((hdr[1] >> 8) & 0xFF);
        mrd_t *q = &m->mrds.at[want->owner];
        want->hdr[1] = (want->hdr[1] & ~0xFF00u) | ((uint32_t)tag << 8);
        q->tag = tag;
        q->t_sent = t;
        m->tag_owner[tag] = want->owner;
        ticks_since(m, tag, t);
      }
      describe_hdr(wanted, sizeof wanted, want->hdr);
      if (!hdr_matches(want, hdr)) fail(m, "tl_tx header %s, expected %s", text, wanted);
      if (want->t_ready >= t)
        fail(m, "tl_tx %s at edge %lld before it could be formed (edge %lld)", text,
             (long long)t, (long long)want->t_ready);
      if (cls != CLS_P && !(cls == CLS_CPL && want->ro)) {
        next_queued(m, CLS_P);
        if (m->p_left < want->p_bound)
          fail(m, "tl_tx %s at edge %lld passes an earlier MWr (%lld of %lld sent)", text,
               (long long)t, (long long)m->p_left, (long long)want->p_bound);
      }
      if (cls == CLS_CPL && entry >= 0 && m->ibr.at[entry].kind == IB_FLUSH &&
          !posted_done_before(m, m->ibr.at[entry].posted_before, t))
        fail(m, "flush completion %s at edge %lld before the B of every earlier posted write",
             text, (long long)t);
      if (session_dead(m, want->session) && t > m->t_down + 1)
        fail(m, "tl_tx %s of a link session that ended at edge %lld", text,
             (long long)m->t_down);
      if (want->state == TLP_DISCARDED) {
        if (want->event_discard >= 0) settle_event(m, want->event_discard, 0);
      }
      want->state = TLP_SENT;
      m->tx_tlp = index;
      if (cls == CLS_P) next_queued(m, CLS_P);
      if (cls == CLS_CPL) ib_cpl_sent(m, entry, t);
      trace(m, "tl_tx %s matched", text);
    }
  }
beat:
  if (!m->tx_busy) {
    fail(m, "tl_tx beat at edge %lld without sop", (long long)t);
    return end(m);
  }
  if (m->tx_tlp >= 0) {
    tlp_t *want = &m->tlps.at[m->tx_tlp];
    /* an MWr sends 0 in bytes whose enable is clear and past Length */
    int zeros = want->cls == CLS_P;
    for (i = 0; i < DATA_WORDS * 4; i++) {
      int offset = m->tx_beat * DATA_WORDS * 4 + i;
      int seen = lane_byte(data, i);
      int enabled = offset < want->dws * 4 && want->enable[offset];
      int expected = enabled ? want->data[offset] : 0;
      if (!enabled && !zeros) continue;
      if (seen != expected) {
        char text[64];
        describe_hdr(text, sizeof text, want->hdr);
        fail(m, "tl_tx %s payload byte %d is 0x%02X, expected 0x%02X", text, offset, seen,
             expected);
        break;
      }
    }
  }
  m->tx_beat++;
  if (eop != (m->tx_beat == m->tx_beats))
    fail(m, "tl_tx eop %d on beat %d of a %d-beat TLP", eop, m->tx_beat - 1, m->tx_beats);
  if (eop || m->tx_beat >= m->tx_beats) m->tx_busy = 0;
  return end(m);
}

/* receive credits */

static void credit_insert(credit_vec_t *v, credit_t c, int by_hi) {
  int64_t i;
  VEC_PUSH(*v, c);
  for (i = v->n - 1; i > 0; i--) {
    int64_t a = by_hi ? v->at[i - 1].t_hi : v->at[i - 1].t_lo;
    int64_t b = by_hi ? v->at[i].t_hi : v->at[i].t_lo;
    credit_t swap;
    if (a <= b) break;
    swap = v->at[i - 1];
    v->at[i - 1] = v->at[i];
    v->at[i] = swap;
  }
}

static void credit_due(model_t *m, int type, int amount, int64_t lo, int64_t hi) {
  credit_t c;
  if (!amount) return;
  c.t_lo = lo;
  c.t_hi = hi;
  c.amount = amount;
  if (lo <= m->credit_lo_time[type]) {
    m->credit_lo_sum[type] += amount;
  } else {
    credit_insert(&m->credit_lo[type], c, 0);
  }
  if (hi != NEVER) credit_insert(&m->credit_hi[type], c, 1);
}

static void credits_reset(model_t *m) {
  int k;
  for (k = 0; k < RX_NUM; k++) {
    VEC_FREE(m->credit_lo[k]);
    VEC_FREE(m->credit_hi[k]);
    m->credit_lo_next[k] = m->credit_hi_next[k] = 0;
    m->credit_lo_sum[k] = m->credit_hi_sum[k] = 0;
    m->credit_lo_time[k] = -1;
    m->rx_returned[k] = 0;
    m->rx_out[k] = 0;
  }
}

static int64_t credits_allowed(model_t *m, int type, int64_t t) {
  credit_vec_t *v = &m->credit_lo[type];
  while (m->credit_lo_next[type] < v->n && v->at[m->credit_lo_next[type]].t_lo <= t)
    m->credit_lo_sum[type] += v->at[m->credit_lo_next[type]++].amount;
  if (t > m->credit_lo_time[type]) m->credit_lo_time[type] = t;
  return m->credit_lo_sum[type];
}

static void check_credit_deadlines(model_t *m, int64_t t) {
  static const char *names[RX_NUM] = {"PH", "PD", "NPH", "NPD"};
  int k;
  for (k = 0; k < RX_NUM; k++) {
    credit_vec_t *v = &m->credit_hi[k];
    while (m->credit_hi_next[k] < v->n && v->at[m->credit_hi_next[k]].t_hi < t - 1) {
      m->credit_hi_sum[k] += v->at[m->credit_hi_next[k]].amount;
      m->credit_hi_next[k]++;
      if (m->rx_returned[k] < m->credit_hi_sum[k]) {
        fail(m, "%s credits not returned by edge %lld: %lld returned, %lld due at once",
             names[k], (long long)v->at[m->credit_hi_next[k] - 1].t_hi,
             (long long)m->rx_returned[k], (long long)m->credit_hi_sum[k]);
        m->rx_returned[k] = m->credit_hi_sum[k];
      }
    }
  }
}

static int do_rx_credits(model_t *m, int64_t t, int ph, int pd, int nph, int npd) {
  static const char *names[RX_NUM] = {"PH", "PD", "NPH", "NPD"};
  int counts[RX_NUM];
  int k;
  begin(m);
  advance(m, t);
  counts[RX_PH] = ph;
  counts[RX_PD] = pd;
  counts[RX_NPH] = nph;
  counts[RX_NPD] = npd;
  if (m->ever_down && t <= m->credits_ignore_until) return end(m);
  for (k = 0; k < RX_NUM; k++) {
    int64_t allowed;
    if (!counts[k]) continue;
    m->rx_returned[k] += counts[k];
    m->rx_out[k] -= counts[k];
    allowed = credits_allowed(m, k, t);
    if (m->rx_returned[k] > allowed)
      fail(m, "%d %s credits returned at edge %lld: %lld returned in all, %lld returnable",
           counts[k], names[k], (long long)t, (long long)m->rx_returned[k], (long long)allowed);
  }
  return end(m);
}

/* inbound posted order */

static void posted_update(model_t *m) {
  while (m->posted_done_prefix < m->ibw.n && m->ibw.at[m->posted_done_prefix].t_done != NEVER) {
    int64_t before = m->posted_done_prefix ? m->posted_done_max.at[m->posted_done_prefix - 1] : -1;
    VEC_PUSH(m->posted_done_max, max_i64(before, m->ibw.at[m->posted_done_prefix].t_done));
    m->posted_done_prefix++;
  }
}

/* every inbound posted TLP before the first count ones is done before edge t */
static int posted_done_before(model_t *m, int64_t count, int64_t t) {
  posted_update(m);
  if (count == 0) return 1;
  if (count > m->posted_done_prefix) return 0;
  return m->posted_done_max.at[count - 1] < t;
}

static int64_t add_posted(model_t *m, int64_t t, int axi) {
  ib_write_t w;
  memset(&w, 0, sizeof w);
  w.t_arrive = t;
  w.t_done = axi ? NEVER : t;
  w.axi = axi;
  w.session = m->rx_session;
  w.discard_event = -1;
  VEC_PUSH(m->ibw, w);
  return m->ibw.n - 1;
}

/* TLP fields */

typedef struct {
  int fmt;
  int type;
  int tc;
  int ep;
  int ro;
  int ns;
  int dws;
  int has_data;
  int req_id;
  int tag;
  int lbe;
  int fbe;
  uint64_t addr;
  int status;
  int byte_count;
  int cpl_req_id;
  int cpl_tag;
  int lower;
} fields_t;

static fields_t decode(const uint32_t *hdr) {
  fields_t f;
  f.fmt = (int)(hdr[0] >> 29);
  f.type = (int)((hdr[0] >> 24) & 0x1F);
  f.tc = (int)((hdr[0] >> 20) & 7);
  f.ep = (int)((hdr[0] >> 14) & 1);
  f.ro = (int)((hdr[0] >> 13) & 1);
  f.ns = (int)((hdr[0] >> 12) & 1);
  f.dws = length_dws(hdr[0]);
  f.has_data = (f.fmt & 2) != 0;
  f.req_id = (int)(hdr[1] >> 16);
  f.tag = (int)((hdr[1] >> 8) & 0xFF);
  f.lbe = (int)((hdr[1] >> 4) & 0xF);
  f.fbe = (int)(hdr[1] & 0xF);
  f.addr = (f.fmt & 1) ? ((uint64_t)hdr[2] << 32) | (hdr[3] & ~3u) : (uint64_t)(hdr[2] & ~3u);
  f.status = (int)((hdr[1] >> 13) & 7);
  f.byte_count = (int)(hdr[1] & 0xFFF);
  if (!f.byte_count) f.byte_count = 4096;
  f.cpl_req_id = (int)(hdr[2] >> 16);
  f.cpl_tag = (int)((hdr[2] >> 8) & 0xFF);
  f.lower = (int)(hdr[2] & 0x7F);
  return f;
}

enum { K_UNKNOWN, K_MWR, K_MSG, K_MRD, K_NP_OTHER, K_CPL };

static int kind_of(const fields_t *f, int *locked) {
  *locked = 0;
  if (f->fmt & 4) return K_UNKNOWN;
  if ((f->type & 0x18) == 0x10) return (f->fmt & 1) ? K_MSG : K_UNKNOWN;
  switch (f->type) {
    case 0x00:
      return f->has_data ? K_MWR : K_MRD;
    case 0x01:
      return f->has_data ? K_UNKNOWN : K_NP_OTHER;
    case 0x02:
    case 0x04:
    case 0x05:
      return (f->fmt & 1) ? K_UNKNOWN : K_NP_OTHER;
    case 0x0C:
    case 0x0D:
    case 0x0E:
      return f->has_data ? K_NP_OTHER : K_UNKNOWN;
    case 0x0A:
    case 0x0B:
      if (f->fmt & 1) return K_UNKNOWN;
      *locked = f->type == 0x0B;
      return K_CPL;
    default:
      return K_UNKNOWN;
  }
}

static int low_bit(int be) {
  int i;
  for (i = 0; i < 4; i++)
    if (be & (1 << i)) return i;
  return 0;
}

static int high_bit(int be) {
  int i;
  for (i = 3; i >= 0; i--)
    if (be & (1 << i)) return i;
  return 0;
}

static int read_byte_count(const fields_t *f) {
  if (f->dws == 1) return f->fbe ? high_bit(f->fbe) - low_bit(f->fbe) + 1 : 1;
  return f->dws * 4 - low_bit(f->fbe) - (3 - high_bit(f->lbe));
}

/* inbound reads: completions */

static int ib_byte_enabled(const ib_read_t *e, int offset) {
  int dw = offset / 4;
  if (dw == 0) return (e->fbe >> (offset % 4)) & 1;
  if (dw == e->dws - 1) return (e->lbe >> (offset % 4)) & 1;
  return 1;
}

static void ib_add_cpl(model_t *m, ib_read_t *e, int index) {
  if (e->cpl_count >= CPL_MAX) abort();
  e->cpl_tlp[e->cpl_count++] = index;
  if (session_dead(m, e->session) && m->now > m->t_down + 1) {
    m->tlps.at[index].state = TLP_DISCARDED;
  }
}

static int ib_new_cpl(model_t *m, ib_read_t *e, int dws, int status, int byte_count, int lower) {
  int index = new_tlp(m, CLS_CPL, dws, e->session);
  tlp_t *tlp = &m->tlps.at[index];
  completion_hdr(tlp, dws, e->tc, e->ro, e->ns, e->cpl_id, status, byte_count, e->req_id,
                 e->tag, lower);
  tlp->ro = e->ro;
  tlp->p_bound = m->p_bound_by_b;
  tlp->t_ready = m->now;
  tlp->state = TLP_READY;
  return index;
}

/* completion i of a read: offsets from the request's DW-aligned start */
static void ib_plan(ib_read_t *e, int i, int *start, int *stop) {
  int end_offset = e->first_offset + e->byte_count;
  int mps = size_bytes((uint32_t)e->mps), rcb = e->rcb ? 128 : 64;
  int s = i == 0 ? 0 : (int)e->cpl_end[i - 1];
  uint64_t base = e->pcie & ~3ull;
  *start = s;
  if (end_offset - s <= mps) {
    *stop = end_offset;
  } else {
    uint64_t limit = base + (uint64_t)s + (uint64_t)mps;
    *stop = (int)((limit & ~(uint64_t)(rcb - 1)) - base);
  }
}

static void ib_plan_all(ib_read_t *e) {
  int i = 0, start, stop, end_offset = e->first_offset + e->byte_count;
  e->cpl_end = malloc(sizeof(int64_t) * CPL_MAX);
  if (!e->cpl_end) abort();
  do {
    ib_plan(e, i, &start, &stop);
    e->cpl_end[i++] = stop;
  } while (stop < end_offset && i < CPL_MAX);
  e->cpl_planned = i;
}

/* form every completion whose data has all arrived */
static void ib_form(model_t *m, ib_read_t *e, int received) {
  while (e->cpl_count < e->cpl_planned && !e->r_error) {
    int i = e->cpl_count;
    int start = i == 0 ? 0 : (int)e->cpl_end[i - 1];
    int stop = (int)e->cpl_end[i];
    int first = i == 0 ? e->first_offset : start;
    int dws = (stop - start + 3) / 4, index, b;
    tlp_t *tlp;
    if (stop > received) return;
    index = ib_new_cpl(m, e, dws, CPL_SC, e->first_offset + e->byte_count - first,
                       (int)((e->pcie + (uint64_t)first) & 0x7F));
    tlp = &m->tlps.at[index];
    for (b = 0; b < dws * 4; b++) {
      int offset = start + b;
      tlp->data[b] = e->data[offset];
      tlp->enable[b] = offset >= first && offset < e->first_offset + e->byte_count &&
                       ib_byte_enabled(e, offset);
    }
    ib_add_cpl(m, e, index);
  }
}

static void ib_error(model_t *m, ib_read_t *e, int resp) {
  int covered = e->cpl_count == 0 ? e->first_offset : (int)e->cpl_end[e->cpl_count - 1];
  int index = ib_new_cpl(m, e, 0, resp == RESP_DECERR ? CPL_UR : CPL_CA,
                         e->first_offset + e->byte_count - covered,
                         (int)((e->pcie + (uint64_t)covered) & 0x7F));
  e->r_error = 1;
  ib_add_cpl(m, e, index);
  e->cpl_planned = e->cpl_count;
  count_event(m, PTM_AXB_CNT_M_AXI_ERR, PTM_AXB_ERR_M_AXI, m->now);
}

static void ib_cpl_sent(model_t *m, int64_t entry, int64_t t) {
  ib_read_t *e = &m->ibr.at[entry];
  (void)t;
  e->cpl_sent++;
  if (e->cpl_sent == e->cpl_planned) e->finished = 1;
}

static void ib_request(model_t *m, const fields_t *f, const uint32_t *hdr, int kind,
                       const cfg_t *c, const window_t *win, int64_t t) {
  ib_read_t e;
  memset(&e, 0, sizeof e);
  e.kind = kind;
  e.session = m->rx_session;
  e.t_arrive = t;
  memcpy(e.rx_hdr, hdr, sizeof e.rx_hdr);
  e.req_id = f->req_id;
  e.tag = f->tag;
  e.tc = f->tc;
  e.ro = f->ro;
  e.ns = f->ns;
  e.dws = f->dws;
  e.fbe = f->fbe;
  e.lbe = f->lbe;
  e.pcie = f->addr;
  e.posted_before = m->ibw.n;
  e.cpl_id = c->req_id;
  e.mps = (int)c->mps;
  e.rcb = (int)c->rcb;
  e.discard_event = -1;
  e.byte_count = kind == IB_UR_OTHER ? 4 : read_byte_count(f);
  e.first_offset = kind == IB_UR_OTHER ? 0 : low_bit(f->fbe);
  m->now = t;
  if (kind == IB_READ) {
    uint64_t last;
    e.axi_addr = translate(win, f->addr);
    last = e.axi_addr + 4ull * (uint64_t)f->dws - 1;
    e.beats = (int)((last >> 5) - (e.axi_addr >> 5) + 1);
    e.data = calloc((size_t)f->dws * 4, 1);
    if (!e.data) abort();
    ib_plan_all(&e);
    VEC_PUSH(m->ibr, e);
    return;
  }
  e.cpl_planned = 1;
  VEC_PUSH(m->ibr, e);
  {
    ib_read_t *p = &m->ibr.at[m->ibr.n - 1];
    int index;
    if (kind == IB_FLUSH) {
      index = ib_new_cpl(m, p, 1, CPL_SC, 1, (int)(f->addr & 0x7C));
      m->tlps.at[index].enable[0] = m->tlps.at[index].enable[1] = 1;
      m->tlps.at[index].enable[2] = m->tlps.at[index].enable[3] = 1;
    } else {
      int lower = (int)((f->addr + (uint64_t)p->first_offset) & 0x7F);
      index = ib_new_cpl(m, p, 0, CPL_UR, p->byte_count, kind == IB_UR_OTHER ? 0 : lower);
    }
    ib_add_cpl(m, p, index);
  }
}

/* completions for outbound reads */

static void unexpected(model_t *m, const uint32_t *hdr, int64_t t, int state) {
  add_event(m, PTM_AXB_CNT_UNEXPECTED_CPL, PTM_AXB_ERR_UNEXPECTED_CPL, hdr, t, 0, state);
}

static int cpl_length_ok(const mrd_t *q, uint64_t next, int dws) {
  int final_dws = (int)((q->last >> 2) - (next >> 2) + 1);
  if (dws == final_dws) return 1;
  return dws < final_dws && (((next & ~3ull) + 4ull * (uint64_t)dws) % 64) == 0;
}

static void fill_bytes(model_t *m, mrd_t *q, uint64_t from, int dws, const uint8_t *payload,
                       int state, int cpl) {
  rburst_t *r = &m->rbursts.at[q->burst];
  uint64_t base = from & ~3ull, a, stop = min_u64(q->last, base + 4ull * (uint64_t)dws - 1);
  for (a = from; a <= stop; a++) {
    r->state[a - r->first] = (uint8_t)state;
    r->data[a - r->first] = payload[a - base];
    r->cpl[a - r->first] = cpl;
  }
}

/* A tag is outstanding from the edge its MRd is queued, sent or not. The MRds still queued hold
   the head of the free list, in queue order. */
static void claim_queued_tag(model_t *m, int tag, int64_t t_sop) {
  int64_t i;
  int position = 0, k;
  for (i = m->head[CLS_NP]; i < m->queue[CLS_NP].n; i++) {
    tlp_t *tlp = &m->tlps.at[m->queue[CLS_NP].at[i]];
    mrd_t *q;
    if (tlp->state == TLP_SENT || tlp->state == TLP_DISCARDED) continue;
    q = &m->mrds.at[tlp->owner];
    if (q->tag >= 0) continue;
    if (tlp->t_ready >= t_sop || position >= m->free_tags.n) return;
    if (m->free_tags.at[position].tag == tag) {
      for (k = position; k + 1 < m->free_tags.n; k++) m->free_tags.at[k] = m->free_tags.at[k + 1];
      m->free_tags.n--;
      q->tag = tag;
      m->tag_owner[tag] = tlp->owner;
      tlp->hdr[1] = (tlp->hdr[1] & ~0xFF00u) | ((uint32_t)tag << 8);
      tlp->hdr_mask[1] |= 0xFF00u;
      trace(m, "tag %d held by an MRd still queued", tag);
      return;
    }
    position++;
  }
}

static void completion_rx(model_t *m, const fields_t *f, const uint32_t *hdr,
                          const uint8_t *payload, int bad_beats, int locked, const cfg_t *c,
                          int64_t t_sop, int64_t t) {
  mrd_t *q = NULL;
  int tag = f->cpl_tag;
  uint64_t next;
  int remaining, good;
  if ((uint32_t)f->cpl_req_id == c->req_id && tag < TAGS && !locked) {
    if (m->tag_owner[tag] < 0 && !m->quarantine[tag]) claim_queued_tag(m, tag, t_sop);
    if (m->tag_owner[tag] >= 0) q = &m->mrds.at[m->tag_owner[tag]];
    else if (m->quarantine[tag] && m->quarantine_tick[tag] >= t_sop - TICK_SLACK &&
             !(m->tick_exact && m->quarantine_tick[tag] == t_sop)) {
      /* The tick that timed the request out and this completion meet, so either order goes.
         A sop at the timeout's own edge is unexpected. */
      mrd_t *late = &m->mrds.at[m->quarantine_mrd[tag]];
      next = late->timeout_next;
      remaining = (int)(late->last - next + 1);
      good = f->status == CPL_SC && f->has_data && !bad_beats && !f->ep &&
             f->lower == (int)((late->pcie + (next - late->first)) & 0x7F) &&
             f->byte_count == remaining && cpl_length_ok(late, next, f->dws);
      unexpected(m, hdr, t, good ? EV_MAYBE : EV_CERTAIN);
      if (good) {
        cpl_rx_t cp;
        cp.t = t;
        cp.posted_before = m->ibw.n;
        cp.ro = f->ro;
        VEC_PUSH(m->cpls, cp);
        fill_bytes(m, late, next, f->dws, payload, BYTE_EITHER, (int)(m->cpls.n - 1));
        if (f->dws == (int)((late->last >> 2) - (next >> 2) + 1)) {
          m->events.at[late->timeout_event].state = EV_MAYBE;
          late->t_final = t;
          m->quarantine[tag] = 0;
          free_tag(m, tag, t, m->quarantine_tick[tag] + (int64_t)m->cpl_timeout + TICK_SLACK);
        }
      }
      return;
    }
  }
  if (!q) {
    unexpected(m, hdr, t, EV_CERTAIN);
    return;
  }
  if (f->status == CPL_UR || f->status != CPL_SC) {
    int ur = f->status == CPL_UR;
    end_request(m, q, ur ? BYTE_DECERR : BYTE_SLVERR);
    add_event(m, ur ? PTM_AXB_CNT_RX_UR : PTM_AXB_CNT_RX_CA, PTM_AXB_ERR_CPL_STATUS, hdr, t, 0,
              EV_CERTAIN);
    q->t_final = t;
    m->tag_owner[tag] = -1;
    free_tag(m, tag, t, t);
    return;
  }
  next = q->next;
  remaining = (int)(q->last - next + 1);
  if (!f->has_data || bad_beats || f->lower != (int)((q->pcie + (next - q->first)) & 0x7F) ||
      f->byte_count != remaining || !cpl_length_ok(q, next, f->dws)) {
    log_event(m, PTM_AXB_CNT_MALFORMED, PTM_AXB_ERR_MALFORMED, hdr, t);
    trace(m, "completion for tag %d malformed: next 0x%llx remaining %d", tag,
          (unsigned long long)next, remaining);
    return;
  }
  {
    cpl_rx_t cp;
    cp.t = t;
    cp.posted_before = m->ibw.n;
    cp.ro = f->ro;
    VEC_PUSH(m->cpls, cp);
  }
  if (f->ep) log_event(m, PTM_AXB_CNT_POISONED, PTM_AXB_ERR_POISONED, hdr, t);
  fill_bytes(m, q, next, f->dws, payload, f->ep ? BYTE_SLVERR : BYTE_OKAY,
             (int)(m->cpls.n - 1));
  q->next = min_u64(q->last + 1, (next & ~3ull) + 4ull * (uint64_t)f->dws);
  if (q->next > q->last) {
    q->done = 1;
    q->t_final = t;
    m->tag_owner[tag] = -1;
    free_tag(m, tag, t, t);
  }
}

/* whether two register values give a received TLP different outcomes */
static int rx_differs(const cfg_t *a, const cfg_t *b, const fields_t *f, int kind) {
  uint64_t last = f->addr + 4ull * (uint64_t)f->dws - 1;
  int smaller = size_bytes(a->mps < b->mps ? a->mps : b->mps);
  window_t wa, wb;
  if (kind == K_CPL)
    return a->req_id != b->req_id &&
           ((uint32_t)f->cpl_req_id == a->req_id || (uint32_t)f->cpl_req_id == b->req_id);
  if (kind == K_NP_OTHER) return a->req_id != b->req_id;
  if (kind != K_MWR && kind != K_MRD) return 0;
  if ((a->ctrl ^ b->ctrl) & PTM_AXB_CTRL_ENABLE) return 1;
  wa = ib_window(a, f->addr, last);
  wb = ib_window(b, f->addr, last);
  if (!same_window(&wa, &wb)) return 1;
  if (kind == K_MWR) return a->mps != b->mps && f->dws * 4 > smaller;
  if (a->req_id != b->req_id) return 1;
  return (a->mps != b->mps || a->rcb != b->rcb) && f->dws * 4 > smaller;
}

/* one received TLP, at its last beat */

static void rx_tlp(model_t *m, const uint32_t *hdr, const uint32_t *words, int beats,
                   int64_t t_sop, int64_t t) {
  fields_t f = decode(hdr);
  int locked, kind = kind_of(&f, &locked);
  const cfg_t *c, *other;
  int need[RX_NUM] = {0, 0, 0, 0};
  int cls, k, overflow = 0, bad_beats, malformed = 0;
  uint8_t *payload;
  int64_t at_once = t + AT_ONCE;
  int mps, replays;

  if (cfg_choices(m, t_sop, &c, &other) == 2 && rx_differs(c, other, &f, kind)) {
    replay_t call;
    fork_t fork;
    memset(&call, 0, sizeof call);
    memset(&fork, 0, sizeof fork);
    call.kind = REPLAY_RX;
    call.t = t;
    call.t_sop = t_sop;
    memcpy(call.hdr, hdr, sizeof call.hdr);
    call.words = copy_bytes(words, (size_t)beats * DATA_WORDS * sizeof(uint32_t));
    call.beats = beats;
    fork.kind = FORK_RX;
    fork.a = m->ibw.n;
    fork.b = m->ibr.n;
    fork.c = m->rbursts.n;
    fork.t = t;
    replays = m->holder ? ((holder_t *)m->holder)->replays : 0;
    c = choose_cfg(m, c, other, &call, &fork);
    if (!m->holder || ((holder_t *)m->holder)->replays == replays) free(call.words);
  }
  mps = size_bytes(c->mps);

  /* credits and overflow */
  cls = kind == K_CPL ? CLS_CPL : (kind == K_MRD || kind == K_NP_OTHER) ? CLS_NP : CLS_P;
  if (cls == CLS_P) {
    need[RX_PH] = 1;
    need[RX_PD] = f.has_data ? credits_of(f.dws) : 0;
  } else if (cls == CLS_NP) {
    need[RX_NPH] = 1;
    need[RX_NPD] = f.has_data ? credits_of(f.dws) : 0;
  }
  for (k = 0; k < RX_NUM; k++)
    if (need[k] > rx_credit_limit[k] - (m->rx_out[k] + (int)(m->rx_returned[k] -
                                                            m->rx_ret_before_sop[k])))
      overflow = 1;
  m->now = t;
  if (overflow) {
    log_event(m, PTM_AXB_CNT_RX_OVERFLOW, PTM_AXB_ERR_RX_OVERFLOW, hdr, t);
    trace(m, "rx overflow");
    return;
  }
  for (k = 0; k < RX_NUM; k++) m->rx_out[k] += need[k];
  count_event(m, cls == CLS_P ? PTM_AXB_CNT_RX_P : cls == CLS_NP ? PTM_AXB_CNT_RX_NP
                                                                 : PTM_AXB_CNT_RX_CPL,
              -1, t);

  payload = calloc((size_t)(beats > 0 ? beats : 1) * 32 + 4096, 1);
  if (!payload) abort();
  for (k = 0; k < beats * 32; k++) payload[k] = (uint8_t)lane_byte(&words[(k / 32) * 8], k % 32);
  bad_beats = f.has_data ? beats != (f.dws + 7) / 8 : beats != 1;

  /* malformed */
  if (kind == K_UNKNOWN) malformed = 1;
  if (kind != K_UNKNOWN && kind != K_CPL) {
    int memory = f.type == 0 || f.type == 1;
    int enables = memory || f.type == 2 || f.type == 4 || f.type == 5;
    if (bad_beats) malformed = 1;
    if (memory && (f.addr & (PAGE - 1)) + 4ull * (uint64_t)f.dws > PAGE) malformed = 1;
    if (kind == K_MWR && f.dws * 4 > mps) malformed = 1;
    if (enables) {
      if (f.dws == 1 && f.lbe) malformed = 1;
      if (f.dws > 1 && (!f.fbe || !f.lbe)) malformed = 1;
    }
  }
  if (malformed) {
    log_event(m, PTM_AXB_CNT_MALFORMED, PTM_AXB_ERR_MALFORMED, hdr, t);
    for (k = 0; k < RX_NUM; k++) credit_due(m, k, need[k], t + 1, at_once);
    if (cls == CLS_P) add_posted(m, t, 0);
    free(payload);
    return;
  }

  if (kind == K_CPL) {
    completion_rx(m, &f, hdr, payload, bad_beats, locked, c, t_sop, t);
    free(payload);
    return;
  }

  if (kind == K_MWR || kind == K_MSG) {
    window_t win;
    int enabled = (c->ctrl & PTM_AXB_CTRL_ENABLE) != 0;
    if (kind == K_MSG) {
      log_event(m, PTM_AXB_CNT_DROPPED_WR, PTM_AXB_ERR_UNSUPPORTED, hdr, t);
    } else if (f.ep) {
      log_event(m, PTM_AXB_CNT_POISONED, PTM_AXB_ERR_POISONED, hdr, t);
    } else if (win = ib_window(c, f.addr, f.addr + 4ull * (uint64_t)f.dws - 1),
               !enabled || !win.hit) {
      log_event(m, PTM_AXB_CNT_DROPPED_WR, PTM_AXB_ERR_UNSUPPORTED, hdr, t);
    } else if (f.dws == 1 && f.fbe == 0) {
      add_posted(m, t, 0);
      credit_due(m, RX_PH, need[RX_PH], t + 1, NEVER);
      credit_due(m, RX_PD, need[RX_PD], t + 1, NEVER);
      free(payload);
      return;
    } else {
      int64_t index = add_posted(m, t, 1);
      ib_write_t *w = &m->ibw.at[index];
      int j, beats_axi;
      uint64_t last;
      w->axi_addr = translate(&win, f.addr);
      w->window = win.index;
      w->dws = f.dws;
      last = w->axi_addr + 4ull * (uint64_t)f.dws - 1;
      beats_axi = (int)((last >> 5) - (w->axi_addr >> 5) + 1);
      w->beats = beats_axi;
      w->data = calloc((size_t)beats_axi * 32, 1);
      w->strobe = calloc((size_t)beats_axi * 32, 1);
      if (!w->data || !w->strobe) abort();
      for (j = 0; j < f.dws; j++) {
        int be = j == 0 ? f.fbe : j == f.dws - 1 ? f.lbe : 0xF, i;
        uint64_t at = w->axi_addr + 4ull * (uint64_t)j - (w->axi_addr & ~31ull);
        for (i = 0; i < 4; i++) {
          w->data[at + (uint64_t)i] = payload[4 * j + i];
          w->strobe[at + (uint64_t)i] = (uint8_t)((be >> i) & 1);
        }
      }
      trace(m, "inbound MWr %d DW to AXI 0x%llx", f.dws, (unsigned long long)w->axi_addr);
      free(payload);
      return;
    }
    add_posted(m, t, 0);
    for (k = 0; k < RX_NUM; k++) credit_due(m, k, need[k], t + 1, at_once);
    free(payload);
    return;
  }

  /* non-posted requests */
  {
    window_t win;
    int enabled = (c->ctrl & PTM_AXB_CTRL_ENABLE) != 0;
    int ib_kind;
    memset(&win, 0, sizeof win);
    if (kind == K_NP_OTHER) {
      ib_kind = IB_UR_OTHER;
    } else {
      win = ib_window(c, f.addr, f.addr + 4ull * (uint64_t)f.dws - 1);
      if (!enabled || !win.hit) ib_kind = IB_UR_MEM;
      else if (f.dws == 1 && f.fbe == 0) ib_kind = IB_FLUSH;
      else ib_kind = IB_READ;
    }
    if (ib_kind == IB_UR_OTHER || ib_kind == IB_UR_MEM)
      log_event(m, -1, PTM_AXB_ERR_UNSUPPORTED, hdr, t);
    credit_due(m, RX_NPD, need[RX_NPD], t + 1, at_once);
    credit_due(m, RX_NPH, need[RX_NPH], t + 1, NEVER);
    ib_request(m, &f, hdr, ib_kind, c, &win, t);
    trace(m, "inbound request kind %d", ib_kind);
  }
  free(payload);
}

static void do_rx_beat(model_t *m, int64_t t, int sop, int eop, const uint32_t *hdr,
                       const uint32_t *data) {
  int i, k;
  begin(m);
  advance(m, t);
  if (!link_at(m, t)) {
    m->rx_active = 0;
    return;
  }
  if (sop) {
    if (m->rx_active) fail(m, "tl_rx sop at edge %lld inside a TLP (bench)", (long long)t);
    m->rx_active = 1;
    m->rx_beats = 0;
    m->rx_sop_edge = t;
    m->rx_data.n = 0;
    memcpy(m->rx_hdr, hdr, sizeof m->rx_hdr);
    for (k = 0; k < RX_NUM; k++) m->rx_ret_before_sop[k] = m->rx_returned[k];
  }
  if (!m->rx_active) return;
  for (i = 0; i < DATA_WORDS; i++) VEC_PUSH(m->rx_data, data[i]);
  m->rx_beats++;
  if (eop) {
    m->rx_active = 0;
    m->rx_session = m->link_up ? m->session : m->session - 1;
    rx_tlp(m, m->rx_hdr, m->rx_data.at, m->rx_beats, m->rx_sop_edge, t);
    if (!m->link_up && !m->rx_low_due && inbound_work(m, 1, t - AT_ONCE)) m->rx_low_due = t + 2;
  }
}


/* m_axi writes */

static ib_write_t *next_ib_write(model_t *m, int64_t *head, int stage) {
  while (*head < m->ibw.n) {
    ib_write_t *w = &m->ibw.at[*head];
    int done = !w->axi || (w->discarded && !w->maybe_discard) ||
               (stage == 0 && w->aw_done) || (stage == 1 && w->w_beats == w->beats) ||
               (stage == 2 && w->b_done);
    if (!done) return w;
    (*head)++;
  }
  return NULL;
}

static void settle_write_discard(model_t *m, ib_write_t *w) {
  if (!w->maybe_discard) return;
  w->maybe_discard = 0;
  w->discarded = 0;
  w->t_done = NEVER;
  settle_event(m, w->discard_event, 0);
}

static int axi_fields(model_t *m, const char *port, int id, uint64_t addr, int len, int size,
                      int burst, int lock, int cache, int prot, uint64_t want_addr, int want_len) {
  if (id != 0 || addr != want_addr || len != want_len || size != 5 || burst != 1 || lock != 0 ||
      cache != 0 || prot != 2) {
    fail(m, "%s id %d addr 0x%llx len %d size %d burst %d lock %d cache %X prot %d, expected "
            "id 0 addr 0x%llx len %d size 5 burst 1 lock 0 cache 0 prot 2",
         port, id, (unsigned long long)addr, len, size, burst, lock, cache, prot,
         (unsigned long long)want_addr, want_len);
    return 1;
  }
  return 0;
}

static int do_m_aw(model_t *m, int64_t t, int id, uint64_t addr, int len, int size,
                   int burst, int lock, int cache, int prot) {
  ib_write_t *w;
  int64_t i;
  begin(m);
  advance(m, t);
  w = next_ib_write(m, &m->ibw_aw_head, 0);
  if (!w) {
    fail(m, "m_axi AW addr 0x%llx with no inbound write waiting for it",
         (unsigned long long)addr);
    return end(m);
  }
  settle_write_discard(m, w);
  axi_fields(m, "m_axi AW", id, addr, len, size, burst, lock, cache, prot, w->axi_addr,
             w->beats - 1);
  if (m->last_window >= 0 && w->window != m->last_window) {
    for (i = 0; i < m->ibw_aw_head; i++) {
      ib_write_t *e = &m->ibw.at[i];
      if (e->axi && e->aw_done && (!e->b_done || e->t_done >= t)) {
        fail(m, "m_axi AW at edge %lld to window %d while the write at 0x%llx (window %d) has "
                "no B",
             (long long)t, w->window, (unsigned long long)e->axi_addr, e->window);
        break;
      }
    }
  }
  m->last_window = w->window;
  w->aw_done = 1;
  w->t_aw = t;
  return end(m);
}

static int do_m_w(model_t *m, int64_t t, const uint32_t *data, uint32_t strb, int last) {
  ib_write_t *w;
  int lane, k;
  uint32_t want_strb = 0;
  begin(m);
  advance(m, t);
  w = next_ib_write(m, &m->ibw_w_head, 1);
  if (!w) {
    fail(m, "m_axi W beat with no inbound write waiting for it");
    return end(m);
  }
  settle_write_discard(m, w);
  k = w->w_beats;
  for (lane = 0; lane < LINE; lane++)
    if (w->strobe[k * LINE + lane]) want_strb |= 1u << lane;
  if (strb != want_strb)
    fail(m, "m_axi W beat %d of the write to 0x%llx: wstrb %08X, expected %08X", k,
         (unsigned long long)w->axi_addr, strb, want_strb);
  for (lane = 0; lane < LINE; lane++) {
    int seen = lane_byte(data, lane), want = w->data[k * LINE + lane];
    if (w->strobe[k * LINE + lane] && seen != want) {
      fail(m, "m_axi W beat %d of the write to 0x%llx: lane %d is 0x%02X, expected 0x%02X", k,
           (unsigned long long)w->axi_addr, lane, seen, want);
      break;
    }
  }
  if (last != (k == w->beats - 1))
    fail(m, "m_axi W beat %d of %d: wlast %d", k, w->beats, last);
  w->w_beats++;
  if (w->w_beats == w->beats) {
    int pd = credits_of(w->dws);
    w->t_last_w = t;
    if (!session_dead(m, w->session)) {
      credit_due(m, RX_PH, 1, t + 1, NEVER);
      credit_due(m, RX_PD, pd, t + 1, NEVER);
    }
  }
  return end(m);
}

static void do_m_b(model_t *m, int64_t t, int resp) {
  ib_write_t *w;
  begin(m);
  advance(m, t);
  w = next_ib_write(m, &m->ibw_b_head, 2);
  if (!w || !w->aw_done) {
    fail(m, "m_axi B %s with no inbound write waiting for it (bench)", resp_name(resp));
    return;
  }
  w->b_done = 1;
  w->t_done = t;
  if (resp == RESP_SLVERR || resp == RESP_DECERR)
    count_event(m, PTM_AXB_CNT_M_AXI_ERR, PTM_AXB_ERR_M_AXI, t);
}

/* m_axi reads */

static ib_read_t *next_ib_read(model_t *m, int64_t *head, int stage) {
  while (*head < m->ibr.n) {
    ib_read_t *e = &m->ibr.at[*head];
    int dropped = e->discarded && !e->maybe_discard && !e->ar_done;
    int done = e->kind != IB_READ || dropped || (stage == 0 && e->ar_done) ||
               (stage == 1 && e->r_beats == e->beats);
    if (!done) return e;
    (*head)++;
  }
  return NULL;
}

/* an inbound read started on AXI before a link down finishes there, and its completions are
   discarded */
static void lose_completions(model_t *m, ib_read_t *e, int64_t d) {
  int j, lost = 0;
  for (j = e->cpl_sent; j < e->cpl_planned; j++) {
    add_event(m, PTM_AXB_CNT_TX_DISCARD, PTM_AXB_ERR_LINK_DOWN, NULL, d + 1, 0,
              j < e->cpl_count ? EV_CERTAIN : EV_MAYBE);
    lost = 1;
  }
  for (j = e->cpl_sent; j < e->cpl_count; j++) m->tlps.at[e->cpl_tlp[j]].state = TLP_DISCARDED;
  if (lost) count_event(m, PTM_AXB_CNT_CPL_DISCARD, -1, d);
  e->discarded = 1;
}

static int do_m_ar(model_t *m, int64_t t, int id, uint64_t addr, int len, int size,
                   int burst, int lock, int cache, int prot) {
  ib_read_t *e;
  begin(m);
  advance(m, t);
  e = next_ib_read(m, &m->ibr_ar_head, 0);
  if (!e) {
    fail(m, "m_axi AR addr 0x%llx with no inbound read waiting for it",
         (unsigned long long)addr);
    return end(m);
  }
  if (e->maybe_discard) {
    /* its AR was up when the link went down */
    e->maybe_discard = 0;
    settle_event(m, e->discard_event, 0);
    lose_completions(m, e, m->t_down);
  }
  axi_fields(m, "m_axi AR", id, addr, len, size, burst, lock, cache, prot, e->axi_addr,
             e->beats - 1);
  if (!posted_done_before(m, e->posted_before, t) && !session_dead(m, e->session))
    fail(m, "m_axi AR to 0x%llx at edge %lld before the B of every earlier inbound posted "
            "write",
         (unsigned long long)addr, (long long)t);
  e->ar_done = 1;
  e->t_ar = t;
  return end(m);
}

static void do_m_r(model_t *m, int64_t t, const uint32_t *data, int resp, int last) {
  ib_read_t *e;
  int lane, k;
  begin(m);
  advance(m, t);
  e = next_ib_read(m, &m->ibr_r_head, 1);
  if (!e || !e->ar_done) {
    fail(m, "m_axi R beat with no inbound read waiting for it (bench)");
    return;
  }
  k = e->r_beats++;
  if (last != (e->r_beats == e->beats))
    fail(m, "m_axi R beat %d of %d: rlast %d (bench)", k, e->beats, last);
  if (e->r_error) return;
  if (resp == RESP_SLVERR || resp == RESP_DECERR) {
    ib_error(m, e, resp);
    return;
  }
  for (lane = 0; lane < LINE; lane++) {
    uint64_t a = ((e->axi_addr >> 5) + (uint64_t)k) * 32 + (uint64_t)lane;
    if (a < e->axi_addr || a >= e->axi_addr + 4ull * (uint64_t)e->dws) continue;
    e->data[a - e->axi_addr] = (uint8_t)lane_byte(data, lane);
  }
  ib_form(m, e, (int)min_u64((uint64_t)e->dws * 4,
                             ((e->axi_addr >> 5) + (uint64_t)k + 1) * 32 - e->axi_addr));
}

/* link */

static void settle_read_refusal(model_t *m, rburst_t *r, int refused) {
  int i;
  if (!r->maybe_refused) return;
  r->maybe_refused = 0;
  settle_event(m, r->refused_event, refused);
  if (!refused) return;
  for (i = 0; i < r->mrd_count; i++) {
    mrd_t *q = &m->mrds.at[r->mrd_first + i];
    m->tlps.at[q->tlp].state = TLP_DISCARDED;
    q->done = 1;
  }
  read_resp_all(r, RESP_SLVERR);
}

/* the bytes of beat k of an outbound read burst */
static void beat_bytes(const rburst_t *r, int k, uint64_t *start, uint64_t *stop) {
  uint64_t bytes = 1ull << r->size, aligned = r->addr & ~(bytes - 1);
  *start = k == 0 ? r->addr : aligned + (uint64_t)k * bytes;
  *stop = aligned + (uint64_t)(k + 1) * bytes - 1;
}

/* At a link down every byte not yet on R of a request still outstanding ends with SLVERR.
   Up to three beats already in R's output stage keep their response, and a request whose
   final completion had arrived keeps its data. A completion within two edges of D may or may
   not have counted. */
static void end_outbound_reads(model_t *m, int64_t d) {
  int64_t i;
  int stage = 3, stage_open = 1;
  for (i = m->r_head; i < m->rbursts.n; i++) {
    rburst_t *r = &m->rbursts.at[i];
    int k, j;
    uint64_t a, start, stop;
    if (!session_dead(m, r->session) || r->resp != RESP_OKAY) continue;

    /* beats that may sit in the output stage, with every byte arrived and released */
    for (k = r->beats_done; k <= r->len && stage_open && stage > 0; k++) {
      beat_bytes(r, k, &start, &stop);
      for (a = start; a <= stop && stage_open; a++) {
        int c = r->cpl[a - r->first];
        uint8_t state = r->state[a - r->first];
        if (state == BYTE_PENDING) stage_open = 0;
        if ((state == BYTE_OKAY || state == BYTE_EITHER) && c >= 0 && !m->cpls.at[c].ro &&
            !posted_done_before(m, m->cpls.at[c].posted_before, d + 1))
          stage_open = 0;
      }
      if (!stage_open) break;
      stage--;
      for (a = start; a <= stop; a++)
        if (r->state[a - r->first] == BYTE_OKAY) r->state[a - r->first] = BYTE_STAGE;
    }

    for (j = 0; j < r->mrd_count; j++) {
      mrd_t *q = &m->mrds.at[r->mrd_first + j];
      int race = q->done && q->t_final >= d - TICK_SLACK;
      if (q->done && !race) continue;
      for (a = q->first; a <= q->last; a++) {
        uint8_t *state = &r->state[a - r->first];
        if (*state == BYTE_PENDING) *state = BYTE_SLVERR;
        else if (*state == BYTE_OKAY || *state == BYTE_EITHER)
          *state = race ? BYTE_EITHER : BYTE_SLVERR;
      }
      q->next = q->last + 1;
      q->done = 1;
    }
    for (a = r->first; a <= r->last; a++)
      if (r->state[a - r->first] == BYTE_STAGE) r->state[a - r->first] = BYTE_EITHER;
  }
}

/* Outstanding and quarantined tags return to the free list at a link down. An MRd takes its tag
   as it is queued, after its burst has reserved completion buffer lines, so an MRd still waiting
   here may or may not hold one. The tags at the head of the free list that such MRds may hold
   therefore have no fixed place against the returned ones. An entry loosened at an earlier link
   down may or may not have moved then, so it stays loose and the count skips it. */
static void return_tags(model_t *m, int64_t d) {
  int tag, queued = 0;
  int64_t i;
  for (i = m->head[CLS_NP]; i < m->queue[CLS_NP].n; i++) {
    tlp_t *tlp = &m->tlps.at[m->queue[CLS_NP].at[i]];
    if (tlp->state != TLP_SENT && m->mrds.at[tlp->owner].tag < 0 &&
        session_dead(m, tlp->session))
      queued++;
  }
  if (m->trace) {
    for (i = 0; i < m->free_tags.n; i++)
      trace(m, "free list %lld: tag %d [%lld, %lld]%s", (long long)i, m->free_tags.at[i].tag,
            (long long)m->free_tags.at[i].t_lo, (long long)m->free_tags.at[i].t_hi,
            m->free_tags.at[i].loose ? " loose" : "");
    trace(m, "%d MRds queued", queued);
  }
  for (i = 0; i < m->free_tags.n; i++) {
    free_tag_t *f = &m->free_tags.at[i];
    if (!f->loose && queued > 0) {
      f->loose = 1;
      queued--;
    }
    if (f->loose) f->t_hi = d + LINK_SLACK;
  }
  for (tag = 0; tag < TAGS; tag++) {
    if (m->tag_owner[tag] >= 0 || m->quarantine[tag]) free_tag(m, tag, d, d + LINK_SLACK);
    m->tag_owner[tag] = -1;
  }
}

static void purge_dead(model_t *m) {
  int64_t i;
  int c, head_write = 1, head_read = 1;
  int64_t d = m->t_down;
  if (!m->purge_pending) return;
  m->purge_pending = 0;
  trace(m, "link down at %lld: discarding", (long long)d);

  /* outbound TLPs not started by D + 1 */
  for (c = 0; c < CLS_NUM; c++)
    for (i = m->head[c]; i < m->queue[c].n; i++) {
      tlp_t *tlp = &m->tlps.at[m->queue[c].at[i]];
      if (session_dead(m, tlp->session)) discard_tlp(m, m->queue[c].at[i], d + 1, tlp->maybe);
    }
  next_queued(m, CLS_P);

  end_outbound_reads(m, d);
  return_tags(m, d);

  /* inbound requests not started on AXI */
  for (i = m->ibw_aw_head; i < m->ibw.n; i++) {
    ib_write_t *w = &m->ibw.at[i];
    if (!w->axi || w->aw_done || w->discarded || !session_dead(m, w->session)) continue;
    w->discarded = 1;
    w->maybe_discard = head_write;
    w->discard_event = add_event(m, PTM_AXB_CNT_RX_DISCARD, PTM_AXB_ERR_LINK_DOWN, NULL, d, 0,
                                 head_write ? EV_MAYBE : EV_CERTAIN);
    head_write = 0;
  }
  for (i = 0; i < m->ibw.n; i++)
    if (session_dead(m, m->ibw.at[i].session) && m->ibw.at[i].t_done == NEVER)
      m->ibw.at[i].t_done = d;
  for (i = m->ibr_cpl_head; i < m->ibr.n; i++) {
    ib_read_t *e = &m->ibr.at[i];
    if (!session_dead(m, e->session) || e->finished || e->discarded) continue;
    if (e->kind == IB_READ && !e->ar_done) {
      e->discarded = 1;
      e->maybe_discard = head_read;
      e->discard_event = add_event(m, PTM_AXB_CNT_RX_DISCARD, PTM_AXB_ERR_LINK_DOWN, NULL, d,
                                   0, head_read ? EV_MAYBE : EV_CERTAIN);
      head_read = 0;
      continue;
    }
    if (e->kind != IB_READ) {
      /* a UR or flush request discarded, or its completion */
      add_event(m, PTM_AXB_CNT_RX_DISCARD, PTM_AXB_ERR_LINK_DOWN, NULL, d, 0, EV_MAYBE);
      add_event(m, PTM_AXB_CNT_TX_DISCARD, PTM_AXB_ERR_LINK_DOWN, NULL, d, 0, EV_MAYBE);
      add_event(m, PTM_AXB_CNT_CPL_DISCARD, -1, NULL, d, 0, EV_MAYBE);
      e->discarded = 1;
      continue;
    }
    lose_completions(m, e, d);
  }
  credits_reset(m);
}

static void do_link(model_t *m, int64_t t, int up) {
  int k;
  begin(m);
  advance(m, t);
  if (up == m->link_up) return;
  if (!up) {
    m->link_up = 0;
    m->t_down = t;
    m->session++;
    m->ever_down = 1;
    m->purge_pending = 1;
    m->credits_ignore_until = t + 1;
    m->rx_low_due = inbound_work(m, 1, t - AT_ONCE) ? t + 2 : 0;
    trace(m, "link down");
    return;
  }
  if (m->purge_pending) {
    m->now = m->t_down + 2;
    purge_dead(m);
    m->now = t;
  }
  if (m->ever_down) settle_discards(m);
  m->rx_active = 0;
  m->link_up = 1;
  m->ever_up = 1;
  m->t_up = t;
  for (k = 0; k < FC_NUM; k++) m->fc_consumed[k] = 0;
  credits_reset(m);
  trace(m, "link up");
}

/* reset and handle */

static void free_all(model_t *m) {
  int64_t i;
  int k;
  for (i = 0; i < m->tlps.n; i++) {
    free(m->tlps.at[i].data);
    free(m->tlps.at[i].enable);
  }
  for (i = 0; i < m->rbursts.n; i++) {
    free(m->rbursts.at[i].data);
    free(m->rbursts.at[i].state);
    free(m->rbursts.at[i].cpl);
  }
  for (i = 0; i < m->ibw.n; i++) {
    free(m->ibw.at[i].data);
    free(m->ibw.at[i].strobe);
  }
  for (i = 0; i < m->ibr.n; i++) {
    free(m->ibr.at[i].data);
    free(m->ibr.at[i].cpl_end);
  }
  VEC_FREE(m->cfgs);
  VEC_FREE(m->events);
  VEC_FREE(m->tlps);
  for (k = 0; k < CLS_NUM; k++) VEC_FREE(m->queue[k]);
  VEC_FREE(m->wbursts);
  VEC_FREE(m->wbeat_data);
  VEC_FREE(m->wbeat_strb);
  VEC_FREE(m->wbeat_t);
  VEC_FREE(m->rbursts);
  VEC_FREE(m->mrds);
  VEC_FREE(m->free_tags);
  VEC_FREE(m->cpls);
  VEC_FREE(m->ibw);
  VEC_FREE(m->posted_done_max);
  VEC_FREE(m->ibr);
  VEC_FREE(m->rx_data);
  for (k = 0; k < RX_NUM; k++) {
    VEC_FREE(m->credit_lo[k]);
    VEC_FREE(m->credit_hi[k]);
  }
}

static void do_reset(model_t *m, int64_t t) {
  int trace_on = m->trace, id_mask = m->id_mask, k;
  struct holder *holder = m->holder;
  cfg_version_t v;
  begin(m);
  free_all(m);
  memset(m, 0, sizeof *m);
  m->trace = trace_on;
  m->id_mask = id_mask;
  m->holder = holder;
  m->choice = -1;
  m->now = t;
  m->t_reset = t;
  memset(&v, 0, sizeof v);
  v.t = -1;
  v.cfg.mrrs = PTM_AXB_SIZE_512;
  VEC_PUSH(m->cfgs, v);
  m->cpl_timeout = PTM_AXB_CPL_TIMEOUT_RESET;
  m->next_tick = t + m->cpl_timeout;
  for (k = 0; k < ERRORS; k++) m->err_clear[k] = m->err_clear_before[k] = -1;
  for (k = 0; k < COUNTERS; k++) m->cnt_clear[k] = -1;
  m->log_clear = -1;
  m->t_down = t;
  m->last_window = -1;
  for (k = 0; k < TAGS; k++) {
    m->tag_owner[k] = -1;
    free_tag(m, k, t, t);
  }
  credits_reset(m);
  m->rx_empty = 0;
  m->t_rx_empty = t;
  trace(m, "reset");
}

/* copies */

#define VEC_CLONE(dst, src)                                                   \
  do {                                                                        \
    (dst).n = (src).n;                                                        \
    (dst).cap = (src).n;                                                      \
    (dst).at = NULL;                                                          \
    if ((src).n) {                                                            \
      (dst).at = malloc((size_t)(src).n * sizeof(*(src).at));                 \
      if (!(dst).at) abort();                                                 \
      memcpy((dst).at, (src).at, (size_t)(src).n * sizeof(*(src).at));       \
    }                                                                         \
  } while (0)

static model_t *clone_model(const model_t *src) {
  model_t *m = malloc(sizeof *m);
  int64_t i;
  int k;
  if (!m) abort();
  memcpy(m, src, sizeof *m);
  VEC_CLONE(m->cfgs, src->cfgs);
  VEC_CLONE(m->events, src->events);
  VEC_CLONE(m->tlps, src->tlps);
  for (i = 0; i < m->tlps.n; i++) {
    tlp_t *tlp = &m->tlps.at[i];
    tlp->data = copy_bytes(tlp->data, (size_t)tlp->dws * 4);
    tlp->enable = copy_bytes(tlp->enable, (size_t)tlp->dws * 4);
  }
  for (k = 0; k < CLS_NUM; k++) VEC_CLONE(m->queue[k], src->queue[k]);
  VEC_CLONE(m->wbursts, src->wbursts);
  VEC_CLONE(m->wbeat_data, src->wbeat_data);
  VEC_CLONE(m->wbeat_strb, src->wbeat_strb);
  VEC_CLONE(m->wbeat_t, src->wbeat_t);
  VEC_CLONE(m->rbursts, src->rbursts);
  for (i = 0; i < m->rbursts.n; i++) {
    rburst_t *r = &m->rbursts.at[i];
    size_t n = (size_t)(r->last - r->first + 1);
    r->data = copy_bytes(r->data, n);
    r->state = copy_bytes(r->state, n);
    r->cpl = copy_bytes(r->cpl, n * sizeof(int32_t));
  }
  VEC_CLONE(m->mrds, src->mrds);
  VEC_CLONE(m->free_tags, src->free_tags);
  VEC_CLONE(m->cpls, src->cpls);
  VEC_CLONE(m->ibw, src->ibw);
  for (i = 0; i < m->ibw.n; i++) {
    ib_write_t *w = &m->ibw.at[i];
    w->data = copy_bytes(w->data, (size_t)w->beats * LINE);
    w->strobe = copy_bytes(w->strobe, (size_t)w->beats * LINE);
  }
  VEC_CLONE(m->posted_done_max, src->posted_done_max);
  VEC_CLONE(m->ibr, src->ibr);
  for (i = 0; i < m->ibr.n; i++) {
    ib_read_t *e = &m->ibr.at[i];
    e->data = copy_bytes(e->data, (size_t)e->dws * 4);
    e->cpl_end = copy_bytes(e->cpl_end, sizeof(int64_t) * CPL_MAX);
  }
  VEC_CLONE(m->rx_data, src->rx_data);
  for (k = 0; k < RX_NUM; k++) {
    VEC_CLONE(m->credit_lo[k], src->credit_lo[k]);
    VEC_CLONE(m->credit_hi[k], src->credit_hi[k]);
  }
  return m;
}

static void free_model(model_t *m) {
  free_all(m);
  free(m);
}

/* levels, pending work and the end of a test */

/* Inbound work in flight that arrived by edge seen. With axi_only, only what keeps a buffer or
   AXI busy for sure counts, since a completion formed and waiting for the link may or may not
   count as a full buffer. */
static int inbound_work(model_t *m, int axi_only, int64_t seen) {
  int64_t i;
  for (i = m->ibw_b_head; i < m->ibw.n; i++) {
    const ib_write_t *w = &m->ibw.at[i];
    if (w->t_arrive > seen) break;
    if (w->axi && !w->b_done && !(w->discarded && !w->maybe_discard)) return 1;
  }
  for (i = m->ibr_cpl_head < m->ibr_r_head ? m->ibr_cpl_head : m->ibr_r_head; i < m->ibr.n; i++) {
    const ib_read_t *e = &m->ibr.at[i];
    int axi_busy = e->kind == IB_READ && e->ar_done && e->r_beats < e->beats;
    if (e->t_arrive > seen) break;
    if (axi_busy) return 1;
    if (e->discarded && !e->maybe_discard) continue;
    if (e->kind == IB_READ && !e->ar_done) return 1;
    if (!axi_only && !e->finished) return 1;
  }
  return 0;
}

static int inbound_pending(model_t *m) { return inbound_work(m, 0, NEVER); }

/* A head request might still start on AXI after the link went down. Once the buffers report
   empty or the link is up again without it, it was discarded. */
static void settle_discards(model_t *m) {
  int64_t i;
  for (i = 0; i < m->ibw.n; i++)
    if (m->ibw.at[i].maybe_discard) {
      m->ibw.at[i].maybe_discard = 0;
      settle_event(m, m->ibw.at[i].discard_event, 1);
    }
  for (i = 0; i < m->ibr.n; i++)
    if (m->ibr.at[i].maybe_discard) {
      m->ibr.at[i].maybe_discard = 0;
      settle_event(m, m->ibr.at[i].discard_event, 1);
    }
}

static int64_t credits_owed(model_t *m, int k) {
  int64_t total = m->credit_lo_sum[k], i;
  for (i = m->credit_lo_next[k]; i < m->credit_lo[k].n; i++) total += m->credit_lo[k].at[i].amount;
  return total - m->rx_returned[k];
}

static int pending_count(model_t *m, int report) {
  int64_t i;
  int count = 0, c, k;
  for (c = 0; c < CLS_P + 2; c++) {
    int index = next_queued(m, c);
    for (i = m->head[c]; i < m->queue[c].n; i++) {
      tlp_t *tlp = &m->tlps.at[m->queue[c].at[i]];
      if (tlp->state == TLP_SENT || tlp->state == TLP_DISCARDED) continue;
      if (report && count < 8) {
        char text[64];
        describe_hdr(text, sizeof text, tlp->hdr);
        fail(m, "expected %s never sent: %s", c == CLS_P ? "MWr" : "MRd", text);
      }
      count++;
    }
    (void)index;
  }
  if (m->builder.open) {
    if (report) fail(m, "an outbound write burst is still open (W beats missing)");
    count++;
  }
  for (i = m->ibr_cpl_head; i < m->ibr.n; i++) {
    ib_read_t *e = &m->ibr.at[i];
    if (!ib_remaining(e)) continue;
    if (report && count < 8)
      fail(m, "inbound request %lld (requester 0x%04X tag %d) still owes %d completions",
           (long long)i, e->req_id, e->tag, e->cpl_planned - e->cpl_sent);
    count++;
  }
  for (i = m->b_head; i < m->wbursts.n; i++) {
    if (report && count < 8)
      fail(m, "s_axi B for the burst at 0x%llx never came",
           (unsigned long long)m->wbursts.at[i].addr);
    count++;
  }
  for (i = m->r_head; i < m->rbursts.n; i++) {
    if (report && count < 8)
      fail(m, "s_axi R beats of the burst at 0x%llx never came (%d of %d)",
           (unsigned long long)m->rbursts.at[i].addr, m->rbursts.at[i].beats_done,
           m->rbursts.at[i].len + 1);
    count++;
  }
  for (i = m->ibw_aw_head < m->ibw_w_head ? m->ibw_aw_head : m->ibw_w_head; i < m->ibw.n; i++) {
    ib_write_t *w = &m->ibw.at[i];
    if (!w->axi || w->discarded) continue;
    if (!w->aw_done || w->w_beats < w->beats) {
      if (report && count < 8)
        fail(m, "m_axi write to 0x%llx never %s", (unsigned long long)w->axi_addr,
             w->aw_done ? "finished its W beats" : "issued");
      count++;
    }
  }
  for (i = m->ibr_ar_head; i < m->ibr.n; i++) {
    ib_read_t *e = &m->ibr.at[i];
    if (e->kind != IB_READ || e->discarded || e->ar_done) continue;
    if (report && count < 8)
      fail(m, "m_axi read of 0x%llx never issued", (unsigned long long)e->axi_addr);
    count++;
  }
  for (k = 0; k < RX_NUM; k++) {
    int64_t owed = credits_owed(m, k);
    if (owed > 0) {
      if (report) fail(m, "%lld receive credits of type %d never returned", (long long)owed, k);
      count++;
    }
  }
  return count;
}

static int do_finish(model_t *m, int64_t t) {
  begin(m);
  advance(m, t);
  settle_discards(m);
  pending_count(m, 1);
  if (!inbound_pending(m) && !m->rx_empty)
    fail(m, "tl_rx_buffers_empty low at the end with every inbound request done");
  return end(m);
}

static int do_rx_empty(model_t *m, int64_t t, int empty) {
  begin(m);
  advance(m, t);
  if (empty && m->ever_down && t > m->t_down + 1) settle_discards(m);
  /* a TLP that has just arrived may not have reached its buffer yet */
  if (empty && inbound_work(m, 1, t - AT_ONCE))
    fail(m, "tl_rx_buffers_empty rose at edge %lld with inbound requests in flight",
         (long long)t);
  m->rx_empty = empty;
  m->t_rx_empty = t;
  return end(m);
}

static int do_irq(model_t *m, int64_t t, int irq) {
  uint32_t sure, maybe, enable_sure = m->irq_en, enable_maybe = m->irq_en;
  int64_t clears[ERRORS];
  int k;
  begin(m);
  advance(m, t);
  if (t - m->t_irq_en <= EVENT_SLACK) {
    enable_sure &= m->irq_en_before;
    enable_maybe |= m->irq_en_before;
  }
  /* irq at t follows ERR_STATUS as it stood after edge t - 2 */
  for (k = 0; k < ERRORS; k++)
    clears[k] = m->err_clear[k] >= t - 1 ? m->err_clear_before[k] : m->err_clear[k];
  err_range(m, t - 1, clears, &sure, &maybe);
  if (irq && !(maybe & enable_maybe))
    fail(m, "irq high at edge %lld with no enabled error set", (long long)t);
  if (!irq && (sure & enable_sure))
    fail(m, "irq low at edge %lld with ERR_STATUS 0x%03X and IRQ_EN 0x%03X", (long long)t, sure,
         enable_sure);
  m->irq_seen = irq;
  return end(m);
}

/* register reads */

static uint32_t window_reg(const cfg_t *c, int addr) {
  int n = (addr & 0x7F) / 0x20, k = (addr & 0x1F) / 4;
  return addr < 0x180 ? c->ow[n][k] : c->iw[n][k];
}

static int changed_near(int64_t change, int64_t t) { return change >= t - 2 - EVENT_SLACK; }

static int do_apb_read(model_t *m, int64_t t, int addr, uint32_t prdata, int pslverr) {
  const cfg_t *c;
  int want_err = !in_map(addr);
  uint32_t want = 0, care = 0xFFFFFFFFu;
  begin(m);
  advance(m, t);
  c = cfg_now(m);
  if (pslverr != want_err)
    fail(m, "APB read 0x%03X: pslverr %d, expected %d", addr, pslverr, want_err);
  if (want_err) {
    if (prdata) fail(m, "APB read 0x%03X outside the map returned 0x%08X", addr, prdata);
    return end(m);
  }
  if (addr == PTM_AXB_ID) {
    want = PTM_AXB_ID_VALUE;
  } else if (addr == PTM_AXB_CTRL) {
    want = c->ctrl;
  } else if (addr == PTM_AXB_STATUS) {
    int quarantined = 0, tag;
    int64_t previous = m->next_tick - (int64_t)m->cpl_timeout;
    want = (uint32_t)(m->link_up ? 1 : 0) | (uint32_t)(m->rx_empty ? 2 : 0);
    care = 0xFFFFFFFFu;
    if (changed_near(m->link_up ? m->t_up : m->t_down, t)) care &= ~1u;
    if (changed_near(m->t_rx_empty, t)) care &= ~2u;
    for (tag = 0; tag < TAGS; tag++) quarantined += m->quarantine[tag];
    want |= (uint32_t)quarantined << 16;
    if (m->r_head < m->rbursts.n || next_queued(m, CLS_NP) >= 0) care &= ~0x3F3F00u;
    if (m->cpl_timeout && (t - previous <= 8 || m->next_tick - t <= 8)) care &= ~0x3F0000u;
  } else if (addr == PTM_AXB_IRQ_EN) {
    want = m->irq_en;
  } else if (addr == PTM_AXB_ERR_STATUS) {
    uint32_t sure, maybe;
    err_range(m, t, m->err_clear, &sure, &maybe);
    if ((prdata & sure) != sure || (prdata & ~maybe) != 0)
      fail(m, "ERR_STATUS 0x%03X, expected bits 0x%03X set and none outside 0x%03X", prdata,
           sure, maybe);
    return end(m);
  } else if (addr >= (int)PTM_AXB_ERR_LOG && addr < (int)PTM_AXB_LEVELS0) {
    int k = addr == PTM_AXB_ERR_LOG ? 0 : 1 + (addr - PTM_AXB_ERR_LOG_HDR(0)) / 4;
    if (!log_accepts(m, t, k, prdata))
      fail(m, "%s 0x%08X, expected 0x%08X", k ? "ERR_LOG_HDR" : "ERR_LOG", prdata,
           do_err_log(m, k));
    return end(m);
  } else if (addr == PTM_AXB_LEVELS0 || addr == PTM_AXB_LEVELS1) {
    want = 0;
    if (pending_count(m, 0)) care = 0;
  } else if (addr == PTM_AXB_REQ_ID) {
    want = c->req_id;
  } else if (addr == PTM_AXB_MPS) {
    want = c->mps;
  } else if (addr == PTM_AXB_MRRS) {
    want = c->mrrs;
  } else if (addr == PTM_AXB_RCB) {
    want = c->rcb;
  } else if (addr == PTM_AXB_CPL_TIMEOUT) {
    want = m->cpl_timeout;
  } else if (addr >= 0x100 && addr < 0x200) {
    want = window_reg(c, addr);
  } else {
    uint64_t lo, hi;
    int n = (addr - 0x200) / 4;
    counter_range(m, n, t, &lo, &hi);
    if (prdata < lo || prdata > hi)
      fail(m, "counter %d reads %u, expected %llu to %llu", n, prdata, (unsigned long long)lo,
           (unsigned long long)hi);
    return end(m);
  }
  if ((prdata & care) != (want & care))
    fail(m, "APB read 0x%03X: 0x%08X, expected 0x%08X (mask 0x%08X)", addr, prdata, want, care);
  return end(m);
}

/* the handle: every call runs on each live copy */

static void run_replays(holder_t *h) {
  while (h->replays > 0) {
    replay_t r = h->replay[--h->replays];
    model_t *m = r.m;
    m->choice = 1;
    if (r.kind == REPLAY_AW) {
      do_s_aw(m, r.t, r.id, r.addr, r.len, r.size, r.burst, r.lock);
    } else if (r.kind == REPLAY_AR) {
      do_s_ar(m, r.t, r.id, r.addr, r.len, r.size, r.burst, r.lock);
    } else {
      rx_tlp(m, r.hdr, r.words, r.beats, r.t_sop, r.t);
      free(r.words);
    }
    m->choice = -1;
    h->copy[h->copies++] = m;
  }
}

/* whether the request behind a copy has run its course in this copy */
static int fork_done(model_t *m, const fork_t *f) {
  if (f->kind == FORK_W) {
    const wburst_t *w;
    int64_t cursor = 0;
    int i;
    if (f->a >= m->wbursts.n) return 1;
    w = &m->wbursts.at[f->a];
    if (!w->b_done || m->w_head <= f->a) return 0;
    for (i = 0; i < w->tlp_count; i++) {
      const tlp_t *tlp = burst_tlp(m, w, &cursor);
      if (tlp && tlp->state != TLP_SENT && tlp->state != TLP_DISCARDED) return 0;
    }
    return 1;
  }
  if (f->kind == FORK_R) return m->r_head > f->a;
  if (f->a < m->ibw.n && m->ibw.at[f->a].t_arrive == f->t) {
    const ib_write_t *w = &m->ibw.at[f->a];
    if (w->axi && !w->b_done && !(w->discarded && !w->maybe_discard)) return 0;
  }
  if (f->b < m->ibr.n && m->ibr.at[f->b].t_arrive == f->t) {
    const ib_read_t *e = &m->ibr.at[f->b];
    if (!e->finished && !e->discarded) return 0;
  }
  return m->r_head >= f->c;
}

static void keep_copy(holder_t *h, int keep) {
  int i;
  model_t *kept = h->copy[keep];
  for (i = 0; i < h->copies; i++)
    if (i != keep) free_model(h->copy[i]);
  h->copy[0] = kept;
  h->copies = 1;
  kept->fork_count = 0;
}

/* once every free request has run its course in every copy, the copies agree on all that
   is still to come, so the first one stays */
static void collapse(holder_t *h) {
  int i, k;
  if (h->copies < 2) return;
  for (i = 0; i < h->copies; i++) {
    model_t *m = h->copy[i];
    for (k = 0; k < m->fork_count;) {
      if (fork_done(m, &m->forks[k])) m->forks[k] = m->forks[--m->fork_count];
      else k++;
    }
  }
  for (i = 0; i < h->copies; i++)
    if (h->copy[i]->fork_count) return;
  keep_copy(h, 0);
}

/* copies whose check failed drop out, and when all fail the first one reports */
static int verdict(holder_t *h, const int *failed) {
  int i, n = 0;
  for (i = 0; i < h->copies; i++)
    if (!failed[i]) break;
  if (i == h->copies) {
    keep_copy(h, 0);
    return 1;
  }
  for (i = 0; i < h->copies; i++) {
    if (failed[i]) free_model(h->copy[i]);
    else h->copy[n++] = h->copy[i];
  }
  h->copies = n;
  collapse(h);
  return 0;
}

#define EACH(h, i) for (i = 0; i < (h)->copies; i++)

#define CHECK_CALL(call)                      \
  do {                                        \
    holder_t *h = (holder_t *)handle;         \
    int failed[COPIES_MAX], i;                \
    EACH(h, i) {                              \
      model_t *m = h->copy[i];                \
      failed[i] = call;                       \
    }                                         \
    return verdict(h, failed);                \
  } while (0)

#define INPUT_CALL(call)                      \
  do {                                        \
    holder_t *h = (holder_t *)handle;         \
    int i, n = h->copies;                     \
    for (i = 0; i < n; i++) {                 \
      model_t *m = h->copy[i];                \
      call;                                   \
    }                                         \
    run_replays(h);                           \
    collapse(h);                              \
  } while (0)

void *ptm_axb_ref_new(int axi_id_w) {
  holder_t *h = calloc(1, sizeof *h);
  model_t *m = calloc(1, sizeof *m);
  if (!h || !m) abort();
  m->id_mask = axi_id_w >= 31 ? 0x7FFFFFFF : (1 << axi_id_w) - 1;
  m->holder = h;
  h->copy[0] = m;
  h->copies = 1;
  do_reset(m, 0);
  return h;
}

void ptm_axb_ref_free(void *handle) {
  holder_t *h = (holder_t *)handle;
  int i;
  EACH(h, i) free_model(h->copy[i]);
  free(h);
}

const char *ptm_axb_ref_last_error(void *handle) {
  return ((holder_t *)handle)->copy[0]->message;
}

void ptm_axb_ref_trace(void *handle, int on) {
  holder_t *h = (holder_t *)handle;
  int i;
  EACH(h, i) h->copy[i]->trace = on;
}

void ptm_axb_ref_reset(void *handle, int64_t t) {
  holder_t *h = (holder_t *)handle;
  keep_copy(h, 0);
  do_reset(h->copy[0], t);
}

int ptm_axb_ref_apb_write(void *handle, int64_t t, int addr, uint32_t data, int strb,
                          int pslverr) {
  CHECK_CALL(do_apb_write(m, t, addr, data, strb, pslverr));
}

int ptm_axb_ref_apb_read(void *handle, int64_t t, int addr, uint32_t prdata, int pslverr) {
  CHECK_CALL(do_apb_read(m, t, addr, prdata, pslverr));
}

void ptm_axb_ref_link(void *handle, int64_t t, int up) { INPUT_CALL(do_link(m, t, up)); }

void ptm_axb_ref_s_aw(void *handle, int64_t t, int id, uint64_t addr, int len, int size,
                      int burst, int lock) {
  INPUT_CALL(do_s_aw(m, t, id, addr, len, size, burst, lock));
}

void ptm_axb_ref_s_w(void *handle, int64_t t, const uint32_t *data, uint32_t strb, int last) {
  INPUT_CALL(do_s_w(m, t, data, strb, last));
}

void ptm_axb_ref_s_ar(void *handle, int64_t t, int id, uint64_t addr, int len, int size,
                      int burst, int lock) {
  INPUT_CALL(do_s_ar(m, t, id, addr, len, size, burst, lock));
}

int ptm_axb_ref_s_b(void *handle, int64_t t, int id, int resp) {
  CHECK_CALL(do_s_b(m, t, id, resp));
}

int ptm_axb_ref_s_r(void *handle, int64_t t, int id, const uint32_t *data, int resp, int last) {
  CHECK_CALL(do_s_r(m, t, id, data, resp, last));
}

int ptm_axb_ref_m_aw(void *handle, int64_t t, int id, uint64_t addr, int len, int size,
                     int burst, int lock, int cache, int prot) {
  CHECK_CALL(do_m_aw(m, t, id, addr, len, size, burst, lock, cache, prot));
}

int ptm_axb_ref_m_w(void *handle, int64_t t, const uint32_t *data, uint32_t strb, int last) {
  CHECK_CALL(do_m_w(m, t, data, strb, last));
}

int ptm_axb_ref_m_ar(void *handle, int64_t t, int id, uint64_t addr, int len, int size,
                     int burst, int lock, int cache, int prot) {
  CHECK_CALL(do_m_ar(m, t, id, addr, len, size, burst, lock, cache, prot));
}

void ptm_axb_ref_m_b(void *handle, int64_t t, int resp) { INPUT_CALL(do_m_b(m, t, resp)); }

void ptm_axb_ref_m_r(void *handle, int64_t t, const uint32_t *data, int resp, int last) {
  INPUT_CALL(do_m_r(m, t, data, resp, last));
}

void ptm_axb_ref_rx_beat(void *handle, int64_t t, int sop, int eop, const uint32_t *hdr,
                         const uint32_t *data) {
  INPUT_CALL(do_rx_beat(m, t, sop, eop, hdr, data));
}

int ptm_axb_ref_tx_beat(void *handle, int64_t t, int sop, int eop, const uint32_t *hdr,
                        const uint32_t *data, int fc_ph, int fc_pd, int fc_nph, int fc_npd,
                        int fc_cplh, int fc_cpld, int fc_inf) {
  CHECK_CALL(do_tx_beat(m, t, sop, eop, hdr, data, fc_ph, fc_pd, fc_nph, fc_npd, fc_cplh,
                        fc_cpld, fc_inf));
}

int ptm_axb_ref_rx_credits(void *handle, int64_t t, int ph, int pd, int nph, int npd) {
  CHECK_CALL(do_rx_credits(m, t, ph, pd, nph, npd));
}

int ptm_axb_ref_rx_empty(void *handle, int64_t t, int empty) {
  CHECK_CALL(do_rx_empty(m, t, empty));
}

int ptm_axb_ref_irq(void *handle, int64_t t, int irq) { CHECK_CALL(do_irq(m, t, irq)); }

int ptm_axb_ref_pending(void *handle) {
  holder_t *h = (holder_t *)handle;
  int i, least = -1;
  EACH(h, i) {
    int n = pending_count(h->copy[i], 0);
    if (least < 0 || n < least) least = n;
  }
  return least;
}

int ptm_axb_ref_finish(void *handle, int64_t t) { CHECK_CALL(do_finish(m, t)); }

uint32_t ptm_axb_ref_counter(void *handle, int n) {
  holder_t *h = (holder_t *)handle;
  uint32_t most = 0;
  int i;
  EACH(h, i) {
    uint32_t value = do_counter(h->copy[i], n);
    if (value > most) most = value;
  }
  return most;
}

uint32_t ptm_axb_ref_err_status(void *handle) {
  holder_t *h = (holder_t *)handle;
  uint32_t bits = 0;
  int i;
  EACH(h, i) bits |= do_err_status(h->copy[i]);
  return bits;
}

uint32_t ptm_axb_ref_err_log(void *handle, int k) {
  return do_err_log(((holder_t *)handle)->copy[0], k);
}
