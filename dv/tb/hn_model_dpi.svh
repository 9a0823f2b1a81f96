// Reference model of the home, in C
import "DPI-C" function void hn_model_init(
  int agents,
  int trackers
);
import "DPI-C" function void hn_model_config(
  longint dir_base,
  longint dir_blocks,
  int slice,
  longint hash0,
  longint hash1,
  longint hash2,
  int resv_wb,
  int resv_c1,
  int resv_c2
);
import "DPI-C" function void hn_model_set_option(
  int option,
  int value
);
import "DPI-C" function void hn_model_reset(longint cycle);
import "DPI-C" function void hn_model_req(
  longint cycle,
  int op,
  int src,
  int txn,
  longint addr,
  int qos,
  int granted,
  int amo,
  int dword
);
import "DPI-C" function void hn_model_rsp_in(
  longint cycle,
  int op,
  int src,
  int dst,
  int txn,
  int trk
);
import "DPI-C" function void hn_model_dat_in(
  longint cycle,
  int op,
  int src,
  int dst,
  int txn,
  int trk,
  int beat,
  int poison
);
import "DPI-C" function void hn_model_fwd(
  longint cycle,
  int op,
  longint unsigned targets,
  int to_home,
  int requester,
  int txn,
  int trk,
  longint addr
);
import "DPI-C" function void hn_model_rsp_out(
  longint cycle,
  int op,
  int src,
  int dst,
  int txn,
  int trk,
  int qos,
  int amo,
  int acks
);
import "DPI-C" function void hn_model_dat_out(
  longint cycle,
  int op,
  int src,
  int dst,
  int txn,
  int trk,
  int acks,
  int dirty,
  int beat,
  int poison
);
import "DPI-C" function void hn_model_dat_stash(
  longint cycle,
  int src,
  int dst,
  int txn,
  int trk,
  int acks,
  int dirty,
  int beat,
  int poison,
  longint line
);
import "DPI-C" function void hn_model_credit(
  longint cycle,
  int channel,
  longint unsigned vec
);
import "DPI-C" function void hn_model_m_ar(
  longint cycle,
  int id,
  longint addr,
  int len,
  int size,
  int burst
);
import "DPI-C" function void hn_model_m_r(
  longint cycle,
  int id,
  int resp,
  int last,
  int user
);
import "DPI-C" function void hn_model_m_aw(
  longint cycle,
  int id,
  longint addr,
  int len,
  int size,
  int burst
);
import "DPI-C" function void hn_model_m_w(
  longint cycle,
  longint strb,
  int last,
  int user
);
import "DPI-C" function void hn_model_m_b(
  longint cycle,
  int id,
  int resp
);
import "DPI-C" function void hn_model_s_aw(
  longint cycle,
  int id,
  longint addr,
  int len,
  int size,
  int burst,
  int user
);
import "DPI-C" function void hn_model_s_w(
  longint cycle,
  longint strb,
  int last
);
import "DPI-C" function void hn_model_s_b(
  longint cycle,
  int id,
  int resp
);
import "DPI-C" function void hn_model_s_ar(
  longint cycle,
  int id,
  longint addr,
  int len,
  int size,
  int burst
);
import "DPI-C" function void hn_model_s_r(
  longint cycle,
  int id,
  int resp,
  int last
);
import "DPI-C" function void hn_model_maint(
  longint cycle,
  int inval,
  longint first_index,
  longint last_index
);
import "DPI-C" function void hn_model_maint_done(longint cycle);
import "DPI-C" function void hn_model_stash_config(
  longint cycle,
  int enable,
  longint unsigned mask
);
import "DPI-C" function void hn_model_stash_clear(
  longint cycle,
  int which
);
import "DPI-C" function void hn_model_stash_settle(longint cycle);
import "DPI-C" function int hn_model_finish(longint cycle);
import "DPI-C" function int hn_model_errors();
import "DPI-C" function int hn_model_dir_state(longint line_addr);
import "DPI-C" function int hn_model_dir_owner(longint line_addr);
import "DPI-C" function longint unsigned hn_model_dir_sharers(longint line_addr);
import "DPI-C" function longint unsigned hn_model_dir_holders(longint line_addr);
import "DPI-C" function int hn_model_line_busy(longint line_addr);
import "DPI-C" function int hn_model_open();
import "DPI-C" function longint hn_model_oldest_age(longint cycle);
import "DPI-C" function int hn_model_retries();
import "DPI-C" function int hn_model_bad_inputs();
import "DPI-C" function int hn_model_bad_input_src();
import "DPI-C" function int hn_model_stash_kept();
import "DPI-C" function int hn_model_stash_dropped();
import "DPI-C" function int hn_model_stash_open();
import "DPI-C" function int hn_model_stash_sent();

// Channel and option numbers of the model
localparam int HN_CH_REQ = 0;
localparam int HN_CH_RSP_IN = 1;
localparam int HN_CH_DAT_IN = 2;
localparam int HN_CH_FWD = 3;
localparam int HN_CH_RSP_OUT = 4;
localparam int HN_CH_DAT_OUT = 5;
localparam int HN_OPT_MAX_PRINT = 0;
localparam int HN_OPT_RECOVERY = 1;
localparam int HN_OPT_BAD_INPUT = 2;
localparam int HN_OPT_RETRY_CHECK = 3;
localparam int HN_OPT_FREE_SLACK = 4;
localparam int HN_OPT_TRACE = 5;
localparam int HN_OPT_POISON = 6;
localparam int HN_OPT_FILL_LAG = 7;
