// Shared parameters, types and messages of the Tannat-HTM L1 data cache.
package tn_pkg;

  // ADDRESS GEOMETRY
  localparam int unsigned PaW = 48;
  localparam int unsigned OffW = 6;
  localparam int unsigned NumSets = 128;
  localparam int unsigned SetW = 7;
  localparam int unsigned NumWays = 8;
  localparam int unsigned WayW = 3;
  localparam int unsigned TagW = PaW - OffW - SetW;  // 35
  localparam int unsigned LineW = PaW - OffW;  // 42
  localparam int unsigned PlruW = NumWays - 1;

  // DATA ARRAY
  localparam int unsigned WordW = 64;
  localparam int unsigned EccW = 8;
  localparam int unsigned CodeW = WordW + EccW;  // 72
  localparam int unsigned RowWords = 4;
  localparam int unsigned RowW = RowWords * CodeW;  // 288 stored bits
  localparam int unsigned BeatW = RowWords * WordW;  // 256 data bits
  localparam int unsigned BeatBytes = BeatW / 8;  // 32
  localparam int unsigned LineBits = 2 * BeatW;  // 512
  localparam int unsigned NumBanks = 16;
  localparam int unsigned BankW = 4;
  localparam int unsigned BankRows = 128;
  localparam int unsigned RowAddrW = 7;  // {set[6:4], way, offset[5]}
  localparam int unsigned WordSelW = 2;

  // TAG ARRAY
  localparam int unsigned TagEntryW = TagW + 1;  // tag and even parity
  localparam int unsigned TagRowW = NumWays * TagEntryW;  // 288
  localparam int unsigned NumTagCopies = 4;

  // CORE SIDE
  localparam int unsigned NumThreads = 2;
  localparam int unsigned ThreadW = 1;
  localparam int unsigned NumLdPorts = 2;
  localparam int unsigned LqDepth = 64;
  localparam int unsigned LqIdW = 6;
  localparam int unsigned PcW = 48;
  localparam int unsigned SmbDepth = 16;
  localparam int unsigned SmbIdW = 4;
  localparam int unsigned NumRetire = 2;
  localparam int unsigned MaxNest = 15;
  localparam int unsigned DepthW = 4;
  localparam int unsigned CauseW = 8;

  // MISSES AND WRITEBACKS
  localparam int unsigned NumMshr = 24;
  localparam int unsigned NumDemandMshr = 16;
  localparam int unsigned NumPfMshr = 8;
  localparam int unsigned MshrIdW = 5;
  localparam int unsigned MergeMax = 8;  // loads waiting on one MSHR
  localparam int unsigned FbDepth = 8;
  localparam int unsigned FbIdW = 3;
  localparam int unsigned WbDepth = 8;
  localparam int unsigned WbIdW = 3;
  localparam int unsigned NtcDepth = 8;
  localparam int unsigned NtcIdW = 3;
  localparam int unsigned WbIdBase = 24;  // fabric ids 24 to 31 name writeback entries

  // FABRIC
  localparam int unsigned FabIdW = 5;
  localparam int unsigned SnpIdW = 6;
  localparam int unsigned SnpQDepth = 4;  // SNP credits granted by the L1
  localparam int unsigned RspQDepth = 4;  // RSP credits granted by the L1
  localparam int unsigned RdatCredits = FbDepth;  // one RDAT credit per whole response
  localparam int unsigned CreditW = 5;

  // SIGNATURE
  localparam int unsigned SigBits = 2048;
  localparam int unsigned SigBanks = 4;
  localparam int unsigned SigIdxW = 9;

  // PREFETCHER
  localparam int unsigned PfEntries = 64;
  localparam int unsigned PfQDepth = 8;
  localparam int unsigned PageLineW = 6;  // 4 KiB page = 64 lines
  localparam int unsigned PfStrideW = PageLineW + 1;  // signed stride in lines, within a page
  localparam int unsigned PfDistW = 5;  // stride multiples kept proposed, up to 31

  // APB AND COUNTERS
  localparam int unsigned ApbAddrW = 12;
  localparam int unsigned ApbDataW = 32;
  localparam int unsigned CntW = 32;
  localparam int unsigned HistW = 5;  // aborts over the last 16 transactions

  // ===========================================================================
  // LINE STATE
  // ===========================================================================
  typedef enum logic [1:0] {
    MESI_I = 2'd0,
    MESI_S = 2'd1,
    MESI_E = 2'd2,
    MESI_M = 2'd3
  } mesi_e;

  typedef logic [ThreadW-1:0] thread_t;
  typedef logic [NumThreads-1:0] thread_mask_t;

  typedef struct packed {
    mesi_e        mesi;
    thread_mask_t r;      // retired transactional read, per thread
    logic         w;      // transactional write
    thread_t      owner;  // thread whose write set holds the line
    logic         p;      // prefetched, not yet demanded
    logic         poison;
  } line_state_t;

  typedef logic [LineW-1:0] line_addr_t;
  typedef logic [SetW-1:0] set_t;
  typedef logic [WayW-1:0] way_t;
  typedef logic [TagW-1:0] tag_t;

  typedef struct packed {
    logic valid;
    set_t set;
    way_t way;
  } line_ref_t;

  // A line and the thread that an event on it belongs to
  typedef struct packed {
    logic    valid;
    set_t    set;
    way_t    way;
    thread_t thread;
  } line_thr_t;

  // A line lost to the loads of some threads: all of them for a snoop or an eviction, the
  // other thread for a sibling drain
  typedef struct packed {
    logic         valid;
    set_t         set;
    way_t         way;
    thread_mask_t threads;
  } loss_t;

  // Each helper takes one field of its argument, so the other bits are unused by design
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic set_t line_set(line_addr_t line);
    return line[SetW-1:0];
  endfunction

  function automatic tag_t line_tag(line_addr_t line);
    return line[LineW-1:SetW];
  endfunction

  function automatic logic [BankW-1:0] set_bank(set_t set);
    return set[BankW-1:0];
  endfunction

  function automatic logic [RowAddrW-1:0] row_addr(set_t set, way_t way, logic half);
    return {set[SetW-1:BankW], way, half};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // One-hot to index, for MSHR and fill buffer slot vectors
  function automatic logic [MshrIdW-1:0] mshr_index(logic [NumMshr-1:0] onehot);
    logic [MshrIdW-1:0] index;
    index = '0;
    for (int m = 0; m < NumMshr; m++) begin
      if (onehot[m]) begin
        index = MshrIdW'(m);
      end
    end
    return index;
  endfunction

  // An index past the last MSHR selects none
  function automatic logic [NumMshr-1:0] mshr_onehot(logic [MshrIdW-1:0] index);
    logic [NumMshr-1:0] onehot;
    for (int m = 0; m < NumMshr; m++) begin
      onehot[m] = (index == MshrIdW'(m));
    end
    return onehot;
  endfunction

  function automatic logic [FbIdW-1:0] slot_index(logic [FbDepth-1:0] onehot);
    logic [FbIdW-1:0] index;
    index = '0;
    for (int s = 0; s < FbDepth; s++) begin
      if (onehot[s]) begin
        index = FbIdW'(s);
      end
    end
    return index;
  endfunction

  // ===========================================================================
  // ABORT CAUSES AND TRANSACTIONS
  // ===========================================================================
  typedef enum logic [CauseW-1:0] {
    CAUSE_NONE        = 8'h00,
    CAUSE_CONFLICT    = 8'h01,
    CAUSE_CAPACITY    = 8'h02,
    CAUSE_SIGNATURE   = 8'h03,
    CAUSE_UNCACHEABLE = 8'h04,
    CAUSE_NEST        = 8'h05,
    CAUSE_ILLEGAL     = 8'h06,
    CAUSE_UNCORR      = 8'h07,
    CAUSE_POISON      = 8'h08,
    CAUSE_EXPLICIT    = 8'h09
  } cause_e;

  typedef enum logic [2:0] {
    TCMD_BEGIN   = 3'd0,
    TCMD_END     = 3'd1,
    TCMD_ABORT   = 3'd2,
    TCMD_SUSPEND = 3'd3,
    TCMD_RESUME  = 3'd4
  } txn_cmd_e;

  typedef enum logic [2:0] {
    TRSP_BEGIN      = 3'd0,
    TRSP_NESTED_END = 3'd1,
    TRSP_COMMIT     = 3'd2,
    TRSP_ABORT      = 3'd3,
    TRSP_ILLEGAL    = 3'd4,
    TRSP_SUSPEND    = 3'd5,
    TRSP_RESUME     = 3'd6
  } txn_rsp_e;

  // Mode command answered by a response, so an abort can also answer one
  typedef enum logic [1:0] {
    TMODE_NONE      = 2'd0,
    TMODE_SUSPENDED = 2'd1,
    TMODE_RESUMED   = 2'd2
  } txn_mode_e;

  typedef struct packed {txn_cmd_e cmd;} txn_cmd_t;

  typedef struct packed {
    txn_rsp_e          kind;
    cause_e            cause;  // abort and illegal responses
    logic [DepthW-1:0] depth;  // depth after the command
    txn_mode_e         mode;   // TSUSPEND or TRESUME taken in this cycle
  } txn_rsp_t;

  // Effective transaction view, with a pending commit or abort pulse applied
  typedef struct packed {
    logic              active;    // inside a transaction, not aborting
    logic              aborting;  // abort signalled, acknowledgement not yet seen
    logic              commit_q;  // registered commit pulse
    logic              abort_q;   // registered abort pulse
    logic              suspended; // core in a suspended region
    logic              epoch;     // toggles at each outermost TBEGIN
    logic [DepthW-1:0] depth;
    logic              outer_begin;  // outermost TBEGIN taken and answered BEGIN this cycle
  } txn_state_t;

  // Tracking state of the read-set extension, per thread
  typedef enum logic [1:0] {
    RS_IDLE       = 2'd0,
    RS_TRACK      = 2'd1,
    RS_CLEAR_WAIT = 2'd2,
    RS_CLEAR_SENT = 2'd3
  } rs_state_e;

  // Abort requests raised by other units, one per target thread. Each is raised in the cycle
  // that reads its line state, so none carries an epoch.
  typedef struct packed {
    logic   valid;
    cause_e cause;
    logic   susp;     // raised by a suspended access
    logic   sibling;  // raised by an access of the other thread
    logic   mark;     // raised through a mark of the read-set extension
  } abort_req_t;

  // Illegal-sequence and abort events raised by the load-store unit
  typedef struct packed {
    logic noticed_retire;  // retire of a noticed transactional load
    logic no_txn_access;  // transactional access with no transaction
    logic uncacheable;  // transactional uncached access
    logic uncorr;  // uncorrectable word read in a line of this thread's sets, or by its txn load
    logic poison;  // transactional load read a poisoned line
    logic susp_conflict;  // nonspec suspended load met the transaction's data
    logic susp_txn;  // access with both txn and susp
    logic sib_conflict;  // nonspec load of the other thread met this thread's W line
    logic sib_epoch;  // this thread's epoch read with the line of any load request above
    logic [NumLdPorts-1:0] own_pipes;  // pipes whose load raised uncorr, poison or susp_conflict
    logic [NumLdPorts-1:0] sib_pipes;  // pipes whose load raised sib_conflict
  } lsu_txn_ev_t;

  // ===========================================================================
  // CORE PORTS
  // ===========================================================================
  typedef enum logic [1:0] {
    SIZE_1 = 2'd0,
    SIZE_2 = 2'd1,
    SIZE_4 = 2'd2,
    SIZE_8 = 2'd3
  } size_e;

  typedef struct packed {
    logic [LqIdW-1:0] lq_id;
    logic [PaW-1:0]   addr;
    size_e            size;
    logic             txn;
    logic             susp;      // suspended region of a transaction
    logic             nonspec;   // oldest unretired instruction of its thread
    logic             uncached;
    logic [PcW-1:0]   pc;
    thread_t          thread;
  } ld_req_t;

  typedef enum logic [1:0] {
    LD_HIT    = 2'd0,
    LD_MISS   = 2'd1,
    LD_REPLAY = 2'd2,
    LD_ERROR  = 2'd3
  } ld_kind_e;

  typedef enum logic [3:0] {
    RPL_NONE       = 4'd0,
    RPL_BANK       = 4'd1,  // read port taken by the S or M pipe, or the other load port
    RPL_INSTALL    = 4'd2,  // set between eviction and install
    RPL_SMB        = 4'd3,  // partial overlap with a store merge buffer entry
    RPL_WB         = 4'd4,  // line in the writeback buffer or awaiting a notice acknowledgement
    RPL_MSHR_FULL  = 4'd5,  // no free MSHR of the right class
    RPL_MERGE_FULL = 4'd6,  // no room to merge
    RPL_TAG        = 4'd7,  // tag parity error, repair queued
    RPL_TXN        = 4'd8   // suspended load met the transaction's own data
  } replay_e;

  typedef enum logic [2:0] {
    LDERR_NONE        = 3'd0,
    LDERR_MISALIGNED  = 3'd1,
    LDERR_UNCORR      = 3'd2,
    LDERR_POISON      = 3'd3,
    LDERR_UNCACHEABLE = 3'd4   // uncached load inside a transaction
  } ld_err_e;

  typedef struct packed {
    logic [LqIdW-1:0] lq_id;
    ld_kind_e         kind;
    replay_e          replay;
    ld_err_e          err;
    logic [WordW-1:0] data;    // aligned to bit 0
  } ld_rsp_t;

  typedef struct packed {
    logic [LqIdW-1:0] lq_id;
    logic [WordW-1:0] data;
  } ld_cor_t;

  typedef struct packed {
    logic [PaW-1:0]   addr;      // 8-byte aligned
    logic [WordW-1:0] data;
    logic [7:0]       be;
    logic             txn;
    logic             susp;      // suspended region of a transaction
    logic             uncached;
    thread_t          thread;
  } st_req_t;

  // ===========================================================================
  // FABRIC MESSAGES
  // ===========================================================================
  typedef enum logic [2:0] {
    REQ_READ_SHARED    = 3'd0,
    REQ_READ_UNIQUE    = 3'd1,
    REQ_UPGRADE        = 3'd2,
    REQ_READ_UNCACHED  = 3'd3,
    REQ_WRITE_UNCACHED = 3'd4,
    REQ_WRITE_BACK     = 3'd5,
    REQ_WRITE_CLEAN    = 3'd6,
    REQ_READ_SET_CLEAR = 3'd7
  } req_op_e;

  typedef struct packed {
    req_op_e           op;
    logic [FabIdW-1:0] id;
    logic [PaW-1:0]    addr;         // line aligned, or the 8-byte word of an uncached access
    logic [7:0]        be;           // uncached accesses only
    logic              keep_sharer;  // WriteBack of a read-set victim
    thread_mask_t      marks;        // WriteBack marks, or the threads of a ReadSetClear
  } fab_req_t;

  typedef struct packed {
    logic              snoop;   // snoop data; id holds the snoop id
    logic [SnpIdW-1:0] id;
    logic              beat;
    logic              poison;
    logic [BeatW-1:0]  data;
  } fab_wdat_t;

  typedef enum logic [0:0] {
    SRSP_SNOOP    = 1'b0,
    SRSP_FILL_ACK = 1'b1
  } srsp_op_e;

  typedef struct packed {
    srsp_op_e op;
    logic [SnpIdW-1:0] snp_id;
    logic shared;  // snoop: this L1 keeps the line
    logic data;  // snoop: two WDAT beats follow
    line_addr_t line;  // fill acknowledgement: the line filled
    logic installed;  // fill acknowledgement: 0 for a declined prefetch or a lost upgrade
    logic keep_sharer;  // fill acknowledgement: keep this L1 listed
    logic victim_valid;  // victim notice: a clean victim that is not R, or a marked one
    line_addr_t victim;
    logic [NtcIdW-1:0] notice_id;
    thread_mask_t victim_marks;  // marks of the victim notice
  } fab_srsp_t;

  typedef enum logic [0:0] {
    SNP_SHARED  = 1'b0,
    SNP_INVALID = 1'b1
  } snp_op_e;

  typedef struct packed {
    snp_op_e           op;
    logic              evict;  // L2 eviction rather than a peer
    logic [SnpIdW-1:0] id;
    line_addr_t        line;
    thread_mask_t      marks;  // this L1's marks of the line at the L2
  } fab_snp_t;

  typedef enum logic [1:0] {
    RSP_GRANT      = 2'd0,  // dataless Upgrade grant
    RSP_WRITE_ACK  = 2'd1,
    RSP_NOTICE_ACK = 2'd2,  // id holds the notice id
    RSP_CLEAR_ACK  = 2'd3   // ReadSetClear done
  } rsp_op_e;

  typedef struct packed {
    rsp_op_e           op;
    logic [FabIdW-1:0] id;
  } fab_rsp_t;

  typedef struct packed {
    logic [FabIdW-1:0] id;
    logic              beat;
    mesi_e             state;
    logic              poison;
    logic [BeatW-1:0]  data;
    thread_mask_t      marks;  // this L1's marks of the line, equal on both beats
  } fab_rdat_t;

  // ===========================================================================
  // LOAD PIPE TO TAG, DATA AND MISS HANDLING
  // ===========================================================================
  typedef struct packed {
    logic valid;
    set_t set;
    tag_t tag;
  } tag_lookup_req_t;

  typedef struct packed {
    logic        hit;
    way_t        way;
    line_state_t state;        // effective state of the hit way
    logic        parity_err;   // a parity error on this copy, repair queued
    logic        set_blocked;  // set between eviction and install
  } tag_lookup_rsp_t;

  typedef struct packed {
    logic                valid;
    logic [BankW-1:0]    bank;
    logic [RowAddrW-1:0] row;
    logic [WordSelW-1:0] word;
  } lp_rd_req_t;

  typedef struct packed {
    logic [WordW-1:0] data;  // raw word, not yet corrected
    logic             ce;    // single-bit error
    logic             ue;    // double-bit error
  } lp_rd_rsp_t;

  typedef struct packed {
    logic             valid;
    line_addr_t       line;
    logic [LqIdW-1:0] lq_id;
    logic             txn;
    logic             uncached;
    logic [PaW-1:0]   addr;      // uncached loads
    size_e            size;
    thread_t          thread;
    logic             nonspec;
  } miss_req_t;

  typedef enum logic [2:0] {
    MISS_ALLOC      = 3'd0,
    MISS_MERGE      = 3'd1,
    MISS_FULL       = 3'd2,
    MISS_MERGE_FULL = 3'd3,
    MISS_WB_WAIT    = 3'd4,
    MISS_FILLING    = 3'd5   // line in the fill buffer: wait on its slot
  } miss_result_e;

  typedef struct packed {
    miss_result_e       result;
    logic [MshrIdW-1:0] mshr;
    logic [FbIdW-1:0]   slot;    // MISS_FILLING
  } miss_rsp_t;

  // MSHR freed at its last beat, its waiters move to the fill buffer slot
  typedef struct packed {
    logic               valid;
    logic [MshrIdW-1:0] mshr;
    logic [FbIdW-1:0]   slot;
  } mshr_done_t;

  typedef struct packed {
    logic             valid;
    logic [FbIdW-1:0] slot;
  } slot_ev_t;

  // Dataless Upgrade grant installed as M
  typedef struct packed {
    logic               valid;
    logic [MshrIdW-1:0] mshr;
  } own_done_t;

  typedef struct packed {
    logic                valid;
    logic [FbIdW-1:0]    slot;
    logic [WordSelW-1:0] word;
    logic                half;
  } fb_rd_req_t;

  typedef struct packed {
    logic [WordW-1:0] data;
    logic             poison;
  } fb_rd_rsp_t;

  // ===========================================================================
  // S AND M PIPE REQUESTS
  // ===========================================================================
  typedef struct packed {
    logic                 valid;
    logic [SnpQDepth-1:0] slot;   // one-hot snoop tracker entry
    snp_op_e              op;
    logic                 evict;
    line_addr_t           line;
    thread_mask_t         marks;        // marks of the snoop
    thread_mask_t         entry_marks;  // marks of live notice and WriteBack entries of the line
  } s_snp_req_t;

  typedef struct packed {
    logic                 valid;
    logic [SmbIdW-1:0]    smb;
    line_addr_t           line;
    logic                 half;
    logic [BeatW-1:0]     data;
    logic [BeatBytes-1:0] mask;
    logic                 txn;
    logic                 susp;        // suspended store: aborts on a W line
    logic                 txn_behind;  // a younger live entry is transactional
    logic                 epoch;
    thread_t              thread;
  } s_drain_req_t;

  typedef enum logic [2:0] {
    DRAIN_DONE      = 3'd0,
    DRAIN_NOT_OWNED = 3'd1,  // line absent or not E or M: ask for ownership again
    DRAIN_RETRY     = 3'd2,  // resource busy, try again
    DRAIN_DROPPED   = 3'd3,  // transactional drain cancelled by an abort
    DRAIN_CANCELLED = 3'd4   // behind a failed drain of its epoch
  } drain_result_e;

  typedef struct packed {
    logic              valid;
    logic [SmbIdW-1:0] smb;
    logic              epoch;
    drain_result_e     result;
  } s_drain_done_t;

  // Set by a drain that failed in S1, until a drain of the other epoch reaches S1
  typedef struct packed {
    logic valid;
    logic epoch;
  } drain_halt_t;

  typedef struct packed {
    logic       valid;
    line_addr_t line;
    way_t       way;
    logic       half;
  } scrub_req_t;

  typedef enum logic [0:0] {
    PROBE_OWN = 1'b0,
    PROBE_PF  = 1'b1
  } probe_e;

  typedef struct packed {
    logic              valid;
    line_addr_t        line;
    logic [SmbIdW-1:0] smb;
    logic              txn;
    thread_t           thread;
  } probe_req_t;

  // M1 result of a probe
  typedef struct packed {
    logic              valid;
    probe_e            kind;
    line_addr_t        line;
    logic [SmbIdW-1:0] smb;
    logic              txn;
    logic              present;
    mesi_e             mesi;
    thread_t           thread;   // of the probe: the store's or the training load's
  } probe_rsp_t;

  typedef enum logic [1:0] {
    OWN_HELD  = 2'd0,  // line already E or M
    OWN_MSHR  = 2'd1,  // ownership miss allocated or merged
    OWN_RETRY = 2'd2   // no MSHR: probe again
  } own_result_e;

  typedef struct packed {
    logic               valid;
    logic [SmbIdW-1:0]  smb;
    own_result_e        result;
    logic [MshrIdW-1:0] mshr;
  } own_rsp_t;

  typedef enum logic {
    INST_FILL    = 1'b0,  // data from a fill buffer slot
    INST_UPGRADE = 1'b1   // dataless grant: S to M
  } inst_kind_e;

  typedef struct packed {
    logic               valid;
    inst_kind_e         kind;
    logic [FbIdW-1:0]   slot;
    logic [MshrIdW-1:0] mshr;      // INST_UPGRADE
    line_addr_t         line;
    mesi_e              state;     // granted state
    logic               poison;
    logic               prefetch;  // install with P set, never into an R or W way
    thread_t            thread;    // thread of the request that allocated the MSHR
    logic               sib_evict; // may take the other thread's W way
    thread_mask_t       marks;     // marks of the answer
    thread_mask_t       rs_bit;    // threads in TRACK at the MSHR's allocation
  } inst_req_t;

  // Install point, or the end of a fill that could not install
  typedef struct packed {
    logic               valid;
    inst_kind_e         kind;
    logic [FbIdW-1:0]   slot;
    logic [MshrIdW-1:0] mshr;
    line_addr_t         line;
    logic               installed;
    logic               keep_sharer;  // declined prefetch whose line hits the signature
    logic               sib_declined; // demand fill declined: only the other thread's W ways
    way_t               way;
  } inst_done_t;

  // M2 eviction
  typedef struct packed {
    logic                valid;
    line_addr_t          line;
    set_t                set;
    way_t                way;
    line_state_t         state;
    logic [FbIdW-1:0]    slot;   // fill that caused it
    logic [LineBits-1:0] data;   // dirty victims
    thread_mask_t        marks;  // marked R victim
  } evict_t;

  // Clean-before-first-speculative-write copy
  typedef struct packed {
    logic                valid;
    line_addr_t          line;
    logic                poison;
    logic [LineBits-1:0] data;
  } clean_t;

  // S pipe snoop outcome, after the conflict check and the state write
  typedef struct packed {
    logic                 valid;
    logic [SnpQDepth-1:0] slot;
    logic                 present;     // line present after the abort view
    line_state_t          state;       // effective state before the snoop
    logic                 data_valid;  // dirty data read from the cache
    logic                 poison;
    logic [LineBits-1:0]  data;
  } s_snp_done_t;

  // Snoop seen by the conflict check in S1
  typedef struct packed {
    logic                 valid;
    logic [SnpQDepth-1:0] slot;
    snp_op_e              op;
    logic                 evict;
    line_addr_t           line;
    logic                 present;
    way_t                 way;      // hit way, when present
    line_state_t          state;    // effective state
    thread_mask_t         marks;        // marks of the snoop
    thread_mask_t         entry_marks;  // marks of live notice and WriteBack entries of the line
  } s_snp_check_t;

  typedef struct packed {
    logic                            valid;
    logic [SnpQDepth-1:0]            slot;
    thread_mask_t                    aborts;         // threads whose transaction it aborts
    cause_e       [NumThreads-1:0]   cause;
    logic                            answer_shared;  // keep this L1 listed although absent
  } snp_verdict_t;

  // Writeback buffer queries
  typedef struct packed {
    logic       valid;
    line_addr_t line;
  } line_query_t;

  typedef struct packed {
    logic                hit;
    logic [WbIdW-1:0]    idx;
    logic                poison;
    logic [LineBits-1:0] data;
  } wb_snp_rsp_t;

  // Signature port of the M pipe
  typedef struct packed {
    logic       valid;
    line_addr_t line;
  } sig_req_t;

  // Loads of one thread that read a line while the other thread's drain of it is between its
  // S1 check and S6, the cycle after its S5 write
  localparam int unsigned SibWinDepth = 6;

  // Data array pipe ports
  typedef struct packed {
    logic                valid;
    logic [BankW-1:0]    bank;
    logic [RowAddrW-1:0] row;
  } prd_req_t;

  typedef struct packed {
    logic [BeatW-1:0]    data;  // corrected
    logic [RowWords-1:0] ce;
    logic [RowWords-1:0] ue;
  } prd_rsp_t;

  typedef struct packed {
    logic                valid;
    logic [BankW-1:0]    bank;
    logic [RowAddrW-1:0] row;
    logic [BeatW-1:0]    data;
    logic [RowWords-1:0] words;  // codewords written whole, check bits encoded here
  } dwr_req_t;

  // Prefetcher training from the load pipes
  typedef struct packed {
    logic           valid;
    logic [PcW-1:0] pc;
    line_addr_t     line;
    logic           miss;
    logic           txn;
    thread_t        thread;
  } pf_train_t;

  // ===========================================================================
  // CONFIGURATION
  // ===========================================================================
  typedef struct packed {
    logic             pf_nextline;
    logic             pf_stride;
    logic [2:0]       pf_degree;    // 1 to 4
    logic [PfDistW-1:0] pf_distance;  // 1 to 31
    logic [HistW-1:0] pf_thr_low;   // aborts in 16 above which the degree drops to 1
    logic [HistW-1:0] pf_thr_high;  // aborts in 16 above which prefetching stops
    logic             scrub_en;
    logic [1:0]       inj_data;     // bits to flip in word 0 of the next fill row: 0, 1 or 2
    logic             inj_tag;      // flip tag parity of copy 0 on the next install
    logic             rs_ext;       // read-set extension for transactions begun from now on
  } cfg_t;

  // ===========================================================================
  // ERRORS AND BAD INPUT
  // ===========================================================================
  typedef enum logic [4:0] {
    ERR_NONE           = 5'd0,
    ERR_FAB_BAD_ID     = 5'd1,   // id with nothing outstanding
    ERR_FAB_BAD_OP     = 5'd2,   // opcode that does not match the request
    ERR_FAB_DUP_BEAT   = 5'd3,
    ERR_FAB_CREDIT     = 5'd4,   // message beyond the credits granted
    ERR_FAB_CREDIT_RET = 5'd5,   // credit return beyond the count sent
    ERR_FAB_BAD_STATE  = 5'd6,   // granted state that the request cannot take
    ERR_POISON_FILL    = 5'd7,
    ERR_ECC_UNCORR     = 5'd8,
    ERR_TAG_LOST       = 5'd9,   // no good tag copy left
    ERR_DIRTY_LOST     = 5'd10,  // dirty line lost with its tag
    ERR_LD_MISALIGNED  = 5'd11,
    ERR_RETIRE_FREE    = 5'd12,  // retire of a free load tracking entry
    ERR_LQ_BUSY        = 5'd13,  // load with an LQ id that is still tracked
    ERR_TXN_NO_BEGIN   = 5'd14,  // TEND with no transaction
    ERR_TXN_NO_TXN     = 5'd15,  // transactional access with no transaction
    ERR_TXN_NOTICED    = 5'd16,  // retire of a noticed transactional load
    ERR_TXN_ACK        = 5'd17,  // acknowledgement with no abort
    ERR_TXN_ABORTING   = 5'd18,  // command while an abort awaits its acknowledgement
    ERR_UNC_TXN        = 5'd19,  // uncached access inside a transaction
    ERR_STALE_CONFLICT = 5'd20,  // conflict against a finished transaction
    ERR_ST_MISALIGNED  = 5'd21,
    ERR_TXN_SUSPEND    = 5'd22,  // TSUSPEND with no transaction or already suspended
    ERR_TXN_RESUME     = 5'd23,  // TRESUME while not suspended
    ERR_TXN_SUSPENDED  = 5'd24,  // TBEGIN or TEND while suspended, or txn with susp
    ERR_FAB_BAD_MARK   = 5'd25,  // mark of an IDLE thread on a snoop or an answer
    ERR_FAB_MARK_SPLIT = 5'd26   // beats of one answer with different marks
  } err_e;

  typedef struct packed {
    logic           valid;
    err_e           cause;
    logic [PaW-1:0] addr;
    thread_t        thread;  // bad command or access
  } err_rep_t;

  localparam int unsigned NumErrSrc = 7;  // lsu, tag, mshr, wb, snoop, fabric, txn
  localparam int unsigned ErrNumW = 4;

  typedef logic [ErrNumW-1:0] err_num_t;

  // A unit offers one report a cycle to the log and counts every report it passes on or drops
  typedef struct packed {
    err_num_t num;  // reports counted in this cycle, rep among them
    err_rep_t rep;
  } err_bundle_t;

  // ===========================================================================
  // EVENT COUNTERS
  // ===========================================================================
  typedef enum int unsigned {
    EV_LD0_HIT,
    EV_LD1_HIT,
    EV_LD0_MISS,
    EV_LD1_MISS,
    EV_RPL_BANK,
    EV_RPL_INSTALL,
    EV_RPL_SMB,
    EV_RPL_WB,
    EV_RPL_MSHR_FULL,
    EV_RPL_MERGE_FULL,
    EV_RPL_TAG,
    EV_ST_ACCEPT,
    EV_FILL,
    EV_WRITEBACK,
    EV_WRITECLEAN,
    EV_SNP_SHARED,
    EV_SNP_INV_PEER,
    EV_SNP_INV_EVICT,
    EV_SNP_DATA,
    EV_TXN_BEGIN,
    EV_TXN_COMMIT,
    EV_ABT_CONFLICT,
    EV_ABT_CAPACITY,
    EV_ABT_SIGNATURE,
    EV_ABT_UNCACHEABLE,
    EV_ABT_NEST,
    EV_ABT_ILLEGAL,
    EV_ABT_UNCORR,
    EV_ABT_POISON,
    EV_ABT_EXPLICIT,
    EV_SNP_SPEC_SAFE,    // snoop hit a P-only or unretired-only line and did not abort
    EV_SIG_INSERT,
    EV_SIG_HIT,
    EV_PF_ISSUE,
    EV_PF_USEFUL,
    EV_ECC_CORR,
    EV_ECC_UNCORR,
    EV_TAG_REPAIR,
    EV_BAD_FABRIC,
    EV_BAD_CORE,
    EV_BAD_TXN,
    EV_STALE_CONFLICT,
    EV_NOTICE,
    EV_TXN_SUSPEND,      // TSUSPENDs taken
    EV_RPL_TXN,          // replays: suspended load met the transaction's data
    EV_ABT_SUSP,         // aborts raised by a suspended access
    EV_RSX_MARKED_NOTICE,
    EV_RSX_MARKED_WB,
    EV_RSX_CLEAR,
    EV_RSX_OLD_MARK,     // snoops and installs with an old mark
    EV_RSX_MARK_INSTALL, // installs that set R from marks
    EV_RSX_SIG_TRACK,    // signature inserts of a thread in TRACK
    EV_COUNT
  } event_e;

  // A unit reports how many events of each kind it saw in a cycle, and the top sums the
  // units. A notice can name every LQ id at once, which sets the width.
  localparam int unsigned EvCntW = $clog2(LqDepth + 1);
  localparam int unsigned NumFabChannels = 6;

  typedef logic [EvCntW-1:0] ev_cnt_t;
  typedef ev_cnt_t [EV_COUNT-1:0] ev_vec_t;

  // Transaction events of thread 1 and the sibling aborts of both threads have a counter
  // window of their own, so the released window keeps its size and counts thread 0 where an
  // event belongs to one transaction.
  typedef enum int unsigned {
    SEV_T0_ABT_SIBLING,     // aborts of thread 0 raised by thread 1's access
    SEV_T1_TXN_BEGIN,
    SEV_T1_TXN_COMMIT,
    SEV_T1_ABT_CONFLICT,
    SEV_T1_ABT_CAPACITY,
    SEV_T1_ABT_SIGNATURE,
    SEV_T1_ABT_UNCACHEABLE,
    SEV_T1_ABT_NEST,
    SEV_T1_ABT_ILLEGAL,
    SEV_T1_ABT_UNCORR,
    SEV_T1_ABT_POISON,
    SEV_T1_ABT_EXPLICIT,
    SEV_T1_TXN_SUSPEND,
    SEV_T1_ABT_SUSP,
    SEV_T1_ABT_SIBLING,     // aborts of thread 1 raised by thread 0's access
    SEV_T0_ABT_MARK,        // aborts of thread 0 raised through a mark
    SEV_T1_ABT_MARK,
    SEV_COUNT
  } smt_event_e;

  typedef ev_cnt_t [SEV_COUNT-1:0] sev_vec_t;

  // Most events of one kind in one cycle, summed over the units
  function automatic int unsigned ev_max(event_e ev);
    unique case (ev)
      EV_RPL_BANK, EV_RPL_INSTALL, EV_RPL_SMB, EV_RPL_WB, EV_RPL_MSHR_FULL, EV_RPL_MERGE_FULL,
          EV_RPL_TAG, EV_RPL_TXN, EV_PF_USEFUL:
      return NumLdPorts;
      EV_SIG_HIT: return 2 * NumThreads;  // a snoop and an install lookup in each signature
      EV_SIG_INSERT, EV_RSX_SIG_TRACK: return NumThreads;
      EV_RSX_OLD_MARK: return 2;  // a snoop check and an install
      EV_ECC_CORR, EV_ECC_UNCORR: return NumLdPorts + 2;  // load ports, S and M pipe reads
      EV_BAD_FABRIC: return NumFabChannels + 1;  // and split marks of an answer
      EV_BAD_CORE: return 2 * NumLdPorts + NumRetire + 1;
      EV_BAD_TXN: return NumRetire + 2 * NumLdPorts + 1 + 2 * NumThreads;
      // A load's request per pipe and thread, and capacity
      EV_STALE_CONFLICT: return NumLdPorts * NumThreads + 1;
      EV_NOTICE: return LqDepth;
      default: return 1;
    endcase
  endfunction

endpackage
