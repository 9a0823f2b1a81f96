/* Pavlodar-HN home model, shared internals */
#ifndef HN_MODEL_INT_H
#define HN_MODEL_INT_H

#include <stdint.h>

#include "hn_model.h"

#define AGENTS_MAX 64
/* Builds up to this size have a precise sharer vector */
#define PRECISE_AGENTS_MAX 16
#define TRK_MAX 64
#define TXN_IDS 256
#define AXI_IDS 256
#define IO_IDS 16
#define QOS_CLASSES 3
#define AMO_CAP 8
#define RAS_CAP 2
#define IN_CREDITS 4
#define OUT_CREDIT_MAX 15
#define LINE_MASK_ALL (~(uint64_t)0)
/* Larger builds keep one sharer bit for each group of GROUP_AGENTS
 * consecutive agents */
#define GROUP_AGENTS 4
/* A final pass may come this many cycles after the reply the model takes
 * as its cue, and a register write reaches the model this many cycles
 * after it took effect */
#define STASH_SLACK 256
#define STASH_CFG_LAG 4

/* trk_op_e */
enum {
  OP_GETS = 0,
  OP_GET_INSTR = 1,
  OP_GETX = 2,
  OP_UPGRADE = 3,
  OP_PUTX = 4,
  OP_EJECT = 5,
  OP_ATOMIC = 6,
  OP_IO_READ = 7,
  OP_IO_WRITE = 8,
  OP_FLUSH = 10,
  OP_INVAL = 11,
  OP_RECOVER = 12
};

/* wr_cond_e */
enum { WR_NONE = 0, WR_FULL = 1, WR_IO = 2, WR_ALU = 3 };

/* Which replies a transaction waits for */
enum { RK_NONE = 0, RK_OWNER, RK_INV, RK_RECALL };

enum { PH_PENDING = 0, PH_BOUND, PH_DONE, PH_GONE };

/* Stash hint of an I/O write. OPEN waits for the final pass; MAYBE is a
 * final pass that the ports have not yet shown to be taken or refused,
 * because the registers changed around it. SEND owes DATA_STASH, REPLY
 * waits for the target's answer. */
enum {
  SS_NONE = 0,
  SS_OPEN,
  SS_MAYBE,
  SS_REFUSED,
  SS_SEND,
  SS_REPLY,
  SS_KEPT,
  SS_DROPPED,
  SS_CANCEL
};

/* Evidence: an observed outgoing transfer that a plan has to explain */
enum { EV_FWD = 0, EV_RSP, EV_DAT, EV_AR, EV_AW, EV_SR, EV_SB };

typedef struct txn txn_t;
typedef struct line line_t;

/* Sets of agents, bit i for agent i */
typedef uint64_t amask_t;
#define AGENT_BIT(a) ((amask_t)1 << (a))

typedef struct {
  int state;
  int owner;
  amask_t sharers;
  int recover;
} dstate_t;

/* One line read on the memory master */
typedef struct mread {
  int id;
  uint64_t lidx;
  long long cycle;
  int beats;
  int len;
  int poison;
  int done;
  int dir;
  int released;
  long long done_t;
  /* Issued with no claimant while a read request waited for its decision
   * on the line, so it may be that request's read ahead */
  int ahead;
  /* A request answered with ERROR, which names no tracker, after this
   * read's data was in. The read is that request's read ahead unless an
   * older request on the line takes it by its tracker. */
  int err_for;
  long long err_in;
  long long err_t;
  /* A request answered with ERROR before this read's data was in, which
   * could not wait for it */
  int err_early;
  /* A read ahead that a decision discarded, and the serial of the request
   * it was discarded for (-1 for a recovery, whose request is not known) */
  int dropped;
  int dropped_for;
  txn_t *owner;
  struct mread *id_next;
  struct mread *float_next;
  struct mread *all_next;
} mread_t;

/* What the home must do for one request in one directory state */
typedef struct {
  int fwd_op;
  amask_t fwd_targets;
  int fwd_to_home;
  int rsp_op; /* -1 none */
  int rsp_acks;
  int dat_op; /* -1 none */
  int dat_acks;
  int dat_beats;
  int mem_rd;
  int wr;
  int wr_cond;
  uint64_t wr_mask;
  int wr_io_merge;
  int need_comp_ack;
  amask_t reply_from;
  int reply_kind;
  int wb_ok;
  int wb_need;
  int operand_need;
  int data_need;
  int io_resp;
  int silent;
  int stash; /* SS_NONE, or the final pass's outcome for a line in I */
  int stash_tgt;
  dstate_t next;
} plan_t;

typedef struct {
  int type;
  int op;
  amask_t targets;
  int to_home;
  int acks;
  int beat;
  int trk; /* tracker named by the transfer, -1 if none */
} ev_t;

struct txn {
  int serial;
  int kind;
  int phase;
  int bad;
  int src;
  int tid;
  int qos;
  int granted;
  int amo;
  int dword;
  uint64_t line;
  uint64_t lidx;
  line_t *ln;
  long long t_in;
  long long t_bind;
  long long t_done;
  int trk;
  int retry_ok;
  int in_amap;
  int ser_flagged;
  dstate_t pre; /* directory state the request was bound in */

  /* predicted outputs still to be seen */
  int fwd_op;
  amask_t fwd_targets;
  amask_t fwd_left;
  int fwd_to_home;
  int rsp_op;
  int rsp_acks;
  int rsp_left;
  int dat_op;
  int dat_acks;
  int dat_left;
  int ar_left;
  mread_t *mr;
  int wr_left;
  int wr_cond;
  int wr_io_merge;
  uint64_t wr_mask;
  int wr_optional;
  int aw_seen;
  int io_left;

  /* inputs the home waits for */
  int need_comp_ack;
  int comp_ack_got;
  amask_t reply_from;
  int reply_kind;
  int wb_ok;
  int wb_need;
  int wb_got;
  amask_t wb_src;     /* agents whose WB_DATA was taken */
  amask_t clean_src;  /* agents whose reply was taken as clean */
  int operand_need;
  int operand_got;
  int operand_poison;
  int data_need;
  int poison;
  int any_data;

  /* I/O port */
  int io_id;
  int io_len;
  int io_size;
  int io_cross;
  int io_w_seen;
  int io_w_done;
  int io_r_seen;
  uint64_t io_addr;
  uint64_t io_mask;
  long long t_wdone; /* last W beat */

  /* stash hint */
  int stash_tgt;       /* TARGET, -1 without STASH */
  int stash_st;        /* SS_* */
  int stash_left;      /* DATA_STASH beats still owed */
  int stash_read;      /* the memory read serves the copy alone */
  long long stash_dec; /* cycle of the final pass's decision */

  txn_t *lnext;
  txn_t *gnext;
  txn_t *io_next;
  txn_t *io_wnext;
};

struct line {
  uint64_t lidx;
  dstate_t st;
  long long t_left_i;
  txn_t *head;
  mread_t *floating;
  /* the last request answered with ERROR that a read ahead was put to */
  int err_ahead;
  line_t *hnext;
};

/* The last fills of one directory block, oldest first */
#define FILL_HIST 4
typedef struct bfill {
  uint64_t blk;
  int n;
  long long ar[FILL_HIST];
  long long done[FILL_HIST]; /* -1 while outstanding */
  struct bfill *next;
} bfill_t;

/* Master W beats wait here until their AW is known */
typedef struct wexp {
  uint64_t mask;
  int any_mask;
  int beats;
  int seen;
  int serial;
  int poison; /* beats that must carry WUSER */
  uint64_t lidx;
  struct wexp *next;
} wexp_t;

typedef struct wbeat {
  uint64_t strb;
  int last;
  int user;
  long long cycle;
  struct wbeat *next;
} wbeat_t;

typedef struct mrange {
  uint64_t first;
  uint64_t last;
  int inval;
  long long t_start;
  int open;
  uint64_t *done;
  int n_done;
  int cap_done;
  struct mrange *next;
} mrange_t;

typedef struct {
  /* build */
  int agents;
  int trackers;
  amask_t all_agents;
  int coarse;
  amask_t all_sharers;

  /* configuration */
  int cfg_valid;
  uint64_t dir_base;
  uint64_t dir_blocks;
  int slice;
  uint64_t hash[3];
  int resv_wb;
  int resv_c1;
  int resv_c2;

  /* options */
  int max_print;
  int opt_recovery;
  int opt_bad_input;
  int opt_retry_check;
  int free_slack;
  int trace;
  int opt_poison;
  int fill_lag;

  /* stashing registers, with the values before the last change */
  int stash_en;
  amask_t stash_mask;
  int stash_en_old;
  amask_t stash_mask_old;
  long long stash_cfg_t;

  /* counts */
  int errors;
  int printed;
  int bad_inputs;
  int bad_src; /* agent of the last of them, -1 before the first */
  int retries;
  int stash_kept;
  int stash_dropped;
  int stash_sent;
  int ahead_dropped; /* reads ahead discarded, with those of ERROR requests */
  int ahead_error;
  long long now;
  int serial;

  /* state */
  line_t **lines;
  int n_buckets;
  int n_lines;
  txn_t *all;
  txn_t *amap[AGENTS_MAX][TXN_IDS];
  txn_t *trk_map[TRK_MAX];
  mread_t *ar_by_id[AXI_IDS];
  mread_t *mreads;
  bfill_t **bfills;
  int n_bfill_buckets;
  int aw_open[AXI_IDS];
  wexp_t *w_head;
  wexp_t *w_tail;
  wbeat_t *wb_head;
  wbeat_t *wb_tail;
  txn_t *s_b_head[IO_IDS];
  txn_t *s_r_head[IO_IDS];
  txn_t *s_w_head;
  wbeat_t *sw_early_head;
  wbeat_t *sw_early_tail;
  mrange_t *ranges;

  /* retry and grant bookkeeping */
  int wait_plain[AGENTS_MAX][QOS_CLASSES];
  int wait_amo[AGENTS_MAX][QOS_CLASSES];
  int grant_plain[AGENTS_MAX][QOS_CLASSES];
  int grant_amo[AGENTS_MAX];

  /* credits */
  int crd_on[6];
  int crd[6][AGENTS_MAX];
} model_t;

/* One model per process; the short name is for these files only */
extern model_t hn_model_ctx;
#define hn hn_model_ctx

/* hn_model.c */
void hn_err(const txn_t *x, uint64_t lidx, const char *fmt, ...)
    __attribute__((format(printf, 3, 4)));
void hn_bad_input(int src, const char *fmt, ...) __attribute__((format(printf, 2, 3)));
line_t *hn_line(uint64_t lidx, int create);
txn_t *hn_txn_new(int kind, uint64_t line);
void hn_txn_link_line(txn_t *x);
int hn_bind(line_t *ln, txn_t *x, const ev_t *e, int force, mread_t *want);
int hn_rebind(txn_t *y, txn_t *x);
txn_t *hn_home_fwd_guess(const line_t *ln, const txn_t *except);
txn_t *hn_io_write_waiting(const line_t *ln);
void hn_attach_mread(txn_t *x, mread_t *m);
int hn_reads_ahead(int kind);
int hn_ahead_possible(const line_t *ln);
void hn_settle_error_reads(line_t *ln, int at_end);
void hn_unlink_line(txn_t *x);
int hn_plan(const dstate_t *st, const txn_t *x, plan_t *p);
void hn_check_done(txn_t *x);
void hn_at(long long cycle);
int hn_inputs_left(const txn_t *x);
int hn_data_in(const txn_t *x);
int hn_write_ready(const txn_t *x);
void hn_note_trk(txn_t *x, int trk);
void hn_note_trk_at_aw(txn_t *x, int trk);
void hn_retry_window(void);
void hn_set_state(line_t *ln, const dstate_t *st);
uint64_t hn_lidx(uint64_t line);
uint64_t hn_rebuild(uint64_t lidx);
int hn_bad_line(uint64_t line);
const char *hn_kind_name(int kind);

int hn_agent_ok(int a, const char *what);
amask_t hn_sharer_bit(int a);
amask_t hn_sharer_agents(amask_t sharers);
void hn_take_out_credit(int ch, amask_t vec, const char *what);
void hn_resolve_recall(txn_t *x);

/* hn_model_stash.c */
void hn_stash_reset(void);
int hn_stash_decide(const txn_t *x, long long t0);
int hn_stash_partial(const txn_t *x);
void hn_stash_begin(txn_t *x, int outcome);
void hn_stash_final(txn_t *x);
void hn_stash_data_check(txn_t *x);
void hn_stash_unbind(txn_t *x);
void hn_stash_refuse(txn_t *x);
void hn_stash_reply(txn_t *x, int op);
int hn_stash_owed(const txn_t *x);
txn_t *hn_stash_reader(const line_t *ln, int trk);

/* hn_model_axi.c */
void hn_axi_reset(void);
void hn_axi_finish(void);
uint64_t hn_block_of(uint64_t lidx);
const bfill_t *hn_fills(uint64_t blk);
int hn_io_bytes(uint64_t addr, int len, int size, int beat, uint64_t strb,
                uint64_t *mask);
int hn_io_crosses(uint64_t addr, int len, int size);
void hn_axi_purge(void);
txn_t *hn_maint_fwd(line_t *ln, const ev_t *e);
void hn_maint_close(mrange_t *r);

#endif
