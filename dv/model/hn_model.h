/* Pavlodar-HN home transaction-level model, DPI-C interface */
#ifndef HN_MODEL_H
#define HN_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/*
 * How the testbench calls the model
 *
 * The model watches the top's ports. The testbench calls one function for
 * every handshake (valid && ready) and for every credit pulse, each with the
 * cycle number it happened in. Only plain int, long long and uint64_t
 * arguments are used, so every function imports directly, for example
 *
 *   import "DPI-C" function void hn_model_req(longint cycle, int op, int src,
 *       int txn, longint addr, int qos, int granted, int amo, int dword);
 *
 * Enumerated values are those of pvh_pkg (req_op_e, fwd_op_e, rsp_op_e,
 * dat_op_e, dir_state_e), repeated below. Agent ids are 6 bits. Vectors
 * of agents (targets, credit pulses, sharers, the stash mask) are 64-bit
 * masks in a uint64_t (longint unsigned in SystemVerilog), bit i = agent i.
 * Addresses in messages are the 42-bit line address PA[47:6]. AXI
 * addresses are byte addresses. WSTRB (32 bits) goes in a long long.
 *
 * Order of calls:
 *   1. hn_model_init once, then hn_model_config with the register values
 *      the testbench programs before enable (and again if it changes them).
 *   2. hn_model_reset at every reset of the home (also the first one). It
 *      drops every transaction and sets every directory entry to I, which
 *      is what the boot sweep leaves. Configuration and error count stay.
 *   3. Every clock cycle, after the edge, in this order:
 *        a. outbound handshakes: hn_model_fwd, hn_model_rsp_out,
 *           hn_model_dat_out, hn_model_m_ar, hn_model_m_aw, hn_model_m_w,
 *           hn_model_s_b, hn_model_s_r
 *        b. inbound handshakes: hn_model_req, hn_model_rsp_in,
 *           hn_model_dat_in, hn_model_m_r, hn_model_m_b, hn_model_s_aw,
 *           hn_model_s_w, hn_model_s_ar
 *        c. credit pulses: hn_model_credit (only nonzero vectors needed)
 *      Outbound first, because nothing the home sends in a cycle can depend
 *      on what it accepts in that same cycle.
 *      A DATA_STASH beat goes to hn_model_dat_stash instead of
 *      hn_model_dat_out, in the same place of the order, with the line the
 *      testbench took it for (the message names no address).
 *   4. Maintenance started over APB: hn_model_maint when the command is
 *      written, hn_model_maint_done once its completion is read back.
 *      Directory errors injected on purpose: hn_model_set_option
 *      (HN_OPT_RECOVERY, 1) before injecting, so that a broadcast recovery
 *      is accepted.
 *      Stashing registers: hn_model_stash_config when STASH_CTRL or
 *      STASH_MASK is written (with both values after the write), and
 *      hn_model_stash_clear when STASH_KEPT or STASH_DROPPED is written.
 *      hn_model_stash_settle once the testbench has drained.
 *   5. At the end: hn_model_finish(cycle) reports every predicted message
 *      never seen and every request never answered, and returns the error
 *      count. Query functions may be called at any time.
 *
 * Credit checking for a channel starts with its first hn_model_credit call.
 * Inbound channels (REQ, RSP_IN, DAT_IN) take the home's o_*_crd pulses;
 * a transfer from a source without a credit is dropped by the home, and the
 * model drops it too. Outbound channels (FWD, RSP_OUT, DAT_OUT) take the
 * agents' i_*_crd pulses; the home must hold a credit for every target.
 *
 * Agents' transaction ids: (src, txn) must be unique among a source's
 * requests that are not finished. A retried request is resent with the
 * same or a new txn; either works.
 */

/* req_op_e */
enum {
  HN_REQ_GETS = 0,
  HN_REQ_GET_INSTR = 1,
  HN_REQ_GETX = 2,
  HN_REQ_UPGRADE = 3,
  HN_REQ_PUTX = 4,
  HN_REQ_EJECT = 5,
  HN_REQ_ATOMIC = 6
};

/* fwd_op_e */
enum {
  HN_FWD_GETS = 0,
  HN_FWD_GET_INSTR = 1,
  HN_FWD_GETX = 2,
  HN_FWD_INV = 3,
  HN_FWD_RECALL = 4
};

/* rsp_op_e */
enum {
  HN_RSP_RETRY = 0,
  HN_RSP_CRD_GRANT = 1,
  HN_RSP_DBID = 2,
  HN_RSP_WB_ACK = 3,
  HN_RSP_UPG_ACK = 4,
  HN_RSP_ERROR = 5,
  HN_RSP_ACCEPTS = 6,
  HN_RSP_PUTS = 7,
  HN_RSP_EJECT = 8,
  HN_RSP_PUTX = 9,
  HN_RSP_INV_ACK = 10,
  HN_RSP_RECALL_ACK = 11,
  HN_RSP_RECALL_DATA = 12,
  HN_RSP_COMP_ACK = 13,
  HN_RSP_STASH_KEPT = 14,
  HN_RSP_STASH_DROPPED = 15
};

/* dat_op_e */
enum {
  HN_DAT_DATA_S = 0,
  HN_DAT_DATA_E = 1,
  HN_DAT_ATOMIC_RESULT = 2,
  HN_DAT_WB_DATA = 3,
  HN_DAT_OPERAND = 4,
  HN_DAT_OWNER_DATA = 5,
  HN_DAT_DATA_STASH = 6
};

/* dir_state_e */
enum { HN_DIR_I = 0, HN_DIR_S = 1, HN_DIR_P = 2, HN_DIR_PS = 3 };

/* Credit channels for hn_model_credit */
enum {
  HN_CH_REQ = 0,     /* o_req_crd */
  HN_CH_RSP_IN = 1,  /* o_rsp_in_crd */
  HN_CH_DAT_IN = 2,  /* o_dat_in_crd */
  HN_CH_FWD = 3,     /* i_fwd_crd */
  HN_CH_RSP_OUT = 4, /* i_rsp_out_crd */
  HN_CH_DAT_OUT = 5  /* i_dat_out_crd */
};

/* Options for hn_model_set_option */
enum {
  HN_OPT_MAX_PRINT = 0,      /* mismatches printed in full (default 20) */
  HN_OPT_RECOVERY = 1,       /* 1: accept broadcast recovery (default 0) */
  HN_OPT_BAD_INPUT = 2,      /* 1: the testbench sends bad messages on
                                purpose, so an unexpected inbound message
                                is counted, not an error (default 0) */
  HN_OPT_RETRY_CHECK = 3,    /* 1: flag a RETRY when a tracker was free
                                (default 1) */
  HN_OPT_FREE_SLACK = 4,     /* cycles a finished request may still hold
                                its tracker (default 16) */
  HN_OPT_TRACE = 5,          /* 1: print every call (default 0) */
  HN_OPT_POISON = 6,         /* 1: memory poison or errors are injected, so
                                an I/O SLVERR or a poisoned beat is
                                accepted (default 0) */
  HN_OPT_FILL_LAG = 7        /* n > 0: a read ahead's directory block must
                                have its fill issued at most n cycles after
                                the line read, as with a memory that is
                                always ready (default 0, not checked) */
};

/* Setup */
void hn_model_init(int agents, int trackers);
void hn_model_config(long long dir_base, long long dir_blocks, int slice,
                     long long hash0, long long hash1, long long hash2,
                     int resv_wb, int resv_c1, int resv_c2);
void hn_model_set_option(int option, int value);
void hn_model_reset(long long cycle);

/* Agent channels, inbound */
void hn_model_req(long long cycle, int op, int src, int txn, long long addr,
                  int qos, int granted, int amo, int dword);
void hn_model_rsp_in(long long cycle, int op, int src, int dst, int txn,
                     int trk);
void hn_model_dat_in(long long cycle, int op, int src, int dst, int txn,
                     int trk, int beat, int poison);

/* Agent channels, outbound */
void hn_model_fwd(long long cycle, int op, uint64_t targets, int to_home,
                  int requester, int txn, int trk, long long addr);
void hn_model_rsp_out(long long cycle, int op, int src, int dst, int txn,
                      int trk, int qos, int amo, int acks);
void hn_model_dat_out(long long cycle, int op, int src, int dst, int txn,
                      int trk, int acks, int dirty, int beat, int poison);
/* One DATA_STASH beat. line is the line address PA[47:6] of the stashing
 * write the testbench matched the beat to, or -1 to let the model find the
 * write by its tracker alone. */
void hn_model_dat_stash(long long cycle, int src, int dst, int txn, int trk,
                        int acks, int dirty, int beat, int poison,
                        long long line);

/* Credit pulses, vec = bit per agent */
void hn_model_credit(long long cycle, int channel, uint64_t vec);

/* Memory master (o_m_* / i_m_*) */
void hn_model_m_ar(long long cycle, int id, long long addr, int len,
                   int size, int burst);
void hn_model_m_r(long long cycle, int id, int resp, int last, int user);
void hn_model_m_aw(long long cycle, int id, long long addr, int len,
                   int size, int burst);
void hn_model_m_w(long long cycle, long long strb, int last, int user);
void hn_model_m_b(long long cycle, int id, int resp);

/* I/O slave (i_s_* / o_s_*) */
/* user is AWUSER: [6] STASH, [5:0] TARGET */
void hn_model_s_aw(long long cycle, int id, long long addr, int len,
                   int size, int burst, int user);
void hn_model_s_w(long long cycle, long long strb, int last);
void hn_model_s_b(long long cycle, int id, int resp);
void hn_model_s_ar(long long cycle, int id, long long addr, int len,
                   int size, int burst);
void hn_model_s_r(long long cycle, int id, int resp, int last);

/* Maintenance written over APB: flush (inval = 0) or invalidate
 * (inval = 1) every line whose index PA[47:9] lies in
 * [first_index, last_index]. One line: first_index == last_index. */
void hn_model_maint(long long cycle, int inval, long long first_index,
                    long long last_index);
/* The oldest open maintenance command has finished (status read back).
 * Every line of its range that stayed cached throughout and saw no flush
 * is reported. */
void hn_model_maint_done(long long cycle);

/* Stashing registers. hn_model_stash_config gives STASH_CTRL.ENABLE and
 * the 64-bit mask {STASH_MASK_HI, STASH_MASK} as they are after a write to
 * any of them. A final pass within
 * a short window of a change may have used either value, and the model
 * accepts both there. hn_model_stash_clear(cycle, 0) clears the kept count,
 * (cycle, 1) the dropped count, as a write to the register does. A reset of
 * the home sets ENABLE to 0, a mask bit for each of the first 16 agents or
 * of every agent of a larger build, and both counts to 0. */
void hn_model_stash_config(long long cycle, int enable, uint64_t mask);
void hn_model_stash_clear(long long cycle, int which);
/* Every hint whose outcome the ports left open is now taken as refused.
 * Call it only while nothing is in flight. */
void hn_model_stash_settle(long long cycle);

/* End of test: final checks, returns the error count */
int hn_model_finish(long long cycle);

/* Queries */
int hn_model_errors(void);
int hn_model_dir_state(long long line_addr);   /* HN_DIR_* */
int hn_model_dir_owner(long long line_addr);   /* -1 unless P or PS */
uint64_t hn_model_dir_sharers(long long line_addr); /* mask, S and PS */
/* Every agent an S entry stands for: its sharers, or in a build of more
 * than 16 agents every agent of each marked group of four */
uint64_t hn_model_dir_holders(long long line_addr);
int hn_model_line_busy(long long line_addr);   /* 1: requests open on it */
int hn_model_open(void);                       /* requests not finished */
long long hn_model_oldest_age(long long cycle); /* cycles, 0 if none */
int hn_model_retries(void);                    /* RETRY messages seen */
int hn_model_bad_inputs(void); /* inbound transfers that broke the rules */
int hn_model_bad_input_src(void); /* agent of the last of them, -1 if none */
int hn_model_stash_kept(void);     /* STASH_KEPT as the home must count it */
int hn_model_stash_dropped(void);  /* STASH_DROPPED as the home must count it */
int hn_model_stash_open(void);     /* stashing writes not yet counted */
int hn_model_stash_sent(void);     /* DATA_STASH lines sent (both beats) */

#ifdef __cplusplus
}
#endif

#endif
