/* Pavlodar-HN home transaction-level model: directory, line order and the
 * agent channels */

/*
 * The model keeps one directory entry per line and the open requests of
 * each line. A request is bound to a directory state when the first
 * transfer that belongs to it is seen at the ports; the plan for that state
 * then lists every message the home still owes and every input it waits
 * for. Requests that only draw a WB_ACK or ERROR need no agent round trip,
 * so their answer can trail the next request of the line; when a transfer
 * cannot be explained otherwise, such requests are applied first.
 *
 * Choices made where the specification leaves room:
 *  - A FWD with to_home = 1 is matched by line address, not by requester.
 *  - With to_home = 1 the owner sends exactly two DAT_WB_DATA beats, also
 *    when its reply is PUTS or PUTX.
 *  - DATA_S, DATA_E, UPG_ACK, DBID and ATOMIC_RESULT carry the home
 *    tracker in trk; WB_ACK and ERROR may carry anything there.
 *  - A memory beat is cut through to DATA out one cycle after R at the
 *    earliest, never in the same cycle.
 *  - An I/O B response follows every reply the operation waits for; the
 *    memory write may still be queued. An I/O write on a line in S may
 *    write memory before the acknowledgements are in.
 *  - A retried ATOMIC may be granted by an atomic-only or by a class grant.
 *  - An I/O transfer that crosses a line, or an address the home rejects,
 *    gets SLVERR and never reaches a line. Only INCR bursts are modelled.
 *  - A recovery runs without a tracker of its own, and a RAS range uses at
 *    most two trackers while it is open.
 *  - An I/O write takes its place in the line's order at its last W beat.
 */

#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "hn_model_int.h"

model_t hn_model_ctx;

static const char *const req_name[] = {"GETS",    "GET_INSTR", "GETX",
                                       "UPGRADE", "PUTX",      "EJECT",
                                       "ATOMIC"};
static const char *const fwd_name[] = {"FWD_GETS", "FWD_GET_INSTR",
                                       "FWD_GETX", "INV", "RECALL"};
static const char *const rsp_name[] = {
    "RETRY",   "CRD_GRANT",   "DBID",          "WB_ACK",  "UPG_ACK",
    "ERROR",   "ACCEPTS",     "PUTS",          "EJECT",   "PUTX",
    "INV_ACK", "RECALL_ACK",  "RECALL_DATA",   "COMP_ACK", "STASH_KEPT",
    "STASH_DROPPED"};
static const char *const dat_name[] = {"DATA_S",  "DATA_E",     "ATOMIC_RESULT",
                                       "WB_DATA", "OPERAND",    "OWNER_DATA",
                                       "DATA_STASH"};
static const char *const state_name[] = {"I", "S", "P", "PS"};

#define NAME(tab, v) \
  ((v) >= 0 && (v) < (int)(sizeof(tab) / sizeof(tab[0])) ? tab[v] : "?")

const char *hn_kind_name(int kind) {
  switch (kind) {
    case OP_IO_READ:
      return "IO_READ";
    case OP_IO_WRITE:
      return "IO_WRITE";
    case OP_FLUSH:
      return "FLUSH";
    case OP_INVAL:
      return "INVAL";
    case OP_RECOVER:
      return "RECOVER";
    default:
      return NAME(req_name, kind);
  }
}

static int popcount(amask_t v) { return __builtin_popcountll(v); }

static int is_home_op(int kind) { return kind >= OP_IO_READ; }

static int retriable(const txn_t *x) {
  return !x->granted && !is_home_op(x->kind) && x->kind != OP_PUTX &&
         x->kind != OP_EJECT;
}

static int qos_class(int qos) { return qos >= QOS_CLASSES ? QOS_CLASSES - 1 : qos; }

/* ------------------------------------------------------------------ */
/* Reporting */

static void describe(const txn_t *x, char *buf, size_t n) {
  if (!x) {
    buf[0] = 0;
    return;
  }
  if (x->kind == OP_IO_WRITE && x->stash_tgt >= 0)
    snprintf(buf, n, " [%s id %d stash to %d, #%d]", hn_kind_name(x->kind),
             x->io_id, x->stash_tgt, x->serial);
  else if (x->kind == OP_IO_READ || x->kind == OP_IO_WRITE)
    snprintf(buf, n, " [%s id %d, #%d]", hn_kind_name(x->kind), x->io_id,
             x->serial);
  else if (is_home_op(x->kind))
    snprintf(buf, n, " [%s, #%d]", hn_kind_name(x->kind), x->serial);
  else
    snprintf(buf, n, " [%s src %d txn %d, #%d]", hn_kind_name(x->kind), x->src,
             x->tid, x->serial);
}

void hn_err(const txn_t *x, uint64_t lidx, const char *fmt, ...) {
  char msg[512];
  char who[96];
  va_list ap;

  hn.errors++;
  if (hn.printed >= hn.max_print) return;
  hn.printed++;
  va_start(ap, fmt);
  vsnprintf(msg, sizeof msg, fmt, ap);
  va_end(ap);
  describe(x, who, sizeof who);
  printf("hn_model: ERROR cycle %lld line 0x%llx%s: %s\n", hn.now,
         (unsigned long long)lidx, who, msg);
  if (hn.printed == hn.max_print)
    printf("hn_model: later errors are counted, not printed\n");
}

/* An inbound transfer from agent src that the home must drop */
void hn_bad_input(int src, const char *fmt, ...) {
  char msg[512];
  va_list ap;

  va_start(ap, fmt);
  vsnprintf(msg, sizeof msg, fmt, ap);
  va_end(ap);
  hn.bad_inputs++;
  hn.bad_src = src;
  if (hn.opt_bad_input) {
    if (hn.trace) printf("hn_model: cycle %lld dropped input: %s\n", hn.now, msg);
    return;
  }
  hn_err(NULL, 0, "unexpected input: %s", msg);
}

#define TRACE(...)                                 \
  do {                                             \
    if (hn.trace) {                                \
      printf("hn_model: cycle %lld ", hn.now);     \
      printf(__VA_ARGS__);                         \
      printf("\n");                                \
    }                                              \
  } while (0)

/* ------------------------------------------------------------------ */
/* Addresses */

uint64_t hn_lidx(uint64_t line) { return (line >> 3) & ((1ULL << 39) - 1); }

static int slice_bits(uint64_t lidx) {
  int bits = 0;
  for (int k = 0; k < 3; k++)
    bits |= __builtin_parityll(lidx & hn.hash[k]) << k;
  return hn.slice ^ bits;
}

uint64_t hn_rebuild(uint64_t lidx) {
  return (lidx << 3) | (uint64_t)(hn.cfg_valid ? slice_bits(lidx) : 0);
}

int hn_bad_line(uint64_t line) {
  uint64_t lidx = hn_lidx(line);
  uint64_t byte = lidx << 6;

  if (!hn.cfg_valid) return 0;
  if ((int)(line & 7) != slice_bits(lidx)) return 1;
  if ((lidx >> 4) >= hn.dir_blocks) return 1;
  if (byte >= hn.dir_base && byte < hn.dir_base + hn.dir_blocks * 64) return 1;
  return 0;
}

/* ------------------------------------------------------------------ */
/* Lines and transactions */

static uint64_t hash64(uint64_t v) {
  v ^= v >> 33;
  v *= 0xff51afd7ed558ccdULL;
  v ^= v >> 33;
  return v;
}

static void grow_lines(void) {
  int n = hn.n_buckets ? hn.n_buckets * 4 : 4096;
  line_t **b = (line_t **)calloc((size_t)n, sizeof *b);

  for (int i = 0; i < hn.n_buckets; i++) {
    line_t *ln = hn.lines[i];
    while (ln) {
      line_t *next = ln->hnext;
      uint64_t h = hash64(ln->lidx) % (uint64_t)n;
      ln->hnext = b[h];
      b[h] = ln;
      ln = next;
    }
  }
  free(hn.lines);
  hn.lines = b;
  hn.n_buckets = n;
}

line_t *hn_line(uint64_t lidx, int create) {
  uint64_t h;
  line_t *ln;

  if (!hn.n_buckets) {
    if (!create) return NULL;
    grow_lines();
  }
  h = hash64(lidx) % (uint64_t)hn.n_buckets;
  for (ln = hn.lines[h]; ln; ln = ln->hnext)
    if (ln->lidx == lidx) return ln;
  if (!create) return NULL;
  if (hn.n_lines >= hn.n_buckets * 2) {
    grow_lines();
    h = hash64(lidx) % (uint64_t)hn.n_buckets;
  }
  ln = (line_t *)calloc(1, sizeof *ln);
  ln->lidx = lidx;
  ln->st.state = HN_DIR_I;
  ln->t_left_i = -1;
  ln->hnext = hn.lines[h];
  hn.lines[h] = ln;
  hn.n_lines++;
  return ln;
}

void hn_set_state(line_t *ln, const dstate_t *st) {
  if (ln->st.state == HN_DIR_I && st->state != HN_DIR_I) ln->t_left_i = hn.now;
  ln->st = *st;
}

txn_t *hn_txn_new(int kind, uint64_t line) {
  txn_t *x = (txn_t *)calloc(1, sizeof *x);

  x->serial = ++hn.serial;
  x->kind = kind;
  x->phase = PH_PENDING;
  x->line = line;
  x->lidx = hn_lidx(line);
  x->t_in = hn.now;
  x->trk = -1;
  x->fwd_op = -1;
  x->rsp_op = -1;
  x->dat_op = -1;
  x->io_id = -1;
  x->stash_tgt = -1;
  x->stash_st = SS_NONE;
  x->gnext = hn.all;
  hn.all = x;
  return x;
}

void hn_txn_link_line(txn_t *x) {
  line_t *ln = hn_line(x->lidx, 1);
  txn_t **pp = &ln->head;

  while (*pp) pp = &(*pp)->lnext;
  *pp = x;
  x->lnext = NULL;
  x->ln = ln;
}

void hn_unlink_line(txn_t *x) {
  if (!x->ln) return;
  for (txn_t **pp = &x->ln->head; *pp; pp = &(*pp)->lnext) {
    if (*pp == x) {
      *pp = x->lnext;
      break;
    }
  }
  x->lnext = NULL;
}

static void release_amap(txn_t *x) {
  if (x->in_amap && hn.amap[x->src][x->tid] == x) hn.amap[x->src][x->tid] = NULL;
  x->in_amap = 0;
}

/* The agent sees nothing more of this request, so its txn id is free */
static int agent_side_done(const txn_t *x) {
  if (x->phase == PH_PENDING) return 0;
  if (x->rsp_left || x->dat_left) return 0;
  if (!x->fwd_to_home && x->fwd_left) return 0;
  if (x->need_comp_ack && !x->comp_ack_got) return 0;
  return 1;
}

/* ------------------------------------------------------------------ */
/* Inputs, outputs and completion */

int hn_data_in(const txn_t *x) {
  return (x->mr && x->mr->done) || (x->wb_need && x->wb_got == 3);
}

static int data_poisoned(const txn_t *x) {
  return x->poison || (x->mr && x->mr->poison);
}

int hn_inputs_left(const txn_t *x) {
  if (x->need_comp_ack && !x->comp_ack_got) return 1;
  if (x->reply_from) return 1;
  if (x->wb_need && x->wb_got != 3) return 1;
  if (x->operand_need && !x->operand_got) return 1;
  if (x->data_need && !hn_data_in(x)) return 1;
  if (x->kind == OP_IO_WRITE && !x->io_w_done) return 1;
  if (hn_stash_owed(x)) return 1;
  return 0;
}

/* A poisoned atomic leaves its line as it was, so the write may be left
 * out, unless the line came back dirty from a RECALL and memory holds an
 * older copy */
static int write_optional(const txn_t *x) {
  return x->kind == OP_ATOMIC && (data_poisoned(x) || x->operand_poison) &&
         !x->wb_need;
}

static int outputs_left(const txn_t *x) {
  if (x->fwd_left || x->rsp_left || x->dat_left || x->ar_left || x->io_left)
    return 1;
  if (x->wr_left && !write_optional(x)) return 1;
  if (x->stash_st == SS_MAYBE) return 1;
  return 0;
}

/* Bytes of the line that the owner's beats received so far cover */
static uint64_t wb_bytes(int wb_got) {
  uint64_t m = 0;
  if (wb_got & 1) m |= 0xffffffffULL;
  if (wb_got & 2) m |= 0xffffffffULL << 32;
  return m;
}

int hn_write_ready(const txn_t *x) {
  switch (x->wr_cond) {
    case WR_FULL:
      /* A beat that the I/O write's own strobes fill needs no owner beat,
         so a merge may be written once every byte is known */
      if (x->wr_io_merge)
        return x->io_w_done &&
               (x->io_mask | wb_bytes(x->wb_got)) == LINE_MASK_ALL;
      return x->wb_got == 3;
    case WR_IO:
      return x->io_w_done;
    case WR_ALU:
      return x->operand_got && hn_data_in(x);
    default:
      return 0;
  }
}

static void unlink_floating(line_t *ln, mread_t *m);

/* A request that completes has settled every read on its tracker since it
 * arrived */
static void unaccounted_ahead(txn_t *x) {
  mread_t *next;

  for (mread_t *m = x->ln->floating; m; m = next) {
    next = m->float_next;
    if (m->cycle <= x->t_in || (m->id & (TRK_MAX - 1)) != x->trk) continue;
    hn_err(x, x->lidx,
           "read (id 0x%02x, cycle %lld) on tracker %d still unaccounted when "
           "its request completed",
           m->id, m->cycle, x->trk);
    unlink_floating(x->ln, m);
    m->dropped = 1;
    m->dropped_for = x->serial;
    m->released = 1;
  }
}

void hn_check_done(txn_t *x) {
  if (x->phase != PH_BOUND) return;
  if (x->kind == OP_IO_WRITE) hn_stash_data_check(x);
  if (x->in_amap && agent_side_done(x)) release_amap(x);
  if (outputs_left(x) || hn_inputs_left(x)) return;
  x->phase = PH_DONE;
  x->t_done = hn.now;
  if (x->trk >= 0 && x->ln && x->kind <= OP_UPGRADE) unaccounted_ahead(x);
  hn_unlink_line(x);
  release_amap(x);
  if (x->trk >= 0 && hn.trk_map[x->trk] == x) hn.trk_map[x->trk] = NULL;
  TRACE("done #%d %s", x->serial, hn_kind_name(x->kind));
}

/* A read on the tracker of a stashing write that came before the model
 * knew the tracker */
static void attach_copy_read(txn_t *x) {
  mread_t **pp;

  for (pp = &x->ln->floating; *pp; pp = &(*pp)->float_next) {
    mread_t *m = *pp;
    if ((m->id & (TRK_MAX - 1)) != x->trk) continue;
    if (!x->stash_read && !hn_stash_reader(x->ln, x->trk)) return;
    if (!x->ar_left) return;
    *pp = m->float_next;
    m->float_next = NULL;
    x->mr = m;
    x->ar_left = 0;
    m->owner = x;
    return;
  }
}

/* Another request that holds the tracker and still waits for inputs on it */
static txn_t *trk_held_by_other(txn_t *x, int trk) {
  txn_t *y = hn.trk_map[trk];
  return (y && y != x && y->phase == PH_BOUND && hn_inputs_left(y)) ? y : NULL;
}

void hn_note_trk(txn_t *x, int trk) {
  if (trk < 0 || trk >= hn.trackers) {
    hn_err(x, x->lidx, "tracker %d out of range", trk);
    return;
  }
  if (x->trk < 0) {
    txn_t *y = trk_held_by_other(x, trk);
    if (y)
      hn_err(x, x->lidx,
             "tracker %d given to this request while #%d (line 0x%llx) still "
             "waits on it",
             trk, y->serial, (unsigned long long)y->lidx);
    x->trk = trk;
    hn.trk_map[trk] = x;
    if (x->kind != OP_RECOVER) {
      for (mread_t *m = hn.mreads; m; m = m->all_next) {
        if (!m->dropped || m->done || (m->id & (TRK_MAX - 1)) != trk ||
            m->dropped_for == x->serial ||
            (m->dropped_for < 0 && m->lidx == x->lidx && hn_reads_ahead(x->kind)))
          continue;
        hn_err(x, x->lidx,
               "tracker %d given to this request while the read ahead "
               "(id 0x%02x, cycle %lld) dropped for #%d is still outstanding",
               trk, m->id, m->cycle, m->dropped_for);
        break;
      }
    }
    if (x->kind == OP_IO_WRITE && x->ln && !x->mr) attach_copy_read(x);
  } else if (x->trk != trk) {
    hn_err(x, x->lidx, "tracker %d seen, this request holds tracker %d", trk,
           x->trk);
  }
}

/* A memory write's AxID names the tracker that pushed its line, and the
 * tracker completes at the push, so by the AW the tracker may already
 * serve a later request. A request whose tracker was not yet known takes
 * it from the AW without taking it from that later request. */
void hn_note_trk_at_aw(txn_t *x, int trk) {
  if (x->trk < 0 && trk >= 0 && trk < hn.trackers && trk_held_by_other(x, trk))
    x->trk = trk;
  else
    hn_note_trk(x, trk);
}

/* ------------------------------------------------------------------ */
/* Tracker availability for the RETRY check */

static void free_txn(txn_t *x) {
  if (x->mr) {
    x->mr->owner = NULL;
    x->mr->released = 1;
  }
  free(x);
}

static int busy_upper(int *amo_live) {
  int busy = 0;
  int maint = 0;
  int amo = 0;
  int open_range = 0;

  for (txn_t *t = hn.all; t; t = t->gnext) {
    if (t->phase == PH_GONE || t->kind == OP_RECOVER) continue;
    if (t->phase == PH_DONE && hn.now >= t->t_done + hn.free_slack) continue;
    if (t->kind == OP_FLUSH || t->kind == OP_INVAL)
      maint++;
    else
      busy++;
    if (t->kind == OP_ATOMIC) amo++;
  }
  for (mrange_t *r = hn.ranges; r; r = r->next) open_range |= r->open;
  busy += open_range ? RAS_CAP : (maint < RAS_CAP ? maint : RAS_CAP);
  for (int a = 0; a < AGENTS_MAX; a++) {
    busy += hn.grant_amo[a];
    for (int c = 0; c < QOS_CLASSES; c++) busy += hn.grant_plain[a][c];
  }
  *amo_live = amo;
  return busy;
}

static int sources_waiting(void) {
  for (int a = 0; a < AGENTS_MAX; a++)
    for (int c = 0; c < QOS_CLASSES; c++)
      if (hn.wait_plain[a][c] || hn.wait_amo[a][c]) return 1;
  return 0;
}

/* Mark every waiting request that could have met a full home by now, and
 * free finished transactions that no longer count as busy. */
void hn_retry_window(void) {
  int amo;
  int busy = busy_upper(&amo);
  int waiting = sources_waiting();
  txn_t **pp = &hn.all;

  while (*pp) {
    txn_t *t = *pp;
    if ((t->phase == PH_DONE || t->phase == PH_GONE) &&
        hn.now >= t->t_done + hn.free_slack) {
      *pp = t->gnext;
      free_txn(t);
      continue;
    }
    if (t->phase == PH_PENDING && retriable(t) && !t->retry_ok) {
      int c = qos_class(t->qos);
      int resv = hn.resv_wb + (c != 1 ? hn.resv_c1 : 0) + (c != 2 ? hn.resv_c2 : 0);
      int free_trk = hn.trackers - busy - resv;
      if (free_trk <= 0 || waiting || (t->kind == OP_ATOMIC && amo >= AMO_CAP))
        t->retry_ok = 1;
    }
    pp = &t->gnext;
  }
  hn_axi_purge();
}

/* ------------------------------------------------------------------ */
/* The transition table */

int hn_plan(const dstate_t *st, const txn_t *x, plan_t *p) {
  int r = x->src;
  amask_t rb = hn_sharer_bit(r);
  amask_t holders = hn_sharer_agents(st->sharers);
  int o = st->owner;
  int owned = st->state == HN_DIR_P || st->state == HN_DIR_PS;

  memset(p, 0, sizeof *p);
  p->stash = SS_NONE;
  p->stash_tgt = -1;
  p->fwd_op = -1;
  p->rsp_op = -1;
  p->dat_op = -1;
  p->next = *st;

  if (x->bad) {
    if (is_home_op(x->kind))
      p->io_resp = 1;
    else
      p->rsp_op = HN_RSP_ERROR;
    p->silent = 1;
    return 0;
  }

  switch (x->kind) {
    case OP_GETS:
    case OP_GET_INSTR:
    case OP_GETX:
    case OP_UPGRADE: {
      int read = x->kind == OP_GETS || x->kind == OP_GET_INSTR;
      if (owned && o == r) {
        p->rsp_op = HN_RSP_ERROR;
        break;
      }
      p->need_comp_ack = 1;
      if (st->state == HN_DIR_I) {
        p->mem_rd = 1;
        p->dat_beats = 3;
        if (x->kind == OP_GET_INSTR) {
          p->dat_op = HN_DAT_DATA_S;
          p->next = (dstate_t){HN_DIR_S, 0, rb, 0};
        } else {
          p->dat_op = HN_DAT_DATA_E;
          p->next = (dstate_t){HN_DIR_P, r, 0, 0};
        }
      } else if (st->state == HN_DIR_S) {
        amask_t others = holders & ~AGENT_BIT(r);
        if (read) {
          p->mem_rd = 1;
          p->dat_op = HN_DAT_DATA_S;
          p->dat_beats = 3;
          p->next = (dstate_t){HN_DIR_S, 0, st->sharers | rb, 0};
          break;
        }
        if (others) {
          p->fwd_op = HN_FWD_INV;
          p->fwd_targets = others;
        }
        /* A group bit can be set again after the requester lost its copy,
           so a coarse build serves every UPGRADE in S with data */
        if (x->kind == OP_UPGRADE && !hn.coarse && (st->sharers & rb)) {
          p->rsp_op = HN_RSP_UPG_ACK;
          p->rsp_acks = popcount(others);
        } else {
          p->mem_rd = 1;
          p->dat_op = HN_DAT_DATA_E;
          p->dat_acks = popcount(others);
          p->dat_beats = 3;
        }
        p->next = (dstate_t){HN_DIR_P, r, 0, 0};
      } else if (read) {
        p->fwd_op = x->kind == OP_GETS ? HN_FWD_GETS : HN_FWD_GET_INSTR;
        p->fwd_targets = AGENT_BIT(o);
        p->reply_from = AGENT_BIT(o);
        p->reply_kind = RK_OWNER;
        p->wb_ok = 1;
        p->next = (dstate_t){HN_DIR_PS, o, rb, 0};
      } else {
        p->fwd_op = HN_FWD_GETX;
        p->fwd_targets = AGENT_BIT(o);
        p->next = (dstate_t){HN_DIR_P, r, 0, 0};
      }
      break;
    }

    case OP_PUTX:
      if (owned && o == r) {
        p->rsp_op = HN_RSP_DBID;
        p->wr = 1;
        p->wr_cond = WR_FULL;
        p->wr_mask = LINE_MASK_ALL;
        p->wb_ok = 1;
        p->wb_need = 1;
        p->next = (dstate_t){HN_DIR_I, 0, 0, 0};
      } else {
        p->rsp_op = HN_RSP_WB_ACK;
      }
      break;

    case OP_EJECT:
      p->rsp_op = HN_RSP_WB_ACK;
      if (owned && o == r) p->next = (dstate_t){HN_DIR_I, 0, 0, 0};
      break;

    case OP_ATOMIC:
      p->rsp_op = HN_RSP_DBID;
      p->operand_need = 1;
      p->need_comp_ack = 1;
      p->data_need = 1;
      p->dat_op = HN_DAT_ATOMIC_RESULT;
      p->dat_beats = 1;
      p->wr = 1;
      p->wr_cond = WR_ALU;
      p->wr_mask = LINE_MASK_ALL;
      if (st->state == HN_DIR_I) {
        p->mem_rd = 1;
      } else if (st->state == HN_DIR_S) {
        p->fwd_op = HN_FWD_INV;
        p->fwd_targets = holders;
        p->fwd_to_home = 1;
        p->reply_from = holders;
        p->reply_kind = RK_INV;
        p->mem_rd = 1;
      } else {
        p->fwd_op = HN_FWD_RECALL;
        p->fwd_targets = AGENT_BIT(o);
        p->fwd_to_home = 1;
        p->reply_from = AGENT_BIT(o);
        p->reply_kind = RK_RECALL;
        p->wb_ok = 1;
      }
      p->next = (dstate_t){HN_DIR_I, 0, 0, 0};
      break;

    case OP_IO_READ:
      p->io_resp = 1;
      p->data_need = 1;
      if (!owned) {
        p->mem_rd = 1;
      } else {
        p->fwd_op = HN_FWD_GETS;
        p->fwd_targets = AGENT_BIT(o);
        p->fwd_to_home = 1;
        p->reply_from = AGENT_BIT(o);
        p->reply_kind = RK_OWNER;
        p->wb_ok = 1;
        p->wb_need = 1;
        p->next = (dstate_t){HN_DIR_PS, o, 0, 0};
      }
      break;

    case OP_IO_WRITE:
      p->io_resp = 1;
      if (st->state == HN_DIR_I) {
        p->wr = 1;
        p->wr_cond = WR_IO;
        /* the look-up is the final pass */
        if (x->stash_st == SS_OPEN && x->io_w_done) {
          p->stash = hn_stash_decide(x, x->t_wdone);
          p->stash_tgt = x->stash_tgt;
        }
      } else if (st->state == HN_DIR_S) {
        p->fwd_op = HN_FWD_INV;
        p->fwd_targets = holders;
        p->fwd_to_home = 1;
        p->reply_from = holders;
        p->reply_kind = RK_INV;
        p->wr = 1;
        p->wr_cond = WR_IO;
      } else {
        p->fwd_op = HN_FWD_RECALL;
        p->fwd_targets = AGENT_BIT(o);
        p->fwd_to_home = 1;
        p->reply_from = AGENT_BIT(o);
        p->reply_kind = RK_RECALL;
        p->wb_ok = 1;
      }
      p->next = (dstate_t){HN_DIR_I, 0, 0, 0};
      if (p->stash == SS_SEND) {
        p->next = (dstate_t){HN_DIR_P, x->stash_tgt, 0, 0};
        if (hn_stash_partial(x)) p->mem_rd = 1;
      }
      break;

    case OP_FLUSH:
    case OP_INVAL:
      if (st->state == HN_DIR_S) {
        p->fwd_op = HN_FWD_INV;
        p->fwd_targets = holders;
        p->fwd_to_home = 1;
        p->reply_from = holders;
        p->reply_kind = RK_INV;
      } else if (owned) {
        p->fwd_op = HN_FWD_RECALL;
        p->fwd_targets = AGENT_BIT(o);
        p->fwd_to_home = 1;
        p->reply_from = AGENT_BIT(o);
        p->reply_kind = RK_RECALL;
        p->wb_ok = 1;
      }
      p->next = (dstate_t){HN_DIR_I, 0, 0, 0};
      break;

    case OP_RECOVER:
      p->fwd_op = HN_FWD_RECALL;
      p->fwd_targets = hn.all_agents;
      p->fwd_to_home = 1;
      p->reply_from = hn.all_agents;
      p->reply_kind = RK_RECALL;
      p->wb_ok = 1;
      p->next = (dstate_t){HN_DIR_S, 0, hn.all_sharers, 1};
      break;

    default:
      break;
  }

  p->silent = p->fwd_op < 0 && !p->mem_rd && !p->need_comp_ack &&
              !p->reply_from && !p->wb_need && !p->operand_need &&
              !p->data_need && x->kind != OP_IO_READ &&
              (x->kind != OP_IO_WRITE || x->io_w_done) && p->stash != SS_SEND;
  return 0;
}

static int plan_matches(const plan_t *p, const ev_t *e) {
  switch (e->type) {
    case EV_FWD:
      return p->fwd_op == e->op && p->fwd_to_home == e->to_home && e->targets &&
             !(e->targets & ~p->fwd_targets);
    case EV_RSP:
      return p->rsp_op == e->op &&
             (e->op != HN_RSP_UPG_ACK || p->rsp_acks == e->acks);
    case EV_DAT:
      if (e->op == HN_DAT_DATA_STASH)
        return (p->stash == SS_SEND || p->stash == SS_MAYBE) &&
               e->targets == AGENT_BIT(p->stash_tgt) && e->beat >= 0 && e->beat < 2;
      return p->dat_op == e->op && e->beat >= 0 && e->beat < 2 &&
             ((p->dat_beats >> e->beat) & 1) &&
             (e->op != HN_DAT_DATA_E || p->dat_acks == e->acks);
    case EV_AR:
      return p->mem_rd;
    case EV_AW:
      return p->wr;
    case EV_SR:
      return p->io_resp && p->fwd_op < 0 && p->mem_rd;
    case EV_SB:
      return p->io_resp && p->fwd_op < 0;
    default:
      return 0;
  }
}

static void ev_str(const ev_t *e, char *buf, size_t n) {
  switch (e->type) {
    case EV_FWD:
      snprintf(buf, n, "%s to 0x%04llx%s", NAME(fwd_name, e->op),
               (unsigned long long)e->targets,
               e->to_home ? " (to home)" : "");
      break;
    case EV_RSP:
      snprintf(buf, n, "%s acks %d", NAME(rsp_name, e->op), e->acks);
      break;
    case EV_DAT:
      snprintf(buf, n, "%s beat %d acks %d", NAME(dat_name, e->op), e->beat,
               e->acks);
      break;
    case EV_AR:
      snprintf(buf, n, "memory read");
      break;
    case EV_AW:
      snprintf(buf, n, "memory write");
      break;
    case EV_SR:
      snprintf(buf, n, "I/O read data");
      break;
    default:
      snprintf(buf, n, "I/O write response");
      break;
  }
}

static void plan_str(const plan_t *p, char *buf, size_t n) {
  size_t k = 0;

  buf[0] = 0;
  if (p->fwd_op >= 0)
    k += (size_t)snprintf(buf + k, n - k, "%s to 0x%04llx%s; ",
                          NAME(fwd_name, p->fwd_op),
                          (unsigned long long)p->fwd_targets,
                          p->fwd_to_home ? " (to home)" : "");
  if (k < n && p->rsp_op >= 0)
    k += (size_t)snprintf(buf + k, n - k, "%s acks %d; ",
                          NAME(rsp_name, p->rsp_op), p->rsp_acks);
  if (k < n && p->dat_op >= 0)
    k += (size_t)snprintf(buf + k, n - k, "%s acks %d; ",
                          NAME(dat_name, p->dat_op), p->dat_acks);
  if (k < n && p->mem_rd) k += (size_t)snprintf(buf + k, n - k, "memory read; ");
  if (k < n && p->wr) k += (size_t)snprintf(buf + k, n - k, "memory write; ");
  if (k < n && p->io_resp) k += (size_t)snprintf(buf + k, n - k, "I/O response; ");
  if (k < n && (p->stash == SS_SEND || p->stash == SS_MAYBE))
    k += (size_t)snprintf(buf + k, n - k, "%sDATA_STASH to %d; ",
                          p->stash == SS_MAYBE ? "maybe " : "", p->stash_tgt);
  if (k < n)
    snprintf(buf + k, n - k, "next %s", NAME(state_name, p->next.state));
}

/* ------------------------------------------------------------------ */
/* Binding a request to the directory */

/* A read issued before the request arrived cannot be its read, and one
 * put to a request answered with ERROR goes only to a request on its own
 * tracker */
static int takeable(const mread_t *f, const txn_t *x, int trk) {
  if (f->cycle <= x->t_in) return 0;
  if (f->err_for >= 0 && (trk < 0 || (f->id & (TRK_MAX - 1)) != trk)) return 0;
  return 1;
}

static void unlink_floating(line_t *ln, mread_t *m) {
  for (mread_t **pp = &ln->floating; *pp; pp = &(*pp)->float_next) {
    if (*pp == m) {
      *pp = m->float_next;
      break;
    }
  }
  m->float_next = NULL;
}

/* The read to take: the one asked for, else the newest on the request's
 * own tracker, else the newest */
static mread_t *take_floating(line_t *ln, mread_t *want, int trk,
                              const txn_t *x) {
  mread_t *m = NULL;

  if (!ln || !ln->floating) return NULL;
  if (want) {
    m = want;
  } else {
    for (mread_t *f = ln->floating; f; f = f->float_next)
      if (trk >= 0 && (f->id & (TRK_MAX - 1)) == trk && takeable(f, x, trk)) m = f;
    if (!m)
      for (mread_t *f = ln->floating; f; f = f->float_next)
        if (takeable(f, x, trk)) m = f;
    if (!m) return NULL;
  }
  unlink_floating(ln, m);
  return m;
}

/* ------------------------------------------------------------------ */
/* Reads ahead */

/* A GETS, GET_INSTR or GETX may read its line while its directory block
 * is fetched, before the entry is known */
int hn_reads_ahead(int kind) {
  return kind == OP_GETS || kind == OP_GET_INSTR || kind == OP_GETX;
}

/* A read request of the line may be under way: one waits for its
 * decision, and no request before it waits for replies. Requests of
 * different sources may be allocated in any order, so any one of them may
 * be the one looked up. */
int hn_ahead_possible(const line_t *ln) {
  int pending = 0;

  for (const txn_t *t = ln->head; t; t = t->lnext) {
    if (t->bad) continue;
    if (t->phase == PH_BOUND && hn_inputs_left(t)) return 0;
    if (t->phase == PH_PENDING && hn_reads_ahead(t->kind) && t->t_in < hn.now)
      pending = 1;
  }
  return pending;
}

static void drop_read(line_t *ln, mread_t *m, int serial) {
  unlink_floating(ln, m);
  m->dropped = 1;
  m->dropped_for = serial;
  m->released = 1;
  TRACE("read ahead id 0x%02x of cycle %lld dropped", m->id, m->cycle);
}

/* A fill's last beat may come this long before the install that ends a
 * PARK_FILL on it, because every fill in flight can be ahead of it in the
 * fill buffer and each installs within 16 cycles */
static long long install_slack(void) { return 16LL * (hn.trackers + 1); }

/* A fill of the read's block that the look-up of a request that arrived at
 * t_in may have parked on, with its data in by t_dec. With a fill lag set,
 * the fill was also issued at most that long after the read, because its
 * way was allocated before the read left. */
static int parked_fill(const mread_t *m, long long t_in, long long t_dec) {
  const bfill_t *f = hn_fills(hn_block_of(m->lidx));

  for (int i = 0; f && i < f->n; i++) {
    if (f->done[i] < 0 || f->done[i] > t_dec) continue;
    if (f->done[i] < t_in - install_slack()) continue;
    if (hn.fill_lag > 0 && f->ar[i] > m->cycle + hn.fill_lag) continue;
    return 1;
  }
  return 0;
}

/* A read issued before a fill of its block that came in before the
 * decision: only a read ahead goes out before its block is known */
static int read_before_fill(const mread_t *m, long long t_dec) {
  const bfill_t *f = hn_fills(hn_block_of(m->lidx));

  for (int i = 0; f && i < f->n; i++)
    if (f->ar[i] > m->cycle && f->done[i] >= 0 && f->done[i] <= t_dec) return 1;
  return 0;
}

static void report_no_fill(const txn_t *x, const mread_t *m) {
  if (hn.fill_lag > 0)
    hn_err(x, m->lidx,
           "read ahead (id 0x%02x, cycle %lld) with no fill of its directory "
           "block issued within %d cycles of it and in before the decision",
           m->id, m->cycle, hn.fill_lag);
  else
    hn_err(x, m->lidx,
           "read ahead (id 0x%02x, cycle %lld) with no fill of its directory "
           "block in flight for the look-up",
           m->id, m->cycle);
}

/* A decision that discards a read ahead comes after the read's last beat,
 * and the look-up that issued it parked on a fill of its block */
static void check_dropped(const txn_t *x, const mread_t *m, long long t_in,
                          long long t_dec) {
  if (!m->done) {
    hn_err(x, m->lidx,
           "decision seen while its read ahead (id 0x%02x, cycle %lld) was "
           "still outstanding",
           m->id, m->cycle);
    return;
  }
  if (t_in >= 0 && !parked_fill(m, t_in, t_dec)) report_no_fill(x, m);
}

/* The decision of request x is known, and trk is the tracker its evidence
 * names. Every read of x's line on that tracker since x arrived is x's. A
 * decision that reads memory has taken one, and any other is a second
 * read. Any other decision of a GETS, GET_INSTR or GETX discards its one
 * read ahead, and an UPGRADE never reads ahead. */
static void settle_ahead(line_t *ln, txn_t *x, const plan_t *p, int trk) {
  int own = x->mr ? (x->mr->id & (TRK_MAX - 1)) : trk;
  int kept = 0;
  mread_t *next;

  if (own < 0) return;
  if (p->mem_rd && x->mr && x->mr->cycle > x->t_in && hn.fill_lag > 0 &&
      read_before_fill(x->mr, hn.now) && !parked_fill(x->mr, x->t_in, hn.now))
    report_no_fill(x, x->mr);
  for (mread_t *m = ln->floating; m; m = next) {
    next = m->float_next;
    if (m->cycle <= x->t_in || (m->id & (TRK_MAX - 1)) != own) continue;
    if (p->mem_rd) {
      hn_err(x, x->lidx,
             "second memory read (id 0x%02x, cycle %lld) for one request",
             m->id, m->cycle);
    } else if (!hn_reads_ahead(x->kind)) {
      hn_err(x, x->lidx,
             "memory read (id 0x%02x, cycle %lld) on the tracker of a request "
             "that reads nothing and never reads ahead",
             m->id, m->cycle);
    } else if (kept++) {
      hn_err(x, x->lidx,
             "second read ahead (id 0x%02x, cycle %lld) on tracker %d for one "
             "request",
             m->id, m->cycle, own);
    } else {
      check_dropped(x, m, x->t_in, hn.now);
      hn.ahead_dropped++;
    }
    drop_read(ln, m, x->serial);
  }
}

/* A read request answered with ERROR names no tracker. Its read ahead, if
 * it issued one, left after it arrived and was in before the decision. Each
 * such read is put to it, and is its read unless an older request of the
 * line takes the read on its own tracker. */
static void put_to_error(line_t *ln, txn_t *x) {
  for (mread_t *m = ln->floating; m; m = m->float_next) {
    if (m->err_for >= 0 || !m->ahead || m->cycle <= x->t_in) continue;
    if (!m->done) {
      m->err_early = x->serial;
      continue;
    }
    m->err_for = x->serial;
    m->err_in = x->t_in;
    m->err_t = hn.now;
  }
}

/* A request that may still take the read by its tracker */
static int read_claimable(const line_t *ln, const mread_t *m) {
  for (const txn_t *t = ln->head; t; t = t->lnext)
    if (t->phase == PH_PENDING && !t->bad && t->t_in < m->cycle &&
        t->serial != m->err_for)
      return 1;
  return 0;
}

/* Reads put to a request answered with ERROR that nobody else can take any
 * more become its read ahead, one at most. At the end every one is
 * settled. */
void hn_settle_error_reads(line_t *ln, int at_end) {
  mread_t *next;

  for (mread_t *m = ln->floating; m; m = next) {
    next = m->float_next;
    if (m->err_for < 0 || (!at_end && read_claimable(ln, m))) continue;
    if (ln->err_ahead == m->err_for)
      hn_err(NULL, m->lidx,
             "second read ahead (id 0x%02x, cycle %lld) for #%d, which was "
             "answered with ERROR",
             m->id, m->cycle, m->err_for);
    else
      check_dropped(NULL, m, m->err_in, m->err_t);
    hn.ahead_dropped++;
    hn.ahead_error++;
    ln->err_ahead = m->err_for;
    drop_read(ln, m, m->err_for);
  }
}

/* A recovery runs on the tracker of the request that found the entry, and
 * discards that request's read ahead, whose data is in by then */
static void recovery_drops_ahead(line_t *ln, txn_t *r, int trk) {
  mread_t *next;

  for (mread_t *m = ln->floating; m; m = next) {
    next = m->float_next;
    if (!m->ahead || (m->id & (TRK_MAX - 1)) != trk) continue;
    check_dropped(r, m, -1, hn.now);
    hn.ahead_dropped++;
    drop_read(ln, m, -1);
  }
}

void hn_attach_mread(txn_t *x, mread_t *m) {
  x->mr = m;
  x->ar_left = 0;
  m->owner = x;
  hn_note_trk(x, m->id & (TRK_MAX - 1));
}

static int same_state(const dstate_t *a, const dstate_t *b) {
  return a->state == b->state && a->owner == b->owner &&
         a->sharers == b->sharers && a->recover == b->recover;
}

/* A silent answer that would also have left the entry before y alone */
static int silent_before(const txn_t *x, const txn_t *y) {
  plan_t q;

  hn_plan(&y->pre, x, &q);
  return q.silent && same_state(&q.next, &y->pre);
}

static void commit(line_t *ln, txn_t *x, const plan_t *p, mread_t *want,
                   int trk) {
  /* A silent answer that leaves the entry alone could have been decided
   * before the open request, so it is no evidence of overtaking. It must
   * be silent in the state that request found too: an I/O write on a line
   * that an open atomic took from P to I still had to wait for it. */
  int neutral = p->silent && ln && same_state(&p->next, &ln->st);

  /* A stash the ports left open was refused, or this request could not be
   * served yet */
  if (ln && !x->bad) {
    txn_t *next;
    for (txn_t *y = ln->head; y; y = next) {
      next = y->lnext;
      if (y == x || y->phase != PH_BOUND || y->stash_st != SS_MAYBE) continue;
      hn_stash_refuse(y);
      hn_check_done(y);
    }
  }

  if (ln && !x->bad) {
    for (txn_t *y = ln->head; y; y = y->lnext) {
      if (y == x || y->phase != PH_BOUND || !hn_inputs_left(y)) continue;
      if (neutral && silent_before(x, y)) continue;
      if (!x->ser_flagged)
        hn_err(x, x->lidx,
               "served while #%d %s on the line still waits for its replies",
               y->serial, hn_kind_name(y->kind));
      x->ser_flagged = 1;
    }
  }

  x->phase = PH_BOUND;
  x->t_bind = hn.now;
  if (ln) x->pre = ln->st;
  x->fwd_op = p->fwd_op;
  x->fwd_targets = p->fwd_targets;
  x->fwd_left = p->fwd_targets;
  x->fwd_to_home = p->fwd_to_home;
  x->rsp_op = p->rsp_op;
  x->rsp_acks = p->rsp_acks;
  x->rsp_left = p->rsp_op >= 0;
  x->dat_op = p->dat_op;
  x->dat_acks = p->dat_acks;
  x->dat_left = p->dat_beats;
  x->ar_left = p->mem_rd;
  x->wr_left = p->wr;
  x->wr_cond = p->wr_cond;
  x->wr_io_merge = p->wr_io_merge;
  x->need_comp_ack = p->need_comp_ack;
  x->reply_from = p->reply_from;
  x->reply_kind = p->reply_kind;
  x->wb_ok = p->wb_ok;
  x->wb_need = p->wb_need;
  x->operand_need = p->operand_need;
  x->data_need = p->data_need;
  if (p->io_resp) x->io_left = x->kind == OP_IO_READ ? x->io_len + 1 : 1;
  if (ln && !x->bad) hn_set_state(ln, &p->next);
  if (x->kind == OP_IO_WRITE && x->stash_st == SS_OPEN && p->stash != SS_NONE)
    hn_stash_begin(x, p->stash);
  /* the read for a stash copy is known by its tracker alone */
  if (x->ar_left && !(x->stash_read && trk < 0)) {
    mread_t *m = take_floating(ln, want, trk, x);
    if (m) hn_attach_mread(x, m);
  }
  if (ln && !x->bad && x->kind <= OP_UPGRADE) {
    if (hn_reads_ahead(x->kind) && p->rsp_op == HN_RSP_ERROR)
      put_to_error(ln, x);
    else
      settle_ahead(ln, x, p, trk);
  }
  if (ln && x->kind == OP_RECOVER && trk >= 0) recovery_drops_ahead(ln, x, trk);
  if (ln) hn_settle_error_reads(ln, 0);
  TRACE("bind #%d %s line 0x%llx -> %s", x->serial, hn_kind_name(x->kind),
        (unsigned long long)x->lidx, ln ? NAME(state_name, ln->st.state) : "-");
}

/* Reads the memory answered on the line before this request: they belong to
 * I/O reads that were served silently. The newest read stays for a
 * request that needs one itself. */
static void attribute_io_reads(line_t *ln, const txn_t *x, const plan_t *px,
                               int trk) {
  for (;;) {
    mread_t *m;
    mread_t *oldest_done = NULL;
    int n = 0;
    txn_t *io = NULL;
    plan_t pi;

    for (m = ln->floating; m; m = m->float_next) {
      int mine = trk >= 0 && (m->id & (TRK_MAX - 1)) == trk;
      n++;
      if (m->done && !mine && m->err_for < 0 && !oldest_done) oldest_done = m;
    }
    if (!oldest_done) return;
    if (px->mem_rd && n == 1 && trk < 0) return;
    if (ln->st.state != HN_DIR_I && ln->st.state != HN_DIR_S) return;
    for (txn_t *t = ln->head; t; t = t->lnext) {
      if (t != x && t->phase == PH_PENDING && t->kind == OP_IO_READ &&
          !t->bad && t->t_in <= oldest_done->cycle) {
        io = t;
        break;
      }
    }
    if (!io) return;
    hn_plan(&ln->st, io, &pi);
    commit(ln, io, &pi, oldest_done, -1);
  }
}

int hn_bind(line_t *ln, txn_t *x, const ev_t *e, int force, mread_t *want) {
  dstate_t none = {HN_DIR_I, 0, 0, 0};
  dstate_t save = ln ? ln->st : none;
  txn_t *pre[32];
  int npre = 0;
  int ok;
  plan_t p;

  hn_plan(&save, x, &p);
  ok = plan_matches(&p, e);
  if (!ok && ln && !x->bad) {
    for (txn_t *c = ln->head; c && npre < 32; c = c->lnext) {
      plan_t pc;
      if (c == x || c->phase != PH_PENDING || c->bad || c->kind == OP_IO_READ)
        continue;
      hn_plan(&ln->st, c, &pc);
      if (!pc.silent) continue;
      ln->st = pc.next;
      pre[npre++] = c;
      hn_plan(&ln->st, x, &p);
      if (plan_matches(&p, e)) {
        ok = 1;
        break;
      }
    }
    ln->st = save;
    if (!ok) npre = 0;
  }

  if (!ok) {
    char es[96];
    char ps[256];
    if (!force) return 0;
    hn_plan(&save, x, &p);
    ev_str(e, es, sizeof es);
    plan_str(&p, ps, sizeof ps);
    hn_err(x, x->lidx, "observed %s, but in state %s the home must send: %s", es,
           NAME(state_name, save.state), ps);
  }

  for (int i = 0; i < npre; i++) {
    plan_t pc;
    hn_plan(&ln->st, pre[i], &pc);
    commit(ln, pre[i], &pc, NULL, -1);
  }
  if (ln && !x->bad) {
    hn_plan(&ln->st, x, &p);
    attribute_io_reads(ln, x, &p, e->trk);
    hn_plan(&ln->st, x, &p);
  }
  commit(ln, x, &p, want, e->trk);
  return ok;
}

/* An atomic and an I/O write that wait on one line both start with the
 * same INV or RECALL to the home, and the home allocates the I/O write only
 * after its last W beat, so either may go first. The model binds that
 * forward to one of them; when later evidence names the other, the binding
 * moves over with what has been seen of it. */


static int home_forward_only(const txn_t *y) {
  return y->phase == PH_BOUND && y->fwd_to_home && y->fwd_op >= 0 &&
         (y->kind == OP_ATOMIC || y->kind == OP_IO_WRITE) && !y->aw_seen &&
         !(y->kind == OP_IO_WRITE && !y->io_left) &&
         (y->rsp_op < 0 || y->rsp_left) && (y->dat_op < 0 || y->dat_left == 1) &&
         !y->operand_got && !y->mr &&
         (y->stash_st == SS_NONE || y->stash_st == SS_OPEN);
}

/* A bound atomic that has not yet sent its DBID */
txn_t *hn_home_fwd_guess(const line_t *ln, const txn_t *except) {
  for (txn_t *y = ln ? ln->head : NULL; y; y = y->lnext)
    if (y != except && y->kind == OP_ATOMIC && home_forward_only(y)) return y;
  return NULL;
}

/* An I/O write with all its data in that the home has not yet served */
txn_t *hn_io_write_waiting(const line_t *ln) {
  for (txn_t *y = ln ? ln->head : NULL; y; y = y->lnext)
    if (y->kind == OP_IO_WRITE && y->phase == PH_PENDING && !y->bad && y->io_w_done)
      return y;
  return NULL;
}

int hn_rebind(txn_t *y, txn_t *x) {
  line_t *ln = y->ln;
  int trk = y->trk;
  amask_t fwd_left = y->fwd_left;
  amask_t reply_from = y->reply_from;
  int reply_kind = y->reply_kind;
  int any_data = y->any_data;
  int wb_got = y->wb_got;
  amask_t wb_src = y->wb_src;
  amask_t clean_src = y->clean_src;
  int poison = y->poison;
  plan_t px;

  if (!ln || x->ln != ln || x->phase != PH_PENDING || x->bad ||
      !home_forward_only(y))
    return 0;
  hn_plan(&y->pre, x, &px);
  if (px.fwd_op != y->fwd_op || !px.fwd_to_home ||
      px.fwd_targets != y->fwd_targets || px.reply_kind != reply_kind)
    return 0;

  TRACE("rebind #%d %s to #%d %s", y->serial, hn_kind_name(y->kind), x->serial,
        hn_kind_name(x->kind));
  y->phase = PH_PENDING;
  y->fwd_op = -1;
  y->fwd_targets = 0;
  y->fwd_left = 0;
  y->fwd_to_home = 0;
  y->rsp_op = -1;
  y->rsp_left = 0;
  y->dat_op = -1;
  y->dat_left = 0;
  y->ar_left = 0;
  y->wr_left = 0;
  y->wr_cond = WR_NONE;
  y->wr_io_merge = 0;
  y->need_comp_ack = 0;
  y->reply_from = 0;
  y->reply_kind = RK_NONE;
  y->wb_ok = 0;
  y->wb_need = 0;
  y->wb_got = 0;
  y->wb_src = 0;
  y->clean_src = 0;
  y->operand_need = 0;
  y->data_need = 0;
  y->io_left = 0;
  y->any_data = 0;
  y->poison = 0;
  y->ser_flagged = 0;
  hn_stash_unbind(y);
  if (trk >= 0 && hn.trk_map[trk] == y) hn.trk_map[trk] = NULL;
  y->trk = -1;

  ln->st = y->pre;
  commit(ln, x, &px, NULL, trk);
  x->fwd_left = px.fwd_targets & fwd_left;
  x->reply_from = reply_from;
  x->any_data = any_data;
  x->wb_got = wb_got;
  x->wb_src = wb_src;
  x->clean_src = clean_src;
  x->poison = poison;
  if (any_data) x->wb_need = 1;
  if (trk >= 0) hn_note_trk(x, trk);
  if (reply_kind == RK_RECALL && !reply_from) hn_resolve_recall(x);
  if (x->kind == OP_IO_WRITE && !reply_from) hn_stash_final(x);
  hn_check_done(x);
  return 1;
}

/* Every call starts here with its cycle */
void hn_at(long long cycle) { hn.now = cycle; }

/* ------------------------------------------------------------------ */
/* Setup */

static void clear_state(void) {
  for (int i = 0; i < hn.n_buckets; i++) {
    line_t *ln = hn.lines[i];
    while (ln) {
      line_t *next = ln->hnext;
      free(ln);
      ln = next;
    }
  }
  free(hn.lines);
  hn.lines = NULL;
  hn.n_buckets = 0;
  hn.n_lines = 0;
  while (hn.all) {
    txn_t *next = hn.all->gnext;
    free(hn.all);
    hn.all = next;
  }
  hn_axi_reset();
  memset(hn.amap, 0, sizeof hn.amap);
  memset(hn.trk_map, 0, sizeof hn.trk_map);
  memset(hn.wait_plain, 0, sizeof hn.wait_plain);
  memset(hn.wait_amo, 0, sizeof hn.wait_amo);
  memset(hn.grant_plain, 0, sizeof hn.grant_plain);
  memset(hn.grant_amo, 0, sizeof hn.grant_amo);
  memset(hn.crd, 0, sizeof hn.crd);
}

void hn_model_init(int agents, int trackers) {
  clear_state();
  memset(&hn, 0, sizeof hn);
  hn.agents = agents < 1 ? 1 : (agents > AGENTS_MAX ? AGENTS_MAX : agents);
  hn.trackers = trackers < 1 ? 1 : (trackers > TRK_MAX ? TRK_MAX : trackers);
  hn.all_agents = hn.agents >= AGENTS_MAX ? ~(amask_t)0 : AGENT_BIT(hn.agents) - 1;
  hn.coarse = hn.agents > PRECISE_AGENTS_MAX;
  for (int a = 0; a < hn.agents; a++) hn.all_sharers |= hn_sharer_bit(a);
  hn.max_print = 20;
  hn.bad_src = -1;
  hn.opt_retry_check = 1;
  hn.free_slack = 16;
  hn.resv_wb = 2;
  hn.resv_c1 = 1;
  hn.resv_c2 = 1;
  hn_stash_reset();
}

void hn_model_config(long long dir_base, long long dir_blocks, int slice,
                     long long hash0, long long hash1, long long hash2,
                     int resv_wb, int resv_c1, int resv_c2) {
  const uint64_t lmask = (1ULL << 39) - 1;

  hn.cfg_valid = 1;
  hn.dir_base = (uint64_t)dir_base;
  hn.dir_blocks = (uint64_t)dir_blocks;
  hn.slice = slice & 7;
  hn.hash[0] = (uint64_t)hash0 & lmask;
  hn.hash[1] = (uint64_t)hash1 & lmask;
  hn.hash[2] = (uint64_t)hash2 & lmask;
  hn.resv_wb = resv_wb;
  hn.resv_c1 = resv_c1;
  hn.resv_c2 = resv_c2;
}

void hn_model_set_option(int option, int value) {
  switch (option) {
    case HN_OPT_MAX_PRINT:
      hn.max_print = value;
      break;
    case HN_OPT_RECOVERY:
      hn.opt_recovery = value;
      break;
    case HN_OPT_BAD_INPUT:
      hn.opt_bad_input = value;
      break;
    case HN_OPT_RETRY_CHECK:
      hn.opt_retry_check = value;
      break;
    case HN_OPT_FREE_SLACK:
      hn.free_slack = value;
      break;
    case HN_OPT_TRACE:
      hn.trace = value;
      break;
    case HN_OPT_POISON:
      hn.opt_poison = value;
      break;
    case HN_OPT_FILL_LAG:
      hn.fill_lag = value;
      break;
    default:
      hn_err(NULL, 0, "unknown option %d", option);
      break;
  }
}

void hn_model_reset(long long cycle) {
  hn_at(cycle);
  clear_state();
  hn_stash_reset();
  TRACE("reset");
}

/* ------------------------------------------------------------------ */
/* Credits */

int hn_agent_ok(int a, const char *what) {
  if (a >= 0 && a < hn.agents) return 1;
  hn_err(NULL, 0, "%s names agent %d, outside the build", what, a);
  return 0;
}

/* ------------------------------------------------------------------ */
/* Sharer groups */

/* The entry's sharer bit for agent a */
amask_t hn_sharer_bit(int a) {
  return AGENT_BIT(hn.coarse ? a / GROUP_AGENTS : a);
}

/* Every agent that a sharer vector stands for */
amask_t hn_sharer_agents(amask_t sharers) {
  const amask_t group = AGENT_BIT(GROUP_AGENTS) - 1;
  amask_t agents = 0;

  if (!hn.coarse) return sharers;
  for (int g = 0; g * GROUP_AGENTS < hn.agents; g++)
    if ((sharers >> g) & 1) agents |= group << (g * GROUP_AGENTS);
  return agents;
}

/* Inbound transfer: 0 when the home must drop it for want of a credit */
static int take_in_credit(int ch, int src, const char *what) {
  if (!hn.crd_on[ch]) return 1;
  if (hn.crd[ch][src] == 0) {
    hn_bad_input(src, "%s from agent %d without a credit", what, src);
    return 0;
  }
  hn.crd[ch][src]--;
  return 1;
}

void hn_take_out_credit(int ch, amask_t vec, const char *what) {
  if (!hn.crd_on[ch]) return;
  for (int a = 0; a < hn.agents; a++) {
    if (!((vec >> a) & 1)) continue;
    if (hn.crd[ch][a] == 0)
      hn_err(NULL, 0, "%s sent to agent %d without a credit", what, a);
    else
      hn.crd[ch][a]--;
  }
}

void hn_model_credit(long long cycle, int channel, uint64_t vec) {
  hn_at(cycle);
  if (channel < 0 || channel > HN_CH_DAT_OUT) {
    hn_err(NULL, 0, "credit pulse on unknown channel %d", channel);
    return;
  }
  hn.crd_on[channel] = 1;
  if (vec & ~hn.all_agents)
    hn_err(NULL, 0, "credit pulse 0x%llx on channel %d names absent agents",
           (unsigned long long)vec, channel);
  for (int a = 0; a < hn.agents; a++) {
    if (!((vec >> a) & 1)) continue;
    hn.crd[channel][a]++;
    if (channel <= HN_CH_DAT_IN && hn.crd[channel][a] > IN_CREDITS)
      hn_err(NULL, 0, "home granted agent %d more than %d credits on channel %d",
             a, IN_CREDITS, channel);
    if (channel > HN_CH_DAT_IN && hn.crd[channel][a] > OUT_CREDIT_MAX)
      hn_err(NULL, 0, "agent %d holds more than %d credits on channel %d", a,
             OUT_CREDIT_MAX, channel);
  }
}

/* ------------------------------------------------------------------ */
/* REQ in */

void hn_model_req(long long cycle, int op, int src, int txn, long long addr,
                  int qos, int granted, int amo, int dword) {
  txn_t *x;
  txn_t *old;
  uint64_t line = (uint64_t)addr & ((1ULL << 42) - 1);

  hn_at(cycle);
  TRACE("REQ %s src %d txn %d line 0x%llx qos %d granted %d",
        NAME(req_name, op), src, txn, (unsigned long long)line, qos, granted);
  if (!hn_agent_ok(src, "REQ")) return;
  if (op < HN_REQ_GETS || op > HN_REQ_ATOMIC) {
    hn_bad_input(src, "REQ with opcode %d", op);
    return;
  }
  if (!take_in_credit(HN_CH_REQ, src, "REQ")) return;

  x = hn_txn_new(op, line);
  x->src = src;
  x->tid = txn & (TXN_IDS - 1);
  x->qos = qos;
  x->granted = granted;
  x->amo = amo;
  x->dword = dword;
  x->bad = hn_bad_line(line);

  old = hn.amap[src][x->tid];
  if (old) {
    hn_err(old, old->lidx, "agent %d reused txn %d before the home finished",
           src, x->tid);
    old->in_amap = 0;
  }
  hn.amap[src][x->tid] = x;
  x->in_amap = 1;

  if (granted && op != HN_REQ_PUTX && op != HN_REQ_EJECT) {
    int c = qos_class(qos);
    if (op == HN_REQ_ATOMIC && hn.grant_amo[src] > 0)
      hn.grant_amo[src]--;
    else if (hn.grant_plain[src][c] > 0)
      hn.grant_plain[src][c]--;
    else {
      /* The home takes it as a new request, which it may retry */
      hn_bad_input(src,
                   "agent %d sent a granted %s without a grant of class %d",
                   src, NAME(req_name, op), c);
      x->granted = 0;
    }
  }

  if (!x->bad) hn_txn_link_line(x);
  hn_retry_window();
}

/* ------------------------------------------------------------------ */
/* FWD out */

static void consume_fwd(txn_t *x, const ev_t *e, uint64_t line, int trk) {
  if (x->fwd_op != e->op || x->fwd_to_home != e->to_home || !e->targets ||
      (e->targets & ~x->fwd_left)) {
    hn_err(x, x->lidx,
           "%s to 0x%04llx not expected (owed: %s to 0x%04llx)",
           NAME(fwd_name, e->op), (unsigned long long)e->targets,
           NAME(fwd_name, x->fwd_op), (unsigned long long)x->fwd_left);
    return;
  }
  x->fwd_left &= ~e->targets;
  if (line != x->line)
    hn_err(x, x->lidx, "FWD carries line 0x%llx, expected 0x%llx",
           (unsigned long long)line, (unsigned long long)x->line);
  hn_note_trk(x, trk);
  hn_check_done(x);
}

/* A bound operation of the line that still owes this FWD */
static txn_t *owed_fwd(line_t *ln, const ev_t *e) {
  for (txn_t *y = ln->head; y; y = y->lnext) {
    if (y->phase == PH_BOUND && y->fwd_to_home == e->to_home &&
        y->fwd_op == e->op && e->targets && !(e->targets & ~y->fwd_left))
      return y;
  }
  return NULL;
}

void hn_model_fwd(long long cycle, int op, uint64_t targets, int to_home,
                  int requester, int txn, int trk, long long addr) {
  uint64_t line = (uint64_t)addr & ((1ULL << 42) - 1);
  uint64_t lidx = hn_lidx(line);
  ev_t e = {EV_FWD, op, targets, to_home ? 1 : 0, 0, 0, trk};
  txn_t *x;

  hn_at(cycle);
  TRACE("FWD %s to 0x%04llx home %d req %d txn %d trk %d line 0x%llx",
        NAME(fwd_name, op), (unsigned long long)targets, to_home, requester, txn, trk,
        (unsigned long long)line);
  hn_take_out_credit(HN_CH_FWD, targets, "FWD");
  if (targets & ~hn.all_agents)
    hn_err(NULL, lidx, "FWD targets 0x%04llx name absent agents",
           (unsigned long long)targets);

  if (!to_home) {
    if (requester < 0 || requester >= hn.agents ||
        !(x = hn.amap[requester][txn & (TXN_IDS - 1)])) {
      hn_err(NULL, lidx, "%s for agent %d txn %d, which has no open request",
             NAME(fwd_name, op), requester, txn);
      return;
    }
    if (x->lidx != lidx) {
      hn_err(x, x->lidx, "FWD for this request names line 0x%llx",
             (unsigned long long)line);
      return;
    }
    if (x->phase == PH_PENDING) {
      if (!hn_bind(x->ln, x, &e, 1, NULL)) return;
    }
    consume_fwd(x, &e, line, trk);
    return;
  }

  {
    line_t *ln = hn_line(lidx, 1);

    x = owed_fwd(ln, &e);
    if (x) {
      consume_fwd(x, &e, line, trk);
      return;
    }
    /* An atomic's forward names its requester and txn. Two atomics of
       different agents on one line may be allocated in either order, so the
       named one is tried before the oldest. */
    if (requester >= 0 && requester < hn.agents) {
      txn_t *a = hn.amap[requester][txn & (TXN_IDS - 1)];
      if (a && a->kind == OP_ATOMIC && a->ln == ln && a->phase == PH_PENDING &&
          !a->bad && hn_bind(ln, a, &e, 0, NULL)) {
        consume_fwd(a, &e, line, trk);
        return;
      }
    }
    for (txn_t *c = ln->head; c; c = c->lnext) {
      if (c->phase != PH_PENDING || c->bad) continue;
      if (c->kind != OP_ATOMIC && c->kind != OP_IO_READ &&
          c->kind != OP_IO_WRITE)
        continue;
      if (hn_bind(ln, c, &e, 0, NULL)) {
        consume_fwd(c, &e, line, trk);
        return;
      }
    }
    x = hn_maint_fwd(ln, &e);
    if (x) {
      consume_fwd(x, &e, line, trk);
      return;
    }
    if (hn.opt_recovery && op == HN_FWD_RECALL) {
      x = hn_txn_new(OP_RECOVER, hn_rebuild(lidx));
      hn_txn_link_line(x);
      hn_bind(ln, x, &e, 1, NULL);
      consume_fwd(x, &e, line, trk);
      return;
    }
    hn_err(NULL, lidx, "%s to 0x%04llx (to home) with no operation on the line "
           "that needs it (state %s)",
           NAME(fwd_name, op), (unsigned long long)targets,
           NAME(state_name, ln->st.state));
  }
}

/* ------------------------------------------------------------------ */
/* RSP out */

static void retry_seen(int dst, int txn) {
  txn_t *x = hn.amap[dst][txn & (TXN_IDS - 1)];
  int c;

  hn.retries++;
  if (!x || x->phase != PH_PENDING) {
    hn_err(x, x ? x->lidx : 0, "RETRY to agent %d txn %d, which has no waiting request",
           dst, txn);
    return;
  }
  if (!retriable(x)) {
    hn_err(x, x->lidx, "RETRY of a request the home must not retry");
  } else if (hn.opt_retry_check && !x->retry_ok) {
    hn_err(x, x->lidx, "RETRY while a tracker of class %d was free",
           qos_class(x->qos));
  }
  x->phase = PH_GONE;
  x->t_done = hn.now;
  hn_unlink_line(x);
  release_amap(x);
  c = qos_class(x->qos);
  if (x->kind == OP_ATOMIC)
    hn.wait_amo[dst][c]++;
  else
    hn.wait_plain[dst][c]++;
  hn_retry_window();
}

static void grant_seen(int dst, int qos, int amo) {
  int c = qos_class(qos);

  if (amo) {
    int k = hn.wait_amo[dst][c] ? c : -1;
    for (int i = 0; k < 0 && i < QOS_CLASSES; i++)
      if (hn.wait_amo[dst][i]) k = i;
    if (k < 0) {
      hn_err(NULL, 0, "atomic CRD_GRANT to agent %d, which has no retried atomic",
             dst);
      return;
    }
    hn.wait_amo[dst][k]--;
    hn.grant_amo[dst]++;
  } else if (hn.wait_plain[dst][c]) {
    hn.wait_plain[dst][c]--;
    hn.grant_plain[dst][c]++;
  } else if (hn.wait_amo[dst][c]) {
    hn.wait_amo[dst][c]--;
    hn.grant_plain[dst][c]++;
  } else {
    hn_err(NULL, 0, "CRD_GRANT of class %d to agent %d, which has no retried "
           "request of that class",
           c, dst);
    return;
  }
  hn_retry_window();
}

void hn_model_rsp_out(long long cycle, int op, int src, int dst, int txn,
                      int trk, int qos, int amo, int acks) {
  ev_t e = {EV_RSP, op, 0, 0, acks, 0,
            op == HN_RSP_DBID || op == HN_RSP_UPG_ACK ? trk : -1};
  txn_t *x;

  (void)src;
  hn_at(cycle);
  TRACE("RSP out %s to %d txn %d trk %d qos %d amo %d acks %d",
        NAME(rsp_name, op), dst, txn, trk, qos, amo, acks);
  if (!hn_agent_ok(dst, "RSP out")) return;
  hn_take_out_credit(HN_CH_RSP_OUT, AGENT_BIT(dst), "RSP");

  switch (op) {
    case HN_RSP_RETRY:
      retry_seen(dst, txn);
      return;
    case HN_RSP_CRD_GRANT:
      grant_seen(dst, qos, amo);
      return;
    case HN_RSP_DBID:
    case HN_RSP_WB_ACK:
    case HN_RSP_UPG_ACK:
    case HN_RSP_ERROR:
      break;
    default:
      hn_err(NULL, 0, "home sent %s on RSP out", NAME(rsp_name, op));
      return;
  }

  x = hn.amap[dst][txn & (TXN_IDS - 1)];
  if (!x) {
    hn_err(NULL, 0, "%s to agent %d txn %d, which has no open request",
           NAME(rsp_name, op), dst, txn);
    return;
  }
  if (op == HN_RSP_DBID && x->kind == OP_ATOMIC) {
    txn_t *y = trk >= 0 && trk < TRK_MAX ? hn.trk_map[trk] : NULL;
    if (x->phase == PH_PENDING && y && y != x && y->kind == OP_IO_WRITE &&
        y->ln == x->ln) {
      hn_rebind(y, x);
    } else if (x->phase == PH_BOUND && x->trk >= 0 && x->trk != trk) {
      txn_t *w = hn_io_write_waiting(x->ln);
      if (w) hn_rebind(x, w);
    }
  }
  if (x->phase == PH_PENDING) {
    if (!hn_bind(x->ln, x, &e, 1, NULL)) return;
  }
  if (!x->rsp_left || x->rsp_op != op ||
      (op == HN_RSP_UPG_ACK && x->rsp_acks != acks)) {
    hn_err(x, x->lidx, "%s acks %d not expected (owed: %s acks %d)",
           NAME(rsp_name, op), acks,
           x->rsp_left ? NAME(rsp_name, x->rsp_op) : "nothing", x->rsp_acks);
    return;
  }
  x->rsp_left = 0;
  if (op == HN_RSP_DBID || op == HN_RSP_UPG_ACK) hn_note_trk(x, trk);
  hn_check_done(x);
}

/* ------------------------------------------------------------------ */
/* DATA out */

void hn_model_dat_out(long long cycle, int op, int src, int dst, int txn,
                      int trk, int acks, int dirty, int beat, int poison) {
  ev_t e = {EV_DAT, op, 0, 0, acks, beat, trk};
  txn_t *x;

  if (op == HN_DAT_DATA_STASH) {
    hn_model_dat_stash(cycle, src, dst, txn, trk, acks, dirty, beat, poison, -1);
    return;
  }
  (void)src;
  (void)dirty;
  hn_at(cycle);
  TRACE("DATA out %s to %d txn %d trk %d acks %d beat %d poison %d",
        NAME(dat_name, op), dst, txn, trk, acks, beat, poison);
  if (!hn_agent_ok(dst, "DATA out")) return;
  hn_take_out_credit(HN_CH_DAT_OUT, AGENT_BIT(dst), "DATA");
  if (op != HN_DAT_DATA_S && op != HN_DAT_DATA_E && op != HN_DAT_ATOMIC_RESULT) {
    hn_err(NULL, 0, "home sent %s on DATA out", NAME(dat_name, op));
    return;
  }
  x = hn.amap[dst][txn & (TXN_IDS - 1)];
  if (!x) {
    hn_err(NULL, 0, "%s to agent %d txn %d, which has no open request",
           NAME(dat_name, op), dst, txn);
    return;
  }
  if (x->phase == PH_PENDING) {
    if (!hn_bind(x->ln, x, &e, 1, NULL)) return;
  }
  if (x->dat_op != op || beat < 0 || beat > 1 || !((x->dat_left >> beat) & 1) ||
      (op == HN_DAT_DATA_E && acks != x->dat_acks) ||
      (op == HN_DAT_DATA_S && acks != 0)) {
    hn_err(x, x->lidx, "%s beat %d acks %d not expected (owed: %s beats 0x%x acks %d)",
           NAME(dat_name, op), beat, acks,
           x->dat_left ? NAME(dat_name, x->dat_op) : "nothing", x->dat_left,
           x->dat_acks);
    return;
  }
  x->dat_left &= ~(1 << beat);
  hn_note_trk(x, trk);

  if (op == HN_DAT_ATOMIC_RESULT) {
    if (!x->operand_got || !hn_data_in(x) || x->reply_from)
      hn_err(x, x->lidx, "ATOMIC_RESULT sent before the operand and the line were in");
    if (data_poisoned(x) && !poison)
      hn_err(x, x->lidx, "ATOMIC_RESULT from poisoned data sent without poison");
    if (!data_poisoned(x) && !x->operand_poison && poison && !hn.opt_poison)
      hn_err(x, x->lidx, "ATOMIC_RESULT poisoned from clean data");
  } else {
    mread_t *m = x->mr;
    if (!m || m->beats <= beat) {
      hn_err(x, x->lidx, "%s beat %d sent before memory returned it",
             NAME(dat_name, op), beat);
    } else {
      int src_poison = (m->poison >> beat) & 1;
      if (src_poison && !poison)
        hn_err(x, x->lidx, "poison of memory beat %d dropped", beat);
      if (!src_poison && poison && !hn.opt_poison)
        hn_err(x, x->lidx, "beat %d poisoned from clean memory data", beat);
    }
  }
  hn_check_done(x);
}

/* ------------------------------------------------------------------ */
/* RSP in */

static void resolve_owner(txn_t *x, int op, int o) {
  line_t *ln = x->ln;
  int r = x->src;
  int data = op == HN_RSP_PUTS || op == HN_RSP_PUTX;
  dstate_t st = {HN_DIR_I, 0, 0, 0};

  x->reply_from = 0;
  if (ln->st.state != HN_DIR_PS || ln->st.owner != o)
    hn_err(x, x->lidx, "owner reply while the model holds state %s",
           NAME(state_name, ln->st.state));
  if (x->kind == OP_IO_READ) {
    if (op == HN_RSP_ACCEPTS || op == HN_RSP_PUTS)
      st = (dstate_t){HN_DIR_S, 0, hn_sharer_bit(o), 0};
  } else {
    /* A clean reply after one or both beats of write-back data breaks the
       agent rules. The home logs it and keeps the data, as if the reply had
       carried it. */
    if (!data && (x->wb_src & AGENT_BIT(o))) {
      hn_bad_input(o, "%s from agent %d after its write-back data",
                   NAME(rsp_name, op), o);
      data = 1;
    }
    if (op == HN_RSP_ACCEPTS || op == HN_RSP_PUTS)
      st = (dstate_t){HN_DIR_S, 0, hn_sharer_bit(o) | hn_sharer_bit(r), 0};
    else
      st = (dstate_t){HN_DIR_S, 0, hn_sharer_bit(r), 0};
    if (data) {
      x->wb_need = 1;
    } else {
      x->wb_ok = 0;
      x->clean_src |= AGENT_BIT(o);
    }
  }
  if (data) {
    x->wr_left = 1;
    x->wr_cond = WR_FULL;
  }
  hn_set_state(ln, &st);
}

void hn_resolve_recall(txn_t *x) {
  switch (x->kind) {
    case OP_ATOMIC:
      if (!x->any_data) x->ar_left = 1;
      break;
    case OP_IO_WRITE:
      x->wr_left = 1;
      if (x->any_data) {
        x->wr_cond = WR_FULL;
        x->wr_io_merge = 1;
      } else {
        x->wr_cond = WR_IO;
      }
      break;
    case OP_FLUSH:
    case OP_RECOVER:
      if (x->any_data) {
        x->wr_left = 1;
        x->wr_cond = WR_FULL;
      }
      if (x->kind == OP_RECOVER) {
        dstate_t st = {HN_DIR_I, 0, 0, 0};
        hn_set_state(x->ln, &st);
      }
      break;
    default:
      break;
  }
  if (!x->any_data) x->wb_ok = 0;
}

void hn_model_rsp_in(long long cycle, int op, int src, int dst, int txn,
                     int trk) {
  txn_t *x;
  amask_t bit = AGENT_BIT(src & (AGENTS_MAX - 1));

  (void)dst;
  hn_at(cycle);
  TRACE("RSP in %s from %d txn %d trk %d", NAME(rsp_name, op), src, txn, trk);
  if (!hn_agent_ok(src, "RSP in")) return;
  if (!take_in_credit(HN_CH_RSP_IN, src, "RSP")) return;
  x = trk >= 0 && trk < TRK_MAX ? hn.trk_map[trk] : NULL;
  if (!x || x->phase != PH_BOUND) {
    hn_bad_input(src, "%s from agent %d for tracker %d, which expects nothing",
                 NAME(rsp_name, op), src, trk);
    return;
  }

  switch (op) {
    case HN_RSP_COMP_ACK:
      if (!x->need_comp_ack || x->comp_ack_got || x->src != src) break;
      if (x->rsp_left || x->dat_left)
        hn_bad_input(src, "COMP_ACK from agent %d before the home answered it",
                     src);
      x->comp_ack_got = 1;
      hn_check_done(x);
      return;
    case HN_RSP_ACCEPTS:
    case HN_RSP_PUTS:
    case HN_RSP_EJECT:
    case HN_RSP_PUTX:
      if (x->reply_kind != RK_OWNER || !(x->reply_from & bit)) break;
      resolve_owner(x, op, src);
      hn_check_done(x);
      return;
    case HN_RSP_INV_ACK:
      if (x->reply_kind != RK_INV || !(x->reply_from & bit)) break;
      x->reply_from &= ~bit;
      if (!x->reply_from && x->kind == OP_IO_WRITE) hn_stash_final(x);
      hn_check_done(x);
      return;
    case HN_RSP_RECALL_ACK:
    case HN_RSP_RECALL_DATA:
      if (x->reply_kind != RK_RECALL || !(x->reply_from & bit)) break;
      x->reply_from &= ~bit;
      /* RECALL_ACK after write-back data is taken as RECALL_DATA */
      if (op == HN_RSP_RECALL_ACK && (x->wb_src & bit)) {
        hn_bad_input(src, "RECALL_ACK from agent %d after its write-back data",
                     src);
        op = HN_RSP_RECALL_DATA;
      }
      if (op == HN_RSP_RECALL_DATA) {
        x->any_data = 1;
        x->wb_need = 1;
      } else {
        x->clean_src |= bit;
      }
      if (!x->reply_from) {
        hn_resolve_recall(x);
        if (x->kind == OP_IO_WRITE) hn_stash_final(x);
      }
      hn_check_done(x);
      return;
    case HN_RSP_STASH_KEPT:
    case HN_RSP_STASH_DROPPED:
      if (x->kind != OP_IO_WRITE || x->stash_st != SS_REPLY || x->stash_tgt != src)
        break;
      hn_stash_reply(x, op);
      hn_check_done(x);
      return;
    default:
      break;
  }
  hn_bad_input(src, "%s from agent %d for tracker %d not expected by #%d %s",
               NAME(rsp_name, op), src, trk, x->serial, hn_kind_name(x->kind));
}

/* ------------------------------------------------------------------ */
/* DATA in */

/* Write-back data comes from the evicting owner, or from the agents that
   the tracker's forward or RECALL went to and whose reply is not yet in or
   carried data. The testbench gives a cycle's RSP in before its DATA in, so
   a beat in the cycle of a clean reply already finds the agent left out. */
static amask_t wb_sources(const txn_t *x) {
  if (x->kind == OP_PUTX) return AGENT_BIT(x->src);
  return x->fwd_targets & ~x->clean_src;
}

void hn_model_dat_in(long long cycle, int op, int src, int dst, int txn,
                     int trk, int beat, int poison) {
  txn_t *x;

  (void)dst;
  (void)txn;
  hn_at(cycle);
  TRACE("DATA in %s from %d trk %d beat %d poison %d", NAME(dat_name, op), src,
        trk, beat, poison);
  if (!hn_agent_ok(src, "DATA in")) return;
  if (!take_in_credit(HN_CH_DAT_IN, src, "DATA")) return;
  x = trk >= 0 && trk < TRK_MAX ? hn.trk_map[trk] : NULL;
  if (!x || x->phase != PH_BOUND || beat < 0 || beat > 1) {
    hn_bad_input(src,
                 "%s beat %d from agent %d for tracker %d, which expects nothing",
                 NAME(dat_name, op), beat, src, trk);
    return;
  }
  if (op == HN_DAT_WB_DATA && x->wb_ok && !((x->wb_got >> beat) & 1) &&
      (wb_sources(x) & AGENT_BIT(src))) {
    x->wb_got |= 1 << beat;
    x->wb_src |= AGENT_BIT(src);
    if (poison) x->poison |= 1 << beat;
    hn_check_done(x);
    return;
  }
  if (op == HN_DAT_OPERAND && x->operand_need && !x->operand_got &&
      src == x->src && beat == 0) {
    x->operand_got = 1;
    x->operand_poison = poison;
    hn_check_done(x);
    return;
  }
  hn_bad_input(src,
               "%s beat %d from agent %d for tracker %d not expected by #%d %s",
               NAME(dat_name, op), beat, src, trk, x->serial,
               hn_kind_name(x->kind));
}

/* ------------------------------------------------------------------ */
/* End and queries */

static void report_open(txn_t *x) {
  char buf[256];
  size_t k = 0;

  buf[0] = 0;
  if (x->phase == PH_PENDING) {
    hn_err(x, x->lidx, "never answered (arrived at cycle %lld)", x->t_in);
    return;
  }
  if (x->fwd_left)
    k += (size_t)snprintf(buf + k, sizeof buf - k, "%s to 0x%04llx; ",
                          NAME(fwd_name, x->fwd_op),
                          (unsigned long long)x->fwd_left);
  if (k < sizeof buf && x->rsp_left)
    k += (size_t)snprintf(buf + k, sizeof buf - k, "%s; ", NAME(rsp_name, x->rsp_op));
  if (k < sizeof buf && x->dat_left)
    k += (size_t)snprintf(buf + k, sizeof buf - k, "%s beats 0x%x; ",
                          NAME(dat_name, x->dat_op), x->dat_left);
  if (k < sizeof buf && x->ar_left)
    k += (size_t)snprintf(buf + k, sizeof buf - k, "memory read; ");
  if (k < sizeof buf && x->wr_left && !write_optional(x))
    k += (size_t)snprintf(buf + k, sizeof buf - k, "memory write; ");
  if (k < sizeof buf && x->io_left)
    k += (size_t)snprintf(buf + k, sizeof buf - k, "I/O response; ");
  if (k < sizeof buf && x->stash_st == SS_SEND)
    k += (size_t)snprintf(buf + k, sizeof buf - k, "DATA_STASH beats 0x%x to %d; ",
                          x->stash_left, x->stash_tgt);
  if (k < sizeof buf && x->stash_st == SS_REPLY)
    k += (size_t)snprintf(buf + k, sizeof buf - k, "stash reply from %d; ",
                          x->stash_tgt);
  if (k < sizeof buf && hn_inputs_left(x))
    snprintf(buf + k, sizeof buf - k, "still waits for inputs");
  hn_err(x, x->lidx, "unfinished at the end (bound at cycle %lld): owes %s",
         x->t_bind, buf);
}

int hn_model_finish(long long cycle) {
  hn_at(cycle);
  hn_model_stash_settle(cycle);
  for (mrange_t *r = hn.ranges; r; r = r->next)
    if (r->open) hn_maint_close(r);
  for (txn_t *x = hn.all; x; x = x->gnext)
    if (x->phase == PH_PENDING || x->phase == PH_BOUND) report_open(x);
  hn_axi_finish();
  for (int a = 0; a < AGENTS_MAX; a++) {
    for (int c = 0; c < QOS_CLASSES; c++) {
      if (hn.wait_plain[a][c] || hn.wait_amo[a][c])
        hn_err(NULL, 0, "agent %d still waits for a CRD_GRANT of class %d", a, c);
      if (hn.grant_plain[a][c])
        hn_bad_input(a, "agent %d never used a CRD_GRANT of class %d", a,
                     c);
    }
    if (hn.grant_amo[a])
      hn_bad_input(a, "agent %d never used an atomic CRD_GRANT", a);
  }
  printf("hn_model: %d error(s), %d dropped input(s), %d retries, %d lines\n",
         hn.errors, hn.bad_inputs, hn.retries, hn.n_lines);
  if (hn.ahead_dropped)
    printf("hn_model: %d reads ahead dropped, %d of them for ERROR\n",
           hn.ahead_dropped, hn.ahead_error);
  if (hn.stash_sent || hn.stash_kept || hn.stash_dropped)
    printf("hn_model: %d stashes sent, %d kept, %d dropped\n", hn.stash_sent,
           hn.stash_kept, hn.stash_dropped);
  return hn.errors;
}

int hn_model_errors(void) { return hn.errors; }

int hn_model_bad_inputs(void) { return hn.bad_inputs; }
int hn_model_bad_input_src(void) { return hn.bad_src; }

static line_t *query_line(long long line_addr) {
  return hn_line(hn_lidx((uint64_t)line_addr), 0);
}

int hn_model_dir_state(long long line_addr) {
  line_t *ln = query_line(line_addr);
  return ln ? ln->st.state : HN_DIR_I;
}

int hn_model_dir_owner(long long line_addr) {
  line_t *ln = query_line(line_addr);
  if (!ln || (ln->st.state != HN_DIR_P && ln->st.state != HN_DIR_PS)) return -1;
  return ln->st.owner;
}

uint64_t hn_model_dir_sharers(long long line_addr) {
  line_t *ln = query_line(line_addr);
  if (!ln || (ln->st.state != HN_DIR_S && ln->st.state != HN_DIR_PS)) return 0;
  return ln->st.sharers;
}

uint64_t hn_model_dir_holders(long long line_addr) {
  line_t *ln = query_line(line_addr);
  if (!ln || ln->st.state != HN_DIR_S) return 0;
  return hn_sharer_agents(ln->st.sharers);
}

int hn_model_line_busy(long long line_addr) {
  line_t *ln = query_line(line_addr);
  return ln && (ln->head || ln->floating);
}

int hn_model_open(void) {
  int n = 0;
  for (txn_t *x = hn.all; x; x = x->gnext)
    if (x->phase == PH_PENDING || x->phase == PH_BOUND) n++;
  return n;
}

long long hn_model_oldest_age(long long cycle) {
  long long oldest = 0;
  for (txn_t *x = hn.all; x; x = x->gnext) {
    if (x->phase != PH_PENDING && x->phase != PH_BOUND) continue;
    if (cycle - x->t_in > oldest) oldest = cycle - x->t_in;
  }
  return oldest;
}

int hn_model_retries(void) { return hn.retries; }
