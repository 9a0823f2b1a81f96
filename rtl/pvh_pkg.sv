// Pavlodar-HN shared types: build sizes, directory entry, channel messages,
// AXI widths, register map and the structures passed between units.
package pvh_pkg;

  // Maximum build sizes. Message fields are always this wide and a
  // smaller build leaves the upper bits zero.
  localparam int unsigned AGENTS_MAX = 64;
  localparam int unsigned AGENT_W = 6;
  localparam int unsigned TRK_MAX = 64;
  localparam int unsigned TRK_W = 6;
  localparam int unsigned TXN_W = 8;

  // Largest build with a precise sharer vector, one bit an agent
  localparam int unsigned PRECISE_AGENTS_MAX = 16;

  // Full build
  localparam int unsigned FULL_AGENTS = 16;
  localparam int unsigned FULL_TRACKERS = 64;
  localparam int unsigned FULL_SETS = 128;
  localparam int unsigned FULL_AXI_READS = 64;
  localparam int unsigned FULL_AXI_WRITES = 64;

  // Reduced build for layout
  localparam int unsigned PNR_AGENTS = 4;
  localparam int unsigned PNR_TRACKERS = 16;
  localparam int unsigned PNR_SETS = 16;
  localparam int unsigned PNR_AXI_READS = 16;
  localparam int unsigned PNR_AXI_WRITES = 16;

  localparam int unsigned WAYS = 8;
  localparam int unsigned WAY_W = 3;
  localparam int unsigned SET_W_MAX = 7;

  // Addresses
  localparam int unsigned PA_W = 48;
  localparam int unsigned LINE_W = 42;  // PA[47:6]
  localparam int unsigned LIDX_W = 39;  // PA[47:9], unique within a slice
  localparam int unsigned HASH_W = 3;  // PA[8:6]
  localparam int unsigned BLK_W = 35;  // directory block index, LIDX[38:4]
  localparam int unsigned ENT_IDX_W = 4;  // entry within a block
  localparam int unsigned LINE_BYTES = 64;

  typedef logic [AGENT_W-1:0] agent_t;
  typedef logic [AGENTS_MAX-1:0] agent_vec_t;
  typedef logic [TRK_W-1:0] trk_t;
  typedef logic [TRK_MAX-1:0] trk_vec_t;
  typedef logic [TXN_W-1:0] txn_t;
  typedef logic [LINE_W-1:0] line_addr_t;
  typedef logic [LIDX_W-1:0] lidx_t;
  typedef logic [BLK_W-1:0] blk_t;
  typedef logic [PA_W-1:0] pa_t;

  // Data path
  localparam int unsigned BEAT_W = 256;
  localparam int unsigned BEATS = 2;
  localparam int unsigned STRB_W = BEAT_W / 8;
  typedef logic [BEAT_W-1:0] beat_t;
  typedef logic [STRB_W-1:0] strb_t;

  // Acknowledgement counts to a requester go up to AGENTS_MAX - 1
  localparam int unsigned ACK_W = 6;
  typedef logic [ACK_W-1:0] ack_cnt_t;

  // QoS classes
  localparam int unsigned QOS_CLASSES = 3;
  typedef logic [1:0] qos_t;

  // ---------------------------------------------------------------------
  // Directory entry
  // ---------------------------------------------------------------------
  typedef enum logic [1:0] {
    DIR_I  = 2'd0,
    DIR_S  = 2'd1,
    DIR_P  = 2'd2,
    DIR_PS = 2'd3
  } dir_state_e;

  localparam int unsigned ENTRY_W = 25;
  localparam int unsigned ENTRY_CHK_W = 7;
  localparam int unsigned ENTRY_CW_W = 32;

  // The entry's sharer vector. In a precise build bit i is agent i.
  localparam int unsigned SHARERS_W = 16;
  typedef logic [SHARERS_W-1:0] sharer_vec_t;

  typedef struct packed {
    logic        recover;
    sharer_vec_t sharers;
    agent_t      owner;
    dir_state_e  state;
  } dir_entry_t;

  // Stored code word: check bits sit above the data and are kept inverted,
  // so an all-zero word decodes as uncorrectable.
  typedef struct packed {
    logic [ENTRY_CHK_W-1:0] check_n;
    dir_entry_t             entry;
  } dir_cw_t;

  localparam int unsigned ENTRIES_PER_WORD = 8;
  localparam int unsigned WORDS_PER_BLOCK = 2;
  localparam int unsigned DWORD_W = ENTRIES_PER_WORD * ENTRY_CW_W;  // 256
  localparam int unsigned DBLOCK_W = WORDS_PER_BLOCK * DWORD_W;  // 512
  typedef logic [DWORD_W-1:0] dir_word_t;
  typedef logic [DBLOCK_W-1:0] dir_block_t;

  // Tag of a cached directory block at the full set count
  localparam int unsigned TAG_W = BLK_W - SET_W_MAX;  // 28
  localparam int unsigned TAG_CHK_W = 7;
  localparam int unsigned TAG_CW_W = TAG_W + TAG_CHK_W;  // 35

  // ---------------------------------------------------------------------
  // REQ channel, agent to home
  // ---------------------------------------------------------------------
  typedef enum logic [2:0] {
    REQ_GETS      = 3'd0,
    REQ_GET_INSTR = 3'd1,
    REQ_GETX      = 3'd2,
    REQ_UPGRADE   = 3'd3,
    REQ_PUTX      = 3'd4,
    REQ_EJECT     = 3'd5,
    REQ_ATOMIC    = 3'd6
  } req_op_e;

  typedef enum logic [2:0] {
    AMO_ADD  = 3'd0,
    AMO_SWAP = 3'd1,
    AMO_CAS  = 3'd2,
    AMO_SMIN = 3'd3,
    AMO_SMAX = 3'd4,
    AMO_UMIN = 3'd5,
    AMO_UMAX = 3'd6
  } amo_op_e;

  typedef logic [2:0] dword_idx_t;  // 64-bit word within a line

  typedef struct packed {
    req_op_e    op;
    agent_t     src;
    txn_t       txn;
    line_addr_t addr;
    qos_t       qos;
    logic       granted;  // resent with a CRD_GRANT of its class
    amo_op_e    amo;
    dword_idx_t dword;
  } req_msg_t;

  // ---------------------------------------------------------------------
  // FWD channel, home to agents (one message, a vector of targets)
  // ---------------------------------------------------------------------
  typedef enum logic [2:0] {
    FWD_GETS      = 3'd0,
    FWD_GET_INSTR = 3'd1,
    FWD_GETX      = 3'd2,
    FWD_INV       = 3'd3,
    FWD_RECALL    = 3'd4
  } fwd_op_e;

  typedef struct packed {
    fwd_op_e    op;
    agent_vec_t targets;
    logic       to_home;    // replies and data go to the home, not to an agent
    agent_t     requester;
    txn_t       txn;
    trk_t       trk;
    line_addr_t addr;
  } fwd_msg_t;

  // ---------------------------------------------------------------------
  // RSP channels (home to agent, agent to home and agent to agent)
  // ---------------------------------------------------------------------
  typedef enum logic [3:0] {
    RSP_RETRY         = 4'd0,
    RSP_CRD_GRANT     = 4'd1,
    RSP_DBID          = 4'd2,
    RSP_WB_ACK        = 4'd3,
    RSP_UPG_ACK       = 4'd4,
    RSP_ERROR         = 4'd5,
    RSP_ACCEPTS       = 4'd6,
    RSP_PUTS          = 4'd7,
    RSP_EJECT         = 4'd8,
    RSP_PUTX          = 4'd9,
    RSP_INV_ACK       = 4'd10,
    RSP_RECALL_ACK    = 4'd11,
    RSP_RECALL_DATA   = 4'd12,
    RSP_COMP_ACK      = 4'd13,
    RSP_STASH_KEPT    = 4'd14,
    RSP_STASH_DROPPED = 4'd15
  } rsp_op_e;

  typedef struct packed {
    rsp_op_e  op;
    agent_t   src;
    agent_t   dst;
    txn_t     txn;
    trk_t     trk;
    qos_t     qos;   // CRD_GRANT class
    logic     amo;   // CRD_GRANT reserved for an atomic
    ack_cnt_t acks;  // UPG_ACK expected acknowledgements
  } rsp_msg_t;

  // ---------------------------------------------------------------------
  // DATA channels, one 256-bit beat a message
  // ---------------------------------------------------------------------
  typedef enum logic [2:0] {
    DAT_DATA_S        = 3'd0,
    DAT_DATA_E        = 3'd1,
    DAT_ATOMIC_RESULT = 3'd2,
    DAT_WB_DATA       = 3'd3,  // write-back or owner data to the home
    DAT_OPERAND       = 3'd4,  // atomic operands to the home
    DAT_OWNER_DATA    = 3'd5,  // owner to requester, agent to agent
    DAT_DATA_STASH    = 3'd6   // stashed line to the target agent
  } dat_op_e;

  typedef struct packed {
    dat_op_e    op;
    agent_t     src;
    agent_t     dst;
    txn_t       txn;
    trk_t       trk;
    line_addr_t addr;   // DATA_STASH: the stashed line, zero otherwise
    ack_cnt_t   acks;
    logic       dirty;  // owner data that the requester must hold in M
    logic       beat;
    logic       poison;
    beat_t      data;
  } dat_msg_t;

  // Inbound credits the home grants each source after enable
  localparam int unsigned REQ_CREDITS = 4;
  localparam int unsigned RSP_IN_CREDITS = 4;
  localparam int unsigned DAT_IN_CREDITS = 4;
  localparam int unsigned OUT_CRD_W = 4;  // outbound credit counters

  // ---------------------------------------------------------------------
  // AXI
  // ---------------------------------------------------------------------
  localparam int unsigned AXI_ADDR_W = 48;
  localparam int unsigned AXI_DATA_W = 256;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = 8;  // memory master
  localparam int unsigned IO_ID_W = 4;  // I/O slave
  localparam logic [2:0] AXI_SIZE_32B = 3'd5;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;

  typedef logic [AXI_ADDR_W-1:0] axi_addr_t;

  // Stash hint of an I/O write, AWUSER of the slave. The target is 6 bits
  // so that a 64-agent mode can use the same field.
  localparam int unsigned STASH_TGT_W = 6;
  typedef struct packed {
    logic                   stash;
    logic [STASH_TGT_W-1:0] target;
  } stash_hint_t;
  localparam int unsigned IO_AWUSER_W = $bits(stash_hint_t);

  // ---------------------------------------------------------------------
  // Trackers
  // ---------------------------------------------------------------------
  typedef enum logic [3:0] {
    OP_GETS       = 4'd0,
    OP_GET_INSTR  = 4'd1,
    OP_GETX       = 4'd2,
    OP_UPGRADE    = 4'd3,
    OP_PUTX       = 4'd4,
    OP_EJECT      = 4'd5,
    OP_ATOMIC     = 4'd6,
    OP_IO_READ    = 4'd7,
    OP_IO_WR_FULL = 4'd8,
    OP_IO_WR_PART = 4'd9,
    OP_FLUSH      = 4'd10,
    OP_INVAL      = 4'd11,
    OP_RECOVER    = 4'd12
  } trk_op_e;

  // Tracker pools, for reservations and caps
  typedef enum logic [2:0] {
    POOL_C0  = 3'd0,
    POOL_C1  = 3'd1,
    POOL_C2  = 3'd2,
    POOL_WB  = 3'd3,
    POOL_IO  = 3'd4,
    POOL_RAS = 3'd5
  } pool_e;

  localparam int unsigned IO_TRK_CAP = 16;
  localparam int unsigned RAS_TRK_CAP = 2;
  localparam int unsigned AMO_CAP = 8;
  // Grants that may pass a waiting I/O or RAS request before it goes
  // first, per agent, as many as wait-queue entries can be ahead of a source
  localparam int unsigned INT_PASS_PER_AGENT = 4;

  // Allocation request from pvh_req_in to pvh_tt
  typedef struct packed {
    trk_op_e     op;
    agent_t      src;
    txn_t        txn;
    line_addr_t  addr;
    qos_t        qos;
    amo_op_e     amo;
    dword_idx_t  dword;
    pool_e       pool;
    stash_hint_t hint;   // I/O writes only, zero otherwise
  } trk_req_t;

  // Request held in a source queue of pvh_req_in; the queue names the source
  typedef struct packed {
    req_op_e    op;
    txn_t       txn;
    line_addr_t addr;
    qos_t       qos;
    logic       granted;
    amo_op_e    amo;
    dword_idx_t dword;
  } req_entry_t;

  // Internal request from the I/O port or the RAS engine
  typedef struct packed {
    trk_op_e     op;
    line_addr_t  addr;
    txn_t        tag;
    stash_hint_t hint;  // I/O writes only, zero otherwise
  } int_req_t;

  // ---------------------------------------------------------------------
  // Home pipeline passes
  // ---------------------------------------------------------------------
  typedef enum logic [1:0] {
    PASS_LOOKUP  = 2'd0,  // first or woken lookup, replay after park
    PASS_RESOLVE = 2'd1,  // every expected reply is in, write the final entry
    PASS_RECOVER = 2'd2   // broadcast recovery finished, write I then look up again
  } pass_kind_e;

  typedef struct packed {
    pass_kind_e  kind;
    trk_t        trk;
    trk_op_e     op;
    agent_t      src;
    txn_t        txn;
    line_addr_t  addr;
    amo_op_e     amo;
    dword_idx_t  dword;
    agent_t      owner;       // RESOLVE: the agent that replied as owner
    rsp_op_e     reply;       // RESOLVE: the owner reply
    logic        reply_data;  // RESOLVE: a reply carried data to the slot
    logic        bad_addr;    // line outside this slice or the directory's range
    stash_hint_t hint;        // stash hint of an I/O write
    logic        ahead;       // the slot holds the line read ahead, or waits for it
  } pass_t;

  // Where a parked pass waits
  typedef enum logic [1:0] {
    PARK_FILL = 2'd0,  // the named way's fill to install
    PARK_WAY  = 2'd1,  // any way of the set to become a victim candidate
    PARK_VCRD = 2'd2   // a victim-buffer credit
  } park_e;

  // Memory write condition armed in a data slot
  typedef enum logic [1:0] {
    WR_NONE = 2'd0,
    WR_FULL = 2'd1,  // every byte of the slot is valid
    WR_IO   = 2'd2,  // I/O data loaded, bytes not valid are strobed off
    WR_ALU  = 2'd3   // the atomic has written its result into the slot
  } wr_cond_e;

  // Tracker needs set by a D3 decision. The tracker completes when every
  // need is met and its pass has left D3.
  typedef struct packed {
    logic comp_ack;  // COMP_ACK from the requester
    logic replies;  // replies from every agent in act.reply_from, then RESOLVE
    logic data;  // slot holds a whole line (I/O read, atomic)
    logic mem_wr;  // slot written to the memory master
    logic alu;  // atomic executed
    logic io;  // the I/O port released the slot
    logic operand;  // atomic operand received
    logic stash;  // the target's STASH_KEPT, or STASH_DROPPED and its RESOLVE
  } need_t;

  // D3 decision, one per pass, fanned out to every unit. No receiver may
  // refuse it, so each table is indexed by tracker.
  typedef struct packed {
    logic                 valid;
    trk_t                 trk;
    // Tracker control
    logic                 park;
    park_e                park_on;
    logic [SET_W_MAX-1:0] park_set;
    logic [WAY_W-1:0]     park_way;
    logic                 replay;         // pass killed, ask again at once
    logic                 recover;        // broadcast recovery started, RECOVER pass when acked
    logic                 error;          // bad address or protocol error, entry unchanged
    need_t                need;
    agent_vec_t           reply_from;     // agents whose reply or ack the home waits for
    // FWD out
    logic                 fwd_valid;
    fwd_op_e              fwd_op;
    agent_vec_t           fwd_targets;
    logic                 fwd_to_home;
    // RSP out
    logic                 rsp_valid;
    rsp_op_e              rsp_op;
    ack_cnt_t             rsp_acks;
    // Memory read into the slot. A park on a fill may read the line ahead,
    // and a later decision of that tracker uses it or drops it.
    logic                 mem_rd;
    logic                 ahead_drop;
    // Data to the requester once the slot is full
    logic                 send_valid;
    dat_op_e              send_op;
    ack_cnt_t             send_acks;
    // Memory write from the slot
    wr_cond_e             wr_cond;
    // Stashing write: DATA_STASH goes out as a send job (send_op
    // DAT_DATA_STASH) to stash_target instead of src. stash_read marks mem_rd
    // as the read for the copy alone, whose data fills only the bytes the
    // write left invalid and whose poison drops the stash without poisoning
    // the slot. stash_refused counts a hint the final pass did not take.
    agent_t               stash_target;
    logic                 stash_read;
    logic                 stash_refused;
    // Copy of the request for the receivers
    agent_t               src;
    txn_t                 txn;
    line_addr_t           addr;
    trk_op_e              op;
  } act_t;

  // ---------------------------------------------------------------------
  // Directory memory side
  // ---------------------------------------------------------------------
  typedef logic [SET_W_MAX-1:0] set_t;
  typedef logic [WAY_W-1:0] way_t;

  // Directory-cache data banks, two per way
  localparam int unsigned DATA_BANKS = 2 * WAYS;
  localparam int unsigned DATA_BANK_W = WAY_W + 1;
  typedef logic [DATA_BANK_W-1:0] data_bank_t;

  // Block fetch for a miss, issued by the allocating pass in D3
  typedef struct packed {
    trk_t trk;
    blk_t blk;
    set_t set;
    way_t way;
  } fill_req_t;

  // Fetched block for the fill path, corrected and re-encoded
  typedef struct packed {
    trk_t       trk;
    set_t       set;
    way_t       way;
    logic       dirty;  // a correction was made, write the block back on eviction
    dir_block_t data;
  } fill_t;

  // Dirty victim read out of the cache, to the victim buffer
  typedef struct packed {
    blk_t       blk;
    dir_block_t data;
  } victim_t;

  // Entry write for a block that is no longer cached
  typedef struct packed {
    blk_t                 blk;
    logic [ENT_IDX_W-1:0] index;
    dir_cw_t              cw;
  } post_t;

  // Line write from a data slot to the memory master
  typedef struct packed {
    trk_t                    trk;
    axi_addr_t               addr;
    logic [BEATS*STRB_W-1:0] strb;
    logic [BEATS-1:0]        poison;
    logic [BEATS*BEAT_W-1:0] data;
  } line_wr_t;

  // Read data beat from the memory master
  typedef struct packed {
    logic [5:0] idx;     // tracker, or fill index of the directory side
    logic       beat;
    logic       poison;  // RUSER or an error response
    beat_t      data;
  } rd_beat_t;

  // Atomic execution order from the tracker
  typedef struct packed {
    trk_t       trk;
    amo_op_e    amo;
    dword_idx_t dword;
    agent_t     src;
    txn_t       txn;
  } amo_go_t;

  // ---------------------------------------------------------------------
  // Errors
  // ---------------------------------------------------------------------
  typedef enum logic [2:0] {
    ERR_CORRECTED = 3'd0,
    ERR_UNCORR    = 3'd1,
    ERR_FATAL     = 3'd2,
    ERR_POISON    = 3'd3,
    ERR_MEMORY    = 3'd4,
    ERR_PROTOCOL  = 3'd5,
    ERR_TIMEOUT   = 3'd6
  } err_type_e;

  localparam int unsigned ERR_TYPES = 7;

  // Error event sources, one port each into pvh_ras
  localparam int unsigned ERR_SRC_REQ_IN = 0;
  localparam int unsigned ERR_SRC_TT = 1;
  localparam int unsigned ERR_SRC_DCACHE = 2;
  localparam int unsigned ERR_SRC_PROTO = 3;
  localparam int unsigned ERR_SRC_DMEM = 4;
  localparam int unsigned ERR_SRC_AXIM = 5;
  localparam int unsigned ERR_SRC_DATA = 6;
  localparam int unsigned ERR_SRC_ATOMIC = 7;
  localparam int unsigned ERR_SRC_IOCOH = 8;
  localparam int unsigned ERR_SRCS = 9;

  typedef struct packed {
    logic        valid;
    err_type_e   kind;
    line_addr_t  addr;
    logic [15:0] info;   // syndrome, or opcode and phase
  } err_evt_t;

  // Events a unit detects in one cycle, by type. Every event is counted
  // here even when the unit's o_err detail is dropped or delayed. One
  // directory-cache pass can find 16 corrected tags, both copies of 8 ways.
  localparam int unsigned ERR_CNT_W = 5;
  typedef logic [ERR_TYPES-1:0][ERR_CNT_W-1:0] err_cnt_t;

  // ---------------------------------------------------------------------
  // APB register map (byte offsets)
  // ---------------------------------------------------------------------
  localparam int unsigned APB_ADDR_W = 12;
  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_DIR_BASE_LO = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_DIR_BASE_HI = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_DIR_BLOCKS = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_RESERVE = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_AGE_LIMIT = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] REG_TIMEOUT = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_SLICE = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_HASH0_LO = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_HASH0_HI = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] REG_HASH1_LO = 12'h030;
  localparam logic [APB_ADDR_W-1:0] REG_HASH1_HI = 12'h034;
  localparam logic [APB_ADDR_W-1:0] REG_HASH2_LO = 12'h038;
  localparam logic [APB_ADDR_W-1:0] REG_HASH2_HI = 12'h03C;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_STATUS = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_IRQ_EN = 12'h044;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_FIRST = 12'h048;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_ADDR_LO = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_ADDR_HI = 12'h050;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_INFO = 12'h054;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_LOST = 12'h058;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_COUNT0 = 12'h060;  // one word a type
  localparam logic [APB_ADDR_W-1:0] REG_MAINT_CMD = 12'h080;
  localparam logic [APB_ADDR_W-1:0] REG_MAINT_ADDR_LO = 12'h084;
  localparam logic [APB_ADDR_W-1:0] REG_MAINT_ADDR_HI = 12'h088;
  localparam logic [APB_ADDR_W-1:0] REG_MAINT_END_LO = 12'h08C;
  localparam logic [APB_ADDR_W-1:0] REG_MAINT_END_HI = 12'h090;
  localparam logic [APB_ADDR_W-1:0] REG_SCRUB_RATE = 12'h094;
  localparam logic [APB_ADDR_W-1:0] REG_STASH_CTRL = 12'h0A0;
  localparam logic [APB_ADDR_W-1:0] REG_STASH_MASK = 12'h0A4;  // agents 0 to 31
  localparam logic [APB_ADDR_W-1:0] REG_STASH_MASK_HI = 12'h0A8;  // agents 32 to 63
  localparam logic [APB_ADDR_W-1:0] REG_STASH_KEPT = 12'h0B0;
  localparam logic [APB_ADDR_W-1:0] REG_STASH_DROPPED = 12'h0B4;

  localparam logic [31:0] HN_ID = 32'h5048_0100;

  // Write to one register in the APB access phase
  function automatic logic wr_at(logic [APB_ADDR_W-1:0] addr, logic [APB_ADDR_W-1:0] reg_addr,
                                 logic wr);
    return wr && (addr == reg_addr);
  endfunction

  // CTRL bits
  localparam int unsigned CTRL_ENABLE = 0;
  localparam int unsigned CTRL_SWEEP = 1;
  localparam int unsigned CTRL_SCRUB = 2;

  // Register values the units need
  typedef struct packed {
    logic              enable;
    logic              scrub_en;
    axi_addr_t         dir_base;
    logic [31:0]       dir_blocks;
    logic [3:0]        resv_wb;
    logic [3:0]        resv_c1;
    logic [3:0]        resv_c2;
    logic [15:0]       age_limit;
    logic [15:0]       timeout;     // prescaled cycles, 0 disables
    logic [HASH_W-1:0] slice;
    logic [LIDX_W-1:0] hash0;
    logic [LIDX_W-1:0] hash1;
    logic [LIDX_W-1:0] hash2;
    logic [15:0]       scrub_rate;
    logic              stash_en;
    agent_vec_t        stash_mask;
  } cfg_t;

  // ---------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------
  function automatic lidx_t line_index(line_addr_t addr);
    return addr[LINE_W-1:HASH_W];
  endfunction

  function automatic blk_t block_index(line_addr_t addr);
    return addr[LINE_W-1:HASH_W+ENT_IDX_W];
  endfunction

  function automatic logic [ENT_IDX_W-1:0] entry_index(line_addr_t addr);
    return addr[HASH_W+ENT_IDX_W-1:HASH_W];
  endfunction

  // PA[8:6] of a line of this slice, rebuilt from its index for
  // operations that the home starts itself
  function automatic logic [HASH_W-1:0] slice_bits(cfg_t cfg, lidx_t idx);
    return cfg.slice ^ {^(idx & cfg.hash2), ^(idx & cfg.hash1), ^(idx & cfg.hash0)};
  endfunction

  function automatic line_addr_t rebuild_line(cfg_t cfg, lidx_t idx);
    return {idx, slice_bits(cfg, idx)};
  endfunction

  // Memory byte address of a line, slice-local
  function automatic axi_addr_t line_byte_addr(line_addr_t addr);
    return axi_addr_t'({line_index(addr), 6'd0});
  endfunction

  // Memory byte address of a directory block
  function automatic axi_addr_t dir_block_addr(cfg_t cfg, blk_t blk);
    return cfg.dir_base + axi_addr_t'({blk, 6'd0});
  endfunction

  // Way w of set s sits in bank {w ^ key(s), s[0]}, so the ways of one set
  // are in eight banks and one way's neighbouring sets are in different
  // ones. Set bits above the build's sets are zero.
  function automatic way_t bank_key(set_t set);
    return set[3:1] ^ set[6:4];
  endfunction

  function automatic data_bank_t data_bank(set_t set, way_t way);
    return {way ^ bank_key(set), set[0]};
  endfunction

  // Count of one event, for units that detect at most one a cycle
  function automatic err_cnt_t err_count_one(logic valid, err_type_e kind);
    err_cnt_t count;
    count = '0;
    count[kind] = ERR_CNT_W'(valid);
    return count;
  endfunction

  // Lowest set bit of a request vector up to PICK_W wide. A prefix OR of log
  // depth replaces the carry chain of vec & -vec on the wide tables.
  localparam int unsigned PICK_W = 128;
  localparam int unsigned PICK_IDX_W = $clog2(PICK_W);
  typedef logic [PICK_W-1:0] pick_vec_t;

  // Bit i: any bit at or below i
  function automatic pick_vec_t prefix_or(pick_vec_t vec);
    pick_vec_t acc;
    acc = vec;
    for (int unsigned span = 1; span < PICK_W; span = span * 2) begin
      acc = acc | (acc << span);
    end
    return acc;
  endfunction

  function automatic pick_vec_t lowest_onehot(pick_vec_t vec);
    return vec & ~(prefix_or(vec) << 1);
  endfunction

  // Round robin: the lowest request above the last pick, else the lowest
  function automatic pick_vec_t round_robin_onehot(pick_vec_t request, pick_vec_t above);
    return ((request & above) != '0) ? lowest_onehot(request & above) : lowest_onehot(request);
  endfunction

  // Each index bit is a reduction OR over the positions that have it set,
  // which synthesis builds as a balanced tree rather than a chain
  function automatic logic [PICK_IDX_W-1:0] onehot_index(pick_vec_t onehot);
    logic      [PICK_IDX_W-1:0] index;
    pick_vec_t                  positions;
    for (int unsigned index_bit = 0; index_bit < PICK_IDX_W; index_bit++) begin
      for (int unsigned i = 0; i < PICK_W; i++) begin
        positions[i] = ((i >> index_bit) & 1) != 0;
      end
      index[index_bit] = |(onehot & positions);
    end
    return index;
  endfunction

  function automatic logic [PICK_IDX_W-1:0] lowest_index(pick_vec_t vec);
    return onehot_index(lowest_onehot(vec));
  endfunction

  // Agents of a build of the given size
  function automatic agent_vec_t agent_mask(int unsigned agents);
    agent_vec_t mask;
    for (int unsigned i = 0; i < AGENTS_MAX; i++) begin
      mask[i] = (i < agents);
    end
    return mask;
  endfunction

  // Entry sharers and agent sets of a precise build, bit i for agent i
  function automatic agent_vec_t sharer_agents(sharer_vec_t sharers);
    return agent_vec_t'(sharers);
  endfunction

  function automatic sharer_vec_t agent_sharers(agent_vec_t agents);
    return agents[SHARERS_W-1:0];
  endfunction

  // Coarse sharer vector of a build above PRECISE_AGENTS_MAX agents: sharer
  // bit g stands for the AGENT_GROUP agents from AGENT_GROUP * g up. The
  // mode is fixed by the build.
  localparam int unsigned AGENT_GROUP = 4;
  localparam int unsigned AGENT_GROUP_W = 2;
  localparam int unsigned MARKED_CNT_W = $clog2(SHARERS_W + 1);

  function automatic logic coarse_build(int unsigned agents);
    return agents > PRECISE_AGENTS_MAX;
  endfunction

  // Every agent of every marked group. Each group bit drives its agents'
  // bits, so the expansion is wiring alone.
  function automatic agent_vec_t group_agents(sharer_vec_t groups);
    agent_vec_t agents;
    for (int unsigned i = 0; i < AGENTS_MAX; i++) begin
      agents[i] = groups[i>>AGENT_GROUP_W];
    end
    return agents;
  endfunction

  function automatic sharer_vec_t agent_group(agent_t agent);
    return sharer_vec_t'(1) << agent[AGENT_W-1:AGENT_GROUP_W];
  endfunction

  // Sharer bits that a build can set: one an agent, or one a group
  function automatic sharer_vec_t build_sharers(int unsigned agents);
    sharer_vec_t sharers;
    for (int unsigned index = 0; index < SHARERS_W; index++) begin
      sharers[index] = coarse_build(agents) ?
          ((index << AGENT_GROUP_W) < agents) : (index < agents);
    end
    return sharers;
  endfunction

  // Agents of the marked groups but the requester, counted from the 16 group
  // bits instead of the 64 agent bits. Every marked group must lie wholly
  // inside the build, so at most AGENTS_MAX - 1.
  function automatic ack_cnt_t group_ack_count(sharer_vec_t groups, agent_t req);
    logic [MARKED_CNT_W-1:0] marked;
    logic [MARKED_CNT_W+AGENT_GROUP_W-1:0] agents;
    marked = '0;
    for (int unsigned index = 0; index < SHARERS_W; index++) begin
      marked = marked + MARKED_CNT_W'(groups[index]);
    end
    agents = {marked, AGENT_GROUP_W'(0)} -
        (MARKED_CNT_W + AGENT_GROUP_W)'((groups & agent_group(req)) != '0);
    return ack_cnt_t'(agents);
  endfunction

  // Acknowledgements owed for a set that leaves out the requester, so at
  // most AGENTS_MAX - 1
  function automatic ack_cnt_t ack_count(agent_vec_t vec);
    ack_cnt_t count;
    count = '0;
    for (int unsigned i = 0; i < AGENTS_MAX; i++) begin
      count = count + ACK_W'(vec[i]);
    end
    return count;
  endfunction

endpackage
