/* Unit test of the home model: hand-written port sequences */

#include <stdio.h>
#include <string.h>

#include "hn_model.h"

static int passes;
static int fails;
static long long cyc;

#define CHECK(cond, ...)                                  \
  do {                                                    \
    if (cond) {                                           \
      passes++;                                           \
    } else {                                              \
      fails++;                                            \
      printf("FAIL %s line %d: ", __func__, __LINE__);    \
      printf(__VA_ARGS__);                                \
      printf("\n");                                       \
    }                                                     \
  } while (0)

/* Line address PA[47:6] of line index n on slice 0 with no hash, and its
 * memory byte address */
#define LN(n) ((long long)(n) << 3)
#define MEM(n) ((long long)(n) << 6)
#define PA(n) ((long long)(n) << 9)
#define ALL_STRB 0xffffffffLL
#define HOME 0

enum { QOS0 = 0, QOS1 = 1, QOS2 = 2 };

static void setup(int agents, int trackers) {
  hn_model_init(agents, trackers);
  hn_model_config(1LL << 40, 1LL << 20, 0, 0, 0, 0, 0, 0, 0);
  hn_model_set_option(HN_OPT_MAX_PRINT, 14);
  hn_model_reset(0);
  cyc = 10;
}

static void tick(int n) { cyc += n; }

static void req(int op, int src, int txn, long long line) {
  hn_model_req(cyc, op, src, txn, line, QOS0, 0, 0, 0);
  tick(1);
}

static void mem_read(int trk, long long n) {
  hn_model_m_ar(cyc, trk, MEM(n), 1, 5, 1);
  tick(3);
  hn_model_m_r(cyc, trk, 0, 0, 0);
  tick(1);
  hn_model_m_r(cyc, trk, 0, 1, 0);
  tick(1);
}

static void mem_write(int trk, long long n, long long strb0, long long strb1) {
  hn_model_m_aw(cyc, trk, MEM(n), 1, 5, 1);
  hn_model_m_w(cyc, strb0, 0, 0);
  tick(1);
  hn_model_m_w(cyc, strb1, 1, 0);
  tick(1);
  hn_model_m_b(cyc, trk, 0);
  tick(1);
}

static void data_out(int op, int dst, int txn, int trk, int acks) {
  hn_model_dat_out(cyc, op, HOME, dst, txn, trk, acks, 0, 0, 0);
  tick(1);
  hn_model_dat_out(cyc, op, HOME, dst, txn, trk, acks, 0, 1, 0);
  tick(1);
}

static void rsp_in(int op, int src, int trk) {
  hn_model_rsp_in(cyc, op, src, HOME, 0, trk);
  tick(1);
}

static void wb_data(int src, int trk) {
  hn_model_dat_in(cyc, HN_DAT_WB_DATA, src, HOME, 0, trk, 0, 0);
  tick(1);
  hn_model_dat_in(cyc, HN_DAT_WB_DATA, src, HOME, 0, trk, 1, 0);
  tick(1);
}

/* I + GETS from src: memory read, DATA_E with no acks, P(src) */
static void gets_on_i(int src, int txn, int trk, long long n) {
  req(HN_REQ_GETS, src, txn, LN(n));
  mem_read(trk, n);
  data_out(HN_DAT_DATA_E, src, txn, trk, 0);
  rsp_in(HN_RSP_COMP_ACK, src, trk);
}

/* The rest of a GETS on I that has already been sent */
static void gets_on_i_bound(int src, int txn, int trk, long long n) {
  mem_read(trk, n);
  data_out(HN_DAT_DATA_E, src, txn, trk, 0);
  rsp_in(HN_RSP_COMP_ACK, src, trk);
}

/* S + GETS or I + GET_INSTR from src: memory read, DATA_S */
static void read_shared(int op, int src, int txn, int trk, long long n) {
  req(op, src, txn, LN(n));
  mem_read(trk, n);
  data_out(HN_DAT_DATA_S, src, txn, trk, 0);
  rsp_in(HN_RSP_COMP_ACK, src, trk);
}

static int finish(void) {
  tick(1);
  return hn_model_finish(cyc);
}

/* ------------------------------------------------------------------ */

static void test_gets_on_i(void) {
  setup(4, 16);
  gets_on_i(1, 5, 3, 0x40);
  CHECK(hn_model_dir_state(LN(0x40)) == HN_DIR_P, "state %d",
        hn_model_dir_state(LN(0x40)));
  CHECK(hn_model_dir_owner(LN(0x40)) == 1, "owner %d", hn_model_dir_owner(LN(0x40)));
  CHECK(hn_model_open() == 0, "open %d", hn_model_open());
  CHECK(finish() == 0, "errors");
}

static void test_gets_on_i_wrong_data(void) {
  setup(4, 16);
  req(HN_REQ_GETS, 1, 5, LN(0x40));
  mem_read(3, 0x40);
  data_out(HN_DAT_DATA_S, 1, 5, 3, 0);
  CHECK(hn_model_errors() >= 1, "DATA_S for GETS on I not flagged");
  CHECK(finish() >= 1, "errors");
}

static void test_data_before_memory(void) {
  setup(4, 16);
  req(HN_REQ_GETS, 1, 5, LN(0x40));
  data_out(HN_DAT_DATA_E, 1, 5, 3, 0);
  CHECK(hn_model_errors() >= 1, "DATA_E before the memory read not flagged");
}

static void test_get_instr_then_gets(void) {
  setup(4, 16);
  read_shared(HN_REQ_GET_INSTR, 0, 1, 2, 0x41);
  CHECK(hn_model_dir_state(LN(0x41)) == HN_DIR_S, "state");
  CHECK(hn_model_dir_sharers(LN(0x41)) == 0x1, "sharers 0x%llx",
        (unsigned long long)hn_model_dir_sharers(LN(0x41)));
  read_shared(HN_REQ_GETS, 2, 1, 2, 0x41);
  CHECK(hn_model_dir_sharers(LN(0x41)) == 0x5, "sharers 0x%llx",
        (unsigned long long)hn_model_dir_sharers(LN(0x41)));
  CHECK(finish() == 0, "errors");
}

/* GETX on S{0,2} from 3: INV to both (acks to 3), DATA_E acks 2 */
static void getx_on_s(int split, int miss_one) {
  setup(4, 16);
  read_shared(HN_REQ_GET_INSTR, 0, 1, 2, 0x42);
  read_shared(HN_REQ_GETS, 2, 1, 2, 0x42);
  req(HN_REQ_GETX, 3, 7, LN(0x42));
  if (split) {
    hn_model_fwd(cyc, HN_FWD_INV, 0x1, 0, 3, 7, 5, LN(0x42));
    tick(2);
    if (!miss_one) hn_model_fwd(cyc, HN_FWD_INV, 0x4, 0, 3, 7, 5, LN(0x42));
  } else {
    hn_model_fwd(cyc, HN_FWD_INV, miss_one ? 0x1 : 0x5, 0, 3, 7, 5, LN(0x42));
  }
  tick(1);
  mem_read(5, 0x42);
  data_out(HN_DAT_DATA_E, 3, 7, 5, 2);
  rsp_in(HN_RSP_COMP_ACK, 3, 5);
}

static void test_getx_on_s(void) {
  getx_on_s(0, 0);
  CHECK(hn_model_dir_state(LN(0x42)) == HN_DIR_P, "state");
  CHECK(hn_model_dir_owner(LN(0x42)) == 3, "owner");
  CHECK(finish() == 0, "errors");

  getx_on_s(1, 0);
  CHECK(finish() == 0, "split INV flagged");

  getx_on_s(1, 1);
  CHECK(finish() >= 1, "missing INV to agent 2 not flagged");
}

static void test_getx_on_s_wrong_acks(void) {
  setup(4, 16);
  read_shared(HN_REQ_GET_INSTR, 0, 1, 2, 0x42);
  read_shared(HN_REQ_GETS, 2, 1, 2, 0x42);
  req(HN_REQ_GETX, 3, 7, LN(0x42));
  hn_model_fwd(cyc, HN_FWD_INV, 0x5, 0, 3, 7, 5, LN(0x42));
  tick(1);
  mem_read(5, 0x42);
  data_out(HN_DAT_DATA_E, 3, 7, 5, 1);
  CHECK(hn_model_errors() >= 1, "ack count 1 instead of 2 not flagged");
}

static void test_inv_to_wrong_agent(void) {
  setup(4, 16);
  read_shared(HN_REQ_GET_INSTR, 0, 1, 2, 0x42);
  req(HN_REQ_GETX, 3, 7, LN(0x42));
  hn_model_fwd(cyc, HN_FWD_INV, 0x3, 0, 3, 7, 5, LN(0x42));
  CHECK(hn_model_errors() >= 1, "INV to a non-sharer not flagged");
}

static void test_upgrade_from_sharer(void) {
  setup(4, 16);
  read_shared(HN_REQ_GET_INSTR, 0, 1, 2, 0x43);
  read_shared(HN_REQ_GETS, 1, 1, 2, 0x43);
  req(HN_REQ_UPGRADE, 1, 2, LN(0x43));
  hn_model_fwd(cyc, HN_FWD_INV, 0x1, 0, 1, 2, 6, LN(0x43));
  hn_model_rsp_out(cyc, HN_RSP_UPG_ACK, HOME, 1, 2, 6, 0, 0, 1);
  tick(3);
  rsp_in(HN_RSP_COMP_ACK, 1, 6);
  CHECK(hn_model_dir_state(LN(0x43)) == HN_DIR_P, "state");
  CHECK(hn_model_dir_owner(LN(0x43)) == 1, "owner");
  CHECK(finish() == 0, "errors");
}

/* An UPGRADE whose requester was already invalidated is served as GETX */
static void test_upgrade_after_inv(void) {
  setup(4, 16);
  read_shared(HN_REQ_GET_INSTR, 0, 1, 2, 0x44);
  read_shared(HN_REQ_GETS, 1, 1, 2, 0x44);
  req(HN_REQ_GETX, 0, 3, LN(0x44));
  req(HN_REQ_UPGRADE, 1, 4, LN(0x44));
  hn_model_fwd(cyc, HN_FWD_INV, 0x2, 0, 0, 3, 7, LN(0x44));
  tick(1);
  mem_read(7, 0x44);
  data_out(HN_DAT_DATA_E, 0, 3, 7, 1);
  rsp_in(HN_RSP_COMP_ACK, 0, 7);
  hn_model_fwd(cyc, HN_FWD_GETX, 0x1, 0, 1, 4, 8, LN(0x44));
  tick(4);
  rsp_in(HN_RSP_COMP_ACK, 1, 8);
  CHECK(hn_model_dir_owner(LN(0x44)) == 1, "owner %d", hn_model_dir_owner(LN(0x44)));
  CHECK(finish() == 0, "errors");
}

/* GETS on P(1) from 2: FWD_GETS, PS, then the owner's reply */
static void gets_on_p(int reply) {
  setup(4, 16);
  gets_on_i(1, 5, 3, 0x50);
  req(HN_REQ_GETS, 2, 9, LN(0x50));
  hn_model_fwd(cyc, HN_FWD_GETS, 0x2, 0, 2, 9, 4, LN(0x50));
  tick(2);
  CHECK(hn_model_dir_state(LN(0x50)) == HN_DIR_PS, "state %d",
        hn_model_dir_state(LN(0x50)));
  CHECK(hn_model_dir_owner(LN(0x50)) == 1, "owner");
  CHECK(hn_model_dir_sharers(LN(0x50)) == 0x4, "sharers");
  rsp_in(reply, 1, 4);
  if (reply == HN_RSP_PUTS || reply == HN_RSP_PUTX) {
    wb_data(1, 4);
    mem_write(4, 0x50, ALL_STRB, ALL_STRB);
  }
  rsp_in(HN_RSP_COMP_ACK, 2, 4);
}

static void test_gets_on_p(void) {
  gets_on_p(HN_RSP_ACCEPTS);
  CHECK(hn_model_dir_state(LN(0x50)) == HN_DIR_S, "state");
  CHECK(hn_model_dir_sharers(LN(0x50)) == 0x6, "ACCEPTS sharers 0x%llx",
        (unsigned long long)hn_model_dir_sharers(LN(0x50)));
  CHECK(finish() == 0, "errors");

  gets_on_p(HN_RSP_PUTS);
  CHECK(hn_model_dir_sharers(LN(0x50)) == 0x6, "PUTS sharers 0x%llx",
        (unsigned long long)hn_model_dir_sharers(LN(0x50)));
  CHECK(finish() == 0, "errors");

  gets_on_p(HN_RSP_EJECT);
  CHECK(hn_model_dir_sharers(LN(0x50)) == 0x4, "EJECT sharers 0x%llx",
        (unsigned long long)hn_model_dir_sharers(LN(0x50)));
  CHECK(finish() == 0, "errors");

  gets_on_p(HN_RSP_PUTX);
  CHECK(hn_model_dir_sharers(LN(0x50)) == 0x4, "PUTX sharers 0x%llx",
        (unsigned long long)hn_model_dir_sharers(LN(0x50)));
  CHECK(finish() == 0, "errors");
}

static void test_gets_on_p_wrong_strobes(void) {
  setup(4, 16);
  gets_on_i(1, 5, 3, 0x50);
  req(HN_REQ_GETS, 2, 9, LN(0x50));
  hn_model_fwd(cyc, HN_FWD_GETS, 0x2, 0, 2, 9, 4, LN(0x50));
  tick(2);
  rsp_in(HN_RSP_PUTS, 1, 4);
  wb_data(1, 4);
  mem_write(4, 0x50, ALL_STRB, 0xffff);
  CHECK(hn_model_errors() >= 1, "partial strobes on a full write-back not flagged");
}

/* The owner's PUTX crosses R's forwarded GETX: data to R alone, then the
 * stale PUTX gets WB_ACK */
static void putx_cross(int wrong) {
  setup(4, 16);
  gets_on_i(1, 5, 3, 0x60);
  req(HN_REQ_PUTX, 1, 6, LN(0x60));
  req(HN_REQ_GETX, 2, 7, LN(0x60));
  hn_model_fwd(cyc, HN_FWD_GETX, 0x2, 0, 2, 7, 9, LN(0x60));
  tick(5);
  rsp_in(HN_RSP_COMP_ACK, 2, 9);
  tick(3);
  hn_model_rsp_out(cyc, wrong ? HN_RSP_DBID : HN_RSP_WB_ACK, HOME, 1, 6, 10, 0,
                   0, 0);
  tick(1);
}

static void test_putx_cross_fwd_getx(void) {
  putx_cross(0);
  CHECK(hn_model_dir_state(LN(0x60)) == HN_DIR_P, "state");
  CHECK(hn_model_dir_owner(LN(0x60)) == 2, "owner");
  CHECK(finish() == 0, "errors");

  putx_cross(1);
  CHECK(hn_model_errors() >= 1, "DBID to a stale PUTX not flagged");
}

static void test_putx_from_owner(void) {
  setup(4, 16);
  gets_on_i(1, 5, 3, 0x61);
  req(HN_REQ_PUTX, 1, 6, LN(0x61));
  hn_model_rsp_out(cyc, HN_RSP_DBID, HOME, 1, 6, 11, 0, 0, 0);
  tick(2);
  wb_data(1, 11);
  mem_write(11, 0x61, ALL_STRB, ALL_STRB);
  CHECK(hn_model_dir_state(LN(0x61)) == HN_DIR_I, "state");
  CHECK(finish() == 0, "errors");
}

static void test_write_before_data(void) {
  setup(4, 16);
  gets_on_i(1, 5, 3, 0x61);
  req(HN_REQ_PUTX, 1, 6, LN(0x61));
  hn_model_rsp_out(cyc, HN_RSP_DBID, HOME, 1, 6, 11, 0, 0, 0);
  tick(2);
  hn_model_m_aw(cyc, 11, MEM(0x61), 1, 5, 1);
  CHECK(hn_model_errors() >= 1, "write before the write-back data not flagged");
}

/* The owner's EJECT is served first but its WB_ACK trails the next
 * request's data */
static void test_eject_answer_trails(void) {
  setup(4, 16);
  gets_on_i(1, 5, 3, 0x62);
  req(HN_REQ_EJECT, 1, 6, LN(0x62));
  req(HN_REQ_GETS, 2, 7, LN(0x62));
  mem_read(12, 0x62);
  data_out(HN_DAT_DATA_E, 2, 7, 12, 0);
  hn_model_rsp_out(cyc, HN_RSP_WB_ACK, HOME, 1, 6, 0, 0, 0, 0);
  tick(1);
  rsp_in(HN_RSP_COMP_ACK, 2, 12);
  CHECK(hn_model_dir_owner(LN(0x62)) == 2, "owner %d", hn_model_dir_owner(LN(0x62)));
  CHECK(finish() == 0, "errors");
}

static void test_owner_request_error(void) {
  setup(4, 16);
  gets_on_i(1, 5, 3, 0x63);
  req(HN_REQ_GETX, 1, 6, LN(0x63));
  hn_model_rsp_out(cyc, HN_RSP_ERROR, HOME, 1, 6, 0, 0, 0, 0);
  tick(1);
  CHECK(hn_model_dir_owner(LN(0x63)) == 1, "owner");
  CHECK(finish() == 0, "errors");
}

static void test_bad_address(void) {
  /* slice 2, HASH0 = 0x5, HASH1 = 0, HASH2 = 0x3: line index 0x11 gives
   * PA[8:6] = 2 ^ {parity(0x11 & 3), 0, parity(0x11 & 5)} = 7 */
  setup(4, 16);
  hn_model_config(1LL << 30, 1 << 10, 2, 0x5, 0, 0x3, 0, 0, 0);
  gets_on_i(1, 5, 3, 0x11);
  CHECK(hn_model_errors() >= 1, "line 0x11 with PA[8:6] = 0 is not ours");

  setup(4, 16);
  hn_model_config(1LL << 30, 1 << 10, 2, 0x5, 0, 0x3, 0, 0, 0);
  hn_model_req(cyc, HN_REQ_GETS, 1, 5, (0x11LL << 3) | 7, 0, 0, 0, 0);
  tick(1);
  mem_read(3, 0x11);
  data_out(HN_DAT_DATA_E, 1, 5, 3, 0);
  rsp_in(HN_RSP_COMP_ACK, 1, 3);
  CHECK(finish() == 0, "line 0x11 with PA[8:6] = 7 refused");

  /* beyond DIR_BLOCKS: ERROR, no memory traffic */
  setup(4, 16);
  hn_model_config(1LL << 30, 1 << 10, 0, 0, 0, 0, 0, 0, 0);
  req(HN_REQ_GETS, 1, 5, LN(16 << 10));
  hn_model_rsp_out(cyc, HN_RSP_ERROR, HOME, 1, 5, 0, 0, 0, 0);
  tick(1);
  CHECK(finish() == 0, "ERROR for a line beyond the directory refused");
}

static void test_serialization(void) {
  setup(4, 16);
  req(HN_REQ_GETS, 1, 5, LN(0x70));
  req(HN_REQ_GETX, 2, 6, LN(0x70));
  mem_read(3, 0x70);
  data_out(HN_DAT_DATA_E, 1, 5, 3, 0);
  /* COMP_ACK from 1 not yet in */
  hn_model_fwd(cyc, HN_FWD_GETX, 0x2, 0, 2, 6, 4, LN(0x70));
  tick(1);
  CHECK(hn_model_errors() >= 1, "forward overtaking the previous data not flagged");
}

static void test_retry(void) {
  /* one request, sixteen free trackers: RETRY is wrong */
  setup(4, 16);
  req(HN_REQ_GETS, 1, 5, LN(0x80));
  hn_model_rsp_out(cyc, HN_RSP_RETRY, HOME, 1, 5, 0, 0, 0, 0);
  tick(1);
  CHECK(hn_model_errors() == 1, "RETRY with free trackers: %d errors",
        hn_model_errors());

  /* four trackers, four reads in flight: the fifth may be retried, then
   * granted and resent */
  setup(4, 4);
  for (int i = 0; i < 4; i++) req(HN_REQ_GETS, i, 1, LN(0x81 + i));
  req(HN_REQ_GETS, 0, 2, LN(0x90));
  hn_model_rsp_out(cyc, HN_RSP_RETRY, HOME, 0, 2, 0, 0, 0, 0);
  tick(1);
  CHECK(hn_model_errors() == 0, "legal RETRY flagged");
  for (int i = 0; i < 4; i++) {
    mem_read(i, 0x81 + i);
    data_out(HN_DAT_DATA_E, i, 1, i, 0);
    rsp_in(HN_RSP_COMP_ACK, i, i);
  }
  hn_model_rsp_out(cyc, HN_RSP_CRD_GRANT, HOME, 0, 0, 0, QOS0, 0, 0);
  tick(2);
  hn_model_req(cyc, HN_REQ_GETS, 0, 2, LN(0x90), QOS0, 1, 0, 0);
  tick(1);
  mem_read(2, 0x90);
  data_out(HN_DAT_DATA_E, 0, 2, 2, 0);
  rsp_in(HN_RSP_COMP_ACK, 0, 2);
  CHECK(hn_model_retries() == 1, "retries %d", hn_model_retries());
  CHECK(finish() == 0, "errors");

  /* a resend marked granted with no grant: one rule break, and a RETRY of
   * it is legal with the trackers full */
  setup(4, 4);
  hn_model_set_option(HN_OPT_BAD_INPUT, 1);
  for (int i = 0; i < 4; i++) req(HN_REQ_GETS, i, 1, LN(0xb1 + i));
  hn_model_req(cyc, HN_REQ_GETX, 1, 2, LN(0xb8), QOS0, 1, 0, 0);
  tick(1);
  CHECK(hn_model_bad_inputs() == 1, "granted GETX without a grant: %d bad inputs",
        hn_model_bad_inputs());
  hn_model_rsp_out(cyc, HN_RSP_RETRY, HOME, 1, 2, 0, 0, 0, 0);
  tick(1);
  CHECK(hn_model_errors() == 0, "RETRY of a granted GETX without a grant flagged");
  for (int i = 0; i < 4; i++) {
    mem_read(i, 0xb1 + i);
    data_out(HN_DAT_DATA_E, i, 1, i, 0);
    rsp_in(HN_RSP_COMP_ACK, i, i);
  }
  hn_model_rsp_out(cyc, HN_RSP_CRD_GRANT, HOME, 1, 0, 0, QOS0, 0, 0);
  tick(2);
  hn_model_req(cyc, HN_REQ_GETX, 1, 2, LN(0xb8), QOS0, 1, 0, 0);
  tick(1);
  mem_read(2, 0xb8);
  data_out(HN_DAT_DATA_E, 1, 2, 2, 0);
  rsp_in(HN_RSP_COMP_ACK, 1, 2);
  CHECK(hn_model_bad_inputs() == 1, "the real resend counted as a rule break");
  CHECK(finish() == 0, "errors");

  /* agent 0 holds a grant when agent 1 sends a granted GETS: the rule
   * break is agent 1's, and agent 0's resend is still granted */
  setup(4, 4);
  hn_model_set_option(HN_OPT_BAD_INPUT, 1);
  for (int i = 0; i < 4; i++) req(HN_REQ_GETS, i, 1, LN(0xc1 + i));
  req(HN_REQ_GETS, 0, 2, LN(0xc8));
  hn_model_rsp_out(cyc, HN_RSP_RETRY, HOME, 0, 2, 0, 0, 0, 0);
  tick(1);
  gets_on_i_bound(3, 1, 3, 0xc4);
  hn_model_rsp_out(cyc, HN_RSP_CRD_GRANT, HOME, 0, 0, 0, QOS0, 0, 0);
  tick(2);
  hn_model_req(cyc, HN_REQ_GETS, 1, 3, LN(0xc9), QOS0, 1, 0, 0);
  tick(1);
  CHECK(hn_model_bad_inputs() == 1 && hn_model_bad_input_src() == 1,
        "granted GETS of agent 1 beside agent 0's grant: %d bad inputs, last from %d",
        hn_model_bad_inputs(), hn_model_bad_input_src());
  hn_model_rsp_out(cyc, HN_RSP_RETRY, HOME, 1, 3, 0, 0, 0, 0);
  tick(1);
  CHECK(hn_model_errors() == 0, "RETRY of agent 1's GETS beside agent 0's grant flagged");
  hn_model_req(cyc, HN_REQ_GETS, 0, 2, LN(0xc8), QOS0, 1, 0, 0);
  tick(1);
  CHECK(hn_model_bad_inputs() == 1, "agent 0's resend counted as a rule break");
  hn_model_rsp_out(cyc, HN_RSP_RETRY, HOME, 0, 2, 0, 0, 0, 0);
  tick(1);
  CHECK(hn_model_errors() == 1, "RETRY of agent 0's granted resend: %d errors",
        hn_model_errors());

  /* a grant with no retried request */
  setup(4, 16);
  hn_model_rsp_out(cyc, HN_RSP_CRD_GRANT, HOME, 2, 0, 0, QOS1, 0, 0);
  CHECK(hn_model_errors() == 1, "stray CRD_GRANT not flagged");
}

static void test_atomic_on_p(void) {
  setup(4, 16);
  gets_on_i(2, 5, 3, 0xa0);
  hn_model_req(cyc, HN_REQ_ATOMIC, 1, 8, LN(0xa0), QOS0, 0, 2, 3);
  tick(1);
  hn_model_rsp_out(cyc, HN_RSP_DBID, HOME, 1, 8, 13, 0, 0, 0);
  hn_model_fwd(cyc, HN_FWD_RECALL, 0x4, 1, 0, 0, 13, LN(0xa0));
  tick(2);
  CHECK(hn_model_dir_state(LN(0xa0)) == HN_DIR_I, "state %d",
        hn_model_dir_state(LN(0xa0)));
  hn_model_dat_in(cyc, HN_DAT_OPERAND, 1, HOME, 8, 13, 0, 0);
  tick(1);
  rsp_in(HN_RSP_RECALL_DATA, 2, 13);
  wb_data(2, 13);
  hn_model_dat_out(cyc, HN_DAT_ATOMIC_RESULT, HOME, 1, 8, 13, 0, 0, 0, 0);
  tick(1);
  mem_write(13, 0xa0, ALL_STRB, ALL_STRB);
  rsp_in(HN_RSP_COMP_ACK, 1, 13);
  CHECK(finish() == 0, "errors");
}

/* Two atomics of different agents on one line, the later one served first */
static void test_atomics_either_order(void) {
  setup(4, 16);
  gets_on_i(3, 5, 3, 0xa8);
  hn_model_req(cyc, HN_REQ_ATOMIC, 1, 8, LN(0xa8), QOS0, 0, 0, 0);
  tick(1);
  hn_model_req(cyc, HN_REQ_ATOMIC, 2, 9, LN(0xa8), QOS0, 0, 0, 0);
  tick(1);
  hn_model_fwd(cyc, HN_FWD_RECALL, 0x8, 1, 2, 9, 13, LN(0xa8));
  hn_model_rsp_out(cyc, HN_RSP_DBID, HOME, 2, 9, 13, 0, 0, 0);
  tick(2);
  hn_model_dat_in(cyc, HN_DAT_OPERAND, 2, HOME, 9, 13, 0, 0);
  tick(1);
  rsp_in(HN_RSP_RECALL_DATA, 3, 13);
  wb_data(3, 13);
  hn_model_dat_out(cyc, HN_DAT_ATOMIC_RESULT, HOME, 2, 9, 13, 0, 0, 0, 0);
  tick(1);
  mem_write(13, 0xa8, ALL_STRB, ALL_STRB);
  rsp_in(HN_RSP_COMP_ACK, 2, 13);
  CHECK(hn_model_errors() == 0, "later atomic served first: %d errors",
        hn_model_errors());
}

static void test_atomic_on_s_early_result(void) {
  setup(4, 16);
  read_shared(HN_REQ_GET_INSTR, 0, 1, 2, 0xa1);
  hn_model_req(cyc, HN_REQ_ATOMIC, 1, 8, LN(0xa1), QOS0, 0, 0, 0);
  tick(1);
  hn_model_rsp_out(cyc, HN_RSP_DBID, HOME, 1, 8, 13, 0, 0, 0);
  hn_model_fwd(cyc, HN_FWD_INV, 0x1, 1, 0, 0, 13, LN(0xa1));
  tick(1);
  mem_read(13, 0xa1);
  /* the operand has not arrived */
  hn_model_dat_out(cyc, HN_DAT_ATOMIC_RESULT, HOME, 1, 8, 13, 0, 0, 0, 0);
  CHECK(hn_model_errors() >= 1, "result before the operand not flagged");
}

static void test_io_read(void) {
  /* on I: memory read, then the I/O R beats */
  setup(4, 16);
  hn_model_s_ar(cyc, 3, PA(0xb0), 1, 5, 1);
  tick(2);
  mem_read(8, 0xb0);
  hn_model_s_r(cyc, 3, 0, 0);
  hn_model_s_r(cyc + 1, 3, 0, 1);
  tick(2);
  CHECK(finish() == 0, "I/O read on I");

  /* on P(1): FWD_GETS to the home, owner data, PUTS, write-back, S{1} */
  setup(4, 16);
  gets_on_i(1, 5, 3, 0xb1);
  hn_model_s_ar(cyc, 2, PA(0xb1) + 32, 0, 5, 1);
  tick(2);
  hn_model_fwd(cyc, HN_FWD_GETS, 0x2, 1, 0, 0, 9, LN(0xb1));
  tick(2);
  wb_data(1, 9);
  rsp_in(HN_RSP_PUTS, 1, 9);
  hn_model_s_r(cyc, 2, 0, 1);
  tick(1);
  mem_write(9, 0xb1, ALL_STRB, ALL_STRB);
  CHECK(hn_model_dir_state(LN(0xb1)) == HN_DIR_S, "state");
  CHECK(hn_model_dir_sharers(LN(0xb1)) == 0x2, "sharers");
  CHECK(finish() == 0, "I/O read on P");
}

/* Partial I/O write to a line in M: RECALL, merge, full write, I */
static void test_io_partial_write_on_m(void) {
  setup(4, 16);
  gets_on_i(3, 5, 3, 0xc0);
  hn_model_s_aw(cyc, 1, PA(0xc0) + 8, 0, 3, 1, 0);
  hn_model_s_w(cyc, 0xffLL << 8, 1);
  tick(2);
  hn_model_fwd(cyc, HN_FWD_RECALL, 0x8, 1, 0, 0, 12, LN(0xc0));
  tick(2);
  rsp_in(HN_RSP_RECALL_DATA, 3, 12);
  wb_data(3, 12);
  mem_write(12, 0xc0, ALL_STRB, ALL_STRB);
  hn_model_s_b(cyc, 1, 0);
  tick(1);
  CHECK(hn_model_dir_state(LN(0xc0)) == HN_DIR_I, "state");
  CHECK(finish() == 0, "errors");

  /* with RECALL_ACK only the I/O bytes are written */
  setup(4, 16);
  gets_on_i(3, 5, 3, 0xc0);
  hn_model_s_aw(cyc, 1, PA(0xc0) + 8, 0, 3, 1, 0);
  hn_model_s_w(cyc, 0xffLL << 8, 1);
  tick(2);
  hn_model_fwd(cyc, HN_FWD_RECALL, 0x8, 1, 0, 0, 12, LN(0xc0));
  tick(2);
  rsp_in(HN_RSP_RECALL_ACK, 3, 12);
  mem_write(12, 0xc0, 0xffLL << 8, 0);
  hn_model_s_b(cyc, 1, 0);
  tick(1);
  CHECK(finish() == 0, "errors");
}

/* A partial write that fills beat 1: the merge may be written as soon as
   the owner's beat 0 is in, before its beat 1, but not when beat 1 still
   lacks bytes */
static void test_io_merge_fills_beat(void) {
  setup(4, 16);
  gets_on_i(3, 5, 3, 0xc2);
  hn_model_s_aw(cyc, 1, PA(0xc2) + 32, 0, 5, 1, 0);
  hn_model_s_w(cyc, ALL_STRB, 1);
  tick(2);
  hn_model_fwd(cyc, HN_FWD_RECALL, 0x8, 1, 0, 0, 12, LN(0xc2));
  tick(2);
  rsp_in(HN_RSP_RECALL_DATA, 3, 12);
  hn_model_dat_in(cyc, HN_DAT_WB_DATA, 3, HOME, 0, 12, 0, 0);
  tick(1);
  hn_model_m_aw(cyc, 12, MEM(0xc2), 1, 5, 1);
  hn_model_m_w(cyc, ALL_STRB, 0, 0);
  tick(1);
  hn_model_m_w(cyc, ALL_STRB, 1, 0);
  hn_model_dat_in(cyc, HN_DAT_WB_DATA, 3, HOME, 0, 12, 1, 0);
  tick(1);
  hn_model_m_b(cyc, 12, 0);
  tick(1);
  hn_model_s_b(cyc, 1, 0);
  tick(1);
  CHECK(hn_model_dir_state(LN(0xc2)) == HN_DIR_I, "state");
  CHECK(finish() == 0, "merge written before the owner's beat 1");

  setup(4, 16);
  gets_on_i(3, 5, 3, 0xc2);
  hn_model_s_aw(cyc, 1, PA(0xc2) + 32, 0, 5, 1, 0);
  hn_model_s_w(cyc, 0xffLL, 1);
  tick(2);
  hn_model_fwd(cyc, HN_FWD_RECALL, 0x8, 1, 0, 0, 12, LN(0xc2));
  tick(2);
  rsp_in(HN_RSP_RECALL_DATA, 3, 12);
  hn_model_dat_in(cyc, HN_DAT_WB_DATA, 3, HOME, 0, 12, 0, 0);
  tick(1);
  hn_model_m_aw(cyc, 12, MEM(0xc2), 1, 5, 1);
  CHECK(hn_model_errors() >= 1, "merge written with beat 1 incomplete not flagged");
}

static void test_io_write_early_b(void) {
  setup(4, 16);
  read_shared(HN_REQ_GET_INSTR, 0, 1, 2, 0xc1);
  hn_model_s_aw(cyc, 1, PA(0xc1), 1, 5, 1, 0);
  hn_model_s_w(cyc, ALL_STRB, 0);
  hn_model_s_w(cyc + 1, ALL_STRB, 1);
  tick(3);
  hn_model_fwd(cyc, HN_FWD_INV, 0x1, 1, 0, 0, 13, LN(0xc1));
  tick(1);
  mem_write(13, 0xc1, ALL_STRB, ALL_STRB);
  hn_model_s_b(cyc, 1, 0);
  CHECK(hn_model_errors() >= 1, "I/O B before the INV_ACK not flagged");
}

static void test_io_crossing(void) {
  setup(4, 16);
  hn_model_s_ar(cyc, 4, PA(0xd0) + 48, 1, 5, 1);
  tick(3);
  hn_model_s_r(cyc, 4, 2, 0);
  hn_model_s_r(cyc + 1, 4, 2, 1);
  tick(2);
  CHECK(finish() == 0, "SLVERR for a read crossing a line refused");
}

static void test_credits(void) {
  setup(4, 16);
  hn_model_credit(cyc, HN_CH_FWD, 0x3);
  for (int i = 0; i < 4; i++) {
    hn_model_credit(cyc, HN_CH_DAT_OUT, 0xf);
    hn_model_credit(cyc, HN_CH_RSP_OUT, 0xf);
    tick(1);
  }
  read_shared(HN_REQ_GET_INSTR, 0, 1, 2, 0xe0);
  read_shared(HN_REQ_GETS, 2, 1, 2, 0xe0);
  CHECK(hn_model_errors() == 0, "errors before the FWD");
  req(HN_REQ_GETX, 1, 7, LN(0xe0));
  hn_model_fwd(cyc, HN_FWD_INV, 0x5, 0, 1, 7, 5, LN(0xe0));
  tick(1);
  CHECK(hn_model_errors() == 1, "INV to agent 2 without a credit: %d errors",
        hn_model_errors());

  /* inbound: an agent beyond its credits is dropped */
  setup(4, 16);
  hn_model_credit(cyc, HN_CH_REQ, 0x1);
  tick(1);
  req(HN_REQ_GETS, 0, 1, LN(0xe1));
  hn_model_set_option(HN_OPT_BAD_INPUT, 1);
  req(HN_REQ_GETS, 0, 2, LN(0xe2));
  CHECK(hn_model_open() == 1, "request without a credit kept");
  hn_model_credit(cyc, HN_CH_REQ, 0x1);
  for (int i = 0; i < 4; i++) hn_model_credit(cyc, HN_CH_REQ, 0x2);
  CHECK(hn_model_errors() == 0, "errors %d", hn_model_errors());
  hn_model_credit(cyc, HN_CH_REQ, 0x2);
  CHECK(hn_model_errors() == 1, "fifth credit not flagged");
}

/* Agent ids are 6 bits and agent sets 64 bits, so a set can name agents
 * that a 16-agent build does not have */
static void test_absent_agents(void) {
  setup(16, 64);
  gets_on_i(15, 1, 2, 0x130);
  CHECK(hn_model_dir_state(LN(0x130)) == HN_DIR_P &&
            hn_model_dir_owner(LN(0x130)) == 15,
        "GETS from agent 15: state %d owner %d", hn_model_dir_state(LN(0x130)),
        hn_model_dir_owner(LN(0x130)));
  CHECK(finish() == 0, "GETS from agent 15");

  setup(16, 64);
  hn_model_credit(cyc, HN_CH_FWD, 1ULL << 40);
  CHECK(hn_model_errors() == 1, "credit pulse to agent 40: %d errors",
        hn_model_errors());

  setup(16, 64);
  read_shared(HN_REQ_GET_INSTR, 0, 1, 2, 0x131);
  req(HN_REQ_GETX, 3, 7, LN(0x131));
  hn_model_fwd(cyc, HN_FWD_INV, 0x1 | (1ULL << 32), 0, 3, 7, 5, LN(0x131));
  CHECK(hn_model_errors() >= 1, "INV naming agent 32 not flagged");
}

static void test_flush_range(void) {
  setup(4, 16);
  gets_on_i(1, 5, 3, 0xf0);
  read_shared(HN_REQ_GET_INSTR, 2, 1, 3, 0xf1);
  hn_model_maint(cyc, 0, 0xf0, 0xf3);
  tick(1);
  hn_model_fwd(cyc, HN_FWD_RECALL, 0x2, 1, 0, 0, 10, LN(0xf0));
  tick(2);
  rsp_in(HN_RSP_RECALL_DATA, 1, 10);
  wb_data(1, 10);
  mem_write(10, 0xf0, ALL_STRB, ALL_STRB);
  hn_model_fwd(cyc, HN_FWD_INV, 0x4, 1, 0, 0, 11, LN(0xf1));
  tick(2);
  rsp_in(HN_RSP_INV_ACK, 2, 11);
  hn_model_maint_done(cyc);
  CHECK(hn_model_dir_state(LN(0xf0)) == HN_DIR_I, "state f0");
  CHECK(hn_model_dir_state(LN(0xf1)) == HN_DIR_I, "state f1");
  CHECK(finish() == 0, "errors");

  /* a line left cached by the range */
  setup(4, 16);
  gets_on_i(1, 5, 3, 0xf0);
  hn_model_maint(cyc, 1, 0xf0, 0xf3);
  tick(5);
  hn_model_maint_done(cyc);
  CHECK(hn_model_errors() == 1, "unflushed line not flagged");
}

static void test_recovery(void) {
  setup(4, 16);
  read_shared(HN_REQ_GET_INSTR, 0, 1, 2, 0x100);
  hn_model_fwd(cyc, HN_FWD_RECALL, 0xf, 1, 0, 0, 14, LN(0x100));
  CHECK(hn_model_errors() == 1, "recovery accepted without the option");

  setup(4, 16);
  hn_model_set_option(HN_OPT_RECOVERY, 1);
  gets_on_i(1, 5, 3, 0x100);
  req(HN_REQ_GETS, 2, 6, LN(0x100));
  hn_model_fwd(cyc, HN_FWD_RECALL, 0x3, 1, 0, 0, 14, LN(0x100));
  hn_model_fwd(cyc + 1, HN_FWD_RECALL, 0xc, 1, 0, 0, 14, LN(0x100));
  tick(3);
  rsp_in(HN_RSP_RECALL_ACK, 0, 14);
  rsp_in(HN_RSP_RECALL_DATA, 1, 14);
  wb_data(1, 14);
  rsp_in(HN_RSP_RECALL_ACK, 2, 14);
  rsp_in(HN_RSP_RECALL_ACK, 3, 14);
  mem_write(14, 0x100, ALL_STRB, ALL_STRB);
  /* the waiting GETS now finds I */
  mem_read(14, 0x100);
  data_out(HN_DAT_DATA_E, 2, 6, 14, 0);
  rsp_in(HN_RSP_COMP_ACK, 2, 14);
  CHECK(hn_model_dir_owner(LN(0x100)) == 2, "owner");
  CHECK(finish() == 0, "errors");
}

static void test_unexpected_reply(void) {
  setup(4, 16);
  gets_on_i(1, 5, 3, 0x110);
  req(HN_REQ_GETX, 2, 6, LN(0x110));
  hn_model_fwd(cyc, HN_FWD_GETX, 0x2, 0, 2, 6, 7, LN(0x110));
  tick(2);
  /* FWD_GETX gets no reply to the home */
  rsp_in(HN_RSP_ACCEPTS, 1, 7);
  CHECK(hn_model_errors() == 1, "owner reply to FWD_GETX not flagged");
}

/* A clean reply after the owner's WB_DATA counts as the data reply */
static void clean_after_data(int reply, uint64_t sharers) {
  setup(4, 16);
  gets_on_i(1, 5, 3, 0x118);
  req(HN_REQ_GETS, 2, 9, LN(0x118));
  hn_model_fwd(cyc, HN_FWD_GETS, 0x2, 0, 2, 9, 4, LN(0x118));
  tick(2);
  hn_model_set_option(HN_OPT_BAD_INPUT, 1);
  wb_data(1, 4);
  rsp_in(reply, 1, 4);
  rsp_in(HN_RSP_COMP_ACK, 2, 4);
  CHECK(hn_model_open() == 1, "%s after data: the memory write is owed",
        reply == HN_RSP_ACCEPTS ? "ACCEPTS" : "EJECT");
  mem_write(4, 0x118, ALL_STRB, ALL_STRB);
  CHECK(hn_model_dir_sharers(LN(0x118)) == sharers, "sharers 0x%llx",
        (unsigned long long)hn_model_dir_sharers(LN(0x118)));
  CHECK(finish() == 0, "errors");
}

static void test_clean_reply_after_data(void) {
  clean_after_data(HN_RSP_ACCEPTS, 0x6);
  clean_after_data(HN_RSP_EJECT, 0x4);
}

/* A clean reply between the owner's two WB_DATA beats counts as the data
   reply too */
static void clean_between_beats(int reply, uint64_t sharers) {
  const char *name = reply == HN_RSP_ACCEPTS ? "ACCEPTS" : "EJECT";

  setup(4, 16);
  gets_on_i(1, 5, 3, 0x11c);
  req(HN_REQ_GETS, 2, 9, LN(0x11c));
  hn_model_fwd(cyc, HN_FWD_GETS, 0x2, 0, 2, 9, 4, LN(0x11c));
  tick(2);
  hn_model_set_option(HN_OPT_BAD_INPUT, 1);
  hn_model_dat_in(cyc, HN_DAT_WB_DATA, 1, HOME, 0, 4, 0, 0);
  tick(1);
  rsp_in(reply, 1, 4);
  rsp_in(HN_RSP_COMP_ACK, 2, 4);
  CHECK(hn_model_open() == 1, "%s between the beats: the tracker waits", name);
  hn_model_dat_in(cyc, HN_DAT_WB_DATA, 1, HOME, 0, 4, 1, 0);
  tick(1);
  CHECK(hn_model_open() == 1, "%s between the beats: the memory write is owed",
        name);
  mem_write(4, 0x11c, ALL_STRB, ALL_STRB);
  CHECK(hn_model_open() == 0, "%s between the beats: done", name);
  CHECK(hn_model_bad_inputs() == 1, "%s between the beats: %d bad inputs",
        name, hn_model_bad_inputs());
  CHECK(hn_model_dir_sharers(LN(0x11c)) == sharers, "sharers 0x%llx",
        (unsigned long long)hn_model_dir_sharers(LN(0x11c)));
  CHECK(finish() == 0, "errors");
}

/* A clean reply in the cycle of the first beat stays clean, and both beats
   are dropped. The second beat comes before and after COMP_ACK. */
static void clean_with_first_beat(int reply, uint64_t sharers, int late) {
  const char *name = reply == HN_RSP_ACCEPTS ? "ACCEPTS" : "EJECT";

  setup(4, 16);
  gets_on_i(1, 5, 3, 0x11e);
  req(HN_REQ_GETS, 2, 9, LN(0x11e));
  hn_model_fwd(cyc, HN_FWD_GETS, 0x2, 0, 2, 9, 4, LN(0x11e));
  tick(2);
  hn_model_set_option(HN_OPT_BAD_INPUT, 1);
  hn_model_rsp_in(cyc, reply, 1, HOME, 0, 4);
  hn_model_dat_in(cyc, HN_DAT_WB_DATA, 1, HOME, 0, 4, 0, 0);
  tick(1);
  CHECK(hn_model_bad_inputs() == 1, "%s with the first beat: %d bad inputs",
        name, hn_model_bad_inputs());
  if (!late) {
    hn_model_dat_in(cyc, HN_DAT_WB_DATA, 1, HOME, 0, 4, 1, 0);
    tick(1);
  }
  rsp_in(HN_RSP_COMP_ACK, 2, 4);
  CHECK(hn_model_open() == 0, "%s with the first beat: no memory write", name);
  if (late) {
    hn_model_dat_in(cyc, HN_DAT_WB_DATA, 1, HOME, 0, 4, 1, 0);
    tick(1);
  }
  CHECK(hn_model_bad_inputs() == 2, "%s with the first beat: %d bad inputs",
        name, hn_model_bad_inputs());
  CHECK(hn_model_dir_sharers(LN(0x11e)) == sharers, "sharers 0x%llx",
        (unsigned long long)hn_model_dir_sharers(LN(0x11e)));
  CHECK(finish() == 0, "errors");
}

static void test_clean_reply_between_beats(void) {
  clean_between_beats(HN_RSP_ACCEPTS, 0x6);
  clean_between_beats(HN_RSP_EJECT, 0x4);
  clean_with_first_beat(HN_RSP_ACCEPTS, 0x6, 0);
  clean_with_first_beat(HN_RSP_EJECT, 0x4, 0);
  clean_with_first_beat(HN_RSP_ACCEPTS, 0x6, 1);
  clean_with_first_beat(HN_RSP_EJECT, 0x4, 1);

  /* a clean reply before any beat stays clean, and the beats are dropped */
  setup(4, 16);
  gets_on_i(1, 5, 3, 0x11c);
  req(HN_REQ_GETS, 2, 9, LN(0x11c));
  hn_model_fwd(cyc, HN_FWD_GETS, 0x2, 0, 2, 9, 4, LN(0x11c));
  tick(2);
  hn_model_set_option(HN_OPT_BAD_INPUT, 1);
  rsp_in(HN_RSP_ACCEPTS, 1, 4);
  wb_data(1, 4);
  rsp_in(HN_RSP_COMP_ACK, 2, 4);
  CHECK(hn_model_open() == 0, "ACCEPTS before the data: no memory write");
  CHECK(hn_model_bad_inputs() == 2, "two dropped beats, %d bad inputs",
        hn_model_bad_inputs());
  CHECK(finish() == 0, "errors");
}

/* RECALL_ACK after one or both beats of the recalled owner's data counts as
   RECALL_DATA: beats before the ack, then the rest */
static void recall_ack_flush(int before) {
  setup(4, 16);
  gets_on_i(1, 5, 3, 0x124);
  hn_model_maint(cyc, 0, 0x124, 0x124);
  tick(1);
  hn_model_fwd(cyc, HN_FWD_RECALL, 0x2, 1, 0, 0, 10, LN(0x124));
  tick(2);
  hn_model_set_option(HN_OPT_BAD_INPUT, 1);
  for (int b = 0; b < 2; b++) {
    if (b == before) rsp_in(HN_RSP_RECALL_ACK, 1, 10);
    hn_model_dat_in(cyc, HN_DAT_WB_DATA, 1, HOME, 0, 10, b, 0);
    tick(1);
  }
  if (before == 2) rsp_in(HN_RSP_RECALL_ACK, 1, 10);
  CHECK(hn_model_open() == 1, "flush, RECALL_ACK after %d beats: write owed",
        before);
  mem_write(10, 0x124, ALL_STRB, ALL_STRB);
  hn_model_maint_done(cyc);
  CHECK(hn_model_open() == 0, "flush, RECALL_ACK after %d beats: done", before);
  CHECK(hn_model_bad_inputs() == 1, "flush, RECALL_ACK after %d beats: %d bad "
        "inputs", before, hn_model_bad_inputs());
  CHECK(hn_model_dir_state(LN(0x124)) == HN_DIR_I, "state");
  CHECK(finish() == 0, "errors");
}

static void recall_ack_io_partial(int before) {
  setup(4, 16);
  gets_on_i(3, 5, 3, 0xc4);
  hn_model_s_aw(cyc, 1, PA(0xc4) + 8, 0, 3, 1, 0);
  hn_model_s_w(cyc, 0xffLL << 8, 1);
  tick(2);
  hn_model_fwd(cyc, HN_FWD_RECALL, 0x8, 1, 0, 0, 12, LN(0xc4));
  tick(2);
  hn_model_set_option(HN_OPT_BAD_INPUT, 1);
  for (int b = 0; b < 2; b++) {
    if (b == before) rsp_in(HN_RSP_RECALL_ACK, 3, 12);
    hn_model_dat_in(cyc, HN_DAT_WB_DATA, 3, HOME, 0, 12, b, 0);
    tick(1);
  }
  if (before == 2) rsp_in(HN_RSP_RECALL_ACK, 3, 12);
  mem_write(12, 0xc4, ALL_STRB, ALL_STRB);
  hn_model_s_b(cyc, 1, 0);
  tick(1);
  CHECK(hn_model_bad_inputs() == 1, "I/O write, RECALL_ACK after %d beats: %d "
        "bad inputs", before, hn_model_bad_inputs());
  CHECK(hn_model_dir_state(LN(0xc4)) == HN_DIR_I, "state");
  CHECK(finish() == 0, "errors");
}

static void test_recall_ack_after_data(void) {
  recall_ack_flush(1);
  recall_ack_flush(2);
  recall_ack_io_partial(1);
  recall_ack_io_partial(2);

  /* the atomic uses the owner's data and reads no memory */
  setup(4, 16);
  gets_on_i(2, 5, 3, 0xa4);
  hn_model_req(cyc, HN_REQ_ATOMIC, 1, 8, LN(0xa4), QOS0, 0, 2, 3);
  tick(1);
  hn_model_rsp_out(cyc, HN_RSP_DBID, HOME, 1, 8, 13, 0, 0, 0);
  hn_model_fwd(cyc, HN_FWD_RECALL, 0x4, 1, 0, 0, 13, LN(0xa4));
  tick(2);
  hn_model_dat_in(cyc, HN_DAT_OPERAND, 1, HOME, 8, 13, 0, 0);
  tick(1);
  hn_model_set_option(HN_OPT_BAD_INPUT, 1);
  hn_model_dat_in(cyc, HN_DAT_WB_DATA, 2, HOME, 0, 13, 0, 0);
  tick(1);
  rsp_in(HN_RSP_RECALL_ACK, 2, 13);
  hn_model_dat_in(cyc, HN_DAT_WB_DATA, 2, HOME, 0, 13, 1, 0);
  tick(1);
  hn_model_dat_out(cyc, HN_DAT_ATOMIC_RESULT, HOME, 1, 8, 13, 0, 0, 0, 0);
  tick(1);
  mem_write(13, 0xa4, ALL_STRB, ALL_STRB);
  rsp_in(HN_RSP_COMP_ACK, 1, 13);
  CHECK(hn_model_bad_inputs() == 1, "atomic: %d bad inputs",
        hn_model_bad_inputs());
  CHECK(finish() == 0, "errors");

  /* RECALL_ACK with no data before it stays clean */
  setup(4, 16);
  gets_on_i(1, 5, 3, 0x124);
  hn_model_maint(cyc, 0, 0x124, 0x124);
  tick(1);
  hn_model_fwd(cyc, HN_FWD_RECALL, 0x2, 1, 0, 0, 10, LN(0x124));
  tick(2);
  rsp_in(HN_RSP_RECALL_ACK, 1, 10);
  hn_model_maint_done(cyc);
  CHECK(hn_model_open() == 0, "flush with a clean RECALL_ACK: no write");
  CHECK(finish() == 0, "errors");

  /* RECALL_ACK in the cycle of the first beat stays clean too, and both
     beats are dropped */
  setup(4, 16);
  gets_on_i(1, 5, 3, 0x126);
  hn_model_maint(cyc, 0, 0x126, 0x126);
  tick(1);
  hn_model_fwd(cyc, HN_FWD_RECALL, 0x2, 1, 0, 0, 10, LN(0x126));
  tick(2);
  hn_model_set_option(HN_OPT_BAD_INPUT, 1);
  hn_model_rsp_in(cyc, HN_RSP_RECALL_ACK, 1, HOME, 0, 10);
  hn_model_dat_in(cyc, HN_DAT_WB_DATA, 1, HOME, 0, 10, 0, 0);
  tick(1);
  hn_model_dat_in(cyc, HN_DAT_WB_DATA, 1, HOME, 0, 10, 1, 0);
  tick(1);
  hn_model_maint_done(cyc);
  CHECK(hn_model_open() == 0, "flush, RECALL_ACK with the first beat: no write");
  CHECK(hn_model_bad_inputs() == 2, "flush, RECALL_ACK with the first beat: "
        "%d bad inputs", hn_model_bad_inputs());
  CHECK(hn_model_dir_state(LN(0x126)) == HN_DIR_I, "state");
  CHECK(finish() == 0, "errors");

  /* so the atomic reads the line from memory */
  setup(4, 16);
  gets_on_i(2, 5, 3, 0xa6);
  hn_model_req(cyc, HN_REQ_ATOMIC, 1, 8, LN(0xa6), QOS0, 0, 2, 3);
  tick(1);
  hn_model_rsp_out(cyc, HN_RSP_DBID, HOME, 1, 8, 13, 0, 0, 0);
  hn_model_fwd(cyc, HN_FWD_RECALL, 0x4, 1, 0, 0, 13, LN(0xa6));
  tick(2);
  hn_model_dat_in(cyc, HN_DAT_OPERAND, 1, HOME, 8, 13, 0, 0);
  tick(1);
  hn_model_set_option(HN_OPT_BAD_INPUT, 1);
  hn_model_rsp_in(cyc, HN_RSP_RECALL_ACK, 2, HOME, 0, 13);
  hn_model_dat_in(cyc, HN_DAT_WB_DATA, 2, HOME, 0, 13, 0, 0);
  tick(1);
  hn_model_dat_in(cyc, HN_DAT_WB_DATA, 2, HOME, 0, 13, 1, 0);
  tick(1);
  CHECK(hn_model_open() == 1, "atomic, RECALL_ACK with the first beat: open");
  mem_read(13, 0xa6);
  hn_model_dat_out(cyc, HN_DAT_ATOMIC_RESULT, HOME, 1, 8, 13, 0, 0, 0, 0);
  tick(1);
  mem_write(13, 0xa6, ALL_STRB, ALL_STRB);
  rsp_in(HN_RSP_COMP_ACK, 1, 13);
  CHECK(hn_model_bad_inputs() == 2, "atomic, RECALL_ACK with the first beat: "
        "%d bad inputs", hn_model_bad_inputs());
  CHECK(finish() == 0, "errors");
}

/* A recovery's RECALL to every agent: agent 1, which held the line in M,
   sends RECALL_ACK with its first beat while the others still owe their
   acks. Both beats are dropped and memory's copy is served. With the beat
   a cycle ahead of the ack, the ack is taken as RECALL_DATA. */
static void recovery_ack_with_beat(int flush, int ahead) {
  const char *name = flush ? "flush" : "GETS";
  long long n = flush ? 0x16a : 0x168;
  int bad = ahead ? 1 : 2;

  setup(4, 16);
  hn_model_set_option(HN_OPT_RECOVERY, 1);
  gets_on_i(1, 5, 3, n);
  if (flush) {
    hn_model_maint(cyc, 0, n, n);
    tick(1);
  } else {
    req(HN_REQ_GETS, 2, 6, LN(n));
  }
  hn_model_fwd(cyc, HN_FWD_RECALL, 0xf, 1, 0, 0, 14, LN(n));
  tick(2);
  hn_model_set_option(HN_OPT_BAD_INPUT, 1);
  if (ahead) {
    hn_model_dat_in(cyc, HN_DAT_WB_DATA, 1, HOME, 0, 14, 0, 0);
    tick(1);
  }
  hn_model_rsp_in(cyc, HN_RSP_RECALL_ACK, 1, HOME, 0, 14);
  if (!ahead) hn_model_dat_in(cyc, HN_DAT_WB_DATA, 1, HOME, 0, 14, 0, 0);
  tick(1);
  hn_model_dat_in(cyc, HN_DAT_WB_DATA, 1, HOME, 0, 14, 1, 0);
  tick(1);
  CHECK(hn_model_bad_inputs() == bad && hn_model_bad_input_src() == 1,
        "%s, RECALL_ACK %s the first beat: %d bad inputs, last from %d", name,
        ahead ? "after" : "with", hn_model_bad_inputs(),
        hn_model_bad_input_src());
  tick(20);
  rsp_in(HN_RSP_RECALL_ACK, 2, 14);
  rsp_in(HN_RSP_RECALL_ACK, 3, 14);
  rsp_in(HN_RSP_RECALL_ACK, 0, 14);
  if (ahead) mem_write(14, n, ALL_STRB, ALL_STRB);
  if (flush) {
    hn_model_maint_done(cyc);
    CHECK(hn_model_dir_state(LN(n)) == HN_DIR_I, "%s: state", name);
  } else {
    gets_on_i_bound(2, 6, 14, n);
    CHECK(hn_model_dir_owner(LN(n)) == 2, "%s: owner", name);
  }
  CHECK(hn_model_open() == 0, "%s, RECALL_ACK %s the first beat: done", name,
        ahead ? "after" : "with");
  CHECK(hn_model_bad_inputs() == bad, "%s: %d bad inputs in all", name,
        hn_model_bad_inputs());
  CHECK(finish() == 0, "errors");
}

static void test_recovery_ack_with_beat(void) {
  recovery_ack_with_beat(0, 0);
  recovery_ack_with_beat(1, 0);
  recovery_ack_with_beat(0, 1);
  recovery_ack_with_beat(1, 1);

  /* a clean ack from one agent leaves the owner's RECALL_DATA and its
     beats to be taken */
  setup(4, 16);
  hn_model_set_option(HN_OPT_RECOVERY, 1);
  gets_on_i(3, 5, 3, 0x16c);
  req(HN_REQ_GETS, 2, 6, LN(0x16c));
  hn_model_fwd(cyc, HN_FWD_RECALL, 0xf, 1, 0, 0, 14, LN(0x16c));
  tick(2);
  rsp_in(HN_RSP_RECALL_ACK, 0, 14);
  hn_model_rsp_in(cyc, HN_RSP_RECALL_DATA, 3, HOME, 0, 14);
  hn_model_dat_in(cyc, HN_DAT_WB_DATA, 3, HOME, 0, 14, 0, 0);
  tick(1);
  hn_model_dat_in(cyc, HN_DAT_WB_DATA, 3, HOME, 0, 14, 1, 0);
  tick(1);
  rsp_in(HN_RSP_RECALL_ACK, 1, 14);
  rsp_in(HN_RSP_RECALL_ACK, 2, 14);
  mem_write(14, 0x16c, ALL_STRB, ALL_STRB);
  gets_on_i_bound(2, 6, 14, 0x16c);
  CHECK(hn_model_bad_inputs() == 0, "RECALL_DATA after another's ack: %d bad "
        "inputs", hn_model_bad_inputs());
  CHECK(finish() == 0, "errors");

  /* a beat from an agent whose clean ack is in, while the owner's data is
     still due, is not taken for the owner's */
  setup(4, 16);
  hn_model_set_option(HN_OPT_RECOVERY, 1);
  gets_on_i(3, 5, 3, 0x16e);
  req(HN_REQ_GETS, 2, 6, LN(0x16e));
  hn_model_fwd(cyc, HN_FWD_RECALL, 0xf, 1, 0, 0, 14, LN(0x16e));
  tick(2);
  hn_model_set_option(HN_OPT_BAD_INPUT, 1);
  rsp_in(HN_RSP_RECALL_ACK, 0, 14);
  hn_model_dat_in(cyc, HN_DAT_WB_DATA, 0, HOME, 0, 14, 0, 0);
  tick(1);
  CHECK(hn_model_bad_inputs() == 1 && hn_model_bad_input_src() == 0,
        "beat after a clean ack: %d bad inputs, last from %d",
        hn_model_bad_inputs(), hn_model_bad_input_src());
  rsp_in(HN_RSP_RECALL_DATA, 3, 14);
  wb_data(3, 14);
  rsp_in(HN_RSP_RECALL_ACK, 1, 14);
  rsp_in(HN_RSP_RECALL_ACK, 2, 14);
  mem_write(14, 0x16e, ALL_STRB, ALL_STRB);
  gets_on_i_bound(2, 6, 14, 0x16e);
  CHECK(hn_model_bad_inputs() == 1, "the owner's beats taken: %d bad inputs",
        hn_model_bad_inputs());
  CHECK(finish() == 0, "errors");
}

static void test_tracker_mismatch(void) {
  setup(4, 16);
  req(HN_REQ_GETS, 1, 5, LN(0x120));
  mem_read(3, 0x120);
  data_out(HN_DAT_DATA_E, 1, 5, 4, 0);
  CHECK(hn_model_errors() >= 1, "DATA_E naming another tracker not flagged");
}

static void test_never_answered(void) {
  setup(4, 16);
  req(HN_REQ_GETX, 1, 5, LN(0x130));
  CHECK(finish() == 1, "unanswered request");
}

/* A sharer's EJECT answered after the next request's data: WB_ACK leaves
 * the entry alone, so it may trail */
static void test_wb_ack_trails_getx(void) {
  setup(4, 16);
  read_shared(HN_REQ_GET_INSTR, 0, 1, 2, 0x140);
  read_shared(HN_REQ_GETS, 1, 1, 2, 0x140);
  req(HN_REQ_EJECT, 0, 3, LN(0x140));
  req(HN_REQ_GETX, 2, 4, LN(0x140));
  hn_model_fwd(cyc, HN_FWD_INV, 0x3, 0, 2, 4, 6, LN(0x140));
  tick(1);
  mem_read(6, 0x140);
  data_out(HN_DAT_DATA_E, 2, 4, 6, 2);
  hn_model_rsp_out(cyc, HN_RSP_WB_ACK, HOME, 0, 3, 0, 0, 0, 0);
  tick(2);
  rsp_in(HN_RSP_COMP_ACK, 2, 6);
  CHECK(hn_model_dir_owner(LN(0x140)) == 2, "owner");
  CHECK(finish() == 0, "errors");
}

/* An I/O read served from memory just before a GETX on the same line: the
 * first read belongs to the I/O read, by its tracker */
static void test_io_read_then_getx(void) {
  setup(4, 16);
  read_shared(HN_REQ_GET_INSTR, 0, 1, 2, 0x150);
  hn_model_s_ar(cyc, 2, PA(0x150), 1, 5, 1);
  req(HN_REQ_GETX, 1, 4, LN(0x150));
  mem_read(5, 0x150);
  hn_model_fwd(cyc, HN_FWD_INV, 0x1, 0, 1, 4, 6, LN(0x150));
  tick(1);
  mem_read(6, 0x150);
  data_out(HN_DAT_DATA_E, 1, 4, 6, 1);
  hn_model_s_r(cyc, 2, 0, 0);
  hn_model_s_r(cyc + 1, 2, 0, 1);
  tick(2);
  rsp_in(HN_RSP_COMP_ACK, 1, 6);
  CHECK(hn_model_dir_owner(LN(0x150)) == 1, "owner");
  CHECK(finish() == 0, "errors");
}

static void test_poison(void) {
  /* poison on memory beat 1 must reach DATA_E beat 1 */
  setup(4, 16);
  req(HN_REQ_GETS, 1, 5, LN(0x160));
  hn_model_m_ar(cyc, 3, MEM(0x160), 1, 5, 1);
  tick(3);
  hn_model_m_r(cyc, 3, 0, 0, 0);
  hn_model_m_r(cyc + 1, 3, 0, 1, 1);
  tick(2);
  hn_model_dat_out(cyc, HN_DAT_DATA_E, HOME, 1, 5, 3, 0, 0, 0, 0);
  hn_model_dat_out(cyc + 1, HN_DAT_DATA_E, HOME, 1, 5, 3, 0, 0, 1, 1);
  tick(2);
  rsp_in(HN_RSP_COMP_ACK, 1, 3);
  CHECK(finish() == 0, "poison carried on");

  setup(4, 16);
  req(HN_REQ_GETS, 1, 5, LN(0x160));
  hn_model_m_ar(cyc, 3, MEM(0x160), 1, 5, 1);
  tick(3);
  hn_model_m_r(cyc, 3, 2, 0, 0);
  hn_model_m_r(cyc + 1, 3, 0, 1, 0);
  tick(2);
  data_out(HN_DAT_DATA_E, 1, 5, 3, 0);
  CHECK(hn_model_errors() == 1, "dropped poison of an error response: %d",
        hn_model_errors());

  /* an I/O read of poisoned memory answers SLVERR */
  setup(4, 16);
  hn_model_s_ar(cyc, 3, PA(0x161), 1, 5, 1);
  tick(2);
  hn_model_m_ar(cyc, 8, MEM(0x161), 1, 5, 1);
  tick(3);
  hn_model_m_r(cyc, 8, 0, 0, 1);
  hn_model_m_r(cyc + 1, 8, 0, 1, 0);
  tick(2);
  hn_model_s_r(cyc, 3, 0, 0);
  hn_model_s_r(cyc + 1, 3, 0, 1);
  tick(2);
  CHECK(hn_model_errors() == 2, "OKAY for poisoned I/O data: %d errors",
        hn_model_errors());
}

/* An atomic from agent 1 on line n owned by agent 2 in M, which answers the
 * RECALL with RECALL_DATA and beats poisoned as in wb_poison. The operand
 * beat is poisoned with operand_poison. */
static void atomic_recall_dirty(long long n, int wb_poison, int operand_poison,
                                int result_poison) {
  gets_on_i(2, 5, 3, n);
  hn_model_req(cyc, HN_REQ_ATOMIC, 1, 8, LN(n), QOS0, 0, 0, 3);
  tick(1);
  hn_model_rsp_out(cyc, HN_RSP_DBID, HOME, 1, 8, 13, 0, 0, 0);
  hn_model_fwd(cyc, HN_FWD_RECALL, 0x4, 1, 0, 0, 13, LN(n));
  tick(2);
  hn_model_dat_in(cyc, HN_DAT_OPERAND, 1, HOME, 8, 13, 0, operand_poison);
  tick(1);
  rsp_in(HN_RSP_RECALL_DATA, 2, 13);
  hn_model_dat_in(cyc, HN_DAT_WB_DATA, 2, HOME, 0, 13, 0, wb_poison & 1);
  tick(1);
  hn_model_dat_in(cyc, HN_DAT_WB_DATA, 2, HOME, 0, 13, 1, (wb_poison >> 1) & 1);
  tick(1);
  hn_model_dat_out(cyc, HN_DAT_ATOMIC_RESULT, HOME, 1, 8, 13, 0, 0, 0,
                   result_poison);
  tick(1);
}

static void mem_write_user(int trk, long long n, int user) {
  hn_model_m_aw(cyc, trk, MEM(n), 1, 5, 1);
  hn_model_m_w(cyc, ALL_STRB, 0, user & 1);
  tick(1);
  hn_model_m_w(cyc, ALL_STRB, 1, (user >> 1) & 1);
  tick(1);
  hn_model_m_b(cyc, trk, 0);
  tick(1);
}

static void test_poisoned_atomic_dirty(void) {
  /* the recalled line still reaches memory, its poisoned beat with WUSER */
  setup(4, 16);
  atomic_recall_dirty(0xb0, 1, 0, 1);
  mem_write_user(13, 0xb0, 1);
  rsp_in(HN_RSP_COMP_ACK, 1, 13);
  CHECK(finish() == 0, "poisoned atomic, line written");

  setup(4, 16);
  atomic_recall_dirty(0xb1, 1, 0, 1);
  rsp_in(HN_RSP_COMP_ACK, 1, 13);
  CHECK(finish() >= 1, "poisoned atomic on a dirty line without a write not "
        "flagged");

  setup(4, 16);
  atomic_recall_dirty(0xb2, 1, 0, 1);
  mem_write_user(13, 0xb2, 0);
  rsp_in(HN_RSP_COMP_ACK, 1, 13);
  CHECK(hn_model_errors() == 1, "write without WUSER on the poisoned beat: "
        "%d errors", hn_model_errors());

  setup(4, 16);
  atomic_recall_dirty(0xb3, 1, 0, 0);
  CHECK(hn_model_errors() == 1, "result from poisoned data without poison: "
        "%d errors", hn_model_errors());

  /* a poisoned operand: the result may carry poison or not, and the dirty
     line is written */
  for (int p = 0; p < 2; p++) {
    setup(4, 16);
    atomic_recall_dirty(0xb4, 0, 1, p);
    mem_write_user(13, 0xb4, 0);
    rsp_in(HN_RSP_COMP_ACK, 1, 13);
    CHECK(finish() == 0, "poisoned operand, result poison %d", p);
  }
  setup(4, 16);
  atomic_recall_dirty(0xb5, 0, 1, 1);
  rsp_in(HN_RSP_COMP_ACK, 1, 13);
  CHECK(finish() >= 1, "poisoned operand on a dirty line without a write not "
        "flagged");

  /* a line read poisoned from memory may be left unwritten */
  setup(4, 16);
  hn_model_req(cyc, HN_REQ_ATOMIC, 1, 8, LN(0xb6), QOS0, 0, 0, 3);
  tick(1);
  hn_model_rsp_out(cyc, HN_RSP_DBID, HOME, 1, 8, 13, 0, 0, 0);
  tick(1);
  hn_model_dat_in(cyc, HN_DAT_OPERAND, 1, HOME, 8, 13, 0, 0);
  tick(1);
  hn_model_m_ar(cyc, 13, MEM(0xb6), 1, 5, 1);
  tick(3);
  hn_model_m_r(cyc, 13, 0, 0, 1);
  tick(1);
  hn_model_m_r(cyc, 13, 0, 1, 0);
  tick(1);
  hn_model_dat_out(cyc, HN_DAT_ATOMIC_RESULT, HOME, 1, 8, 13, 0, 0, 0, 1);
  tick(1);
  rsp_in(HN_RSP_COMP_ACK, 1, 13);
  CHECK(finish() == 0, "poisoned memory line, no write");
}

/* An OPERAND for an idle tracker, and one from an agent whose atomic the
 * tracker does not serve, are dropped and name their sender */
static void test_stray_operand(void) {
  setup(16, 64);
  hn_model_set_option(HN_OPT_BAD_INPUT, 1);
  hn_model_dat_in(cyc, HN_DAT_OPERAND, 15, HOME, 0, 58, 0, 0);
  tick(1);
  CHECK(hn_model_bad_inputs() == 1 && hn_model_bad_input_src() == 15,
        "OPERAND for an idle tracker: %d bad inputs, last from %d",
        hn_model_bad_inputs(), hn_model_bad_input_src());
  hn_model_req(cyc, HN_REQ_ATOMIC, 6, 8, LN(0xb8), QOS0, 0, 0, 1);
  tick(1);
  hn_model_rsp_out(cyc, HN_RSP_DBID, HOME, 6, 8, 58, 0, 0, 0);
  tick(1);
  hn_model_dat_in(cyc, HN_DAT_OPERAND, 9, HOME, 0, 58, 0, 0);
  tick(1);
  CHECK(hn_model_bad_inputs() == 2 && hn_model_bad_input_src() == 9,
        "OPERAND from another agent: %d bad inputs, last from %d",
        hn_model_bad_inputs(), hn_model_bad_input_src());
  hn_model_dat_in(cyc, HN_DAT_OPERAND, 6, HOME, 8, 58, 0, 0);
  tick(1);
  mem_read(58, 0xb8);
  hn_model_dat_out(cyc, HN_DAT_ATOMIC_RESULT, HOME, 6, 8, 58, 0, 0, 0, 0);
  tick(1);
  mem_write(58, 0xb8, ALL_STRB, ALL_STRB);
  rsp_in(HN_RSP_COMP_ACK, 6, 58);
  CHECK(hn_model_bad_inputs() == 2, "own OPERAND taken: %d bad inputs",
        hn_model_bad_inputs());
  CHECK(finish() == 0, "errors");
}

/* WB_DATA for a tracker that takes none, and from an agent other than the
 * one whose data the tracker waits for, is dropped and names its sender */
static void test_stray_wb_data(void) {
  /* forwarded GETX: the owner sends its data to the requester alone */
  setup(16, 64);
  gets_on_i(3, 5, 3, 0x140);
  req(HN_REQ_GETX, 5, 7, LN(0x140));
  hn_model_fwd(cyc, HN_FWD_GETX, 0x8, 0, 5, 7, 9, LN(0x140));
  tick(2);
  hn_model_set_option(HN_OPT_BAD_INPUT, 1);
  wb_data(7, 9);
  CHECK(hn_model_bad_inputs() == 2 && hn_model_bad_input_src() == 7,
        "WB_DATA for a forwarded GETX: %d bad inputs, last from %d",
        hn_model_bad_inputs(), hn_model_bad_input_src());
  rsp_in(HN_RSP_COMP_ACK, 5, 9);
  CHECK(hn_model_dir_owner(LN(0x140)) == 5, "owner after the GETX");
  CHECK(finish() == 0, "errors");

  /* PUTX: a beat from another agent ahead of the owner's */
  setup(16, 64);
  gets_on_i(3, 5, 3, 0x141);
  req(HN_REQ_PUTX, 3, 6, LN(0x141));
  hn_model_rsp_out(cyc, HN_RSP_DBID, HOME, 3, 6, 11, 0, 0, 0);
  tick(2);
  hn_model_set_option(HN_OPT_BAD_INPUT, 1);
  hn_model_dat_in(cyc, HN_DAT_WB_DATA, 9, HOME, 0, 11, 0, 0);
  tick(1);
  CHECK(hn_model_bad_inputs() == 1 && hn_model_bad_input_src() == 9,
        "WB_DATA of another agent for a PUTX: %d bad inputs, last from %d",
        hn_model_bad_inputs(), hn_model_bad_input_src());
  CHECK(hn_model_open() == 1, "PUTX still waits for its data");
  wb_data(3, 11);
  mem_write(11, 0x141, ALL_STRB, ALL_STRB);
  CHECK(hn_model_bad_inputs() == 1, "the owner's beats taken: %d bad inputs",
        hn_model_bad_inputs());
  CHECK(finish() == 0, "errors");

  /* flush: a beat from an agent that was not recalled, then the owner's
     RECALL_DATA and its beats */
  setup(16, 64);
  gets_on_i(3, 5, 3, 0x142);
  hn_model_maint(cyc, 0, 0x142, 0x142);
  tick(1);
  hn_model_fwd(cyc, HN_FWD_RECALL, 0x8, 1, 0, 0, 10, LN(0x142));
  tick(2);
  hn_model_set_option(HN_OPT_BAD_INPUT, 1);
  hn_model_dat_in(cyc, HN_DAT_WB_DATA, 11, HOME, 0, 10, 1, 0);
  tick(1);
  CHECK(hn_model_bad_inputs() == 1 && hn_model_bad_input_src() == 11,
        "WB_DATA of another agent for a flush: %d bad inputs, last from %d",
        hn_model_bad_inputs(), hn_model_bad_input_src());
  rsp_in(HN_RSP_RECALL_DATA, 3, 10);
  wb_data(3, 10);
  CHECK(hn_model_bad_inputs() == 1, "the owner's beats taken: %d bad inputs",
        hn_model_bad_inputs());
  mem_write(10, 0x142, ALL_STRB, ALL_STRB);
  hn_model_maint_done(cyc);
  CHECK(hn_model_open() == 0, "flush done");
  CHECK(hn_model_dir_state(LN(0x142)) == HN_DIR_I, "state after the flush");
  CHECK(finish() == 0, "errors");
}

/* Thousands of lines through I, P and back to I with trackers reused, to
 * exercise the freeing of finished requests */
static void test_long_run(void) {
  setup(16, 64);
  for (int i = 0; i < 4000; i++) {
    int src = i % 16;
    int trk = i % 64;
    long long n = 0x1000 + i;
    gets_on_i(src, i & 255, trk, n);
    req(HN_REQ_PUTX, src, (i + 1) & 255, LN(n));
    hn_model_rsp_out(cyc, HN_RSP_DBID, HOME, src, (i + 1) & 255, trk, 0, 0, 0);
    tick(1);
    wb_data(src, trk);
    mem_write(trk, n, ALL_STRB, ALL_STRB);
  }
  CHECK(hn_model_open() == 0, "open %d", hn_model_open());
  CHECK(hn_model_dir_state(LN(0x1000 + 3999)) == HN_DIR_I, "state");
  CHECK(finish() == 0, "errors");
}

/* A full I/O write and an ATOMIC waiting on one line in P: both start with
 * the same RECALL to the home, and the home may serve either first */
static void io_write_and_atomic(long long n) {
  gets_on_i(2, 5, 3, n);
  hn_model_s_aw(cyc, 1, PA(n), 1, 5, 1, 0);
  hn_model_s_w(cyc, ALL_STRB, 0);
  hn_model_s_w(cyc + 1, ALL_STRB, 1);
  tick(2);
  hn_model_req(cyc, HN_REQ_ATOMIC, 1, 8, LN(n), QOS0, 0, 2, 3);
  tick(2);
  hn_model_fwd(cyc, HN_FWD_RECALL, 0x4, 1, 0, 0, 13, LN(n));
  tick(2);
}

static void atomic_on_i(long long n, int trk) {
  hn_model_rsp_out(cyc, HN_RSP_DBID, HOME, 1, 8, trk, 0, 0, 0);
  tick(1);
  mem_read(trk, n);
  hn_model_dat_in(cyc, HN_DAT_OPERAND, 1, HOME, 8, trk, 0, 0);
  tick(1);
  hn_model_dat_out(cyc, HN_DAT_ATOMIC_RESULT, HOME, 1, 8, trk, 0, 0, 0, 0);
  tick(1);
  mem_write(trk, n, ALL_STRB, ALL_STRB);
  rsp_in(HN_RSP_COMP_ACK, 1, trk);
}

static void test_io_write_meets_atomic(void) {
  /* the atomic first: its DBID names the tracker of the RECALL */
  setup(4, 16);
  io_write_and_atomic(0x170);
  hn_model_rsp_out(cyc, HN_RSP_DBID, HOME, 1, 8, 13, 0, 0, 0);
  tick(1);
  hn_model_dat_in(cyc, HN_DAT_OPERAND, 1, HOME, 8, 13, 0, 0);
  tick(1);
  rsp_in(HN_RSP_RECALL_DATA, 2, 13);
  wb_data(2, 13);
  hn_model_dat_out(cyc, HN_DAT_ATOMIC_RESULT, HOME, 1, 8, 13, 0, 0, 0, 0);
  tick(1);
  mem_write(13, 0x170, ALL_STRB, ALL_STRB);
  rsp_in(HN_RSP_COMP_ACK, 1, 13);
  mem_write(14, 0x170, ALL_STRB, ALL_STRB);
  hn_model_s_b(cyc, 1, 0);
  tick(1);
  CHECK(hn_model_dir_state(LN(0x170)) == HN_DIR_I, "state %d",
        hn_model_dir_state(LN(0x170)));
  CHECK(finish() == 0, "atomic first");

  /* the I/O write first: its memory write and B, then the atomic on I */
  setup(4, 16);
  io_write_and_atomic(0x171);
  rsp_in(HN_RSP_RECALL_DATA, 2, 13);
  wb_data(2, 13);
  mem_write(13, 0x171, ALL_STRB, ALL_STRB);
  hn_model_s_b(cyc, 1, 0);
  tick(1);
  atomic_on_i(0x171, 14);
  CHECK(hn_model_dir_state(LN(0x171)) == HN_DIR_I, "state");
  CHECK(finish() == 0, "I/O write first");

  /* the atomic first, and the I/O B before the atomic's COMP_ACK */
  setup(4, 16);
  io_write_and_atomic(0x172);
  hn_model_rsp_out(cyc, HN_RSP_DBID, HOME, 1, 8, 13, 0, 0, 0);
  tick(1);
  hn_model_dat_in(cyc, HN_DAT_OPERAND, 1, HOME, 8, 13, 0, 0);
  tick(1);
  rsp_in(HN_RSP_RECALL_DATA, 2, 13);
  wb_data(2, 13);
  hn_model_s_b(cyc, 1, 0);
  tick(1);
  CHECK(hn_model_errors() >= 1, "I/O B inside the atomic not flagged");

  /* the I/O write first, and its memory write with the atomic's strobes
   * missing a byte */
  setup(4, 16);
  io_write_and_atomic(0x173);
  rsp_in(HN_RSP_RECALL_DATA, 2, 13);
  wb_data(2, 13);
  mem_write(13, 0x173, ALL_STRB, ALL_STRB >> 1);
  CHECK(hn_model_errors() >= 1, "strobes of the I/O write not checked");
}

/* A partial I/O write on I whose B leaves at its push, before its memory
 * write, and an atomic that then gets the freed tracker. The AW of the I/O
 * write names that tracker, and its memory write must still come first. */
#define IO_UPPER_STRB 0xd88c249dLL

static void io_upper_write_then_atomic(long long n, int trk) {
  hn_model_s_aw(cyc, 4, PA(n) + 32, 0, 5, 1, 0);
  hn_model_s_w(cyc, IO_UPPER_STRB, 1);
  tick(2);
  hn_model_s_b(cyc, 4, 0);
  tick(1);
  hn_model_req(cyc, HN_REQ_ATOMIC, 1, 8, LN(n), QOS0, 0, 0, 0);
  tick(2);
  hn_model_rsp_out(cyc, HN_RSP_DBID, HOME, 1, 8, trk, 0, 0, 0);
  tick(1);
  hn_model_dat_in(cyc, HN_DAT_OPERAND, 1, HOME, 8, trk, 0, 0);
  tick(1);
}

static void test_io_write_tracker_reused(void) {
  setup(4, 16);
  io_upper_write_then_atomic(0x180, 4);
  mem_write(4, 0x180, 0, IO_UPPER_STRB);
  mem_read(4, 0x180);
  hn_model_dat_out(cyc, HN_DAT_ATOMIC_RESULT, HOME, 1, 8, 4, 0, 0, 0, 0);
  tick(1);
  mem_write(4, 0x180, ALL_STRB, ALL_STRB);
  rsp_in(HN_RSP_COMP_ACK, 1, 4);
  CHECK(hn_model_dir_state(LN(0x180)) == HN_DIR_I, "state %d",
        hn_model_dir_state(LN(0x180)));
  CHECK(finish() == 0, "I/O write's AW on the atomic's tracker");

  /* the atomic's write ahead of the I/O write's */
  setup(4, 16);
  io_upper_write_then_atomic(0x181, 4);
  mem_read(4, 0x181);
  hn_model_dat_out(cyc, HN_DAT_ATOMIC_RESULT, HOME, 1, 8, 4, 0, 0, 0, 0);
  tick(1);
  mem_write(4, 0x181, ALL_STRB, ALL_STRB);
  CHECK(hn_model_errors() >= 1,
        "atomic's write ahead of the I/O write not flagged");
}

/* ------------------------------------------------------------------ */
/* Stashing writes */

#define STASH(t) (0x40 | (t))
#define PART_STRB 0x00ff00ffLL

/* A full-line write (two beats) or a partial one (beat 0, PART_STRB) */
static void io_write(int id, long long n, int full, int user) {
  if (full) {
    hn_model_s_aw(cyc, id, PA(n), 1, 5, 1, user);
    hn_model_s_w(cyc, ALL_STRB, 0);
    hn_model_s_w(cyc + 1, ALL_STRB, 1);
    tick(3);
  } else {
    hn_model_s_aw(cyc, id, PA(n), 0, 5, 1, user);
    hn_model_s_w(cyc, PART_STRB, 1);
    tick(2);
  }
}

static void io_b(int id) {
  hn_model_s_b(cyc, id, 0);
  tick(1);
}

static void stash_beats(int dst, int trk, long long n) {
  hn_model_dat_stash(cyc, HOME, dst, 0, trk, 0, 0, 0, 0, LN(n));
  tick(1);
  hn_model_dat_stash(cyc, HOME, dst, 0, trk, 0, 0, 1, 0, LN(n));
  tick(1);
}

static void stash_setup(int enable, uint64_t mask) {
  setup(4, 16);
  hn_model_stash_config(cyc, enable, mask);
  tick(300);
}

static void mem_read_poison(int trk, long long n, int resp, int user) {
  hn_model_m_ar(cyc, trk, MEM(n), 1, 5, 1);
  tick(3);
  hn_model_m_r(cyc, trk, resp, 0, user);
  tick(1);
  hn_model_m_r(cyc, trk, 0, 1, 0);
  tick(1);
}

static void check_counts(int kept, int dropped, const char *what) {
  CHECK(hn_model_stash_kept() == kept && hn_model_stash_dropped() == dropped,
        "%s: kept %d dropped %d, want %d and %d", what, hn_model_stash_kept(),
        hn_model_stash_dropped(), kept, dropped);
}

static void check_entry(long long n, int state, int owner, const char *what) {
  CHECK(hn_model_dir_state(LN(n)) == state &&
            (state != HN_DIR_P || hn_model_dir_owner(LN(n)) == owner),
        "%s: state %d owner %d, want %d owner %d", what,
        hn_model_dir_state(LN(n)), hn_model_dir_owner(LN(n)), state, owner);
}

/* I, full: memory write, DATA_STASH, P(target), then STASH_KEPT */
static void test_stash_on_i_full(void) {
  stash_setup(1, 0xffff);
  io_write(1, 0x200, 1, STASH(2));
  mem_write(5, 0x200, ALL_STRB, ALL_STRB);
  io_b(1);
  stash_beats(2, 5, 0x200);
  check_entry(0x200, HN_DIR_P, 2, "full write to I");
  CHECK(hn_model_stash_open() == 1, "stash open %d", hn_model_stash_open());
  rsp_in(HN_RSP_STASH_KEPT, 2, 5);
  check_entry(0x200, HN_DIR_P, 2, "after STASH_KEPT");
  check_counts(1, 0, "kept");
  CHECK(hn_model_stash_sent() == 1, "sent %d", hn_model_stash_sent());
  CHECK(finish() == 0, "full write to I");

  /* DATA_STASH first, with the memory write and B late */
  stash_setup(1, 0xffff);
  io_write(1, 0x201, 1, STASH(3));
  stash_beats(3, 7, 0x201);
  rsp_in(HN_RSP_STASH_DROPPED, 3, 7);
  check_entry(0x201, HN_DIR_I, 0, "after STASH_DROPPED");
  io_b(1);
  mem_write(7, 0x201, ALL_STRB, ALL_STRB);
  check_counts(0, 1, "dropped");
  CHECK(finish() == 0, "DATA_STASH ahead of the memory write");

  /* a partial memory write for a full line */
  stash_setup(1, 0xffff);
  io_write(1, 0x202, 1, STASH(3));
  mem_write(7, 0x202, ALL_STRB, PART_STRB);
  CHECK(hn_model_errors() >= 1, "strobes of a full stashing write not checked");

  /* DATA_STASH to an agent the hint does not name */
  stash_setup(1, 0xffff);
  io_write(1, 0x203, 1, STASH(3));
  stash_beats(1, 7, 0x203);
  CHECK(hn_model_errors() >= 1, "DATA_STASH to the wrong agent not flagged");

  /* fields other than the tracker must be zero */
  stash_setup(1, 0xffff);
  io_write(1, 0x204, 1, STASH(3));
  hn_model_dat_stash(cyc, HOME, 3, 9, 7, 0, 0, 0, 0, LN(0x204));
  CHECK(hn_model_errors() == 1, "DATA_STASH with txn 9: %d errors",
        hn_model_errors());

  /* DATA_STASH on the write's tracker naming another line, then a line of
   * another slice with the same index */
  stash_setup(1, 0xffff);
  io_write(1, 0x205, 1, STASH(3));
  mem_write(7, 0x205, ALL_STRB, ALL_STRB);
  io_b(1);
  stash_beats(3, 7, 0x206);
  CHECK(hn_model_errors() >= 1, "DATA_STASH naming another line not flagged");
  stash_setup(1, 0xffff);
  io_write(1, 0x207, 1, STASH(3));
  mem_write(7, 0x207, ALL_STRB, ALL_STRB);
  io_b(1);
  hn_model_dat_stash(cyc, HOME, 3, 0, 7, 0, 0, 0, 0, LN(0x207) | 1);
  CHECK(hn_model_errors() == 1, "DATA_STASH naming line 0x%llx: %d errors",
        LN(0x207) | 1, hn_model_errors());
}

/* I, partial: the memory read for the copy comes before DATA_STASH, and the
 * memory write keeps the write's own strobes */
static void test_stash_on_i_partial(void) {
  stash_setup(1, 0xffff);
  io_write(2, 0x210, 0, STASH(1));
  mem_read(6, 0x210);
  mem_write(6, 0x210, PART_STRB, 0);
  io_b(2);
  stash_beats(1, 6, 0x210);
  rsp_in(HN_RSP_STASH_KEPT, 1, 6);
  check_entry(0x210, HN_DIR_P, 1, "partial write to I");
  check_counts(1, 0, "partial kept");
  CHECK(finish() == 0, "partial write to I");

  /* the read and the write in the other order, B first */
  stash_setup(1, 0xffff);
  io_write(2, 0x211, 0, STASH(1));
  io_b(2);
  mem_write(6, 0x211, PART_STRB, 0);
  mem_read(6, 0x211);
  stash_beats(1, 6, 0x211);
  rsp_in(HN_RSP_STASH_DROPPED, 1, 6);
  CHECK(finish() == 0, "partial write to I, B and the write ahead of the read");

  /* DATA_STASH before the read has returned */
  stash_setup(1, 0xffff);
  io_write(2, 0x212, 0, STASH(1));
  hn_model_m_ar(cyc, 6, MEM(0x212), 1, 5, 1);
  tick(2);
  stash_beats(1, 6, 0x212);
  CHECK(hn_model_errors() >= 1, "DATA_STASH ahead of its memory read not flagged");

  /* the whole line written for a partial write */
  stash_setup(1, 0xffff);
  io_write(2, 0x213, 0, STASH(1));
  mem_read(6, 0x213);
  mem_write(6, 0x213, ALL_STRB, ALL_STRB);
  CHECK(hn_model_errors() >= 1, "full strobes for a partial stashing write");

  /* no read at all */
  stash_setup(1, 0xffff);
  io_write(2, 0x214, 0, STASH(1));
  mem_write(6, 0x214, PART_STRB, 0);
  io_b(2);
  CHECK(finish() >= 1, "partial stashing write without its read or DATA_STASH");
}

/* A poisoned or failed read for the copy: nothing sent, one drop, I */
static void stash_bad_read(int resp, int user) {
  stash_setup(1, 0xffff);
  hn_model_set_option(HN_OPT_POISON, 1);
  io_write(2, 0x218, 0, STASH(1));
  mem_read_poison(6, 0x218, resp, user);
  mem_write(6, 0x218, PART_STRB, 0);
  io_b(2);
  check_entry(0x218, HN_DIR_I, 0, "poisoned read for the copy");
  check_counts(0, 1, "poisoned read for the copy");
  CHECK(hn_model_stash_open() == 0, "stash open %d", hn_model_stash_open());
  /* the next request finds I */
  gets_on_i(3, 4, 6, 0x218);
  CHECK(finish() == 0, "poisoned read for the copy");

  stash_setup(1, 0xffff);
  hn_model_set_option(HN_OPT_POISON, 1);
  io_write(2, 0x219, 0, STASH(1));
  mem_read_poison(6, 0x219, resp, user);
  stash_beats(1, 6, 0x219);
  CHECK(hn_model_errors() >= 1, "DATA_STASH of a poisoned copy not flagged");
}

static void test_stash_bad_read(void) {
  stash_bad_read(0, 1);
  stash_bad_read(2, 0);
}

/* Refused hints: nothing sent, one drop, the write as without a hint */
static void stash_refused(int enable, uint64_t mask, int target, const char *what) {
  stash_setup(enable, mask);
  io_write(2, 0x220, 0, STASH(target));
  mem_write(6, 0x220, PART_STRB, 0);
  io_b(2);
  check_entry(0x220, HN_DIR_I, 0, what);
  check_counts(0, 1, what);
  CHECK(finish() == 0, "%s", what);

  stash_setup(enable, mask);
  io_write(2, 0x221, 1, STASH(target));
  mem_write(6, 0x221, ALL_STRB, ALL_STRB);
  io_b(2);
  if (target < 4) {
    stash_beats(target, 6, 0x221);
    CHECK(hn_model_errors() >= 1, "%s: DATA_STASH not flagged", what);
  }
}

static void test_stash_refused(void) {
  stash_refused(0, 0xffff, 1, "stashing disabled");
  stash_refused(1, 0xffff, 5, "target beyond the build");
  stash_refused(1, 0xfffd, 1, "target masked");
  stash_refused(1, 0xffff, 33, "target beyond 16");

  /* no hint at all: nothing counted */
  stash_setup(1, 0xffff);
  io_write(2, 0x222, 1, 0x05);
  mem_write(6, 0x222, ALL_STRB, ALL_STRB);
  io_b(2);
  check_counts(0, 0, "TARGET without STASH");
  CHECK(finish() == 0, "TARGET without STASH");

  /* a transfer answered with SLVERR: nothing counted */
  stash_setup(1, 0xffff);
  hn_model_s_aw(cyc, 3, PA(0x223) + 32, 1, 5, 1, STASH(1));
  hn_model_s_w(cyc, ALL_STRB, 0);
  hn_model_s_w(cyc + 1, ALL_STRB, 1);
  tick(3);
  hn_model_s_b(cyc, 3, 2);
  tick(1);
  check_counts(0, 0, "SLVERR transfer");
  CHECK(finish() == 0, "SLVERR transfer with a hint");
}

/* S{0, tgt}: INV to both, DATA_STASH only after both INV_ACKs */
static void test_stash_on_s(void) {
  stash_setup(1, 0xffff);
  read_shared(HN_REQ_GET_INSTR, 0, 1, 2, 0x230);
  read_shared(HN_REQ_GETS, 2, 1, 2, 0x230);
  io_write(1, 0x230, 1, STASH(2));
  hn_model_fwd(cyc, HN_FWD_INV, 0x5, 1, 0, 0, 9, LN(0x230));
  tick(1);
  mem_write(9, 0x230, ALL_STRB, ALL_STRB);
  rsp_in(HN_RSP_INV_ACK, 0, 9);
  rsp_in(HN_RSP_INV_ACK, 2, 9);
  io_b(1);
  stash_beats(2, 9, 0x230);
  rsp_in(HN_RSP_STASH_KEPT, 2, 9);
  check_entry(0x230, HN_DIR_P, 2, "full write to S, sharer target");
  /* a GETX from a third agent goes to the target as owner */
  req(HN_REQ_GETX, 3, 7, LN(0x230));
  hn_model_fwd(cyc, HN_FWD_GETX, 0x4, 0, 3, 7, 10, LN(0x230));
  tick(3);
  rsp_in(HN_RSP_COMP_ACK, 3, 10);
  check_entry(0x230, HN_DIR_P, 3, "GETX after the stash");
  CHECK(finish() == 0, "full write to S");

  /* partial: the read for the copy after the acks */
  stash_setup(1, 0xffff);
  read_shared(HN_REQ_GET_INSTR, 0, 1, 2, 0x231);
  io_write(1, 0x231, 0, STASH(3));
  hn_model_fwd(cyc, HN_FWD_INV, 0x1, 1, 0, 0, 9, LN(0x231));
  tick(1);
  rsp_in(HN_RSP_INV_ACK, 0, 9);
  mem_write(9, 0x231, PART_STRB, 0);
  io_b(1);
  mem_read(9, 0x231);
  stash_beats(3, 9, 0x231);
  rsp_in(HN_RSP_STASH_KEPT, 3, 9);
  check_counts(1, 0, "partial write to S");
  CHECK(finish() == 0, "partial write to S");

  /* DATA_STASH to the sharer target ahead of its INV_ACK */
  stash_setup(1, 0xffff);
  read_shared(HN_REQ_GET_INSTR, 0, 1, 2, 0x232);
  read_shared(HN_REQ_GETS, 2, 1, 2, 0x232);
  io_write(1, 0x232, 1, STASH(2));
  hn_model_fwd(cyc, HN_FWD_INV, 0x5, 1, 0, 0, 9, LN(0x232));
  tick(1);
  rsp_in(HN_RSP_INV_ACK, 0, 9);
  stash_beats(2, 9, 0x232);
  CHECK(hn_model_errors() >= 1, "DATA_STASH ahead of the target's INV_ACK");
}

/* P(o) with a clean or dirty owner, full and partial writes; o may be the
 * target */
static void stash_on_p(int full, int dirty, int owner, int tgt) {
  long long n = 0x240;
  stash_setup(1, 0xffff);
  gets_on_i(owner, 5, 3, n);
  io_write(1, n, full, STASH(tgt));
  hn_model_fwd(cyc, HN_FWD_RECALL, 1 << owner, 1, 0, 0, 11, LN(n));
  tick(2);
  if (dirty) {
    rsp_in(HN_RSP_RECALL_DATA, owner, 11);
    wb_data(owner, 11);
    mem_write(11, n, ALL_STRB, ALL_STRB);
  } else {
    rsp_in(HN_RSP_RECALL_ACK, owner, 11);
    if (full) {
      mem_write(11, n, ALL_STRB, ALL_STRB);
    } else {
      mem_write(11, n, PART_STRB, 0);
      mem_read(11, n);
    }
  }
  io_b(1);
  stash_beats(tgt, 11, n);
  check_entry(n, HN_DIR_P, tgt, "write to P before the reply");
  rsp_in(HN_RSP_STASH_KEPT, tgt, 11);
  check_counts(1, 0, "write to P");
  CHECK(finish() == 0, "%s write to P(%d) %s, stash to %d", full ? "full" : "partial",
        owner, dirty ? "dirty" : "clean", tgt);
}

static void test_stash_on_p(void) {
  for (int full = 0; full < 2; full++)
    for (int dirty = 0; dirty < 2; dirty++) {
      stash_on_p(full, dirty, 2, 3);
      stash_on_p(full, dirty, 2, 2);
    }

  /* partial over a dirty owner: DATA_STASH waits for the owner's beats */
  stash_setup(1, 0xffff);
  gets_on_i(2, 5, 3, 0x248);
  io_write(1, 0x248, 0, STASH(3));
  hn_model_fwd(cyc, HN_FWD_RECALL, 0x4, 1, 0, 0, 11, LN(0x248));
  tick(2);
  rsp_in(HN_RSP_RECALL_DATA, 2, 11);
  hn_model_dat_in(cyc, HN_DAT_WB_DATA, 2, HOME, 0, 11, 0, 0);
  tick(1);
  stash_beats(3, 11, 0x248);
  CHECK(hn_model_errors() >= 1, "DATA_STASH ahead of the owner's data");

  /* a partial over a dirty owner asks no memory read */
  stash_setup(1, 0xffff);
  gets_on_i(2, 5, 3, 0x249);
  io_write(1, 0x249, 0, STASH(3));
  hn_model_fwd(cyc, HN_FWD_RECALL, 0x4, 1, 0, 0, 11, LN(0x249));
  tick(2);
  rsp_in(HN_RSP_RECALL_DATA, 2, 11);
  wb_data(2, 11);
  mem_write(11, 0x249, ALL_STRB, ALL_STRB);
  io_b(1);
  mem_read(11, 0x249);
  CHECK(finish() >= 1, "memory read for a merged copy not flagged");
}

/* Poisoned owner data under a partial write: no DATA_STASH, one drop, and
 * the next request finds I */
static void test_stash_poisoned_owner(void) {
  stash_setup(1, 0xffff);
  hn_model_set_option(HN_OPT_POISON, 1);
  gets_on_i(2, 5, 3, 0x250);
  io_write(1, 0x250, 0, STASH(3));
  hn_model_fwd(cyc, HN_FWD_RECALL, 0x4, 1, 0, 0, 11, LN(0x250));
  tick(2);
  rsp_in(HN_RSP_RECALL_DATA, 2, 11);
  hn_model_dat_in(cyc, HN_DAT_WB_DATA, 2, HOME, 0, 11, 0, 0);
  tick(1);
  hn_model_dat_in(cyc, HN_DAT_WB_DATA, 2, HOME, 0, 11, 1, 1);
  tick(1);
  mem_write(11, 0x250, ALL_STRB, ALL_STRB);
  io_b(1);
  check_entry(0x250, HN_DIR_I, 0, "poisoned owner data");
  check_counts(0, 1, "poisoned owner data");
  gets_on_i(1, 6, 11, 0x250);
  CHECK(finish() == 0, "poisoned owner data");

  /* a full write discards the poisoned data and still stashes */
  stash_setup(1, 0xffff);
  hn_model_set_option(HN_OPT_POISON, 1);
  gets_on_i(2, 5, 3, 0x251);
  io_write(1, 0x251, 1, STASH(3));
  hn_model_fwd(cyc, HN_FWD_RECALL, 0x4, 1, 0, 0, 11, LN(0x251));
  tick(2);
  rsp_in(HN_RSP_RECALL_DATA, 2, 11);
  hn_model_dat_in(cyc, HN_DAT_WB_DATA, 2, HOME, 0, 11, 0, 1);
  tick(1);
  hn_model_dat_in(cyc, HN_DAT_WB_DATA, 2, HOME, 0, 11, 1, 0);
  tick(1);
  mem_write(11, 0x251, ALL_STRB, ALL_STRB);
  io_b(1);
  stash_beats(3, 11, 0x251);
  rsp_in(HN_RSP_STASH_KEPT, 3, 11);
  check_counts(1, 0, "full write over poisoned owner data");
  CHECK(finish() == 0, "full write over poisoned owner data");
}

/* A request waiting behind the stash: served only after the reply, and
 * against P(target) or I (model findings 7 and 8) */
static void test_stash_chained(void) {
  stash_setup(1, 0xffff);
  io_write(1, 0x260, 1, STASH(1));
  req(HN_REQ_GETS, 3, 4, LN(0x260));
  mem_write(5, 0x260, ALL_STRB, ALL_STRB);
  io_b(1);
  stash_beats(1, 5, 0x260);
  hn_model_fwd(cyc, HN_FWD_GETS, 0x2, 0, 3, 4, 6, LN(0x260));
  tick(1);
  CHECK(hn_model_errors() >= 1, "forward ahead of STASH_KEPT not flagged");

  stash_setup(1, 0xffff);
  io_write(1, 0x261, 1, STASH(1));
  req(HN_REQ_GETS, 3, 4, LN(0x261));
  mem_write(5, 0x261, ALL_STRB, ALL_STRB);
  io_b(1);
  stash_beats(1, 5, 0x261);
  tick(200);
  rsp_in(HN_RSP_STASH_KEPT, 1, 5);
  hn_model_fwd(cyc, HN_FWD_GETS, 0x2, 0, 3, 4, 6, LN(0x261));
  tick(2);
  rsp_in(HN_RSP_ACCEPTS, 1, 6);
  rsp_in(HN_RSP_COMP_ACK, 3, 6);
  CHECK(hn_model_dir_sharers(LN(0x261)) == 0xa, "sharers 0x%llx",
        (unsigned long long)hn_model_dir_sharers(LN(0x261)));
  CHECK(finish() == 0, "GETS after STASH_KEPT");

  /* after a drop the line is I: memory answers, no forward */
  stash_setup(1, 0xffff);
  io_write(1, 0x262, 1, STASH(1));
  req(HN_REQ_GETS, 3, 4, LN(0x262));
  mem_write(5, 0x262, ALL_STRB, ALL_STRB);
  io_b(1);
  stash_beats(1, 5, 0x262);
  rsp_in(HN_RSP_STASH_DROPPED, 1, 5);
  gets_on_i_bound(3, 4, 6, 0x262);
  CHECK(finish() == 0, "GETS after STASH_DROPPED");

  stash_setup(1, 0xffff);
  io_write(1, 0x263, 1, STASH(1));
  req(HN_REQ_GETS, 3, 4, LN(0x263));
  mem_write(5, 0x263, ALL_STRB, ALL_STRB);
  io_b(1);
  stash_beats(1, 5, 0x263);
  rsp_in(HN_RSP_STASH_DROPPED, 1, 5);
  hn_model_fwd(cyc, HN_FWD_GETS, 0x2, 0, 3, 4, 6, LN(0x263));
  tick(1);
  CHECK(hn_model_errors() >= 1, "forward to the target after its drop");

  /* the target's own GETS, queued when the stash came, is served from I
   * after the drop (model finding 5) */
  stash_setup(1, 0xffff);
  io_write(1, 0x264, 1, STASH(1));
  req(HN_REQ_GETS, 1, 4, LN(0x264));
  mem_write(5, 0x264, ALL_STRB, ALL_STRB);
  stash_beats(1, 5, 0x264);
  rsp_in(HN_RSP_STASH_DROPPED, 1, 5);
  io_b(1);
  gets_on_i_bound(1, 4, 6, 0x264);
  check_entry(0x264, HN_DIR_P, 1, "target's GETS after its drop");
  CHECK(finish() == 0, "target's GETS after its drop");

  /* the stash tracker reused before its reply */
  stash_setup(1, 0xffff);
  io_write(1, 0x265, 1, STASH(1));
  mem_write(5, 0x265, ALL_STRB, ALL_STRB);
  io_b(1);
  stash_beats(1, 5, 0x265);
  gets_on_i(2, 4, 5, 0x266);
  CHECK(hn_model_errors() >= 1, "tracker reused before the stash reply");
}

/* Replies that break the rules */
static void test_stash_bad_reply(void) {
  stash_setup(1, 0xffff);
  hn_model_set_option(HN_OPT_BAD_INPUT, 1);
  io_write(1, 0x270, 1, STASH(1));
  mem_write(5, 0x270, ALL_STRB, ALL_STRB);
  io_b(1);
  stash_beats(1, 5, 0x270);
  rsp_in(HN_RSP_STASH_KEPT, 2, 5);
  CHECK(hn_model_bad_inputs() == 1, "STASH_KEPT from another agent: %d",
        hn_model_bad_inputs());
  rsp_in(HN_RSP_STASH_KEPT, 1, 5);
  rsp_in(HN_RSP_STASH_DROPPED, 1, 5);
  CHECK(hn_model_bad_inputs() == 2, "second reply: %d", hn_model_bad_inputs());
  check_counts(1, 0, "rule-breaking replies");
  CHECK(finish() == 0, "rule-breaking replies");

  /* a reply before DATA_STASH */
  stash_setup(1, 0xffff);
  hn_model_set_option(HN_OPT_BAD_INPUT, 1);
  io_write(1, 0x271, 0, STASH(1));
  hn_model_m_ar(cyc, 5, MEM(0x271), 1, 5, 1);
  tick(1);
  rsp_in(HN_RSP_STASH_KEPT, 1, 5);
  CHECK(hn_model_bad_inputs() == 1, "reply before DATA_STASH: %d",
        hn_model_bad_inputs());
}

/* Register writes around the final pass, counters and reset */
static void test_stash_registers(void) {
  /* disabled just after the write came in: either outcome is accepted */
  stash_setup(1, 0xffff);
  io_write(1, 0x280, 1, STASH(1));
  hn_model_stash_config(cyc, 0, 0xffff);
  tick(1);
  mem_write(5, 0x280, ALL_STRB, ALL_STRB);
  io_b(1);
  stash_beats(1, 5, 0x280);
  rsp_in(HN_RSP_STASH_KEPT, 1, 5);
  check_counts(1, 0, "taken around the write");
  CHECK(finish() == 0, "taken around the write");

  stash_setup(1, 0xffff);
  io_write(1, 0x281, 1, STASH(1));
  hn_model_stash_config(cyc, 0, 0xffff);
  tick(1);
  mem_write(5, 0x281, ALL_STRB, ALL_STRB);
  io_b(1);
  CHECK(hn_model_stash_open() == 1, "open %d", hn_model_stash_open());
  hn_model_stash_settle(cyc);
  check_counts(0, 1, "refused around the write");
  CHECK(finish() == 0, "refused around the write");

  /* long after the write: the new value alone */
  stash_setup(1, 0xffff);
  hn_model_stash_config(cyc, 1, 0xfffd);
  tick(400);
  io_write(1, 0x282, 1, STASH(1));
  mem_write(5, 0x282, ALL_STRB, ALL_STRB);
  io_b(1);
  stash_beats(1, 5, 0x282);
  CHECK(hn_model_errors() >= 1, "DATA_STASH to a target masked long before");

  /* the next request on the line settles an open hint as refused */
  stash_setup(1, 0xffff);
  io_write(1, 0x283, 1, STASH(1));
  hn_model_stash_config(cyc, 1, 0xfffd);
  tick(1);
  mem_write(5, 0x283, ALL_STRB, ALL_STRB);
  io_b(1);
  gets_on_i(3, 4, 6, 0x283);
  check_counts(0, 1, "refused, then a GETS");
  CHECK(finish() == 0, "refused, then a GETS");

  /* clearing and reset */
  stash_setup(1, 0xffff);
  io_write(1, 0x284, 1, STASH(1));
  mem_write(5, 0x284, ALL_STRB, ALL_STRB);
  io_b(1);
  stash_beats(1, 5, 0x284);
  rsp_in(HN_RSP_STASH_KEPT, 1, 5);
  io_write(1, 0x285, 1, STASH(7));
  mem_write(5, 0x285, ALL_STRB, ALL_STRB);
  io_b(1);
  check_counts(1, 1, "before clearing");
  hn_model_stash_clear(cyc, 0);
  check_counts(0, 1, "kept cleared");
  hn_model_stash_clear(cyc, 1);
  check_counts(0, 0, "dropped cleared");
  hn_model_reset(cyc);
  tick(5);
  io_write(1, 0x286, 1, STASH(1));
  mem_write(5, 0x286, ALL_STRB, ALL_STRB);
  io_b(1);
  check_counts(0, 1, "stashing off after reset");
  CHECK(finish() == 0, "counters and reset");
}

/* Two stashing writes of one AWID on one line: the second recalls the
 * first's target, only after its reply */
static void test_stash_two_writes(void) {
  stash_setup(1, 0xffff);
  io_write(1, 0x290, 1, STASH(1));
  io_write(1, 0x290, 0, STASH(2));
  mem_write(5, 0x290, ALL_STRB, ALL_STRB);
  io_b(1);
  stash_beats(1, 5, 0x290);
  hn_model_fwd(cyc, HN_FWD_RECALL, 0x2, 1, 0, 0, 6, LN(0x290));
  tick(1);
  CHECK(hn_model_errors() >= 1, "second write ahead of the first's reply");

  stash_setup(1, 0xffff);
  io_write(1, 0x291, 1, STASH(1));
  io_write(1, 0x291, 0, STASH(2));
  mem_write(5, 0x291, ALL_STRB, ALL_STRB);
  io_b(1);
  stash_beats(1, 5, 0x291);
  rsp_in(HN_RSP_STASH_KEPT, 1, 5);
  hn_model_fwd(cyc, HN_FWD_RECALL, 0x2, 1, 0, 0, 6, LN(0x291));
  tick(2);
  rsp_in(HN_RSP_RECALL_ACK, 1, 6);
  mem_write(6, 0x291, PART_STRB, 0);
  io_b(1);
  mem_read(6, 0x291);
  stash_beats(2, 6, 0x291);
  rsp_in(HN_RSP_STASH_KEPT, 2, 6);
  check_entry(0x291, HN_DIR_P, 2, "second stash");
  check_counts(2, 0, "two stashes");
  CHECK(finish() == 0, "two writes of one AWID");
}

/* ------------------------------------------------------------------ */
/* Coarse sharer vector, 64 agents in groups of four */

#define AGENTS64 64
#define ALL64 (~(uint64_t)0)

/* GET_INSTR in I and reads in S record groups, a GETS in I still gives P */
static void test_coarse_reads(void) {
  setup(AGENTS64, 64);
  read_shared(HN_REQ_GET_INSTR, 5, 1, 2, 0x200);
  CHECK(hn_model_dir_state(LN(0x200)) == HN_DIR_S, "state %d", hn_model_dir_state(LN(0x200)));
  CHECK(hn_model_dir_sharers(LN(0x200)) == 0x2, "sharers 0x%llx",
        (unsigned long long)hn_model_dir_sharers(LN(0x200)));
  CHECK(hn_model_dir_holders(LN(0x200)) == 0xf0, "holders 0x%llx",
        (unsigned long long)hn_model_dir_holders(LN(0x200)));
  read_shared(HN_REQ_GETS, 9, 1, 2, 0x200);
  read_shared(HN_REQ_GET_INSTR, 6, 1, 2, 0x200);
  CHECK(hn_model_dir_sharers(LN(0x200)) == 0x6, "sharers 0x%llx",
        (unsigned long long)hn_model_dir_sharers(LN(0x200)));
  CHECK(hn_model_dir_holders(LN(0x200)) == 0xff0, "holders 0x%llx",
        (unsigned long long)hn_model_dir_holders(LN(0x200)));
  gets_on_i(63, 1, 3, 0x201);
  CHECK(hn_model_dir_state(LN(0x201)) == HN_DIR_P && hn_model_dir_owner(LN(0x201)) == 63,
        "GETS in I: state %d owner %d", hn_model_dir_state(LN(0x201)),
        hn_model_dir_owner(LN(0x201)));
  CHECK(finish() == 0, "errors");

  /* the precise rule recorded for a GETS in I is refused */
  setup(AGENTS64, 64);
  req(HN_REQ_GETS, 5, 1, LN(0x202));
  mem_read(2, 0x202);
  data_out(HN_DAT_DATA_S, 5, 1, 2, 0);
  CHECK(hn_model_errors() >= 1, "DATA_S for a GETS in I not flagged");
}

/* GETX on S{group 1, group 2} from 12: INV to agents 4 to 11, 8 acks */
static void coarse_getx(uint64_t targets, int acks) {
  setup(AGENTS64, 64);
  read_shared(HN_REQ_GET_INSTR, 5, 1, 2, 0x210);
  read_shared(HN_REQ_GETS, 9, 1, 2, 0x210);
  req(HN_REQ_GETX, 12, 7, LN(0x210));
  hn_model_fwd(cyc, HN_FWD_INV, targets, 0, 12, 7, 5, LN(0x210));
  tick(1);
  mem_read(5, 0x210);
  data_out(HN_DAT_DATA_E, 12, 7, 5, acks);
  rsp_in(HN_RSP_COMP_ACK, 12, 5);
}

static void test_coarse_getx(void) {
  coarse_getx(0xff0, 8);
  CHECK(hn_model_dir_owner(LN(0x210)) == 12, "owner");
  CHECK(finish() == 0, "errors");
  coarse_getx(0x220, 2);
  CHECK(finish() >= 1, "INV to the sharers alone not flagged");
  coarse_getx(0xff0, 2);
  CHECK(finish() >= 1, "ack count of the sharers alone not flagged");
}

/* Every UPGRADE in S gets data. The plan's case: 1 holds S, 8's GETX is
 * served first, 2 reads through 8, and 1's UPGRADE finds S{group 0,
 * group 2} */
static void coarse_upgrade(int upg_ack) {
  setup(AGENTS64, 64);
  read_shared(HN_REQ_GET_INSTR, 1, 1, 2, 0x220);
  req(HN_REQ_GETX, 8, 3, LN(0x220));
  hn_model_fwd(cyc, HN_FWD_INV, 0xf, 0, 8, 3, 7, LN(0x220));
  tick(1);
  mem_read(7, 0x220);
  data_out(HN_DAT_DATA_E, 8, 3, 7, 4);
  rsp_in(HN_RSP_COMP_ACK, 8, 7);
  req(HN_REQ_GETS, 2, 5, LN(0x220));
  hn_model_fwd(cyc, HN_FWD_GETS, 0x100, 0, 2, 5, 9, LN(0x220));
  tick(2);
  CHECK(hn_model_dir_sharers(LN(0x220)) == 0x1, "PS sharers 0x%llx",
        (unsigned long long)hn_model_dir_sharers(LN(0x220)));
  rsp_in(HN_RSP_ACCEPTS, 8, 9);
  rsp_in(HN_RSP_COMP_ACK, 2, 9);
  CHECK(hn_model_dir_sharers(LN(0x220)) == 0x5, "sharers 0x%llx",
        (unsigned long long)hn_model_dir_sharers(LN(0x220)));
  req(HN_REQ_UPGRADE, 1, 4, LN(0x220));
  hn_model_fwd(cyc, HN_FWD_INV, 0xf0d, 0, 1, 4, 10, LN(0x220));
  tick(1);
  if (upg_ack) {
    hn_model_rsp_out(cyc, HN_RSP_UPG_ACK, HOME, 1, 4, 10, 0, 0, 7);
    tick(3);
  } else {
    mem_read(10, 0x220);
    data_out(HN_DAT_DATA_E, 1, 4, 10, 7);
  }
  rsp_in(HN_RSP_COMP_ACK, 1, 10);
}

static void test_coarse_upgrade(void) {
  coarse_upgrade(0);
  CHECK(hn_model_dir_owner(LN(0x220)) == 1, "owner %d", hn_model_dir_owner(LN(0x220)));
  CHECK(finish() == 0, "errors");
  coarse_upgrade(1);
  CHECK(finish() >= 1, "UPG_ACK to a regrouped UPGRADE not flagged");

  /* a sharer's UPGRADE: INV to the rest of its group, DATA_E */
  setup(AGENTS64, 64);
  read_shared(HN_REQ_GET_INSTR, 1, 1, 2, 0x221);
  req(HN_REQ_UPGRADE, 1, 4, LN(0x221));
  hn_model_fwd(cyc, HN_FWD_INV, 0xd, 0, 1, 4, 6, LN(0x221));
  tick(1);
  mem_read(6, 0x221);
  data_out(HN_DAT_DATA_E, 1, 4, 6, 3);
  rsp_in(HN_RSP_COMP_ACK, 1, 6);
  CHECK(finish() == 0, "errors");
}

/* An atomic from a sharer invalidates its whole group, itself included */
static void coarse_atomic(uint64_t targets) {
  setup(AGENTS64, 64);
  read_shared(HN_REQ_GET_INSTR, 4, 1, 2, 0x230);
  read_shared(HN_REQ_GETS, 5, 1, 2, 0x230);
  read_shared(HN_REQ_GETS, 6, 1, 2, 0x230);
  hn_model_req(cyc, HN_REQ_ATOMIC, 5, 8, LN(0x230), QOS0, 0, 0, 0);
  tick(1);
  hn_model_rsp_out(cyc, HN_RSP_DBID, HOME, 5, 8, 13, 0, 0, 0);
  hn_model_fwd(cyc, HN_FWD_INV, targets, 1, 5, 8, 13, LN(0x230));
  tick(1);
  hn_model_dat_in(cyc, HN_DAT_OPERAND, 5, HOME, 8, 13, 0, 0);
  tick(1);
  for (int a = 4; a < 8; a++)
    if ((targets >> a) & 1) rsp_in(HN_RSP_INV_ACK, a, 13);
  mem_read(13, 0x230);
  hn_model_dat_out(cyc, HN_DAT_ATOMIC_RESULT, HOME, 5, 8, 13, 0, 0, 0, 0);
  tick(1);
  mem_write(13, 0x230, ALL_STRB, ALL_STRB);
  rsp_in(HN_RSP_COMP_ACK, 5, 13);
}

static void test_coarse_atomic(void) {
  coarse_atomic(0xf0);
  CHECK(hn_model_dir_state(LN(0x230)) == HN_DIR_I, "state");
  CHECK(finish() == 0, "errors");
  coarse_atomic(0xd0);
  CHECK(finish() >= 1, "atomic INV without the requester not flagged");
}

/* Every group marked: a GETX sends 63 INVs in two parts and DATA_E with
 * 63 acks, a flush waits for 64 INV_ACKs */
static void all_groups(long long n) {
  read_shared(HN_REQ_GET_INSTR, 0, 1, 2, n);
  for (int g = 1; g < 16; g++) read_shared(HN_REQ_GETS, 4 * g + g % 4, 1, 2, n);
}

static void test_coarse_all_groups(void) {
  setup(AGENTS64, 64);
  all_groups(0x240);
  CHECK(hn_model_dir_holders(LN(0x240)) == ALL64, "holders 0x%llx",
        (unsigned long long)hn_model_dir_holders(LN(0x240)));
  req(HN_REQ_GETX, 1, 7, LN(0x240));
  hn_model_fwd(cyc, HN_FWD_INV, 0xffffffff00000000ULL, 0, 1, 7, 5, LN(0x240));
  tick(2);
  hn_model_fwd(cyc, HN_FWD_INV, 0x00000000fffffffdULL, 0, 1, 7, 5, LN(0x240));
  tick(1);
  mem_read(5, 0x240);
  data_out(HN_DAT_DATA_E, 1, 7, 5, 63);
  rsp_in(HN_RSP_COMP_ACK, 1, 5);
  CHECK(finish() == 0, "errors");

  setup(AGENTS64, 64);
  all_groups(0x241);
  hn_model_maint(cyc, 0, 0x241, 0x241);
  tick(1);
  hn_model_fwd(cyc, HN_FWD_INV, ALL64, 1, 0, 0, 11, LN(0x241));
  tick(2);
  for (int a = 0; a < AGENTS64; a++) rsp_in(HN_RSP_INV_ACK, a, 11);
  hn_model_maint_done(cyc);
  CHECK(hn_model_dir_state(LN(0x241)) == HN_DIR_I, "state");
  CHECK(finish() == 0, "errors");

  /* one ack short */
  setup(AGENTS64, 64);
  all_groups(0x242);
  hn_model_maint(cyc, 0, 0x242, 0x242);
  tick(1);
  hn_model_fwd(cyc, HN_FWD_INV, ALL64, 1, 0, 0, 11, LN(0x242));
  tick(2);
  for (int a = 0; a < AGENTS64 - 1; a++) rsp_in(HN_RSP_INV_ACK, a, 11);
  CHECK(finish() >= 1, "flush done with 63 of 64 acks not flagged");
}

/* PS records the reader's group, and the resolution both groups */
static void test_coarse_ps(void) {
  setup(AGENTS64, 64);
  gets_on_i(1, 5, 3, 0x250);
  req(HN_REQ_GETS, 9, 9, LN(0x250));
  hn_model_fwd(cyc, HN_FWD_GETS, 0x2, 0, 9, 9, 4, LN(0x250));
  tick(2);
  CHECK(hn_model_dir_state(LN(0x250)) == HN_DIR_PS &&
        hn_model_dir_sharers(LN(0x250)) == 0x4, "PS sharers 0x%llx",
        (unsigned long long)hn_model_dir_sharers(LN(0x250)));
  rsp_in(HN_RSP_ACCEPTS, 1, 4);
  rsp_in(HN_RSP_COMP_ACK, 9, 4);
  CHECK(hn_model_dir_sharers(LN(0x250)) == 0x5, "sharers 0x%llx",
        (unsigned long long)hn_model_dir_sharers(LN(0x250)));
  CHECK(finish() == 0, "errors");
}

/* Recovery recalls all 64 agents and marks every group until it ends */
static void test_coarse_recovery(void) {
  setup(AGENTS64, 64);
  hn_model_set_option(HN_OPT_RECOVERY, 1);
  gets_on_i(37, 5, 3, 0x260);
  req(HN_REQ_GETS, 50, 6, LN(0x260));
  hn_model_fwd(cyc, HN_FWD_RECALL, ALL64, 1, 0, 0, 14, LN(0x260));
  tick(2);
  CHECK(hn_model_dir_sharers(LN(0x260)) == 0xffff, "sharers 0x%llx",
        (unsigned long long)hn_model_dir_sharers(LN(0x260)));
  for (int a = 0; a < AGENTS64; a++) {
    if (a == 37) {
      rsp_in(HN_RSP_RECALL_DATA, a, 14);
      wb_data(a, 14);
    } else {
      rsp_in(HN_RSP_RECALL_ACK, a, 14);
    }
  }
  mem_write(14, 0x260, ALL_STRB, ALL_STRB);
  mem_read(14, 0x260);
  data_out(HN_DAT_DATA_E, 50, 6, 14, 0);
  rsp_in(HN_RSP_COMP_ACK, 50, 14);
  CHECK(hn_model_dir_owner(LN(0x260)) == 50, "owner");
  CHECK(finish() == 0, "errors");
}

/* ------------------------------------------------------------------ */
/* Reads ahead */

static void mem_ar(int trk, long long n) {
  hn_model_m_ar(cyc, trk, MEM(n), 1, 5, 1);
  tick(1);
}

static void mem_r(int trk, int poison) {
  hn_model_m_r(cyc, trk, 0, 0, poison & 1);
  tick(1);
  hn_model_m_r(cyc, trk, 0, 1, (poison >> 1) & 1);
  tick(1);
}

/* The fill of line n's directory block, on fill slot idx */
#define DIR_ID(idx) (0x40 | (idx))
#define BLOCK(n) ((1LL << 40) + ((long long)(n) >> 4) * 64)

static void fill_ar(int idx, long long n) {
  hn_model_m_ar(cyc, DIR_ID(idx), BLOCK(n), 1, 5, 1);
  tick(1);
}

static void fill_r(int idx) {
  hn_model_m_r(cyc, DIR_ID(idx), 0, 0, 0);
  tick(1);
  hn_model_m_r(cyc, DIR_ID(idx), 0, 1, 0);
  tick(1);
}

/* A read request from agent 2 to line n in P(1) reads ahead on trk, the
 * memory poisoning the beats in poison, and is then forwarded to the
 * owner, which answers with reply */
static void ahead_on_p(int op, int reply, long long n, int trk, int poison) {
  int fwd = op == HN_REQ_GETX ? HN_FWD_GETX
                              : (op == HN_REQ_GETS ? HN_FWD_GETS : HN_FWD_GET_INSTR);
  setup(4, 16);
  gets_on_i(1, 5, 3, n);
  req(op, 2, 9, LN(n));
  mem_ar(trk, n);
  fill_ar(0, n);
  tick(2);
  mem_r(trk, poison);
  fill_r(0);
  hn_model_fwd(cyc, fwd, 0x2, 0, 2, 9, trk, LN(n));
  tick(3);
  if (op != HN_REQ_GETX) {
    rsp_in(reply, 1, trk);
    if (reply == HN_RSP_PUTS) {
      wb_data(1, trk);
      mem_write(trk, n, ALL_STRB, ALL_STRB);
    }
  }
  rsp_in(HN_RSP_COMP_ACK, 2, trk);
}

static void test_ahead_dropped_on_p(void) {
  /* the poisoned read ahead is dropped, whatever the owner answers */
  ahead_on_p(HN_REQ_GETS, HN_RSP_ACCEPTS, 0x400, 4, 3);
  CHECK(hn_model_dir_sharers(LN(0x400)) == 0x6, "sharers 0x%llx",
        (unsigned long long)hn_model_dir_sharers(LN(0x400)));
  CHECK(finish() == 0, "GETS on P with a dropped read ahead");
  ahead_on_p(HN_REQ_GETS, HN_RSP_PUTS, 0x400, 4, 3);
  CHECK(finish() == 0, "GETS on P(M) with a dropped read ahead");
  ahead_on_p(HN_REQ_GET_INSTR, HN_RSP_EJECT, 0x400, 4, 3);
  CHECK(finish() == 0, "GET_INSTR on P with a dropped read ahead");
  ahead_on_p(HN_REQ_GETX, 0, 0x400, 4, 3);
  CHECK(hn_model_dir_owner(LN(0x400)) == 2, "owner %d", hn_model_dir_owner(LN(0x400)));
  CHECK(finish() == 0, "GETX on P with a dropped read ahead");

  /* a read ahead on another tracker than the forward's is no read ahead */
  setup(4, 16);
  gets_on_i(1, 5, 3, 0x401);
  req(HN_REQ_GETS, 2, 9, LN(0x401));
  mem_read(6, 0x401);
  hn_model_fwd(cyc, HN_FWD_GETS, 0x2, 0, 2, 9, 4, LN(0x401));
  tick(3);
  rsp_in(HN_RSP_ACCEPTS, 1, 4);
  rsp_in(HN_RSP_COMP_ACK, 2, 4);
  CHECK(finish() == 1, "read ahead on tracker 6 for a request on 4 not flagged");

  /* an UPGRADE never reads ahead */
  setup(4, 16);
  read_shared(HN_REQ_GET_INSTR, 0, 1, 2, 0x402);
  read_shared(HN_REQ_GETS, 1, 1, 2, 0x402);
  req(HN_REQ_UPGRADE, 1, 2, LN(0x402));
  mem_read(6, 0x402);
  hn_model_fwd(cyc, HN_FWD_INV, 0x1, 0, 1, 2, 6, LN(0x402));
  hn_model_rsp_out(cyc, HN_RSP_UPG_ACK, HOME, 1, 2, 6, 0, 0, 1);
  tick(3);
  rsp_in(HN_RSP_COMP_ACK, 1, 6);
  CHECK(finish() == 1, "read by an UPGRADE answered with UPG_ACK not flagged");
}

/* The owner's PUTX arrived first but the GETS from another source was
 * allocated first: its read ahead is dropped at the forward, which the
 * owner answers with PUTX, and the PUTX then gets WB_ACK */
static void test_ahead_before_putx(void) {
  setup(4, 16);
  gets_on_i(1, 5, 3, 0x404);
  req(HN_REQ_PUTX, 1, 6, LN(0x404));
  req(HN_REQ_GETS, 2, 9, LN(0x404));
  mem_ar(4, 0x404);
  fill_ar(0, 0x404);
  tick(2);
  mem_r(4, 0);
  fill_r(0);
  hn_model_fwd(cyc, HN_FWD_GETS, 0x2, 0, 2, 9, 4, LN(0x404));
  tick(3);
  rsp_in(HN_RSP_PUTX, 1, 4);
  wb_data(1, 4);
  mem_write(4, 0x404, ALL_STRB, ALL_STRB);
  rsp_in(HN_RSP_COMP_ACK, 2, 4);
  hn_model_rsp_out(cyc, HN_RSP_WB_ACK, HOME, 1, 6, 0, 0, 0, 0);
  tick(1);
  CHECK(hn_model_dir_sharers(LN(0x404)) == 0x4, "sharers 0x%llx",
        (unsigned long long)hn_model_dir_sharers(LN(0x404)));
  CHECK(finish() == 0, "read ahead of a GETS allocated before an older PUTX");
}

/* The dropped read must never serve a later request of its tracker. Its
 * data is clean here, so only the rule finds the fault. */
static void test_ahead_dropped_not_reused(void) {
  ahead_on_p(HN_REQ_GETS, HN_RSP_ACCEPTS, 0x408, 4, 0);
  req(HN_REQ_GETS, 3, 2, LN(0x408));
  data_out(HN_DAT_DATA_S, 3, 2, 4, 0);
  CHECK(hn_model_errors() >= 1, "DATA_S from a dropped read ahead not flagged");

  /* with its own read it is fine */
  ahead_on_p(HN_REQ_GETS, HN_RSP_ACCEPTS, 0x408, 4, 0);
  read_shared(HN_REQ_GETS, 3, 2, 4, 0x408);
  CHECK(finish() == 0, "GETS in S after a dropped read ahead");

  /* nor an atomic's write */
  ahead_on_p(HN_REQ_GETX, 0, 0x409, 4, 0);
  req(HN_REQ_EJECT, 2, 3, LN(0x409));
  hn_model_rsp_out(cyc, HN_RSP_WB_ACK, HOME, 2, 3, 0, 0, 0, 0);
  tick(1);
  hn_model_req(cyc, HN_REQ_ATOMIC, 3, 8, LN(0x409), QOS0, 0, 0, 3);
  tick(1);
  hn_model_rsp_out(cyc, HN_RSP_DBID, HOME, 3, 8, 4, 0, 0, 0);
  tick(2);
  hn_model_dat_in(cyc, HN_DAT_OPERAND, 3, HOME, 8, 4, 0, 0);
  tick(1);
  hn_model_dat_out(cyc, HN_DAT_ATOMIC_RESULT, HOME, 3, 8, 4, 0, 0, 0, 0);
  tick(1);
  CHECK(hn_model_errors() >= 1, "ATOMIC_RESULT from a dropped read ahead not flagged");
}

/* Read ahead used on I and S, with no second read */
static void test_ahead_used(void) {
  setup(4, 16);
  req(HN_REQ_GETS, 1, 5, LN(0x410));
  mem_read(3, 0x410);
  mem_read(3, 0x410);
  data_out(HN_DAT_DATA_E, 1, 5, 3, 0);
  rsp_in(HN_RSP_COMP_ACK, 1, 3);
  CHECK(hn_model_errors() == 1, "second read before the decision: %d errors",
        hn_model_errors());

  /* a second read after DATA_E, which a later request would take */
  setup(4, 16);
  req(HN_REQ_GETS, 1, 5, LN(0x411));
  mem_read(3, 0x411);
  data_out(HN_DAT_DATA_E, 1, 5, 3, 0);
  mem_read(3, 0x411);
  CHECK(hn_model_errors() == 1, "second read after the decision: %d errors",
        hn_model_errors());
  rsp_in(HN_RSP_COMP_ACK, 1, 3);
  req(HN_REQ_EJECT, 1, 6, LN(0x411));
  hn_model_rsp_out(cyc, HN_RSP_WB_ACK, HOME, 1, 6, 0, 0, 0, 0);
  tick(1);
  req(HN_REQ_GETS, 2, 7, LN(0x411));
  data_out(HN_DAT_DATA_E, 2, 7, 3, 0);
  rsp_in(HN_RSP_COMP_ACK, 2, 3);

  /* GETX on S: the read ahead comes before the INV */
  setup(4, 16);
  read_shared(HN_REQ_GET_INSTR, 0, 1, 2, 0x412);
  req(HN_REQ_GETX, 3, 7, LN(0x412));
  mem_ar(5, 0x412);
  hn_model_fwd(cyc, HN_FWD_INV, 0x1, 0, 3, 7, 5, LN(0x412));
  tick(2);
  mem_r(5, 0);
  data_out(HN_DAT_DATA_E, 3, 7, 5, 1);
  rsp_in(HN_RSP_COMP_ACK, 3, 5);
  CHECK(finish() == 0, "GETX on S with its read ahead");

  setup(4, 16);
  read_shared(HN_REQ_GET_INSTR, 0, 1, 2, 0x412);
  req(HN_REQ_GETX, 3, 7, LN(0x412));
  mem_ar(5, 0x412);
  hn_model_fwd(cyc, HN_FWD_INV, 0x1, 0, 3, 7, 5, LN(0x412));
  tick(2);
  mem_read(5, 0x412);
  CHECK(hn_model_errors() == 1, "GETX on S read twice: %d errors", hn_model_errors());

  /* poisoned read ahead used: the poison goes out */
  setup(4, 16);
  req(HN_REQ_GET_INSTR, 1, 5, LN(0x413));
  mem_ar(3, 0x413);
  tick(2);
  mem_r(3, 1);
  hn_model_dat_out(cyc, HN_DAT_DATA_S, HOME, 1, 5, 3, 0, 0, 0, 0);
  tick(1);
  hn_model_dat_out(cyc, HN_DAT_DATA_S, HOME, 1, 5, 3, 0, 0, 1, 0);
  tick(1);
  CHECK(hn_model_errors() == 1, "poison of a used read ahead dropped: %d errors",
        hn_model_errors());
}

/* A read the request could not have issued */
static void test_ahead_no_request(void) {
  /* no request on the line */
  setup(4, 16);
  gets_on_i(1, 5, 3, 0x418);
  mem_read(4, 0x418);
  CHECK(finish() == 1, "read of a line with no request not flagged");

  /* issued before the request arrived */
  setup(4, 16);
  mem_ar(3, 0x419);
  req(HN_REQ_GETS, 1, 5, LN(0x419));
  mem_r(3, 0);
  data_out(HN_DAT_DATA_E, 1, 5, 3, 0);
  rsp_in(HN_RSP_COMP_ACK, 1, 3);
  CHECK(hn_model_errors() >= 1, "read older than its request not flagged");

  /* issued while the line's previous request waits for the owner */
  setup(4, 16);
  gets_on_i(1, 5, 3, 0x41a);
  req(HN_REQ_GETS, 2, 9, LN(0x41a));
  req(HN_REQ_GETS, 3, 4, LN(0x41a));
  hn_model_fwd(cyc, HN_FWD_GETS, 0x2, 0, 2, 9, 4, LN(0x41a));
  tick(2);
  mem_read(6, 0x41a);
  CHECK(hn_model_errors() == 1, "read ahead while the line is in PS: %d errors",
        hn_model_errors());
}

/* A recovery discards the read ahead, and the request reads again once
 * the recalled line is in memory */
static void ahead_recovery(int read_again) {
  setup(4, 16);
  hn_model_set_option(HN_OPT_RECOVERY, 1);
  gets_on_i(1, 5, 3, 0x420);
  req(HN_REQ_GETS, 2, 6, LN(0x420));
  mem_ar(14, 0x420);
  tick(2);
  mem_r(14, 0);
  hn_model_fwd(cyc, HN_FWD_RECALL, 0xf, 1, 0, 0, 14, LN(0x420));
  tick(3);
  rsp_in(HN_RSP_RECALL_ACK, 0, 14);
  rsp_in(HN_RSP_RECALL_DATA, 1, 14);
  wb_data(1, 14);
  rsp_in(HN_RSP_RECALL_ACK, 2, 14);
  rsp_in(HN_RSP_RECALL_ACK, 3, 14);
  mem_write(14, 0x420, ALL_STRB, ALL_STRB);
  if (read_again) mem_read(14, 0x420);
  data_out(HN_DAT_DATA_E, 2, 6, 14, 0);
  rsp_in(HN_RSP_COMP_ACK, 2, 14);
}

static void test_ahead_recovery(void) {
  ahead_recovery(1);
  CHECK(hn_model_dir_owner(LN(0x420)) == 2, "owner %d", hn_model_dir_owner(LN(0x420)));
  CHECK(finish() == 0, "read again after the recovery");
  ahead_recovery(0);
  CHECK(hn_model_errors() >= 1, "DATA_E from the read ahead a recovery discarded "
        "not flagged");
}

/* The owner's own request gets ERROR, and names no tracker */
static void test_ahead_error(void) {
  setup(4, 16);
  gets_on_i(1, 5, 3, 0x428);
  req(HN_REQ_GETX, 1, 6, LN(0x428));
  fill_ar(0, 0x428);
  mem_read(7, 0x428);
  fill_r(0);
  hn_model_rsp_out(cyc, HN_RSP_ERROR, HOME, 1, 6, 0, 0, 0, 0);
  tick(1);
  req(HN_REQ_GETS, 2, 7, LN(0x428));
  hn_model_fwd(cyc, HN_FWD_GETS, 0x2, 0, 2, 7, 8, LN(0x428));
  tick(3);
  rsp_in(HN_RSP_ACCEPTS, 1, 8);
  rsp_in(HN_RSP_COMP_ACK, 2, 8);
  CHECK(finish() == 0, "read ahead of a request answered with ERROR");
}

/* A decision that discards a read ahead comes after the read's data, so
 * its tracker is never reused under it. Both faults are reported. */
static void test_ahead_tracker_reuse(void) {
  setup(4, 16);
  gets_on_i(1, 5, 3, 0x430);
  req(HN_REQ_GETS, 2, 9, LN(0x430));
  fill_ar(0, 0x430);
  mem_ar(4, 0x430);
  fill_r(0);
  hn_model_fwd(cyc, HN_FWD_GETS, 0x2, 0, 2, 9, 4, LN(0x430));
  tick(1);
  CHECK(hn_model_errors() == 1, "forward before the read ahead's data: %d errors",
        hn_model_errors());
  tick(2);
  rsp_in(HN_RSP_ACCEPTS, 1, 4);
  rsp_in(HN_RSP_COMP_ACK, 2, 4);
  req(HN_REQ_GETX, 3, 2, LN(0x431));
  mem_ar(4, 0x431);
  CHECK(hn_model_errors() == 2, "read on a tracker under its read ahead: %d errors",
        hn_model_errors());

  /* the forward of a new request on the tracker */
  setup(4, 16);
  gets_on_i(1, 5, 3, 0x430);
  gets_on_i(2, 5, 5, 0x431);
  req(HN_REQ_GETS, 3, 9, LN(0x430));
  fill_ar(0, 0x430);
  mem_ar(4, 0x430);
  fill_r(0);
  hn_model_fwd(cyc, HN_FWD_GETS, 0x2, 0, 3, 9, 4, LN(0x430));
  tick(3);
  rsp_in(HN_RSP_ACCEPTS, 1, 4);
  rsp_in(HN_RSP_COMP_ACK, 3, 4);
  req(HN_REQ_GETX, 0, 2, LN(0x431));
  hn_model_fwd(cyc, HN_FWD_GETX, 0x4, 0, 0, 2, 4, LN(0x431));
  tick(1);
  CHECK(hn_model_errors() == 2, "tracker reused under its read ahead: %d errors",
        hn_model_errors());
  mem_r(4, 0);
  rsp_in(HN_RSP_COMP_ACK, 0, 4);
  CHECK(finish() == 2, "errors");
}

/* The owner's own read request gets ERROR, which names no tracker, so its
 * read ahead is placed by arrival, data and the other requests' trackers */
static void owner_error_ahead(int op, long long n, int trk) {
  setup(4, 16);
  gets_on_i(1, 5, 3, n);
  req(op, 1, 6, LN(n));
  fill_ar(0, n);
  mem_ar(trk, n);
  tick(2);
  mem_r(trk, 0);
  fill_r(0);
}

static void test_ahead_error_placed(void) {
  /* ERROR before the read ahead's data: the read is nobody's */
  setup(4, 16);
  gets_on_i(1, 5, 3, 0x440);
  req(HN_REQ_GETS, 1, 6, LN(0x440));
  fill_ar(0, 0x440);
  mem_ar(7, 0x440);
  hn_model_rsp_out(cyc, HN_RSP_ERROR, HOME, 1, 6, 0, 0, 0, 0);
  tick(1);
  mem_r(7, 0);
  fill_r(0);
  CHECK(finish() == 1, "ERROR before the data of its read ahead not flagged");

  /* two reads ahead for one request answered with ERROR */
  owner_error_ahead(HN_REQ_GET_INSTR, 0x441, 7);
  mem_read(7, 0x441);
  hn_model_rsp_out(cyc, HN_RSP_ERROR, HOME, 1, 6, 0, 0, 0, 0);
  tick(1);
  CHECK(finish() == 1, "second read ahead of an ERROR request not flagged");

  /* the owner's request hit its block: no read ahead */
  setup(4, 16);
  gets_on_i(1, 5, 3, 0x442);
  req(HN_REQ_GETS, 1, 6, LN(0x442));
  mem_read(7, 0x442);
  hn_model_rsp_out(cyc, HN_RSP_ERROR, HOME, 1, 6, 0, 0, 0, 0);
  tick(1);
  CHECK(finish() == 1, "read ahead of an ERROR request without a fill not flagged");

  /* an UPGRADE never reads ahead, also when it gets ERROR */
  owner_error_ahead(HN_REQ_UPGRADE, 0x443, 7);
  hn_model_rsp_out(cyc, HN_RSP_ERROR, HOME, 1, 6, 0, 0, 0, 0);
  tick(1);
  CHECK(finish() == 1, "read ahead of an UPGRADE answered with ERROR not flagged");

  /* another agent's GETS waits on the line too. The ERROR comes first, and
   * the forward names the read's tracker, so the read is the GETS's. */
  setup(4, 16);
  gets_on_i(1, 5, 3, 0x444);
  req(HN_REQ_GETX, 1, 6, LN(0x444));
  req(HN_REQ_GETS, 2, 9, LN(0x444));
  fill_ar(0, 0x444);
  mem_ar(8, 0x444);
  tick(2);
  mem_r(8, 0);
  fill_r(0);
  hn_model_rsp_out(cyc, HN_RSP_ERROR, HOME, 1, 6, 0, 0, 0, 0);
  tick(1);
  hn_model_fwd(cyc, HN_FWD_GETS, 0x2, 0, 2, 9, 8, LN(0x444));
  tick(3);
  rsp_in(HN_RSP_ACCEPTS, 1, 8);
  rsp_in(HN_RSP_COMP_ACK, 2, 8);
  CHECK(finish() == 0, "read ahead of the forwarded GETS taken for the ERROR");

  /* the same, but the forward names another tracker: the read is the
   * owner's, and nothing is wrong */
  setup(4, 16);
  gets_on_i(1, 5, 3, 0x445);
  req(HN_REQ_GETX, 1, 6, LN(0x445));
  req(HN_REQ_GETS, 2, 9, LN(0x445));
  fill_ar(0, 0x445);
  mem_ar(8, 0x445);
  tick(2);
  mem_r(8, 0);
  fill_r(0);
  hn_model_rsp_out(cyc, HN_RSP_ERROR, HOME, 1, 6, 0, 0, 0, 0);
  tick(1);
  hn_model_fwd(cyc, HN_FWD_GETS, 0x2, 0, 2, 9, 9, LN(0x445));
  tick(3);
  rsp_in(HN_RSP_ACCEPTS, 1, 9);
  rsp_in(HN_RSP_COMP_ACK, 2, 9);
  CHECK(finish() == 0, "read ahead of the ERROR request with a GETS behind it");

  /* both read ahead, one each: the one left over is the owner's */
  setup(4, 16);
  gets_on_i(1, 5, 3, 0x446);
  req(HN_REQ_GETX, 1, 6, LN(0x446));
  req(HN_REQ_GETS, 2, 9, LN(0x446));
  fill_ar(0, 0x446);
  mem_ar(8, 0x446);
  tick(2);
  mem_r(8, 0);
  fill_r(0);
  hn_model_rsp_out(cyc, HN_RSP_ERROR, HOME, 1, 6, 0, 0, 0, 0);
  tick(1);
  fill_ar(1, 0x446);
  mem_ar(9, 0x446);
  tick(2);
  mem_r(9, 0);
  fill_r(1);
  hn_model_fwd(cyc, HN_FWD_GETS, 0x2, 0, 2, 9, 9, LN(0x446));
  tick(3);
  rsp_in(HN_RSP_ACCEPTS, 1, 9);
  rsp_in(HN_RSP_COMP_ACK, 2, 9);
  CHECK(finish() == 0, "a read ahead each for the ERROR request and the GETS");
}

/* Once per tracker until a served decision, and only on a fill */
static void test_ahead_once(void) {
  /* two reads ahead discarded by one forward */
  setup(4, 16);
  gets_on_i(1, 5, 3, 0x450);
  req(HN_REQ_GETS, 2, 9, LN(0x450));
  fill_ar(0, 0x450);
  mem_read(4, 0x450);
  mem_read(4, 0x450);
  fill_r(0);
  hn_model_fwd(cyc, HN_FWD_GETS, 0x2, 0, 2, 9, 4, LN(0x450));
  tick(3);
  rsp_in(HN_RSP_ACCEPTS, 1, 4);
  rsp_in(HN_RSP_COMP_ACK, 2, 4);
  CHECK(finish() == 1, "second read ahead on one tracker not flagged");

  /* a look-up that hit its block reads nothing ahead */
  setup(4, 16);
  gets_on_i(1, 5, 3, 0x451);
  req(HN_REQ_GETS, 2, 9, LN(0x451));
  mem_read(4, 0x451);
  hn_model_fwd(cyc, HN_FWD_GETS, 0x2, 0, 2, 9, 4, LN(0x451));
  tick(3);
  rsp_in(HN_RSP_ACCEPTS, 1, 4);
  rsp_in(HN_RSP_COMP_ACK, 2, 4);
  CHECK(finish() == 1, "read ahead without a fill of its block not flagged");

  /* a fill that returned long before the request came is no excuse */
  setup(4, 16);
  fill_ar(0, 0x452);
  fill_r(0);
  gets_on_i(1, 5, 3, 0x452);
  tick(2000);
  req(HN_REQ_GETS, 2, 9, LN(0x452));
  mem_read(4, 0x452);
  hn_model_fwd(cyc, HN_FWD_GETS, 0x2, 0, 2, 9, 4, LN(0x452));
  tick(3);
  rsp_in(HN_RSP_ACCEPTS, 1, 4);
  rsp_in(HN_RSP_COMP_ACK, 2, 4);
  CHECK(finish() == 1, "read ahead on an old fill not flagged");

  /* the look-up found the way pending for an older fill */
  setup(4, 16);
  gets_on_i(1, 5, 3, 0x453);
  fill_ar(0, 0x453);
  req(HN_REQ_GETS, 2, 9, LN(0x453));
  mem_ar(4, 0x453);
  fill_r(0);
  mem_r(4, 0);
  hn_model_fwd(cyc, HN_FWD_GETS, 0x2, 0, 2, 9, 4, LN(0x453));
  tick(3);
  rsp_in(HN_RSP_ACCEPTS, 1, 4);
  rsp_in(HN_RSP_COMP_ACK, 2, 4);
  CHECK(finish() == 0, "read ahead on another tracker's fill");
}

/* With a fill lag set, the block's fill follows the read ahead closely,
 * because the way was allocated before the read left. A read that waited
 * for a way (PARK_WAY) is issued long before it. */
static void ahead_fill_late(int lag, int gap, int used) {
  setup(4, 16);
  hn_model_set_option(HN_OPT_FILL_LAG, lag);
  if (!used) gets_on_i(1, 5, 3, 0x460);
  req(HN_REQ_GETS, 2, 9, LN(0x460));
  mem_ar(4, 0x460);
  tick(2);
  mem_r(4, 0);
  tick(gap);
  fill_ar(0, 0x460);
  tick(5);
  fill_r(0);
  tick(3);
  if (used) {
    data_out(HN_DAT_DATA_E, 2, 9, 4, 0);
  } else {
    hn_model_fwd(cyc, HN_FWD_GETS, 0x2, 0, 2, 9, 4, LN(0x460));
    tick(3);
    rsp_in(HN_RSP_ACCEPTS, 1, 4);
  }
  rsp_in(HN_RSP_COMP_ACK, 2, 4);
}

static void test_ahead_fill_lag(void) {
  ahead_fill_late(40, 10, 0);
  CHECK(finish() == 0, "dropped read ahead with its fill 10 cycles later");
  ahead_fill_late(40, 10, 1);
  CHECK(finish() == 0, "used read ahead with its fill 10 cycles later");
  ahead_fill_late(40, 200, 0);
  CHECK(finish() == 1, "dropped read ahead 200 cycles before its fill not flagged");
  ahead_fill_late(40, 200, 1);
  CHECK(finish() == 1, "used read ahead 200 cycles before its fill not flagged");
  ahead_fill_late(0, 200, 0);
  CHECK(finish() == 0, "fill lag checked while off");
}

int main(void) {
  test_gets_on_i();
  test_gets_on_i_wrong_data();
  test_data_before_memory();
  test_get_instr_then_gets();
  test_getx_on_s();
  test_getx_on_s_wrong_acks();
  test_inv_to_wrong_agent();
  test_upgrade_from_sharer();
  test_upgrade_after_inv();
  test_gets_on_p();
  test_gets_on_p_wrong_strobes();
  test_putx_cross_fwd_getx();
  test_putx_from_owner();
  test_write_before_data();
  test_eject_answer_trails();
  test_owner_request_error();
  test_bad_address();
  test_serialization();
  test_retry();
  test_atomic_on_p();
  test_atomics_either_order();
  test_atomic_on_s_early_result();
  test_io_read();
  test_io_partial_write_on_m();
  test_io_merge_fills_beat();
  test_io_write_early_b();
  test_io_crossing();
  test_credits();
  test_absent_agents();
  test_flush_range();
  test_recovery();
  test_unexpected_reply();
  test_clean_reply_after_data();
  test_clean_reply_between_beats();
  test_recall_ack_after_data();
  test_recovery_ack_with_beat();
  test_tracker_mismatch();
  test_never_answered();
  test_wb_ack_trails_getx();
  test_io_read_then_getx();
  test_io_write_meets_atomic();
  test_io_write_tracker_reused();
  test_poison();
  test_poisoned_atomic_dirty();
  test_stray_operand();
  test_stray_wb_data();
  test_long_run();
  test_stash_on_i_full();
  test_stash_on_i_partial();
  test_stash_bad_read();
  test_stash_refused();
  test_stash_on_s();
  test_stash_on_p();
  test_stash_poisoned_owner();
  test_stash_chained();
  test_stash_bad_reply();
  test_stash_registers();
  test_stash_two_writes();
  test_coarse_reads();
  test_coarse_getx();
  test_coarse_upgrade();
  test_coarse_atomic();
  test_coarse_all_groups();
  test_coarse_ps();
  test_coarse_recovery();
  test_ahead_dropped_on_p();
  test_ahead_before_putx();
  test_ahead_dropped_not_reused();
  test_ahead_used();
  test_ahead_no_request();
  test_ahead_recovery();
  test_ahead_error();
  test_ahead_tracker_reuse();
  test_ahead_error_placed();
  test_ahead_once();
  test_ahead_fill_lag();
  printf("test_model: %d checks passed, %d failed\n", passes, fails);
  return fails ? 1 : 0;
}
