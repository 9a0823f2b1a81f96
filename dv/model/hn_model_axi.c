/* Pavlodar-HN home model: memory master, I/O slave and maintenance ranges */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "hn_model_int.h"

#define AXI_LEN_LINE 1
#define AXI_SIZE_32B 5
#define AXI_BURST_INCR 1
#define AXI_RESP_SLVERR 2
#define ID_KIND_LINE 0
#define ID_KIND_DIR 1

#define TRACE(...)                             \
  do {                                         \
    if (hn.trace) {                            \
      printf("hn_model: cycle %lld ", hn.now); \
      printf(__VA_ARGS__);                     \
      printf("\n");                            \
    }                                          \
  } while (0)

/* ------------------------------------------------------------------ */
/* Housekeeping */

static void free_beats(wbeat_t **head, wbeat_t **tail) {
  while (*head) {
    wbeat_t *next = (*head)->next;
    free(*head);
    *head = next;
  }
  *tail = NULL;
}

/* ------------------------------------------------------------------ */
/* Directory block fills */

static uint64_t block_hash(uint64_t blk) {
  blk ^= blk >> 31;
  blk *= 0x9e3779b97f4a7c15ULL;
  return blk ^ (blk >> 29);
}

/* A line's entry sits at DIR_BASE + L x 4, so its block is L / 16 */
uint64_t hn_block_of(uint64_t lidx) { return lidx >> 4; }

static bfill_t *fill_rec(uint64_t blk, int create) {
  bfill_t *f;
  uint64_t h;

  if (!hn.n_bfill_buckets) {
    if (!create) return NULL;
    hn.n_bfill_buckets = 8192;
    hn.bfills = (bfill_t **)calloc((size_t)hn.n_bfill_buckets, sizeof *hn.bfills);
  }
  h = block_hash(blk) % (uint64_t)hn.n_bfill_buckets;
  for (f = hn.bfills[h]; f; f = f->next)
    if (f->blk == blk) return f;
  if (!create) return NULL;
  f = (bfill_t *)calloc(1, sizeof *f);
  f->blk = blk;
  f->next = hn.bfills[h];
  hn.bfills[h] = f;
  return f;
}

const bfill_t *hn_fills(uint64_t blk) { return fill_rec(blk, 0); }

static void fill_issued(uint64_t blk) {
  bfill_t *f = fill_rec(blk, 1);

  if (f->n == FILL_HIST) {
    memmove(f->ar, f->ar + 1, (FILL_HIST - 1) * sizeof f->ar[0]);
    memmove(f->done, f->done + 1, (FILL_HIST - 1) * sizeof f->done[0]);
    f->n--;
  }
  f->ar[f->n] = hn.now;
  f->done[f->n] = -1;
  f->n++;
}

/* Fills of one block return in order */
static void fill_returned(uint64_t blk) {
  bfill_t *f = fill_rec(blk, 0);

  for (int i = 0; f && i < f->n; i++) {
    if (f->done[i] < 0) {
      f->done[i] = hn.now;
      return;
    }
  }
}

static void free_fills(void) {
  for (int i = 0; i < hn.n_bfill_buckets; i++) {
    while (hn.bfills[i]) {
      bfill_t *next = hn.bfills[i]->next;
      free(hn.bfills[i]);
      hn.bfills[i] = next;
    }
  }
  free(hn.bfills);
  hn.bfills = NULL;
  hn.n_bfill_buckets = 0;
}

void hn_axi_reset(void) {
  free_fills();
  while (hn.mreads) {
    mread_t *next = hn.mreads->all_next;
    free(hn.mreads);
    hn.mreads = next;
  }
  while (hn.w_head) {
    wexp_t *next = hn.w_head->next;
    free(hn.w_head);
    hn.w_head = next;
  }
  hn.w_tail = NULL;
  free_beats(&hn.wb_head, &hn.wb_tail);
  free_beats(&hn.sw_early_head, &hn.sw_early_tail);
  while (hn.ranges) {
    mrange_t *next = hn.ranges->next;
    free(hn.ranges->done);
    free(hn.ranges);
    hn.ranges = next;
  }
  memset(hn.ar_by_id, 0, sizeof hn.ar_by_id);
  memset(hn.aw_open, 0, sizeof hn.aw_open);
  memset(hn.s_b_head, 0, sizeof hn.s_b_head);
  memset(hn.s_r_head, 0, sizeof hn.s_r_head);
  hn.s_w_head = NULL;
}

/* Reads whose data is in and whose request is gone */
void hn_axi_purge(void) {
  mread_t **pp = &hn.mreads;

  while (*pp) {
    mread_t *m = *pp;
    if (m->done && (m->released || m->dir)) {
      *pp = m->all_next;
      free(m);
      continue;
    }
    pp = &m->all_next;
  }
}

static int in_carveout(uint64_t addr) {
  return hn.cfg_valid && addr >= hn.dir_base &&
         addr < hn.dir_base + hn.dir_blocks * 64;
}

static void check_burst(const char *ch, int id, uint64_t addr, int len,
                        int size, int burst) {
  if (len != AXI_LEN_LINE || size != AXI_SIZE_32B || burst != AXI_BURST_INCR ||
      (addr & 63))
    hn_err(NULL, addr >> 6,
           "%s id 0x%02x addr 0x%llx len %d size %d burst %d is not one "
           "aligned 64-byte line",
           ch, id, (unsigned long long)addr, len, size, burst);
}

/* A line access must stay outside the directory carve-out and inside the
 * covered range */
static void check_line_addr(const char *ch, uint64_t addr) {
  uint64_t lidx = addr >> 6;

  if (!hn.cfg_valid) return;
  if (in_carveout(addr))
    hn_err(NULL, lidx, "%s of a line inside the directory carve-out", ch);
  else if ((lidx >> 4) >= hn.dir_blocks)
    hn_err(NULL, lidx, "%s of a line beyond the directory", ch);
}

static void check_dir_addr(const char *ch, uint64_t addr) {
  if (hn.cfg_valid && !in_carveout(addr))
    hn_err(NULL, addr >> 6, "directory %s at 0x%llx outside the carve-out", ch,
           (unsigned long long)addr);
}

/* ------------------------------------------------------------------ */
/* Memory master, reads */

static int pending_reader_besides_io(line_t *ln) {
  for (txn_t *t = ln->head; t; t = t->lnext) {
    plan_t p;
    if (t->phase != PH_PENDING || t->bad || t->kind == OP_IO_READ) continue;
    hn_plan(&ln->st, t, &p);
    if (p.mem_rd) return 1;
  }
  return 0;
}

void hn_model_m_ar(long long cycle, int id, long long addr, int len, int size,
                   int burst) {
  uint64_t a = (uint64_t)addr;
  int kind = (id >> 6) & 3;
  mread_t *m;
  mread_t **pp;
  line_t *ln;
  int reported = 0;

  hn_at(cycle);
  TRACE("AR id 0x%02x addr 0x%llx", id, (unsigned long long)a);
  check_burst("AR", id, a, len, size, burst);

  m = (mread_t *)calloc(1, sizeof *m);
  m->id = id & (AXI_IDS - 1);
  m->lidx = a >> 6;
  m->cycle = hn.now;
  m->err_for = -1;
  m->len = len;
  m->all_next = hn.mreads;
  hn.mreads = m;
  for (pp = &hn.ar_by_id[m->id]; *pp; pp = &(*pp)->id_next) {
  }
  *pp = m;

  if (kind == ID_KIND_DIR) {
    m->dir = 1;
    check_dir_addr("read", a);
    if (in_carveout(a)) fill_issued((a - hn.dir_base) >> 6);
    return;
  }
  if (kind != ID_KIND_LINE) {
    hn_err(NULL, m->lidx, "AR id 0x%02x of no known kind", id);
    m->dir = 1;
    return;
  }
  check_line_addr("memory read", a);

  ln = hn_line(m->lidx, 1);
  {
    txn_t *first = NULL;
    for (txn_t *y = ln->head; y; y = y->lnext) {
      if (y->phase != PH_BOUND || !y->ar_left) continue;
      if (y->trk == (id & (TRK_MAX - 1))) {
        first = y;
        break;
      }
      if (!first) first = y;
    }
    if (!first) first = hn_stash_reader(ln, id & (TRK_MAX - 1));
    if (first) {
      hn_attach_mread(first, m);
      return;
    }
  }

  /* The tracker is held by a read request that has been decided and
   * still waits for its replies, so it has no read left to issue */
  {
    txn_t *y = hn.trk_map[id & (TRK_MAX - 1)];
    if (y && y->phase == PH_BOUND && !y->bad && hn_reads_ahead(y->kind) &&
        !y->ar_left && hn_inputs_left(y)) {
      hn_err(y, m->lidx,
             "memory read on tracker %d after the decision of its request, "
             "which %s",
             id & (TRK_MAX - 1), y->mr ? "has its read already" : "reads nothing");
      m->dropped = 1;
      m->dropped_for = y->serial;
      m->released = 1;
      return;
    }
  }

  /* The tracker of a discarded read ahead serves no other request until
   * that read is in. Its own request may read again after a recovery. */
  for (mread_t *d = hn.mreads; d && !reported; d = d->all_next) {
    if (d == m || !d->dropped || d->done || d->id != m->id) continue;
    if (d->dropped_for < 0 && d->lidx == m->lidx && hn_ahead_possible(ln)) continue;
    hn_err(NULL, m->lidx,
           "memory read on tracker %d while the read ahead (cycle %lld) "
           "dropped for #%d is still outstanding",
           id & (TRK_MAX - 1), d->cycle, d->dropped_for);
    reported = 1;
  }

  /* Nothing of the line may start while a request on it waits for its
   * replies. An atomic and an I/O write that share their first forward
   * are left out, because the model may have bound it to the wrong one. */
  for (txn_t *y = ln->head; y && !reported; y = y->lnext) {
    if (y->phase != PH_BOUND || y->bad || y->kind == OP_ATOMIC ||
        y->kind == OP_IO_WRITE || y->kind == OP_IO_READ || !hn_inputs_left(y))
      continue;
    hn_err(NULL, m->lidx,
           "memory read (id 0x%02x) of the line while #%d %s still waits for "
           "its replies",
           id, y->serial, hn_kind_name(y->kind));
    break;
  }

  /* unclaimed: it becomes the newest floating read of the line, and may
   * be the read ahead of a read request that waits for its decision */
  for (pp = &ln->floating; *pp; pp = &(*pp)->float_next) {
  }
  *pp = m;
  m->ahead = hn_ahead_possible(ln);

  if (!pending_reader_besides_io(ln)) {
    ev_t e = {EV_AR, 0, 0, 0, 0, 0, id & (TRK_MAX - 1)};
    for (txn_t *c = ln->head; c; c = c->lnext) {
      if (c->phase != PH_PENDING || c->bad || c->kind != OP_IO_READ) continue;
      if (hn_bind(ln, c, &e, 0, m)) return;
    }
  }
}

void hn_model_m_r(long long cycle, int id, int resp, int last, int user) {
  mread_t *m;
  int beat;

  hn_at(cycle);
  TRACE("R id 0x%02x resp %d last %d user %d", id, resp, last, user);
  m = hn.ar_by_id[id & (AXI_IDS - 1)];
  if (!m) {
    hn_err(NULL, 0, "memory R on id 0x%02x with no read outstanding", id);
    return;
  }
  beat = m->beats++;
  if (beat < 2 && (user || (resp & 2))) m->poison |= 1 << beat;
  if (!!last != (m->beats == m->len + 1))
    hn_err(m->owner, m->lidx, "memory R beat %d on id 0x%02x has RLAST %d", beat,
           id, last);
  if (m->beats >= m->len + 1) {
    m->done = 1;
    m->done_t = hn.now;
    if (m->dir && in_carveout(m->lidx << 6))
      fill_returned(((m->lidx << 6) - hn.dir_base) >> 6);
    hn.ar_by_id[m->id] = m->id_next;
    m->id_next = NULL;
    if (m->owner) hn_check_done(m->owner);
  }
}

/* ------------------------------------------------------------------ */
/* Memory master, writes */

static void match_w(void) {
  while (hn.w_head && hn.wb_head) {
    wexp_t *w = hn.w_head;
    wbeat_t *b = hn.wb_head;
    int beat = w->seen++;

    hn.wb_head = b->next;
    if (!hn.wb_head) hn.wb_tail = NULL;
    if (!w->any_mask) {
      uint64_t want = (w->mask >> (32 * (beat & 1))) & 0xffffffffULL;
      if ((b->strb & 0xffffffffULL) != want)
        hn_err(NULL, w->lidx,
               "memory W beat %d of #%d has WSTRB 0x%08llx, expected 0x%08llx",
               beat, w->serial, (unsigned long long)b->strb,
               (unsigned long long)want);
    }
    if (!!b->last != (w->seen == w->beats))
      hn_err(NULL, w->lidx, "memory W beat %d has WLAST %d", beat, b->last);
    if (((w->poison >> (beat & 1)) & 1) && !b->user)
      hn_err(NULL, w->lidx,
             "memory W beat %d of #%d dropped the poison of its data", beat,
             w->serial);
    free(b);
    if (w->seen >= w->beats) {
      hn.w_head = w->next;
      if (!hn.w_head) hn.w_tail = NULL;
      free(w);
    }
  }
}

static void push_wexp(wexp_t *w) {
  if (hn.w_tail)
    hn.w_tail->next = w;
  else
    hn.w_head = w;
  hn.w_tail = w;
  match_w();
}

/* A request of the line that was served before x and still owes its write.
 * Its tracker completed at the push, so x may hold that tracker now and the
 * AW names it. x was decided only after that request completed, so that
 * request's first output came before x's. */
static txn_t *served_before(const line_t *ln, const txn_t *x) {
  txn_t *z = NULL;

  for (txn_t *y = ln->head; y; y = y->lnext) {
    if (y == x || y->phase != PH_BOUND || y->bad || !y->wr_left) continue;
    if (y->trk >= 0 && y->trk != x->trk) continue;
    if (y->t_bind >= x->t_bind) continue;
    if (!z || y->t_bind < z->t_bind) z = y;
  }
  return z;
}

void hn_model_m_aw(long long cycle, int id, long long addr, int len, int size,
                   int burst) {
  uint64_t a = (uint64_t)addr;
  uint64_t lidx = a >> 6;
  int kind = (id >> 6) & 3;
  wexp_t *w;
  line_t *ln;
  txn_t *x = NULL;

  hn_at(cycle);
  TRACE("AW id 0x%02x addr 0x%llx", id, (unsigned long long)a);
  check_burst("AW", id, a, len, size, burst);
  hn.aw_open[id & (AXI_IDS - 1)]++;

  w = (wexp_t *)calloc(1, sizeof *w);
  w->beats = len + 1;
  w->lidx = lidx;
  w->any_mask = 1;
  if (kind == ID_KIND_DIR) {
    check_dir_addr("write", a);
    push_wexp(w);
    return;
  }
  if (kind != ID_KIND_LINE) {
    hn_err(NULL, lidx, "AW id 0x%02x of no known kind", id);
    push_wexp(w);
    return;
  }
  check_line_addr("memory write", a);

  /* The write belongs to the request on its own tracker, unless a request
   * served before that one still owes its write on the same tracker. The
   * line's list is in arrival order, and a request and an I/O write that
   * arrive close together may be allocated and served in either order, so
   * two of them can owe a write at once. Only a request whose tracker is
   * not yet known can take a write by its place in the list. */
  ln = hn_line(lidx, 1);
  for (txn_t *y = ln->head; y && !x; y = y->lnext)
    if (y->phase == PH_BOUND && y->wr_left && y->trk == (id & (TRK_MAX - 1)))
      x = y;
  if (x) {
    txn_t *z = served_before(ln, x);
    if (z) {
      TRACE("AW on tracker %d taken for #%d, served before #%d", x->trk,
            z->serial, x->serial);
      x = z;
    }
  }
  for (txn_t *y = ln->head; y && !x; y = y->lnext)
    if (y->phase == PH_BOUND && y->wr_left && y->trk < 0) x = y;
  if (!x) {
    ev_t e = {EV_AW, 0, 0, 0, 0, 0, id & (TRK_MAX - 1)};
    for (txn_t *c = ln->head; c && !x; c = c->lnext) {
      if (c->phase != PH_PENDING || c->bad || c->kind != OP_IO_WRITE) continue;
      if (hn_bind(ln, c, &e, 0, NULL)) x = c;
    }
  }
  /* otherwise the tracker check below reports the mismatch */
  for (txn_t *y = ln->head; y && !x; y = y->lnext)
    if (y->phase == PH_BOUND && y->wr_left) x = y;
  if (x && x->kind == OP_ATOMIC) {
    txn_t *w = hn_io_write_waiting(ln);
    if (w && hn_rebind(x, w)) x = w;
  }
  if (!x) {
    hn_err(NULL, lidx, "memory write that no request on the line owes (state %d)",
           ln->st.state);
    push_wexp(w);
    return;
  }

  if (!hn_write_ready(x))
    hn_err(x, lidx, "memory write issued before its line data was complete");
  hn_note_trk_at_aw(x, id & (TRK_MAX - 1));
  w->any_mask = 0;
  w->serial = x->serial;
  w->mask = x->wr_cond == WR_IO ? x->io_mask : LINE_MASK_ALL;
  if (x->kind == OP_ATOMIC)
    w->poison = (x->poison | (x->mr ? x->mr->poison : 0)) & 3;
  x->wr_left = 0;
  x->aw_seen = 1;
  push_wexp(w);
  hn_check_done(x);
}

void hn_model_m_w(long long cycle, long long strb, int last, int user) {
  wbeat_t *b = (wbeat_t *)calloc(1, sizeof *b);

  hn_at(cycle);
  b->strb = (uint64_t)strb;
  b->last = last;
  b->user = !!user;
  b->cycle = cycle;
  if (hn.wb_tail)
    hn.wb_tail->next = b;
  else
    hn.wb_head = b;
  hn.wb_tail = b;
  match_w();
}

void hn_model_m_b(long long cycle, int id, int resp) {
  hn_at(cycle);
  TRACE("B id 0x%02x resp %d", id, resp);
  if (hn.aw_open[id & (AXI_IDS - 1)] == 0) {
    hn_err(NULL, 0, "memory B on id 0x%02x with no write outstanding", id);
    return;
  }
  hn.aw_open[id & (AXI_IDS - 1)]--;
}

/* ------------------------------------------------------------------ */
/* I/O slave */

int hn_io_crosses(uint64_t addr, int len, int size) {
  uint64_t n;
  uint64_t aligned;
  uint64_t last;

  if (size < 0 || size > AXI_SIZE_32B) return 1;
  n = 1ULL << size;
  aligned = addr & ~(n - 1);
  last = aligned + (uint64_t)(len + 1) * n - 1;
  return (last >> 6) != (addr >> 6);
}

/* Bytes of the line written by one W beat; 1 if WSTRB strays outside them */
int hn_io_bytes(uint64_t addr, int len, int size, int beat, uint64_t strb,
                uint64_t *mask) {
  uint64_t n = 1ULL << size;
  uint64_t aligned = addr & ~(n - 1);
  uint64_t start = beat == 0 ? addr : aligned + (uint64_t)beat * n;
  uint64_t end = (start & ~(n - 1)) + n - 1;
  uint64_t lanes = 0;

  (void)len;
  for (uint64_t b = start; b <= end; b++) {
    lanes |= 1ULL << (b & 31);
    if ((strb >> (b & 31)) & 1) *mask |= 1ULL << (b & 63);
  }
  return (strb & 0xffffffffULL & ~lanes) != 0;
}

static txn_t *io_txn(int kind, int id, uint64_t addr, int len, int size,
                     int burst) {
  uint64_t line = (addr >> 6) & ((1ULL << 42) - 1);
  txn_t *x = hn_txn_new(kind, line);

  x->io_id = id & (IO_IDS - 1);
  x->io_addr = addr;
  x->io_len = len;
  x->io_size = size;
  x->io_cross = burst != AXI_BURST_INCR || hn_io_crosses(addr, len, size);
  x->bad = x->io_cross || hn_bad_line(line);
  /* The home allocates a write only once its data is in, so it joins the
   * line's order at its last W beat */
  if (!x->bad && kind == OP_IO_READ) hn_txn_link_line(x);
  return x;
}

static void fifo_push(txn_t **head, txn_t *x, int w_list) {
  txn_t **pp = head;
  while (*pp) pp = w_list ? &(*pp)->io_wnext : &(*pp)->io_next;
  *pp = x;
}

static void apply_sw(txn_t *x, uint64_t strb, int last) {
  int beat = x->io_w_seen++;

  if (!x->io_cross &&
      hn_io_bytes(x->io_addr, x->io_len, x->io_size, beat, strb, &x->io_mask))
    hn_err(x, x->lidx, "I/O W beat %d strobes bytes outside its transfer", beat);
  if (!!last != (beat == x->io_len))
    hn_err(x, x->lidx, "I/O W beat %d has WLAST %d, AWLEN is %d", beat, last,
           x->io_len);
  if (last || beat >= x->io_len) {
    x->io_w_done = 1;
    x->t_wdone = hn.now;
    if (!x->bad) hn_txn_link_line(x);
    hn.s_w_head = x->io_wnext;
    x->io_wnext = NULL;
    hn_check_done(x);
  }
}

static void drain_early_w(void) {
  while (hn.s_w_head && hn.sw_early_head) {
    wbeat_t *b = hn.sw_early_head;
    hn.sw_early_head = b->next;
    if (!hn.sw_early_head) hn.sw_early_tail = NULL;
    apply_sw(hn.s_w_head, b->strb, b->last);
    free(b);
  }
}

void hn_model_s_aw(long long cycle, int id, long long addr, int len, int size,
                   int burst, int user) {
  txn_t *x;

  hn_at(cycle);
  TRACE("I/O AW id %d addr 0x%llx len %d size %d user 0x%02x", id,
        (unsigned long long)addr, len, size, user);
  x = io_txn(OP_IO_WRITE, id, (uint64_t)addr, len, size, burst);
  /* a transfer answered with SLVERR does nothing, so its hint neither */
  if (((user >> 6) & 1) && !x->bad) {
    x->stash_tgt = user & 63;
    x->stash_st = SS_OPEN;
  }
  fifo_push(&hn.s_b_head[x->io_id], x, 0);
  fifo_push(&hn.s_w_head, x, 1);
  drain_early_w();
  hn_retry_window();
}

void hn_model_s_w(long long cycle, long long strb, int last) {
  hn_at(cycle);
  if (!hn.s_w_head) {
    wbeat_t *b = (wbeat_t *)calloc(1, sizeof *b);
    b->strb = (uint64_t)strb;
    b->last = last;
    b->cycle = cycle;
    if (hn.sw_early_tail)
      hn.sw_early_tail->next = b;
    else
      hn.sw_early_head = b;
    hn.sw_early_tail = b;
    return;
  }
  apply_sw(hn.s_w_head, (uint64_t)strb, last);
}

void hn_model_s_b(long long cycle, int id, int resp) {
  txn_t *x;
  ev_t e = {EV_SB, 0, 0, 0, 0, 0, -1};

  hn_at(cycle);
  TRACE("I/O B id %d resp %d", id, resp);
  x = hn.s_b_head[id & (IO_IDS - 1)];
  if (!x) {
    hn_err(NULL, 0, "I/O B on id %d with no write outstanding", id);
    return;
  }
  hn.s_b_head[x->io_id] = x->io_next;
  x->io_next = NULL;
  if (!x->io_w_done) hn_err(x, x->lidx, "I/O B before the last W beat");
  if (x->phase == PH_PENDING) {
    txn_t *z = hn_home_fwd_guess(x->ln, x);
    if (!z || !hn_rebind(z, x)) hn_bind(x->ln, x, &e, 1, NULL);
  }
  if (!x->io_left) {
    hn_err(x, x->lidx, "I/O B not expected");
    return;
  }
  if (x->reply_from)
    hn_err(x, x->lidx, "I/O B before the acknowledgements from 0x%04llx",
           (unsigned long long)x->reply_from);
  if (x->bad && resp != AXI_RESP_SLVERR)
    hn_err(x, x->lidx, "I/O write to a rejected address answered %d, not SLVERR",
           resp);
  if (!x->bad && resp != 0 && !hn.opt_poison)
    hn_err(x, x->lidx, "I/O write answered %d, not OKAY", resp);
  x->io_left = 0;
  hn_check_done(x);
}

void hn_model_s_ar(long long cycle, int id, long long addr, int len, int size,
                   int burst) {
  txn_t *x;

  hn_at(cycle);
  TRACE("I/O AR id %d addr 0x%llx len %d size %d", id,
        (unsigned long long)addr, len, size);
  x = io_txn(OP_IO_READ, id, (uint64_t)addr, len, size, burst);
  fifo_push(&hn.s_r_head[x->io_id], x, 0);
  hn_retry_window();
}

static mread_t *oldest_done_floating(const txn_t *x) {
  for (mread_t *m = x->ln ? x->ln->floating : NULL; m; m = m->float_next)
    if (m->done && m->err_for < 0 && m->cycle > x->t_in) return m;
  return NULL;
}

void hn_model_s_r(long long cycle, int id, int resp, int last) {
  txn_t *x;
  int beat;
  int poisoned;

  hn_at(cycle);
  TRACE("I/O R id %d resp %d last %d", id, resp, last);
  x = hn.s_r_head[id & (IO_IDS - 1)];
  if (!x) {
    hn_err(NULL, 0, "I/O R on id %d with no read outstanding", id);
    return;
  }
  if (x->phase == PH_PENDING) {
    ev_t e = {x->bad ? EV_SB : EV_SR, 0, 0, 0, 0, 0, -1};
    mread_t *m = oldest_done_floating(x);
    if (!x->bad && !m)
      hn_err(x, x->lidx, "I/O read data with no memory read or owner data behind it");
    hn_bind(x->ln, x, &e, 1, m);
  }
  beat = x->io_r_seen++;
  if (!x->io_left) {
    hn_err(x, x->lidx, "I/O R beat %d not expected", beat);
    return;
  }
  if (!x->bad && !hn_data_in(x))
    hn_err(x, x->lidx, "I/O R beat %d sent before the line was in", beat);
  poisoned = x->poison || (x->mr && x->mr->poison);
  if (x->bad) {
    if (resp != AXI_RESP_SLVERR)
      hn_err(x, x->lidx, "I/O read of a rejected address answered %d, not SLVERR",
             resp);
  } else if (poisoned) {
    if (resp != AXI_RESP_SLVERR && !hn.opt_poison)
      hn_err(x, x->lidx, "I/O read of poisoned data answered %d, not SLVERR", resp);
  } else if (resp != 0 && !hn.opt_poison) {
    hn_err(x, x->lidx, "I/O read answered %d, not OKAY", resp);
  }
  if (!!last != (beat == x->io_len))
    hn_err(x, x->lidx, "I/O R beat %d has RLAST %d, ARLEN is %d", beat, last,
           x->io_len);
  x->io_left--;
  if (!x->io_left) {
    hn.s_r_head[x->io_id] = x->io_next;
    x->io_next = NULL;
  }
  hn_check_done(x);
}

/* ------------------------------------------------------------------ */
/* Maintenance ranges */

void hn_model_maint(long long cycle, int inval, long long first_index,
                    long long last_index) {
  mrange_t *r = (mrange_t *)calloc(1, sizeof *r);
  mrange_t **pp = &hn.ranges;

  hn_at(cycle);
  TRACE("maintenance %s 0x%llx..0x%llx", inval ? "invalidate" : "flush",
        (unsigned long long)first_index, (unsigned long long)last_index);
  r->first = (uint64_t)first_index;
  r->last = (uint64_t)last_index;
  r->inval = inval;
  r->t_start = hn.now;
  r->open = 1;
  while (*pp) pp = &(*pp)->next;
  *pp = r;
  hn_retry_window();
}

static int range_has(const mrange_t *r, uint64_t lidx) {
  for (int i = 0; i < r->n_done; i++)
    if (r->done[i] == lidx) return 1;
  return 0;
}

static void range_add(mrange_t *r, uint64_t lidx) {
  if (r->n_done == r->cap_done) {
    r->cap_done = r->cap_done ? r->cap_done * 2 : 16;
    r->done = (uint64_t *)realloc(r->done, (size_t)r->cap_done * sizeof *r->done);
  }
  r->done[r->n_done++] = lidx;
}

txn_t *hn_maint_fwd(line_t *ln, const ev_t *e) {
  for (mrange_t *r = hn.ranges; r; r = r->next) {
    txn_t *x;
    if (!r->open || ln->lidx < r->first || ln->lidx > r->last) continue;
    if (range_has(r, ln->lidx)) continue;
    x = hn_txn_new(r->inval ? OP_INVAL : OP_FLUSH, hn_rebuild(ln->lidx));
    hn_txn_link_line(x);
    if (hn_bind(ln, x, e, 0, NULL)) {
      range_add(r, ln->lidx);
      return x;
    }
    hn_unlink_line(x);
    x->phase = PH_GONE;
    x->t_done = hn.now;
  }
  return NULL;
}

void hn_maint_close(mrange_t *r) {
  r->open = 0;
  for (int i = 0; i < hn.n_buckets; i++) {
    for (line_t *ln = hn.lines[i]; ln; ln = ln->hnext) {
      if (ln->lidx < r->first || ln->lidx > r->last) continue;
      if (range_has(r, ln->lidx) || ln->st.state == HN_DIR_I) continue;
      if (ln->t_left_i < r->t_start)
        hn_err(NULL, ln->lidx,
               "%s range finished but the line stayed cached in state %d",
               r->inval ? "invalidate" : "flush", ln->st.state);
    }
  }
}

void hn_model_maint_done(long long cycle) {
  hn_at(cycle);
  for (mrange_t *r = hn.ranges; r; r = r->next) {
    if (r->open) {
      hn_maint_close(r);
      return;
    }
  }
  hn_err(NULL, 0, "maintenance finished with none open");
}

/* ------------------------------------------------------------------ */
/* End of test */

void hn_axi_finish(void) {
  for (int i = 0; i < hn.n_buckets; i++) {
    for (line_t *ln = hn.lines[i]; ln; ln = ln->hnext) {
      hn_settle_error_reads(ln, 1);
      for (mread_t *m = ln->floating; m; m = m->float_next) {
        if (m->err_early)
          hn_err(NULL, ln->lidx, "memory read (id 0x%02x, cycle %lld) that no "
                 "request needed, whose data came after #%d was answered "
                 "with ERROR", m->id, m->cycle, m->err_early);
        else
          hn_err(NULL, ln->lidx, "memory read (id 0x%02x, cycle %lld) that no "
                 "request needed", m->id, m->cycle);
      }
    }
  }
  for (int id = 0; id < AXI_IDS; id++)
    if (hn.ar_by_id[id])
      hn_err(hn.ar_by_id[id]->owner, hn.ar_by_id[id]->lidx,
             "memory read on id 0x%02x never returned its data", id);
  if (hn.w_head)
    hn_err(NULL, hn.w_head->lidx, "memory write never got all its W beats");
  if (hn.wb_head) hn_err(NULL, 0, "memory W beats without an AW");
  if (hn.sw_early_head) hn_err(NULL, 0, "I/O W beats without an AW");
}
