// Tracker state passed between the tracker submodules
package pvh_tt_pkg;
  import pvh_pkg::*;

  localparam int unsigned STAMP_W = 16;
  typedef logic [STAMP_W-1:0] stamp_t;

  // One flag for each beat of a line
  typedef logic [BEATS-1:0] beat_set_t;

  // Replies a tracker waits for
  typedef enum logic [1:0] {
    RK_OWNER  = 2'd0,
    RK_INV    = 2'd1,
    RK_RECALL = 2'd2
  } reply_kind_e;

  // Request fields other than the line, written at allocation. The bad
  // address flag is written one cycle later.
  typedef struct packed {
    trk_op_e     op;
    agent_t      src;
    txn_t        txn;
    amo_op_e     amo;
    dword_idx_t  dword;
    pool_e       pool;
    stash_hint_t hint;
  } trk_info_t;

  // Tracker control
  typedef struct packed {
    logic        valid;
    logic        tail;         // last of its line's chain
    logic        blocked;      // waits for its chain predecessor
    trk_t        pred;
    logic        preq;         // wants a pass of kind pkind
    pass_kind_e  pkind;
    logic        flight;       // pass taken into D0, decision not yet seen
    logic        parked;
    logic        ahead;        // line read ahead into the slot, held or on its way
    logic        ahead_wait;   // woken, the replay waits for that line
    park_e       park_on;
    set_t        park_set;
    way_t        park_way;
    need_t       need;
    logic        cack;         // sticky events
    logic        full;
    logic        wr;
    logic        alu;
    logic        io;
    logic        opnd;
    beat_set_t   dat_beats;    // DATA in beats of a reply with data, by beat
    logic        beat_in;      // a WB_DATA beat arrived in this reply phase
    agent_t      beat_src;     // and the agent that sent it
    logic        fwd_need;     // FWD or RSP job armed and not yet sent
    logic        fwd_done;
    logic        rsp_need;
    logic        rsp_done;
    logic        error;
    logic        amo_sent;
    logic        io_sent;
    logic        rphase;       // replies outstanding, RESOLVE or RECOVER follows
    reply_kind_e rkind;
    agent_vec_t  pending;
    logic        recover;
    logic        relook;       // look up again once the RECOVER needs are met
    logic        rdata;
    agent_t      owner;
    rsp_op_e     reply;
    logic        stash_reply;  // stash answered: STASH_KEPT, STASH_DROPPED or a cancel
    logic        stash_drop;   // RESOLVE after a drop owed until it leaves D3
    stamp_t      stamp;
  } trk_ctl_t;

endpackage
