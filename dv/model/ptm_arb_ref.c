/* Reference model of the two-stack arbiter, stepped at every clock edge */
#include "ptm_arb_ref.h"

#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "ptm_arb_regs.h"

#define BEAT_WORDS PTM_ARB_REF_BEAT_WORDS
#define STACKS 2
#define QUEUE_DEPTH 4
#define INGRESS_SLOTS 8
#define INGRESS_BEATS 4
#define COUNTERS PTM_ARB_STACK_CNT_NUM
#define HISTORY 16
#define MESSAGE_LEN 4096

/* Counters and ERR_STATUS may show an event a few edges away from the edge the model gives it,
   so reads of them and irq are checked against every value within this many edges. */
#define READ_SLACK 3

#define LINK_RESET PTM_ARB_REF_RESET
#define LINK_ACTIVE PTM_ARB_REF_ACTIVE
#define LINK_RETRAIN PTM_ARB_REF_RETRAIN
#define LINK_ERROR PTM_ARB_REF_LINK_ERROR

#define MSG_BIT 0x40u
#define STACK_BIT 0x80u
#define MSG_CODE_BYTE 4

enum route_e { ROUTE_DELIVER, ROUTE_DROP, ROUTE_MESSAGE, ROUTE_BAD_CODE };

typedef struct {
  uint32_t w[BEAT_WORDS];
} beat_t;

typedef struct {
  beat_t beat[2];
  int beats;
  int64_t edge[2];
  int64_t others;
  int64_t complete_edge;
} flit_t;

typedef struct {
  flit_t flit[INGRESS_SLOTS];
  int count;
} ingress_t;

typedef struct {
  int valid;
  int beat;
  int stack;
  int message;
  beat_t data[2];
} outreg_t;

typedef struct {
  uint32_t value;
  int ofc;
  int64_t accept_edge;
} entry_t;

typedef struct {
  int beats;
  uint32_t value;
  int ofc;
  int ofc_changed;
} deser_t;

typedef struct {
  int valid;
  uint32_t value;
  int ofc;
  int ofc_changed;
  int stack;
} pending_t;

typedef struct {
  int busy;
  int beat;
  uint32_t value;
  int ofc;
} serial_t;

typedef struct {
  int sent;
  int got;
  int reset_owed;
} vlink_t;

typedef struct {
  int lp_valid;
  beat_t lp_data;
  int pl_trdy;
  int dllp_valid;
  uint32_t dllp;
  int dllp_ofc;
} stack_in_t;

typedef struct {
  int pl_trdy;
  int pl_valid;
  beat_t pl_data;
  int dllp_valid;
  uint32_t dllp;
  int dllp_ofc;
  int state;
  int nio;
} adapter_in_t;

typedef struct {
  int psel;
  int penable;
  int pwrite;
  int paddr;
  uint32_t pwdata;
  int pstrb;
} apb_in_t;

typedef struct {
  uint32_t ctrl;
  uint32_t irq_en;
  uint32_t err;
  uint32_t weight;
  uint32_t map[PTM_ARB_MAP_ROWS];
  uint32_t cnt[STACKS][COUNTERS];
  uint32_t rx_unmapped;
  uint32_t rx_partial;
} regs_t;

typedef struct {
  int pl_valid;
  beat_t pl_data;
  int dllp_valid;
  uint32_t dllp;
  int dllp_ofc;
  int state_sts;
  int nio;
} stack_out_t;

typedef struct {
  int lp_valid;
  beat_t lp_data;
  int dllp_valid;
  uint32_t dllp;
  int dllp_ofc;
} adapter_out_t;

/* a read in its access phase, checked once the edges around it are known */
typedef struct {
  int valid;
  int addr;
  uint32_t seen;
  int64_t setup_edge;
} read_check_t;

typedef struct {
  int dllp_w;
  int dllp_beats;
  int trace;
  int64_t edge;
  int in_reset;
  int ever_reset;
  char message[MESSAGE_LEN];
  int notes;

  /* inputs of the current cycle */
  stack_in_t sin[STACKS];
  adapter_in_t ain;
  apb_in_t apb;

  /* registers and link state */
  regs_t regs;
  regs_t history[HISTORY];
  int irq_history[HISTORY];
  int irq_seen[HISTORY];
  int reg_state;
  uint32_t ctrl_cycle;
  uint32_t ctrl_applied;
  vlink_t vl[STACKS];
  int nio_active[STACKS];

  /* transmit flits */
  ingress_t ingress[STACKS];
  outreg_t out;
  int turn;
  int limit;
  int turn_count;
  int turn_ended;

  /* transmit DLLPs */
  deser_t deser[STACKS];
  pending_t pending[STACKS];
  pending_t accepting[STACKS];
  entry_t queue[STACKS][QUEUE_DEPTH];
  int queue_count[STACKS];
  serial_t serial;
  int serial_stack;
  int last_taken;
  int64_t took_edge;
  entry_t took;

  /* receive */
  int rx_have0;
  beat_t rx_beat0;
  int rx_route;
  int rx_stack;
  int rx_beat1_due[STACKS];
  beat_t rx_beat1[STACKS];
  int rx_beat0_due[STACKS];
  beat_t rx_beat0_out[STACKS];
  deser_t rx_deser;
  pending_t rx_lookup;
  int rx_lookup_due;
  serial_t rx_serial[STACKS];

  /* APB */
  int access_next;
  int access_write;
  int access_addr;
  uint32_t access_wdata;
  int access_strb;
  uint32_t access_rdata;
  int access_error;
  int access_refused;
  read_check_t reads[HISTORY];

  /* predicted outputs of the current cycle */
  stack_out_t sout[STACKS];
  adapter_out_t aout;
  int irq;
  int access_now;

  /* figures */
  int64_t stat[STACKS][PTM_ARB_REF_STAT_NUM];
} model_t;

static void note(model_t *m, const char *format, ...) {
  m->notes++;
  size_t used = strlen(m->message);
  if (used + 2 >= MESSAGE_LEN) return;
  if (used > 0) {
    m->message[used++] = ';';
    m->message[used++] = ' ';
    m->message[used] = '\0';
  }
  va_list args;
  va_start(args, format);
  vsnprintf(m->message + used, MESSAGE_LEN - used, format, args);
  va_end(args);
}

const char *ptm_arb_ref_message(void *handle) { return ((model_t *)handle)->message; }

static int byte0_of(const beat_t *beat) { return (int)(beat->w[0] & 0xFFu); }

static int beat_equal(const beat_t *a, const uint32_t *b) {
  return memcmp(a->w, b, sizeof(a->w)) == 0;
}

static void beat_load(beat_t *beat, const uint32_t *words) {
  if (words == NULL) memset(beat->w, 0, sizeof(beat->w));
  else memcpy(beat->w, words, sizeof(beat->w));
}

/* where two beats differ, for the message */
static void beat_diff(model_t *m, const char *port, const beat_t *want, const uint32_t *seen) {
  for (int w = 0; w < BEAT_WORDS; w++) {
    if (want->w[w] != seen[w]) {
      note(m, "%s word %d expected %08x seen %08x (byte 0 expected %02x seen %02x)", port, w,
           want->w[w], seen[w], want->w[0] & 0xFFu, seen[0] & 0xFFu);
      return;
    }
  }
}

static int link_down(int state) { return state == LINK_RESET || state == LINK_ERROR; }

static int active(const model_t *m, int s) { return m->vl[s].sent && m->vl[s].got; }

static void count(model_t *m, int s, int k, int amount) {
  uint64_t sum = (uint64_t)m->regs.cnt[s][k] + (uint64_t)amount;
  m->regs.cnt[s][k] = sum > 0xFFFFFFFFull ? 0xFFFFFFFFu : (uint32_t)sum;
}

static void raise_err(model_t *m, int bit) { m->regs.err |= 1u << bit; }

static void count_shared(uint32_t *counter) {
  if (*counter != 0xFFFFFFFFu) (*counter)++;
}

static void raise_stack(model_t *m, int s, int cls) {
  raise_err(m, cls + PTM_ARB_STACK_ERR_NUM * s);
}

/* map table */

static int row_field(uint32_t row, int shift) { return (int)((row >> shift) & 0xFFu); }

static int map_tx(const uint32_t *map, int stack, int ofc, int byte0) {
  for (int n = 0; n < (int)PTM_ARB_MAP_ROWS; n++) {
    uint32_t row = map[n];
    if (!(row & PTM_ARB_MAP_VALID)) continue;
    if ((int)((row >> PTM_ARB_MAP_STACK_SHIFT) & 1u) != (stack & 1)) continue;
    if (!!(row & PTM_ARB_MAP_OFC) != !!ofc) continue;
    int match = row_field(row, PTM_ARB_MAP_MATCH_SHIFT);
    int mask = row_field(row, PTM_ARB_MAP_MASK_SHIFT);
    int xor_value = row_field(row, PTM_ARB_MAP_XOR_SHIFT);
    if (((byte0 & 0xFF) & mask) != (match & mask)) continue;
    return ((row & PTM_ARB_MAP_REPLACE) ? 0x100 : 0) | ((byte0 ^ xor_value) & 0xFF);
  }
  return -1;
}

static int map_rx(const uint32_t *map, int ofc, int byte0) {
  for (int n = 0; n < (int)PTM_ARB_MAP_ROWS; n++) {
    uint32_t row = map[n];
    if (!(row & PTM_ARB_MAP_VALID)) continue;
    if (!!(row & PTM_ARB_MAP_OFC) != !!ofc) continue;
    int match = row_field(row, PTM_ARB_MAP_MATCH_SHIFT);
    int mask = row_field(row, PTM_ARB_MAP_MASK_SHIFT);
    int restored = (byte0 ^ row_field(row, PTM_ARB_MAP_XOR_SHIFT)) & 0xFF;
    if ((restored & mask) != (match & mask)) continue;
    return (int)(((row >> PTM_ARB_MAP_STACK_SHIFT) & 1u) << 8) | restored;
  }
  return -1;
}

void ptm_arb_ref_map_write(void *handle, int row, uint32_t value) {
  model_t *m = handle;
  if (row < 0 || row >= (int)PTM_ARB_MAP_ROWS) return;
  m->regs.map[row] = value & 0xF0FFFFFFu;
}

int ptm_arb_ref_map_tx(void *handle, int stack, int ofc, int byte0) {
  return map_tx(((model_t *)handle)->regs.map, stack, ofc, byte0);
}

int ptm_arb_ref_map_rx(void *handle, int ofc, int byte0) {
  return map_rx(((model_t *)handle)->regs.map, ofc, byte0);
}

/* reset */

static void clear_ingress(model_t *m, int s) { m->ingress[s].count = 0; }

static void reset_all(model_t *m) {
  memset(&m->regs, 0, sizeof(m->regs));
  m->regs.weight = PTM_ARB_WEIGHT_RESET | (PTM_ARB_WEIGHT_RESET << PTM_ARB_WEIGHT_SHIFT(1));
  m->reg_state = LINK_RESET;
  memset(m->vl, 0, sizeof(m->vl));
  memset(m->nio_active, 0, sizeof(m->nio_active));
  m->ctrl_cycle = 0;
  m->ctrl_applied = 0;
  for (int s = 0; s < STACKS; s++) {
    clear_ingress(m, s);
    memset(&m->deser[s], 0, sizeof(m->deser[s]));
    memset(&m->pending[s], 0, sizeof(m->pending[s]));
    memset(&m->accepting[s], 0, sizeof(m->accepting[s]));
    m->queue_count[s] = 0;
    m->rx_beat1_due[s] = 0;
    m->rx_beat0_due[s] = 0;
    memset(&m->rx_serial[s], 0, sizeof(m->rx_serial[s]));
  }
  memset(&m->out, 0, sizeof(m->out));
  m->turn = 1;
  m->limit = 1;
  m->turn_count = 0;
  m->turn_ended = 1;
  memset(&m->serial, 0, sizeof(m->serial));
  m->last_taken = 1;
  m->rx_have0 = 0;
  memset(&m->rx_deser, 0, sizeof(m->rx_deser));
  memset(&m->rx_lookup, 0, sizeof(m->rx_lookup));
  m->rx_lookup_due = 0;
  m->access_next = 0;
  m->access_refused = 0;
}

void *ptm_arb_ref_new(int dllp_w) {
  model_t *m = calloc(1, sizeof(*m));
  if (m == NULL) return NULL;
  m->dllp_w = dllp_w == 32 ? 32 : 16;
  m->dllp_beats = 32 / m->dllp_w;
  reset_all(m);
  m->in_reset = 1;
  return m;
}

void ptm_arb_ref_trace(void *handle, int on) { ((model_t *)handle)->trace = on; }

/* inputs */

void ptm_arb_ref_stack_in(void *handle, int stack, int lp_valid, const uint32_t *lp_data,
                          int pl_trdy, int dllp_valid, uint32_t dllp, int dllp_ofc) {
  model_t *m = handle;
  stack_in_t *in = &m->sin[stack & 1];
  in->lp_valid = lp_valid;
  beat_load(&in->lp_data, lp_data);
  in->pl_trdy = pl_trdy;
  in->dllp_valid = dllp_valid;
  in->dllp = m->dllp_w == 32 ? dllp : (dllp & 0xFFFFu);
  in->dllp_ofc = dllp_ofc;
}

void ptm_arb_ref_adapter_in(void *handle, int pl_trdy, int pl_valid, const uint32_t *pl_data,
                            int dllp_valid, uint32_t dllp, int dllp_ofc, int state,
                            int nio_req) {
  model_t *m = handle;
  adapter_in_t *in = &m->ain;
  in->pl_trdy = pl_trdy;
  in->pl_valid = pl_valid;
  beat_load(&in->pl_data, pl_data);
  in->dllp_valid = dllp_valid;
  in->dllp = m->dllp_w == 32 ? dllp : (dllp & 0xFFFFu);
  in->dllp_ofc = dllp_ofc;
  in->state = state & 3;
  in->nio = nio_req;
}

void ptm_arb_ref_apb_in(void *handle, int psel, int penable, int pwrite, int paddr,
                        uint32_t pwdata, int pstrb) {
  model_t *m = handle;
  m->apb.psel = psel;
  m->apb.penable = penable;
  m->apb.pwrite = pwrite;
  m->apb.paddr = paddr & 0xFFF;
  m->apb.pwdata = pwdata;
  m->apb.pstrb = pstrb & 0xF;
}

/* registers */

/* returns 0 and the value for an address in the map, -1 outside it */
static int reg_read(const regs_t *r, const vlink_t *vl, int reg_state, int addr,
                    uint32_t *value) {
  *value = 0;
  if (addr & 3) return -1;
  switch (addr) {
    case PTM_ARB_ID: *value = PTM_ARB_ID_VALUE; return 0;
    case PTM_ARB_CTRL: *value = r->ctrl; return 0;
    case PTM_ARB_STATUS: {
      uint32_t status = (uint32_t)reg_state & PTM_ARB_STATUS_LINK_MASK;
      for (int s = 0; s < STACKS; s++) {
        if (vl[s].sent && vl[s].got) status |= PTM_ARB_STATUS_ACTIVE(s);
        if (vl[s].sent) status |= PTM_ARB_STATUS_SENT(s);
        if (vl[s].got) status |= PTM_ARB_STATUS_GOT(s);
      }
      *value = status;
      return 0;
    }
    case PTM_ARB_IRQ_EN: *value = r->irq_en; return 0;
    case PTM_ARB_ERR_STATUS: *value = r->err; return 0;
    case PTM_ARB_WEIGHT: *value = r->weight; return 0;
    case PTM_ARB_CNT_RX_UNMAPPED: *value = r->rx_unmapped; return 0;
    case PTM_ARB_CNT_RX_PARTIAL: *value = r->rx_partial; return 0;
    default: break;
  }
  if (addr >= (int)PTM_ARB_MAP(0) && addr < (int)PTM_ARB_MAP(PTM_ARB_MAP_ROWS)) {
    *value = r->map[(addr - (int)PTM_ARB_MAP_BASE) / 4];
    return 0;
  }
  for (int s = 0; s < STACKS; s++) {
    int base = (int)PTM_ARB_CNT(s, 0);
    if (addr >= base && addr < base + 4 * COUNTERS) {
      *value = r->cnt[s][(addr - base) / 4];
      return 0;
    }
  }
  return -1;
}

static int volatile_reg(int addr) {
  if (addr == PTM_ARB_ERR_STATUS || addr == PTM_ARB_CNT_RX_UNMAPPED ||
      addr == PTM_ARB_CNT_RX_PARTIAL)
    return 1;
  return addr >= (int)PTM_ARB_CNT_BASE;
}

static uint32_t merge_strobes(uint32_t old, uint32_t data, int strobe) {
  uint32_t mask = 0;
  for (int b = 0; b < 4; b++)
    if (strobe & (1 << b)) mask |= 0xFFu << (8 * b);
  return (old & ~mask) | (data & mask);
}

static int map_row_of(int addr) {
  if ((addr & 3) || addr < (int)PTM_ARB_MAP(0) || addr >= (int)PTM_ARB_MAP(PTM_ARB_MAP_ROWS))
    return -1;
  return (addr - (int)PTM_ARB_MAP_BASE) / 4;
}

/* A map write is refused unless every stack that the row names, before and after, is in Reset. */
static int map_write_refused(const model_t *m, int row, uint32_t after) {
  uint32_t before = m->regs.map[row];
  uint32_t rows[2] = {before, after};
  for (int i = 0; i < 2; i++) {
    if (!(rows[i] & PTM_ARB_MAP_VALID)) continue;
    int s = (int)((rows[i] >> PTM_ARB_MAP_STACK_SHIFT) & 1u);
    if (active(m, s)) return 1;
  }
  return 0;
}

/* transmit flits */

static flit_t *oldest(model_t *m, int s) {
  return m->ingress[s].count > 0 ? &m->ingress[s].flit[0] : NULL;
}

static int complete_at(model_t *m, int s) {
  flit_t *f = oldest(m, s);
  return f != NULL && f->beats == 2 && f->edge[0] < m->edge && f->edge[1] <= m->edge;
}

static void pop_oldest(model_t *m, int s) {
  ingress_t *in = &m->ingress[s];
  for (int i = 1; i < in->count; i++) in->flit[i - 1] = in->flit[i];
  in->count--;
}

static int ingress_beats(const model_t *m, int s) {
  int beats = 0;
  for (int i = 0; i < m->ingress[s].count; i++) beats += m->ingress[s].flit[i].beats;
  if (m->out.valid && !m->out.message && m->out.stack == s && m->out.beat == 0) beats++;
  return beats;
}

static int weight_of(const model_t *m, int s) {
  int w = (int)((m->regs.weight >> PTM_ARB_WEIGHT_SHIFT(s)) & 0xFu);
  return w == 0 ? 1 : w;
}

static void load_message(model_t *m, int s, int code) {
  memset(m->out.data, 0, sizeof(m->out.data));
  m->out.data[0].w[0] = MSG_BIT | (s ? STACK_BIT : 0);
  m->out.data[0].w[MSG_CODE_BYTE / 4] |= (uint32_t)code << (8 * (MSG_CODE_BYTE % 4));
  m->out.valid = 1;
  m->out.beat = 0;
  m->out.stack = s;
  m->out.message = 1;
  count(m, s, PTM_ARB_CNT_MSG_TX, 1);
  if (m->trace) fprintf(stderr, "model edge %lld: start message %d of stack %d\n",
                        (long long)m->edge, code, s);
}

static void load_data(model_t *m, int s) {
  flit_t *f = oldest(m, s);
  int other = 1 - s;
  m->out.data[0] = f->beat[0];
  m->out.data[1] = f->beat[1];
  m->out.data[0].w[0] = (m->out.data[0].w[0] & ~0xC0u) | (s ? STACK_BIT : 0);
  m->out.valid = 1;
  m->out.beat = 0;
  m->out.stack = s;
  m->out.message = 0;
  if (f->others > m->stat[s][PTM_ARB_REF_STAT_WAIT_FLITS])
    m->stat[s][PTM_ARB_REF_STAT_WAIT_FLITS] = f->others;
  if (m->edge - f->complete_edge > m->stat[s][PTM_ARB_REF_STAT_WAIT_CYCLES])
    m->stat[s][PTM_ARB_REF_STAT_WAIT_CYCLES] = m->edge - f->complete_edge;
  pop_oldest(m, s);

  /* the other stack's oldest flit waits through this start */
  flit_t *waiting = oldest(m, other);
  if (waiting != NULL && waiting->beats == 2 && waiting->edge[0] < m->edge &&
      waiting->edge[1] <= m->edge) {
    waiting->others++;
  }
  if (m->trace) fprintf(stderr, "model edge %lld: start data of stack %d (turn %d count %d/%d)\n",
                        (long long)m->edge, s, m->turn, m->turn_count, m->limit);
}

static int owed_message(const model_t *m, int s) {
  const vlink_t *v = &m->vl[s];
  if (v->reset_owed) return PTM_ARB_MSG_RESET;
  if ((m->ctrl_applied & PTM_ARB_CTRL_EN(s)) && !v->sent) return PTM_ARB_MSG_ACTIVE;
  return 0;
}

/* returns the stacks whose messages started at this edge, ACTIVE in bits 1:0, RESET in 3:2 */
static int transmit_flits(model_t *m) {
  int started = 0;
  int free_now = !m->out.valid;
  int state = m->ain.state;

  if (link_down(state)) {
    if (m->out.valid && !m->out.message) count(m, m->out.stack, PTM_ARB_CNT_FLIT_FLUSH, 1);
    m->out.valid = 0;
    return 0;
  }

  if (m->out.valid && m->ain.pl_trdy) {
    if (m->out.beat == 0) {
      m->out.beat = 1;
    } else {
      if (!m->out.message) count(m, m->out.stack, PTM_ARB_CNT_FLIT_TX, 1);
      m->out.valid = 0;
      free_now = 1;
    }
  }
  if (!free_now || state != LINK_ACTIVE) return 0;

  /* start edge: an owed message first, stack 0 before stack 1 */
  for (int s = 0; s < STACKS; s++) {
    int code = owed_message(m, s);
    if (code != 0) {
      load_message(m, s, code);
      started |= (code == PTM_ARB_MSG_ACTIVE ? 1 : 4) << s;
      return started;
    }
  }

  /* weighted round robin over complete flits */
  int holder = m->turn;
  int other = 1 - holder;
  int holder_ready = complete_at(m, holder);
  int other_ready = complete_at(m, other);
  if (!m->turn_ended && holder_ready && m->turn_count < m->limit) {
    m->turn_count++;
    load_data(m, holder);
  } else if (other_ready) {
    m->turn = other;
    m->limit = weight_of(m, other);
    m->turn_count = 1;
    m->turn_ended = 0;
    load_data(m, other);
  } else if (holder_ready) {
    m->limit = weight_of(m, holder);
    m->turn_count = 1;
    m->turn_ended = 0;
    load_data(m, holder);
  } else {
    m->turn_ended = 1;
  }
  return 0;
}

static void ingress_accept(model_t *m, int s) {
  stack_in_t *in = &m->sin[s];
  ingress_t *ing = &m->ingress[s];
  if (!(in->lp_valid && in->pl_trdy)) return;
  if (!active(m, s) || m->sout[s].state_sts != LINK_ACTIVE) return;
  if (ing->count > 0 && ing->flit[ing->count - 1].beats == 1) {
    flit_t *f = &ing->flit[ing->count - 1];
    f->beat[1] = in->lp_data;
    f->edge[1] = m->edge;
    f->beats = 2;
    f->complete_edge = m->edge;
  } else {
    if (ing->count == INGRESS_SLOTS) {
      note(m, "stack %d ingress ran past %d flits", s, INGRESS_SLOTS);
      return;
    }
    flit_t *f = &ing->flit[ing->count++];
    f->beat[0] = in->lp_data;
    f->edge[0] = m->edge;
    f->beats = 1;
    f->others = 0;
    f->complete_edge = -1;
    if (byte0_of(&in->lp_data) & 0xC0) {
      count(m, s, PTM_ARB_CNT_FLIT_BITS, 1);
      raise_stack(m, s, PTM_ARB_ERR_FLIT_BITS);
    }
  }
  if (ingress_beats(m, s) > INGRESS_BEATS)
    note(m, "stack %d holds %d beats, past the two-flit buffer", s, ingress_beats(m, s));
}

/* transmit DLLPs */

/* A DLLP whose last beat was sampled but whose accept edge has not come is flushed like a
   partial one and never counted in CNT_DLLP_IN. */
static void flush_dllps(model_t *m, int s) {
  int flushed = m->queue_count[s] + (m->deser[s].beats > 0) + m->pending[s].valid +
                m->accepting[s].valid;
  memset(&m->accepting[s], 0, sizeof(m->accepting[s]));
  m->queue_count[s] = 0;
  memset(&m->deser[s], 0, sizeof(m->deser[s]));
  memset(&m->pending[s], 0, sizeof(m->pending[s]));
  if (flushed) count(m, s, PTM_ARB_CNT_DLLP_FLUSH, flushed);
}

static void serializer_edge(model_t *m) {
  int can_load = !m->serial.busy || m->serial.beat == m->dllp_beats - 1;
  if (link_down(m->ain.state)) {
    m->serial.busy = 0;
    return;
  }
  if (m->serial.busy && !can_load) {
    m->serial.beat++;
    return;
  }
  m->serial.busy = 0;

  int pick = -1;
  int ready[STACKS];
  for (int s = 0; s < STACKS; s++)
    ready[s] = m->queue_count[s] > 0 && m->queue[s][0].accept_edge < m->edge;
  if (ready[0] && ready[1]) pick = 1 - m->last_taken;
  else if (ready[0]) pick = 0;
  else if (ready[1]) pick = 1;
  if (pick < 0) return;

  entry_t head = m->queue[pick][0];
  for (int i = 1; i < m->queue_count[pick]; i++) m->queue[pick][i - 1] = m->queue[pick][i];
  m->queue_count[pick]--;
  m->serial.busy = 1;
  m->serial.beat = 0;
  m->serial.value = head.value;
  m->serial.ofc = head.ofc;
  m->serial_stack = pick;
  m->last_taken = pick;
  m->took_edge = m->edge;
  m->took = head;
  count(m, pick, PTM_ARB_CNT_DLLP_TX, 1);
  if (m->trace) fprintf(stderr, "model edge %lld: take DLLP %08x ofc %d of stack %d\n",
                        (long long)m->edge, head.value, head.ofc, pick);
}

/* The stack must still show Active or Retrain in the check cycle, as for the beats themselves.
   Otherwise the DLLP goes with the partial ones when the stack leaves Active. */
static void dllp_accept(model_t *m, int s) {
  pending_t *p = &m->accepting[s];
  int shown = m->sout[s].state_sts;
  if (!p->valid) return;
  if (!active(m, s) || !(shown == LINK_ACTIVE || shown == LINK_RETRAIN)) {
    p->valid = 0;
    count(m, s, PTM_ARB_CNT_DLLP_FLUSH, 1);
    return;
  }
  p->valid = 0;
  count(m, s, PTM_ARB_CNT_DLLP_IN, 1);
  m->stat[s][PTM_ARB_REF_STAT_DLLP_ACCEPTED]++;
  if (p->ofc_changed) {
    count(m, s, PTM_ARB_CNT_DLLP_OFC_CHANGE, 1);
    raise_stack(m, s, PTM_ARB_ERR_DLLP_OFC_CHANGE);
    m->stat[s][PTM_ARB_REF_STAT_DLLP_DROPPED]++;
    return;
  }
  if (p->value == 0 || (p->ofc && (p->value & 0x80000000u))) {
    count(m, s, PTM_ARB_CNT_DLLP_MALFORMED, 1);
    raise_stack(m, s, PTM_ARB_ERR_DLLP_MALFORMED);
    m->stat[s][PTM_ARB_REF_STAT_DLLP_DROPPED]++;
    return;
  }
  /* the rows as they were in the check cycle */
  int hit = map_tx(m->history[(m->edge - 1) % HISTORY].map, s, p->ofc, (int)(p->value & 0xFFu));
  if (hit < 0) {
    count(m, s, PTM_ARB_CNT_DLLP_UNMAPPED, 1);
    raise_stack(m, s, PTM_ARB_ERR_DLLP_UNMAPPED);
    m->stat[s][PTM_ARB_REF_STAT_DLLP_DROPPED]++;
    return;
  }
  uint32_t value = (p->value & 0xFFFFFF00u) | (uint32_t)(hit & 0xFF);
  int n = m->queue_count[s];
  if ((hit & 0x100) && m->took_edge == m->edge && m->serial_stack == s &&
      (m->took.value & 0xFFu) == (value & 0xFFu) && m->took.ofc == p->ofc &&
      (n == 0 || (m->queue[s][n - 1].value & 0xFFu) != (value & 0xFFu) ||
       m->queue[s][n - 1].ofc != p->ofc))
    m->stat[s][PTM_ARB_REF_STAT_REPLACED_AT_TAKE]++;
  if ((hit & 0x100) && n > 0 && (m->queue[s][n - 1].value & 0xFFu) == (value & 0xFFu) &&
      m->queue[s][n - 1].ofc == p->ofc) {
    m->queue[s][n - 1].value = value;
    m->queue[s][n - 1].accept_edge = m->edge;
    count(m, s, PTM_ARB_CNT_DLLP_REPLACED, 1);
    return;
  }
  if (n == QUEUE_DEPTH) {
    count(m, s, PTM_ARB_CNT_DLLP_FULL, 1);
    raise_stack(m, s, PTM_ARB_ERR_DLLP_FULL);
    m->stat[s][PTM_ARB_REF_STAT_DLLP_DROPPED]++;
    if (m->took_edge == m->edge && m->serial_stack == s)
      m->stat[s][PTM_ARB_REF_STAT_FULL_AFTER_TAKE]++;
    return;
  }
  m->queue[s][n].value = value;
  m->queue[s][n].ofc = p->ofc;
  m->queue[s][n].accept_edge = m->edge;
  m->queue_count[s] = n + 1;
}

static void dllp_collect(model_t *m, int s) {
  stack_in_t *in = &m->sin[s];
  deser_t *d = &m->deser[s];
  int shown = m->sout[s].state_sts;
  if (!in->dllp_valid) return;
  if (!active(m, s) || !(shown == LINK_ACTIVE || shown == LINK_RETRAIN)) return;
  if (d->beats == 0) {
    d->value = 0;
    d->ofc = in->dllp_ofc;
    d->ofc_changed = 0;
  } else if (d->ofc != in->dllp_ofc) {
    d->ofc_changed = 1;
  }
  d->value |= in->dllp << (m->dllp_w * d->beats);
  d->beats++;
  if (d->beats == m->dllp_beats) {
    m->pending[s].valid = 1;
    m->pending[s].value = d->value;
    m->pending[s].ofc = d->ofc;
    m->pending[s].ofc_changed = d->ofc_changed;
    d->beats = 0;
  }
}

/* receive */

/* route of a flit whose beat 0 is on ad_pl_data in the cycle before the current one */
static void rx_route(model_t *m) {
  int byte0 = byte0_of(&m->rx_beat0);
  m->rx_stack = (byte0 & STACK_BIT) ? 1 : 0;
  if (byte0 & MSG_BIT) {
    int code = (int)((m->rx_beat0.w[MSG_CODE_BYTE / 4] >> (8 * (MSG_CODE_BYTE % 4))) & 0xFFu);
    m->rx_route = (code == PTM_ARB_MSG_ACTIVE || code == PTM_ARB_MSG_RESET) ? ROUTE_MESSAGE
                                                                           : ROUTE_BAD_CODE;
  } else {
    m->rx_route = active(m, m->rx_stack) ? ROUTE_DELIVER : ROUTE_DROP;
  }
}

/* returns the message code taken at this edge, with the stack in bit 8, or 0 */
static int receive_flits(model_t *m) {
  int taken = 0;
  for (int s = 0; s < STACKS; s++) {
    m->rx_beat0_due[s] = 0;
    if (m->rx_beat1_due[s] == 1) m->rx_beat1_due[s] = 2;
    else m->rx_beat1_due[s] = 0;
  }
  if (m->rx_have0) {
    m->rx_have0 = 0;
    if (!m->ain.pl_valid) {
      count_shared(&m->regs.rx_partial);
      m->regs.err |= PTM_ARB_ERR_RX_PARTIAL;
      return 0;
    }
    int s = m->rx_stack;
    switch (m->rx_route) {
      case ROUTE_DELIVER:
        m->rx_beat0_due[s] = 1;
        m->rx_beat0_out[s] = m->rx_beat0;
        m->rx_beat0_out[s].w[0] &= ~0xC0u;
        m->rx_beat1_due[s] = 1;
        m->rx_beat1[s] = m->ain.pl_data;
        count(m, s, PTM_ARB_CNT_FLIT_RX, 1);
        break;
      case ROUTE_DROP:
        count(m, s, PTM_ARB_CNT_FLIT_RX_DROP, 1);
        raise_stack(m, s, PTM_ARB_ERR_RX_DROP);
        break;
      case ROUTE_MESSAGE: {
        int code =
            (int)((m->rx_beat0.w[MSG_CODE_BYTE / 4] >> (8 * (MSG_CODE_BYTE % 4))) & 0xFFu);
        taken = (s << 8) | code;
        break;
      }
      default:
        count(m, s, PTM_ARB_CNT_MSG_BAD, 1);
        raise_stack(m, s, PTM_ARB_ERR_MSG_BAD);
        break;
    }
    return taken;
  }
  /* A beat 0 counts whatever the adapter's state shows, because a delivery that has begun
     completes and the state may change under it. */
  if (m->ain.pl_valid) {
    m->rx_have0 = 1;
    m->rx_beat0 = m->ain.pl_data;
  }
  return 0;
}

static void receive_dllps(model_t *m) {
  int down = link_down(m->ain.state);

  /* per-stack serializers */
  for (int s = 0; s < STACKS; s++) {
    serial_t *r = &m->rx_serial[s];
    if (down) r->busy = 0;
    else if (r->busy && ++r->beat == m->dllp_beats) r->busy = 0;
  }

  /* the lookup of the cycle before */
  if (m->rx_lookup.valid && !down) {
    int s = m->rx_lookup.stack;
    m->rx_serial[s].busy = 1;
    m->rx_serial[s].beat = 0;
    m->rx_serial[s].value = m->rx_lookup.value;
    m->rx_serial[s].ofc = m->rx_lookup.ofc;
  }
  m->rx_lookup.valid = 0;

  if (down) {
    m->rx_deser.beats = 0;
    return;
  }
  if (!m->ain.dllp_valid) return;
  deser_t *d = &m->rx_deser;
  if (d->beats == 0) {
    d->value = 0;
    d->ofc = m->ain.dllp_ofc;
  }
  d->value |= m->ain.dllp << (m->dllp_w * d->beats);
  d->beats++;
  if (d->beats < m->dllp_beats) return;
  d->beats = 0;
  m->rx_lookup_due = 1;
  m->rx_lookup.value = d->value;
  m->rx_lookup.ofc = d->ofc;
}

/* lookup in the cycle after the last beat, with that cycle's state and rows */
static void rx_lookup_now(model_t *m) {
  if (!m->rx_lookup_due) return;
  m->rx_lookup_due = 0;
  uint32_t value = m->rx_lookup.value;
  int ofc = m->rx_lookup.ofc;
  int hit = map_rx(m->regs.map, ofc, (int)(value & 0xFFu));
  if (hit < 0) {
    count_shared(&m->regs.rx_unmapped);
    m->regs.err |= PTM_ARB_ERR_RX_UNMAPPED;
    return;
  }
  int s = (hit >> 8) & 1;
  uint32_t restored = (value & 0xFFFFFF00u) | (uint32_t)(hit & 0xFF);
  if (!active(m, s)) {
    count(m, s, PTM_ARB_CNT_RX_DLLP_DROP, 1);
    raise_stack(m, s, PTM_ARB_ERR_RX_DROP);
    return;
  }
  if (restored == 0 || (ofc && (restored & 0x80000000u))) {
    count(m, s, PTM_ARB_CNT_RX_DLLP_MALFORMED, 1);
    raise_stack(m, s, PTM_ARB_ERR_RX_DLLP_MALFORMED);
    return;
  }
  count(m, s, PTM_ARB_CNT_RX_DLLP_FWD, 1);
  m->rx_lookup.valid = 1;
  m->rx_lookup.value = restored;
  m->rx_lookup.ofc = ofc;
  m->rx_lookup.stack = s;
}

/* virtual link states */

static void leave_active(model_t *m, int s) {
  int flits = m->ingress[s].count;
  if (flits) count(m, s, PTM_ARB_CNT_FLIT_FLUSH, flits);
  clear_ingress(m, s);
  flush_dllps(m, s);
  if (m->trace) fprintf(stderr, "model edge %lld: stack %d leaves Active, %d flits flushed\n",
                        (long long)m->edge, s, flits);
}

/* our ACTIVE withdrawn, with a RESET owed */
static void end_session(model_t *m, int s) {
  m->vl[s].reset_owed = 1;
  m->vl[s].sent = 0;
  m->vl[s].got = 0;
}

/* A second ACTIVE while got is set, and a RESET while got is set and sent clear, never come from
   a correct far end. They are counted as received and as bad and change nothing. A RESET that
   finds got clear crossed our own RESET and is ignored. */
static void message_taken(model_t *m, int s, int code) {
  vlink_t *v = &m->vl[s];
  int enabled = !!(m->ctrl_applied & PTM_ARB_CTRL_EN(s));
  int bad = code == PTM_ARB_MSG_ACTIVE ? v->got : (v->got && !v->sent);
  count(m, s, PTM_ARB_CNT_MSG_RX, 1);
  if (bad) {
    count(m, s, PTM_ARB_CNT_MSG_BAD, 1);
    raise_stack(m, s, PTM_ARB_ERR_MSG_BAD);
    return;
  }
  if (code == PTM_ARB_MSG_ACTIVE) {
    v->got = 1;
    if (v->sent && !enabled) end_session(m, s);
  } else if (v->got) {
    v->sent = 0;
    v->got = 0;
  }
}

/* APB */

static void apb_write(model_t *m) {
  int addr = m->access_addr;
  uint32_t data = m->access_wdata;
  int strobe = m->access_strb;
  int row = map_row_of(addr);
  if (m->access_error) {
    if (m->access_refused) m->regs.err |= PTM_ARB_ERR_MAP_REFUSED;
    return;
  }
  if (row >= 0) {
    m->regs.map[row] = merge_strobes(m->regs.map[row], data, strobe) & 0xF0FFFFFFu;
    return;
  }
  switch (addr) {
    case PTM_ARB_CTRL: m->regs.ctrl = merge_strobes(m->regs.ctrl, data, strobe) & 3u; return;
    case PTM_ARB_IRQ_EN:
      m->regs.irq_en = merge_strobes(m->regs.irq_en, data, strobe) & PTM_ARB_ERR_ALL;
      return;
    case PTM_ARB_ERR_STATUS:
      m->regs.err &= ~(merge_strobes(0, data, strobe) & PTM_ARB_ERR_ALL);
      return;
    case PTM_ARB_WEIGHT: {
      uint32_t w = merge_strobes(m->regs.weight, data, strobe) & 0xF0Fu;
      for (int s = 0; s < STACKS; s++)
        if (((w >> PTM_ARB_WEIGHT_SHIFT(s)) & 0xFu) == 0) w |= 1u << PTM_ARB_WEIGHT_SHIFT(s);
      m->regs.weight = w;
      return;
    }
    case PTM_ARB_CNT_RX_UNMAPPED: m->regs.rx_unmapped = 0; return;
    case PTM_ARB_CNT_RX_PARTIAL: m->regs.rx_partial = 0; return;
    default: break;
  }
  for (int s = 0; s < STACKS; s++) {
    int base = (int)PTM_ARB_CNT(s, 0);
    if (addr >= base && addr < base + 4 * COUNTERS) m->regs.cnt[s][(addr - base) / 4] = 0;
  }
}

/* the setup phase of the cycle that ends at this edge, for the access phase that follows */
static void apb_setup(model_t *m, const regs_t *before, const vlink_t *vl_before,
                      int state_before) {
  apb_in_t *in = &m->apb;
  m->access_next = in->psel && !in->penable;
  if (!m->access_next) return;
  m->access_write = in->pwrite;
  m->access_addr = in->paddr;
  m->access_wdata = in->pwdata;
  m->access_strb = in->pstrb;
  m->access_error = reg_read(before, vl_before, state_before, in->paddr, &m->access_rdata);
  m->access_error = m->access_error != 0;
  if (m->access_error) m->access_rdata = 0;
  m->access_refused = 0;
}

/* decisions that use the state of the access-phase cycle */
static void apb_access_state(model_t *m) {
  if (!m->access_next || m->access_error || !m->access_write) return;
  int row = map_row_of(m->access_addr);
  if (row < 0) return;
  uint32_t after = merge_strobes(m->regs.map[row], m->access_wdata, m->access_strb);
  if (map_write_refused(m, row, after)) {
    m->access_error = 1;
    m->access_refused = 1;
  }
}

/* the edge */

static void outputs(model_t *m) {
  for (int s = 0; s < STACKS; s++) {
    stack_out_t *o = &m->sout[s];
    o->state_sts = active(m, s) ? m->reg_state : LINK_RESET;
    o->nio = m->nio_active[s] && m->ain.nio;
    o->pl_valid = m->rx_beat0_due[s] || m->rx_beat1_due[s] == 2;
    if (m->rx_beat0_due[s]) o->pl_data = m->rx_beat0_out[s];
    else if (m->rx_beat1_due[s] == 2) o->pl_data = m->rx_beat1[s];
    serial_t *r = &m->rx_serial[s];
    o->dllp_valid = r->busy;
    o->dllp = r->busy ? (uint32_t)((uint64_t)r->value >> (m->dllp_w * r->beat)) : 0;
    if (m->dllp_w == 16) o->dllp &= 0xFFFFu;
    o->dllp_ofc = r->busy && r->ofc;
  }
  m->aout.lp_valid = m->out.valid;
  if (m->out.valid) m->aout.lp_data = m->out.data[m->out.beat];
  m->aout.dllp_valid = m->serial.busy;
  m->aout.dllp = m->serial.busy
                     ? (uint32_t)((uint64_t)m->serial.value >> (m->dllp_w * m->serial.beat))
                     : 0;
  if (m->dllp_w == 16) m->aout.dllp &= 0xFFFFu;
  m->aout.dllp_ofc = m->serial.busy && m->serial.ofc;
}

static void remember(model_t *m) {
  int slot = (int)(m->edge % HISTORY);
  m->history[slot] = m->regs;
  m->irq_history[slot] = m->irq;
}

int ptm_arb_ref_edge(void *handle, int rst_n) {
  model_t *m = handle;
  m->edge++;
  m->notes = 0;
  m->message[0] = '\0';

  if (!rst_n) {
    apb_in_t held = m->apb;
    reset_all(m);
    m->in_reset = 1;
    m->ever_reset = 1;
    m->irq = 0;
    m->apb = held;
    outputs(m);
    m->access_now = 0;
    for (int s = 0; s < STACKS; s++) m->sout[s].nio = 0;
    remember(m);
    /* a setup phase in the last cycle of reset reads the reset values */
    vlink_t none[STACKS];
    memset(none, 0, sizeof(none));
    apb_setup(m, &m->regs, none, LINK_RESET);
    apb_access_state(m);
    m->access_now = m->access_next;
    m->access_next = 0;
    return m->notes;
  }
  m->in_reset = 0;

  regs_t before = m->regs;
  /* In one cycle a grant comes first, then a received message, then the enable of that cycle.
     So grants and messages at this edge see the enables of the cycle before. */
  m->ctrl_applied = m->ctrl_cycle;
  m->ctrl_cycle = before.ctrl;
  vlink_t vl_before[STACKS];
  memcpy(vl_before, m->vl, sizeof(vl_before));
  int state_before = m->reg_state;
  /* the adapter's state of this cycle overrides grants, messages and enables */
  int adapter_down = link_down(m->ain.state);
  int was_active[STACKS];
  for (int s = 0; s < STACKS; s++) was_active[s] = active(m, s);
  for (int s = 0; s < STACKS; s++) m->nio_active[s] = was_active[s];
  int irq_next = (m->regs.err & m->regs.irq_en) != 0;

  /* APB write in the access phase that ends at this edge */
  int write_now = m->access_now && m->access_write && m->apb.psel && m->apb.penable;

  /* stack ingress and DLLP beats of the cycle */
  for (int s = 0; s < STACKS; s++) ingress_accept(m, s);

  /* output register and start edge */
  int messages = transmit_flits(m);

  /* DLLP merge: take, then accept, then collect */
  serializer_edge(m);
  for (int s = 0; s < STACKS; s++) {
    m->accepting[s] = m->pending[s];
    m->pending[s].valid = 0;
    dllp_accept(m, s);
    dllp_collect(m, s);
  }

  /* receive */
  int taken = receive_flits(m);
  receive_dllps(m);

  /* register writes */
  if (write_now) apb_write(m);

  /* virtual link states */
  for (int s = 0; s < STACKS; s++) {
    vlink_t *v = &m->vl[s];
    int enabled = !!(m->ctrl_cycle & PTM_ARB_CTRL_EN(s));
    if (adapter_down) {
      v->sent = 0;
      v->got = 0;
      v->reset_owed = 0;
      continue;
    }
    if (messages & (1 << s)) v->sent = 1;
    if (messages & (4 << s)) v->reset_owed = 0;
    if (taken && ((taken >> 8) & 1) == s) message_taken(m, s, taken & 0xFF);
    if (!enabled) {
      if (v->sent && v->got) end_session(m, s);
    }
  }
  for (int s = 0; s < STACKS; s++) {
    if (was_active[s] && !active(m, s)) leave_active(m, s);
    if (adapter_down && !was_active[s]) flush_dllps(m, s);
  }

  m->reg_state = m->ain.state;

  /* receive routing and DLLP lookup use the state of the new cycle */
  if (m->rx_have0) rx_route(m);
  rx_lookup_now(m);

  /* APB access phase of the new cycle */
  apb_setup(m, &before, vl_before, state_before);
  apb_access_state(m);
  m->access_now = m->access_next;
  m->access_next = 0;

  m->irq = irq_next;
  outputs(m);
  remember(m);
  return m->notes;
}

/* checks */

int ptm_arb_ref_check_stack(void *handle, int stack, int rst_n, int pl_trdy, int pl_valid,
                            const uint32_t *pl_data, int dllp_valid, uint32_t dllp,
                            int dllp_ofc, int state_sts, int nio_req) {
  model_t *m = handle;
  int s = stack & 1;
  stack_out_t *o = &m->sout[s];
  int errors = 0;
  if (s == 0) m->message[0] = '\0';
  if (!m->ever_reset) return 0;
  if (!rst_n && pl_trdy) {
    note(m, "s%d_pl_trdy high while rst_n is low", s);
    errors++;
  }
  if (pl_trdy && (state_sts != LINK_ACTIVE || !active(m, s))) {
    note(m, "s%d_pl_trdy high while s%d_pl_state_sts shows %d", s, s, state_sts);
    errors++;
  }
  if (state_sts != o->state_sts) {
    note(m, "s%d_pl_state_sts expected %d seen %d", s, o->state_sts, state_sts);
    errors++;
  }
  if (nio_req != o->nio) {
    note(m, "s%d_pl_nio_req expected %d seen %d", s, o->nio, nio_req);
    errors++;
  }
  if (pl_valid != o->pl_valid) {
    note(m, "s%d_pl_valid expected %d seen %d", s, o->pl_valid, pl_valid);
    errors++;
  } else if (pl_valid && !beat_equal(&o->pl_data, pl_data)) {
    beat_diff(m, s ? "s1_pl_data" : "s0_pl_data", &o->pl_data, pl_data);
    errors++;
  }
  if (dllp_valid != o->dllp_valid) {
    note(m, "s%d_pl_dllp_valid expected %d seen %d", s, o->dllp_valid, dllp_valid);
    errors++;
  } else if (dllp_valid && (dllp != o->dllp || !!dllp_ofc != !!o->dllp_ofc)) {
    note(m, "s%d_pl_dllp expected %0*x ofc %d seen %0*x ofc %d", s, m->dllp_w / 4, o->dllp,
         o->dllp_ofc, m->dllp_w / 4, dllp, dllp_ofc);
    errors++;
  }
  return errors;
}

int ptm_arb_ref_check_adapter(void *handle, int lp_valid, const uint32_t *lp_data,
                              int dllp_valid, uint32_t dllp, int dllp_ofc) {
  model_t *m = handle;
  adapter_out_t *o = &m->aout;
  int errors = 0;
  if (!m->ever_reset) return 0;
  if (lp_valid != o->lp_valid) {
    note(m, "ad_lp_valid expected %d seen %d", o->lp_valid, lp_valid);
    errors++;
  } else if (lp_valid && !beat_equal(&o->lp_data, lp_data)) {
    beat_diff(m, "ad_lp_data", &o->lp_data, lp_data);
    errors++;
  }
  if (dllp_valid != o->dllp_valid) {
    note(m, "ad_lp_dllp_valid expected %d seen %d", o->dllp_valid, dllp_valid);
    errors++;
  } else if (dllp_valid && (dllp != o->dllp || !!dllp_ofc != !!o->dllp_ofc)) {
    note(m, "ad_lp_dllp expected %0*x ofc %d seen %0*x ofc %d", m->dllp_w / 4, o->dllp,
         o->dllp_ofc, m->dllp_w / 4, dllp, dllp_ofc);
    errors++;
  }
  return errors;
}

static int read_matches(const model_t *m, int addr, uint32_t seen, int64_t setup_edge) {
  vlink_t none[STACKS];
  memset(none, 0, sizeof(none));
  for (int64_t e = setup_edge - READ_SLACK; e <= setup_edge + READ_SLACK; e++) {
    if (e < 0 || e > m->edge || m->edge - e >= HISTORY) continue;
    uint32_t value;
    reg_read(&m->history[e % HISTORY], none, 0, addr, &value);
    if (value == seen) return 1;
  }
  return 0;
}

int ptm_arb_ref_check_apb(void *handle, int rst_n, int pready, int pslverr, uint32_t prdata,
                          int irq) {
  model_t *m = handle;
  int errors = 0;
  if (!m->ever_reset) return 0;
  if (pready != rst_n) {
    note(m, "pready expected %d seen %d", rst_n, pready);
    errors++;
  }

  /* irq against the values around this cycle, checked a few edges late */
  m->irq_seen[m->edge % HISTORY] = irq;
  int64_t late = m->edge - READ_SLACK;
  if (late > 0 && !m->in_reset) {
    int seen = m->irq_seen[late % HISTORY];
    int ok = 0;
    for (int64_t e = late - READ_SLACK; e <= m->edge; e++)
      if (e >= 0 && m->irq_history[e % HISTORY] == seen) ok = 1;
    if (!ok) {
      note(m, "irq %d at edge %lld, the model has %d", seen, (long long)late,
           m->irq_history[late % HISTORY]);
      errors++;
    }
  }

  /* reads of counters and ERR_STATUS wait for the edges after them */
  for (int i = 0; i < HISTORY; i++) {
    read_check_t *r = &m->reads[i];
    if (!r->valid || r->setup_edge + READ_SLACK > m->edge) continue;
    r->valid = 0;
    if (!read_matches(m, r->addr, r->seen, r->setup_edge)) {
      uint32_t value;
      reg_read(&m->history[r->setup_edge % HISTORY], m->vl, 0, r->addr, &value);
      note(m, "read of %03x in the setup cycle of edge %lld returned %08x, the model has %08x",
           r->addr, (long long)r->setup_edge, r->seen, value);
      errors++;
    }
  }

  if (!m->access_now || !rst_n) return errors;
  if (pslverr != m->access_error) {
    note(m, "pslverr of the access to %03x expected %d seen %d", m->access_addr,
         m->access_error, pslverr);
    errors++;
  }
  if (m->access_write) return errors;
  if (m->access_error) {
    if (prdata != 0) {
      note(m, "prdata of the refused read of %03x expected 0 seen %08x", m->access_addr, prdata);
      errors++;
    }
  } else if (volatile_reg(m->access_addr)) {
    for (int i = 0; i < HISTORY; i++) {
      if (m->reads[i].valid) continue;
      m->reads[i].valid = 1;
      m->reads[i].addr = m->access_addr;
      m->reads[i].seen = prdata;
      m->reads[i].setup_edge = m->edge - 1;
      break;
    }
  } else if (prdata != m->access_rdata) {
    note(m, "prdata of %03x expected %08x seen %08x", m->access_addr, m->access_rdata, prdata);
    errors++;
  }
  return errors;
}

/* figures and constants */

int64_t ptm_arb_ref_stat(void *handle, int stack, int which) {
  model_t *m = handle;
  int s = stack & 1;
  if (which < 0 || which >= PTM_ARB_REF_STAT_NUM) return -1;
  return m->stat[s][which];
}


#define CONST(name) {#name, (int)(name)}

static const struct {
  const char *name;
  int value;
} constants[] = {
    CONST(PTM_ARB_ID),
    CONST(PTM_ARB_CTRL),
    CONST(PTM_ARB_STATUS),
    CONST(PTM_ARB_IRQ_EN),
    CONST(PTM_ARB_ERR_STATUS),
    CONST(PTM_ARB_WEIGHT),
    CONST(PTM_ARB_CNT_RX_UNMAPPED),
    CONST(PTM_ARB_CNT_RX_PARTIAL),
    CONST(PTM_ARB_MAP_BASE),
    CONST(PTM_ARB_CNT_BASE),
    CONST(PTM_ARB_CNT_STACK_STRIDE),
    CONST(PTM_ARB_ID_VALUE),
    CONST(PTM_ARB_MAP_ROWS),
    CONST(PTM_ARB_MAP_REPLACE),
    CONST(PTM_ARB_MAP_OFC),
    CONST(PTM_ARB_MAP_VALID),
    CONST(PTM_ARB_MAP_STACK_SHIFT),
    CONST(PTM_ARB_MAP_XOR_SHIFT),
    CONST(PTM_ARB_MAP_MASK_SHIFT),
    CONST(PTM_ARB_MAP_MATCH_SHIFT),
    CONST(PTM_ARB_STACK_CNT_NUM),
    CONST(PTM_ARB_STACK_ERR_NUM),
    CONST(PTM_ARB_ERR_RX_UNMAPPED),
    CONST(PTM_ARB_ERR_RX_PARTIAL),
    CONST(PTM_ARB_ERR_MAP_REFUSED),
    CONST(PTM_ARB_ERR_ALL),
    CONST(PTM_ARB_MSG_ACTIVE),
    CONST(PTM_ARB_MSG_RESET),
    CONST(PTM_ARB_CNT_FLIT_TX),
    CONST(PTM_ARB_CNT_FLIT_RX),
    CONST(PTM_ARB_CNT_FLIT_FLUSH),
    CONST(PTM_ARB_CNT_FLIT_RX_DROP),
    CONST(PTM_ARB_CNT_FLIT_BITS),
    CONST(PTM_ARB_CNT_MSG_TX),
    CONST(PTM_ARB_CNT_MSG_RX),
    CONST(PTM_ARB_CNT_MSG_BAD),
    CONST(PTM_ARB_CNT_DLLP_IN),
    CONST(PTM_ARB_CNT_DLLP_TX),
    CONST(PTM_ARB_CNT_DLLP_REPLACED),
    CONST(PTM_ARB_CNT_DLLP_MALFORMED),
    CONST(PTM_ARB_CNT_DLLP_UNMAPPED),
    CONST(PTM_ARB_CNT_DLLP_FULL),
    CONST(PTM_ARB_CNT_DLLP_OFC_CHANGE),
    CONST(PTM_ARB_CNT_DLLP_FLUSH),
    CONST(PTM_ARB_CNT_RX_DLLP_FWD),
    CONST(PTM_ARB_CNT_RX_DLLP_DROP),
    CONST(PTM_ARB_CNT_RX_DLLP_MALFORMED),
    CONST(PTM_ARB_ERR_DLLP_MALFORMED),
    CONST(PTM_ARB_ERR_DLLP_UNMAPPED),
    CONST(PTM_ARB_ERR_DLLP_FULL),
    CONST(PTM_ARB_ERR_DLLP_OFC_CHANGE),
    CONST(PTM_ARB_ERR_FLIT_BITS),
    CONST(PTM_ARB_ERR_MSG_BAD),
    CONST(PTM_ARB_ERR_RX_DROP),
    CONST(PTM_ARB_ERR_RX_DLLP_MALFORMED),
};

/* -1 for a name the header does not have, so a typo in the bench fails loudly */
int ptm_arb_ref_const(const char *name) {
  for (size_t i = 0; i < sizeof(constants) / sizeof(constants[0]); i++)
    if (strcmp(constants[i].name, name) == 0) return constants[i].value;
  fprintf(stderr, "ptm_arb_ref_const: no constant %s\n", name);
  return -1;
}
