/* Pavlodar-HN home model: stashing writes */

/*
 * A stashing write runs as an ordinary I/O write until its final pass: the
 * look-up for a line in I, otherwise the pass after the last INV_ACK or the
 * recall reply. There the hint is taken or refused from the registers of
 * that cycle. A taken hint leaves P(target), owes two DATA_STASH beats once
 * the copy is whole (the write's own line, the owner's data merged, or a
 * memory read for a partial write that got no dirty data), and waits for
 * STASH_KEPT (P(target) stays) or STASH_DROPPED (I). A poisoned copy sends
 * nothing and counts a drop, as does a refused hint.
 *
 * Choices made where the specification leaves room:
 *  - A final pass that may have come before or after a change of the
 *    registers (its earliest cycle is before the change was reported, or
 *    the model took its cue at most STASH_SLACK cycles before the change)
 *    may have used either value. Either is accepted: the write stays MAYBE
 *    until DATA_STASH or its memory read shows that it was taken, and
 *    counts as refused when the line's next request is served or the
 *    testbench has drained.
 *  - A partial write merged over dirty data with any poisoned beat stays
 *    poisoned, also where its strobes cover that whole beat.
 */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "hn_model_int.h"

#define TRACE(...)                             \
  do {                                         \
    if (hn.trace) {                            \
      printf("hn_model: cycle %lld ", hn.now); \
      printf(__VA_ARGS__);                     \
      printf("\n");                            \
    }                                          \
  } while (0)

static const char *const stash_name[] = {"none", "open",  "maybe",
                                         "refused", "send", "reply",
                                         "kept", "dropped", "cancelled"};

static const char *ss_name(int st) {
  return st >= 0 && st < (int)(sizeof stash_name / sizeof stash_name[0])
             ? stash_name[st]
             : "?";
}

/* A build of up to 16 agents keeps 16 mask bits, a larger one a bit per
 * agent */
static amask_t stash_mask_bits(void) {
  int bits = hn.agents > PRECISE_AGENTS_MAX ? hn.agents : PRECISE_AGENTS_MAX;
  return bits >= AGENTS_MAX ? ~(amask_t)0 : AGENT_BIT(bits) - 1;
}

void hn_stash_reset(void) {
  hn.stash_en = 0;
  hn.stash_mask = stash_mask_bits();
  hn.stash_en_old = 0;
  hn.stash_mask_old = stash_mask_bits();
  hn.stash_cfg_t = -(1LL << 60);
  hn.stash_kept = 0;
  hn.stash_dropped = 0;
  hn.stash_sent = 0;
}

static int hint_taken(int en, amask_t mask, int tgt) {
  return en && tgt >= 0 && tgt < hn.agents && ((mask >> tgt) & 1);
}

/* Outcome of a final pass taken at t0 or later, up to now. A register
 * write reported after t0 may have come after the pass. */
int hn_stash_decide(const txn_t *x, long long t0) {
  int ok = hint_taken(hn.stash_en, hn.stash_mask, x->stash_tgt);

  if (hn.stash_cfg_t + STASH_CFG_LAG > t0 &&
      hint_taken(hn.stash_en_old, hn.stash_mask_old, x->stash_tgt) != ok)
    return SS_MAYBE;
  return ok ? SS_SEND : SS_REFUSED;
}

int hn_stash_partial(const txn_t *x) { return x->io_mask != LINE_MASK_ALL; }

/* The copy needs a memory read: a partial write with no dirty owner data */
static int needs_read(const txn_t *x) {
  return hn_stash_partial(x) && !x->any_data;
}

static int copy_whole(const txn_t *x) {
  if (!hn_stash_partial(x)) return x->io_w_done;
  if (x->any_data) return x->wb_got == 3;
  return x->mr && x->mr->done;
}

static int copy_poisoned(const txn_t *x) {
  if (!hn_stash_partial(x)) return 0;
  if (x->any_data) return x->poison != 0;
  return x->mr && x->mr->poison;
}

static void set_line(txn_t *x, int state, int owner) {
  dstate_t st = {state, owner, 0, 0};
  if (x->ln) hn_set_state(x->ln, &st);
}

static void count_drop(txn_t *x, const char *why) {
  hn.stash_dropped++;
  TRACE("stash of #%d to agent %d dropped: %s", x->serial, x->stash_tgt, why);
}

/* The final pass has taken the hint (SEND), refused it, or left it open
 * to the evidence (MAYBE) */
void hn_stash_begin(txn_t *x, int outcome) {
  x->stash_dec = hn.now;
  x->stash_st = outcome;
  x->stash_left = 0;
  x->stash_read = 0;
  switch (outcome) {
    case SS_REFUSED:
      count_drop(x, "hint refused");
      break;
    case SS_SEND:
      x->stash_left = 3;
      set_line(x, HN_DIR_P, x->stash_tgt);
      if (needs_read(x)) {
        x->stash_read = 1;
        if (!x->mr) x->ar_left = 1;
      }
      break;
    case SS_MAYBE:
      x->stash_left = 3;
      break;
    default:
      break;
  }
  TRACE("stash of #%d to agent %d at the final pass: %s", x->serial,
        x->stash_tgt, ss_name(outcome));
}

/* The ports showed that a MAYBE was taken */
static void take_maybe(txn_t *x) {
  x->stash_st = SS_SEND;
  set_line(x, HN_DIR_P, x->stash_tgt);
  if (needs_read(x)) {
    x->stash_read = 1;
    if (!x->mr) x->ar_left = 1;
  }
  TRACE("stash of #%d to agent %d taken", x->serial, x->stash_tgt);
}

/* A MAYBE that the ports showed, or the drained testbench left, refused */
void hn_stash_refuse(txn_t *x) {
  if (x->stash_st != SS_MAYBE) return;
  x->stash_st = SS_REFUSED;
  x->stash_left = 0;
  count_drop(x, "hint refused around a register write");
}

/* Every INV_ACK or the recall reply of an I/O write is in */
void hn_stash_final(txn_t *x) {
  if (x->stash_st == SS_OPEN) {
    hn_stash_begin(x, hn_stash_decide(x, hn.now));
  } else if ((x->stash_st == SS_SEND || x->stash_st == SS_MAYBE) &&
             x->stash_read && x->any_data && !x->mr) {
    /* a clean reply taken as RECALL_DATA later: the copy is the merge */
    x->stash_read = 0;
    x->ar_left = 0;
  }
  hn_stash_data_check(x);
}

/* A copy found poisoned when it is whole is never sent, and the entry goes
 * back to I */
void hn_stash_data_check(txn_t *x) {
  if (x->stash_st != SS_SEND && x->stash_st != SS_MAYBE) return;
  if (x->stash_left != 3 || x->reply_from) return;
  if (!copy_whole(x) || !copy_poisoned(x)) return;
  if (x->stash_st == SS_SEND && x->ln && x->ln->st.state == HN_DIR_P &&
      x->ln->st.owner == x->stash_tgt)
    set_line(x, HN_DIR_I, 0);
  x->stash_st = SS_CANCEL;
  x->stash_left = 0;
  count_drop(x, "poisoned line");
}

/* The forward of an I/O write moves to another operation */
void hn_stash_unbind(txn_t *x) {
  if (x->stash_st == SS_REFUSED) hn.stash_dropped--;
  x->stash_st = x->stash_tgt >= 0 ? SS_OPEN : SS_NONE;
  x->stash_left = 0;
  x->stash_read = 0;
}

void hn_stash_reply(txn_t *x, int op) {
  if (op == HN_RSP_STASH_KEPT) {
    hn.stash_kept++;
    x->stash_st = SS_KEPT;
    if (!x->ln || x->ln->st.state != HN_DIR_P || x->ln->st.owner != x->stash_tgt)
      hn_err(x, x->lidx, "STASH_KEPT while the model holds state %d owner %d",
             x->ln ? x->ln->st.state : -1, x->ln ? x->ln->st.owner : -1);
  } else {
    count_drop(x, "STASH_DROPPED");
    x->stash_st = SS_DROPPED;
    set_line(x, HN_DIR_I, 0);
  }
  TRACE("stash of #%d: %s from agent %d", x->serial,
        op == HN_RSP_STASH_KEPT ? "STASH_KEPT" : "STASH_DROPPED", x->stash_tgt);
}

/* The request still owes DATA_STASH or waits for its answer */
int hn_stash_owed(const txn_t *x) {
  return x->stash_st == SS_SEND || x->stash_st == SS_REPLY;
}

/* A bound write of the line whose copy this read may be */
txn_t *hn_stash_reader(const line_t *ln, int trk) {
  for (txn_t *y = ln ? ln->head : NULL; y; y = y->lnext) {
    if (y->phase != PH_BOUND || y->kind != OP_IO_WRITE || y->mr) continue;
    if (y->stash_st != SS_MAYBE || !needs_read(y) || y->reply_from) continue;
    if (y->trk >= 0 && y->trk != trk) continue;
    take_maybe(y);
    return y;
  }
  return NULL;
}

/* ------------------------------------------------------------------ */
/* DATA_STASH */

static txn_t *owing(txn_t *y, int dst, int trk) {
  if (!y || y->phase != PH_BOUND || y->kind != OP_IO_WRITE) return NULL;
  if (y->stash_st != SS_SEND && y->stash_st != SS_MAYBE) return NULL;
  if (y->stash_tgt != dst || (y->trk >= 0 && y->trk != trk)) return NULL;
  return y;
}

static int candidate(const txn_t *c, int dst) {
  return c->phase == PH_PENDING && c->kind == OP_IO_WRITE && !c->bad &&
         c->io_w_done && c->stash_st == SS_OPEN && c->stash_tgt == dst;
}

/* The write a DATA_STASH beat belongs to: the one on its tracker, else one
 * on the named line, bound now if the home served it unseen */
static txn_t *find_stash(int dst, int trk, int beat, long long line) {
  ev_t e = {EV_DAT, HN_DAT_DATA_STASH, AGENT_BIT(dst & (AGENTS_MAX - 1)), 0, 0, beat, trk};
  txn_t *y = trk >= 0 && trk < TRK_MAX ? hn.trk_map[trk] : NULL;
  line_t *ln;
  txn_t *only = NULL;
  int n = 0;

  if (owing(y, dst, trk) &&
      (line < 0 || y->lidx == hn_lidx((uint64_t)line)))
    return y;
  if (line >= 0) {
    ln = hn_line(hn_lidx((uint64_t)line), 0);
    if (!ln) return NULL;
    for (y = ln->head; y; y = y->lnext)
      if (owing(y, dst, trk)) return y;
    for (y = ln->head; y; y = y->lnext)
      if (candidate(y, dst) && hn_bind(ln, y, &e, 0, NULL)) return y;
    for (y = ln->head; y; y = y->lnext) {
      if (candidate(y, dst)) {
        hn_bind(ln, y, &e, 1, NULL);
        return y;
      }
    }
    return NULL;
  }
  for (y = hn.all; y; y = y->gnext) {
    if (owing(y, dst, trk) || candidate(y, dst)) {
      only = y;
      n++;
    }
  }
  if (n != 1) return NULL;
  if (only->phase == PH_PENDING) hn_bind(only->ln, only, &e, 1, NULL);
  return only;
}

/* A DATA_STASH that nothing owes, described by the write it may belong to */
static void early_stash(int dst, int trk, int beat, long long line) {
  uint64_t lidx = line >= 0 ? hn_lidx((uint64_t)line) : 0;
  line_t *ln = line >= 0 ? hn_line(lidx, 0) : NULL;

  for (txn_t *y = ln ? ln->head : NULL; y; y = y->lnext) {
    if (y->kind != OP_IO_WRITE || y->stash_tgt != dst) continue;
    if (y->phase == PH_BOUND && y->stash_st == SS_OPEN)
      hn_err(y, lidx,
             "DATA_STASH beat %d (tracker %d) before the final pass: the "
             "acknowledgements from 0x%04llx are not in",
             beat, trk, (unsigned long long)y->reply_from);
    else
      hn_err(y, lidx,
             "DATA_STASH beat %d (tracker %d) not expected: the write is %s, "
             "its stash %s, line state %d",
             beat, trk, y->phase == PH_PENDING ? "not served" : "served",
             ss_name(y->stash_st), ln->st.state);
    return;
  }
  hn_err(NULL, lidx,
         "DATA_STASH beat %d to agent %d (tracker %d) that no stashing write "
         "owes",
         beat, dst, trk);
}

void hn_model_dat_stash(long long cycle, int src, int dst, int txn, int trk,
                        int acks, int dirty, int beat, int poison,
                        long long line) {
  txn_t *x;

  hn_at(cycle);
  TRACE("DATA out DATA_STASH to %d trk %d beat %d line 0x%llx", dst, trk, beat,
        (unsigned long long)line);
  if (!hn_agent_ok(dst, "DATA_STASH")) return;
  hn_take_out_credit(HN_CH_DAT_OUT, AGENT_BIT(dst), "DATA");
  if (src != 0 || txn != 0 || acks != 0 || dirty != 0 || poison != 0)
    hn_err(NULL, line >= 0 ? hn_lidx((uint64_t)line) : 0,
           "DATA_STASH beat %d with src %d txn %d acks %d dirty %d poison %d, "
           "want all zero",
           beat, src, txn, acks, dirty, poison);
  if (beat < 0 || beat > 1) {
    hn_err(NULL, 0, "DATA_STASH beat %d", beat);
    return;
  }
  x = find_stash(dst, trk, beat, line);
  if (!x) {
    early_stash(dst, trk, beat, line);
    return;
  }
  if (x->line != (uint64_t)line)
    hn_err(x, x->lidx, "DATA_STASH beat %d names line 0x%llx, the write's is 0x%llx",
           beat, (unsigned long long)line, (unsigned long long)x->line);
  if (x->stash_st == SS_MAYBE) take_maybe(x);
  hn_note_trk(x, trk);
  if (x->stash_st != SS_SEND || !((x->stash_left >> beat) & 1)) {
    hn_err(x, x->lidx, "DATA_STASH beat %d not expected (stash %s, beats 0x%x)",
           beat, ss_name(x->stash_st), x->stash_left);
    return;
  }
  if (x->reply_from)
    hn_err(x, x->lidx,
           "DATA_STASH before the acknowledgements from 0x%04llx are in",
           (unsigned long long)x->reply_from);
  else if (!copy_whole(x))
    hn_err(x, x->lidx, "DATA_STASH beat %d before the line was whole (%s)", beat,
           !hn_stash_partial(x) ? "write data"
           : x->any_data        ? "owner data"
                                : "memory read for the copy");
  else if (copy_poisoned(x))
    hn_err(x, x->lidx, "DATA_STASH sent from a poisoned line");
  x->stash_left &= ~(1 << beat);
  if (!x->stash_left) {
    x->stash_st = SS_REPLY;
    hn.stash_sent++;
  }
  hn_check_done(x);
}

/* ------------------------------------------------------------------ */
/* Registers and queries */

void hn_model_stash_config(long long cycle, int enable, uint64_t mask) {
  int en = enable ? 1 : 0;

  hn_at(cycle);
  mask &= stash_mask_bits();
  TRACE("stash registers: enable %d mask 0x%04llx", en, (unsigned long long)mask);
  if (en == hn.stash_en && mask == hn.stash_mask) return;
  hn.stash_en_old = hn.stash_en;
  hn.stash_mask_old = hn.stash_mask;
  hn.stash_en = en;
  hn.stash_mask = mask;
  hn.stash_cfg_t = hn.now;

  /* A final pass the model placed just before the write may have come
   * after it, as long as nothing shows which value it used */
  for (txn_t *x = hn.all; x; x = x->gnext) {
    int ok;
    if (x->kind != OP_IO_WRITE || x->phase != PH_BOUND) continue;
    if (hn.now - x->stash_dec > STASH_SLACK) continue;
    ok = hint_taken(en, mask, x->stash_tgt);
    if (x->stash_st == SS_REFUSED && ok) {
      hn.stash_dropped--;
      x->stash_st = SS_MAYBE;
      x->stash_left = 3;
    } else if (x->stash_st == SS_SEND && !ok && x->stash_left == 3 && !x->mr) {
      if (x->ln && x->ln->st.state == HN_DIR_P && x->ln->st.owner == x->stash_tgt)
        set_line(x, HN_DIR_I, 0);
      if (x->stash_read) x->ar_left = 0;
      x->stash_read = 0;
      x->stash_st = SS_MAYBE;
    }
  }
}

void hn_model_stash_clear(long long cycle, int which) {
  hn_at(cycle);
  if (which == 0)
    hn.stash_kept = 0;
  else
    hn.stash_dropped = 0;
}

void hn_model_stash_settle(long long cycle) {
  hn_at(cycle);
  for (txn_t *x = hn.all; x; x = x->gnext) {
    if (x->stash_st != SS_MAYBE) continue;
    hn_stash_refuse(x);
    hn_check_done(x);
  }
}

int hn_model_stash_kept(void) { return hn.stash_kept; }

int hn_model_stash_dropped(void) { return hn.stash_dropped; }

int hn_model_stash_sent(void) { return hn.stash_sent; }

int hn_model_stash_open(void) {
  int n = 0;
  for (txn_t *x = hn.all; x; x = x->gnext) {
    if (x->phase != PH_PENDING && x->phase != PH_BOUND) continue;
    if (x->stash_st == SS_OPEN || x->stash_st == SS_MAYBE || hn_stash_owed(x))
      n++;
  }
  return n;
}
