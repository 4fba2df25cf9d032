// Miss status holding registers, fill buffer, install sequencing and uncached accesses.
module tn_mshr
  import tn_pkg::*;
(
    input logic clk_i,
    // The assertion macros read the asynchronous reset in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // LOAD PIPES
    input  miss_req_t  [NumLdPorts-1:0] lp_miss_req_i,
    input  logic       [NumLdPorts-1:0] lp_miss_go_i,
    output miss_rsp_t  [NumLdPorts-1:0] lp_miss_rsp_o,
    output own_rsp_t                    own_rsp_o,
    output mshr_done_t                  mshr_done_o,
    output own_done_t                   own_done_o,
    output logic       [   NumMshr-1:0] own_live_o,
    output slot_ev_t                    slot_ready_o,
    input  slot_ev_t                    slot_done_i,
    output slot_ev_t                    slot_acked_o,
    input  fb_rd_req_t [NumLdPorts-1:0] fb_rd_req_i,
    output fb_rd_rsp_t [NumLdPorts-1:0] fb_rd_rsp_o,
    input  logic                        unc_st_valid_i,
    // The transactional and uncached flags were checked by the load-store unit
    /* verilator lint_off UNUSEDSIGNAL */
    input  st_req_t                     unc_st_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                        unc_st_ready_o,
    output logic                        unc_st_done_o,

    // M PIPE
    output inst_req_t                inst_req_o,
    input  logic                     inst_ready_i,
    input  inst_done_t               inst_done_i,
    input  fb_rd_req_t               inst_rd_i,
    output logic       [  BeatW-1:0] inst_rd_data_o,
    input  probe_rsp_t               probe_rsp_i,
    input  evict_t                   evict_i,
    input  line_query_t              evict_next_i,  // the line of evict_i in the next cycle
    output logic                     evict_upgrade_o,
    output logic       [FbDepth-1:0] slot_prefetch_o,
    input  line_query_t              m_query_i,      // the victim line of M1
    output logic                     m_owed_o,       // its fill is owed its acknowledgement

    // WRITEBACK BUFFER SEARCH (load pipe 0, load pipe 1, probe)
    output line_query_t [       2:0] wb_srch_o,
    input  logic        [       2:0] wb_srch_hit_i,
    input  logic        [NtcIdW-1:0] ntc_next_id_i,

    // FABRIC
    output logic      req_valid_o,
    output fab_req_t  req_o,
    input  logic      req_ready_i,
    output logic      wdat_valid_o,
    output fab_wdat_t wdat_o,
    input  logic      wdat_ready_i,
    output logic      srsp_valid_o,
    output fab_srsp_t srsp_o,
    input  logic      srsp_ready_i,
    input  logic      rdat_valid_i,
    input  fab_rdat_t rdat_i,
    input  logic      rsp_valid_i,
    input  fab_rsp_t  rsp_i,
    output logic      slot_free_o,

    // READ-SET EXTENSION
    input  txn_state_t   [NumThreads-1:0] txn_i,
    input  thread_mask_t                  rs_track_i,
    input  thread_mask_t [  NtcDepth-1:0] ntc_marks_i,

    // CONFIGURATION AND STATUS
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t     cfg_i,  // no configuration bit applies here
    /* verilator lint_on UNUSEDSIGNAL */
    output ev_vec_t  ev_o,
    output err_bundle_t err_o
);

  `include "tn_assert.svh"

  localparam int unsigned CountW = $clog2(MergeMax + 1);
  localparam int unsigned NumPick = 4;  // load 0, load 1, probe, uncached store
  localparam int unsigned NumPush = 5;
  localparam int unsigned PushRe = 4;  // after the four allocations
  localparam int unsigned NumCamAlloc = 3;  // load 0, load 1, probe
  localparam int unsigned NumCamPick = 3;
  localparam int unsigned UncPick = 3;
  localparam int unsigned UncDepth = 4;

  typedef enum logic [2:0] {
    MS_FREE        = 3'd0,
    MS_QUEUED      = 3'd1,  // waiting for its REQ
    MS_ISSUED      = 3'd2,
    MS_WDAT_SENT   = 3'd3,  // uncached store waiting for its acknowledgement
    MS_UPG_INST    = 3'd4,  // Upgrade granted, install not yet requested
    MS_UPG_WAIT    = 3'd5,
    MS_UPG_ACK     = 3'd6,
    MS_UPG_ACK_OUT = 3'd7
  } mshr_phase_e;

  typedef struct packed {
    mshr_phase_e       phase;
    req_op_e           op;
    logic              prefetch;   // not promoted yet
    line_addr_t        line;
    logic [2:0]        word;       // uncached accesses
    logic [7:0]        be;
    logic [FbIdW-1:0]  slot;
    logic [1:0]        beats;
    mesi_e             mesi;
    logic              poison;
    logic [CountW-1:0] count;      // loads waiting
    logic              installed;  // Upgrade install outcome
    thread_t           thread;     // of the allocating request, or of a promoting load
    logic              sib_evict;  // a store's ownership
    thread_mask_t      rs_bit;     // threads in TRACK at allocation, less later pulses
  } mshr_t;

  typedef struct packed {
    logic               valid;
    req_op_e            op;
    logic               prefetch;
    logic               load;
    line_addr_t         line;
    logic [2:0]         word;
    logic [7:0]         be;
    logic [MshrIdW-1:0] id;
    thread_t            thread;
    logic               sib_evict;
  } alloc_t;

  // MSHR TABLE
  mshr_t mshr_q[NumMshr];
  mshr_t mshr_d[NumMshr];
  logic [NumMshr-1:0] mshr_free;
  logic [NumMshr-1:0] mshr_cam_en;
  line_addr_t [NumMshr-1:0] mshr_line;
  req_op_e [NumMshr-1:0] mshr_op;
  logic [NumMshr-1:0][2:0] mshr_word;
  logic [NumMshr-1:0][7:0] mshr_be;
  logic [NumMshr-1:0] mshr_wdat_due;
  logic [NumMshr-1:0][CountW-1:0] mshr_count;
  logic [NumMshr-1:0][FbIdW-1:0] mshr_slot;

  // ALLOCATION
  logic [NumPick-1:0] pick_ok;
  logic [NumPick-1:0][MshrIdW-1:0] pick_id;
  logic pf_pick_ok;
  logic [MshrIdW-1:0] pf_pick_id;
  alloc_t [NumPick-1:0] alloc;  // load 0, load 1, probe, uncached store
  logic [NumCamAlloc-1:0] cam_alloc;
  logic [NumCamAlloc-1:0][MshrIdW-1:0] cam_alloc_id;
  req_op_e [NumCamAlloc-1:0] cam_alloc_op;
  logic [NumCamAlloc-1:0] cam_alloc_prefetch;
  logic [NumCamAlloc-1:0] cam_alloc_load;
  line_addr_t [NumCamAlloc-1:0] cam_alloc_line;
  logic [NumCamAlloc-1:0][2:0] cam_alloc_word;
  logic [NumCamAlloc-1:0][7:0] cam_alloc_be;
  thread_t [NumCamAlloc-1:0] cam_alloc_thread;
  logic [NumCamAlloc-1:0] cam_alloc_sib_evict;
  logic [NumPush-1:0] push;
  logic [NumPush-1:0][MshrIdW-1:0] push_id;

  // LOADS JOINING
  thread_t [NumLdPorts-1:0] join_thread;
  logic [NumLdPorts-1:0] mjoin;
  logic [NumLdPorts-1:0][MshrIdW-1:0] mjoin_id;
  logic [NumLdPorts-1:0] sjoin;
  logic [NumLdPorts-1:0][FbIdW-1:0] sjoin_slot;
  logic [NumLdPorts-1:0] sjoin_promote;

  // FILL BUFFER VIEW
  logic [FbDepth-1:0] fb_free;
  logic [FbDepth-1:0] fb_hold;
  line_addr_t [FbDepth-1:0] fb_line;
  logic [FbDepth-1:0] fb_join_ok;
  logic [FbDepth-1:0] fb_promotable;
  logic [FbDepth-1:0][CountW-1:0] fb_count;

  // BEATS
  logic rd_in_range;
  logic [MshrIdW-1:0] rd_id;
  // Only some fields of the addressed entry are read
  /* verilator lint_off UNUSEDSIGNAL */
  mshr_t rd_mshr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic rd_expect;
  logic rd_bad_id;
  logic rd_bad_op;
  logic rd_dup;
  logic rd_bad_state;
  logic rd_first;
  logic rd_no_slot;
  logic rd_accept;
  logic rd_last;
  logic rd_done;
  logic [FbIdW-1:0] rd_free_slot;
  logic [FbIdW-1:0] rd_slot;
  logic [CountW-1:0] rd_joins;
  logic rd_promoted;
  thread_t rd_promote_thread;
  mshr_done_t done_q;

  // DATALESS RESPONSES
  logic rs_in_range;
  logic [MshrIdW-1:0] rs_id;
  // Only some fields of the addressed entry are read
  /* verilator lint_off UNUSEDSIGNAL */
  mshr_t rs_mshr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic rs_grant;
  logic rs_write_ack;
  logic rs_bad_id;
  logic rs_bad_op;
  logic unc_done_q;

  // UPGRADES
  logic upg_inst_valid;
  logic [NumMshr-1:0] upg_inst_first;
  logic [MshrIdW-1:0] upg_inst_id;
  inst_req_t upg_inst;
  logic upg_inst_take;
  logic upg_ack_valid;
  logic [NumMshr-1:0] upg_ack_first;
  logic [MshrIdW-1:0] upg_ack_id;
  /* verilator lint_off UNUSEDSIGNAL */  // only the line and the install outcome are read
  mshr_t upg_ack_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  fab_srsp_t upg_ack;
  logic upg_ack_take;
  logic upg_ack_sent;
  logic [MshrIdW-1:0] upg_ack_out_q;
  logic upg_ack_joins;  // a load merges in the cycle the acknowledgement leaves
  logic upg_reread;
  logic upg_done_hit;
  own_done_t own_done_q;

  // ISSUE
  logic unc_fifo_ready;
  logic unc_accept;
  logic req_sent;
  logic [MshrIdW-1:0] req_sent_id;
  logic wdat_sent;
  logic [MshrIdW-1:0] wdat_sent_id;

  // READ-SET EXTENSION
  thread_mask_t pulse;
  thread_mask_t alloc_rs_bit;
  /* verilator lint_off UNUSEDSIGNAL */  // read only by assertions
  logic [NumMshr-1:0] alloc_hit;
  /* verilator lint_on UNUSEDSIGNAL */
  logic split;
  logic ack_marked;

  // ERRORS
  err_rep_t rd_err_q;
  err_rep_t rs_err_q;
  logic split_err_q;  // split marks, reported with the id below
  logic [MshrIdW-1:0] split_id_q;
  err_rep_t split_err;
  err_rep_t err_q;
  logic rs_err_drop;
  logic split_err_drop;
  err_num_t err_num_q;

  function automatic logic is_cacheable_op(req_op_e op);
    return (op == REQ_READ_SHARED) || (op == REQ_READ_UNIQUE) || (op == REQ_UPGRADE);
  endfunction

  // An entry read by a one-hot select
  function automatic mshr_t mshr_sel(mshr_t entries[NumMshr], logic [NumMshr-1:0] select);
    mshr_t entry;
    entry = '0;
    for (int m = 0; m < NumMshr; m++) begin
      if (select[m]) begin
        entry = entries[m];
      end
    end
    return entry;
  endfunction

  // An entry read by its id, so an id past the table reads as a free entry
  function automatic mshr_t mshr_at(mshr_t entries[NumMshr], logic [MshrIdW-1:0] id);
    return mshr_sel(entries, mshr_onehot(id));
  endfunction

  // TABLE VIEW
  always_comb begin
    for (int m = 0; m < NumMshr; m++) begin
      mshr_free[m]     = (mshr_q[m].phase == MS_FREE);
      mshr_cam_en[m]   = !mshr_free[m] && is_cacheable_op(mshr_q[m].op);
      mshr_line[m]     = mshr_q[m].line;
      mshr_op[m]       = mshr_q[m].op;
      mshr_word[m]     = mshr_q[m].word;
      mshr_be[m]       = mshr_q[m].be;
      mshr_wdat_due[m] = (mshr_q[m].phase == MS_ISSUED) && (mshr_q[m].op == REQ_WRITE_UNCACHED);
      mshr_count[m]    = mshr_q[m].count;
      mshr_slot[m]     = mshr_q[m].slot;
    end
  end

  // FREE MSHR PICKS
  // Picks come from the flops. An entry freed in this cycle is reused from the next.
  always_comb begin
    logic [NumDemandMshr-1:0] remaining;
    logic [NumDemandMshr-1:0] lowest;
    logic [    NumPfMshr-1:0] pf_free;
    remaining = mshr_free[NumDemandMshr-1:0];
    for (int k = 0; k < NumPick; k++) begin
      lowest     = remaining & (~remaining + 1'b1);
      pick_ok[k] = (remaining != '0);
      pick_id[k] = mshr_index(NumMshr'(lowest));
      remaining  = remaining & ~lowest;
    end
    pf_free    = mshr_free[NumMshr-1:NumDemandMshr];
    pf_pick_ok = (pf_free != '0);
    pf_pick_id = mshr_index({pf_free & (~pf_free + 1'b1), {NumDemandMshr{1'b0}}});
  end

  // MISS CAM
  tn_mshr_cam u_cam (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .lp_miss_req_i    (lp_miss_req_i),
      .lp_miss_go_i     (lp_miss_go_i),
      .lp_miss_rsp_o    (lp_miss_rsp_o),
      .probe_rsp_i      (probe_rsp_i),
      .own_rsp_o        (own_rsp_o),
      .wb_srch_o        (wb_srch_o),
      .wb_srch_hit_i    (wb_srch_hit_i),
      .mshr_en_i        (mshr_cam_en),
      .mshr_line_i      (mshr_line),
      .mshr_op_i        (mshr_op),
      .mshr_count_i     (mshr_count),
      .mshr_slot_i      (mshr_slot),
      .pick_ok_i        (pick_ok[NumCamPick-1:0]),
      .pick_id_i        (pick_id[NumCamPick-1:0]),
      .pf_pick_ok_i     (pf_pick_ok),
      .pf_pick_id_i     (pf_pick_id),
      .fill_now_i       (rd_done),
      .fill_id_i        (rd_id),
      .done_i           (done_q),
      .slot_en_i        (fb_hold),
      .slot_line_i      (fb_line),
      .slot_join_ok_i   (fb_join_ok),
      .slot_promotable_i(fb_promotable),
      .slot_count_i     (fb_count),
      .alloc_o          (cam_alloc),
      .alloc_id_o       (cam_alloc_id),
      .alloc_op_o       (cam_alloc_op),
      .alloc_prefetch_o (cam_alloc_prefetch),
      .alloc_load_o     (cam_alloc_load),
      .alloc_line_o     (cam_alloc_line),
      .alloc_word_o     (cam_alloc_word),
      .alloc_be_o       (cam_alloc_be),
      .alloc_thread_o   (cam_alloc_thread),
      .alloc_sib_evict_o(cam_alloc_sib_evict),
      .join_thread_o    (join_thread),
      .mjoin_o          (mjoin),
      .mjoin_id_o       (mjoin_id),
      .sjoin_o          (sjoin),
      .sjoin_slot_o     (sjoin_slot),
      .sjoin_promote_o  (sjoin_promote)
  );

  // UNCACHED STORES
  // They take the fourth free demand MSHR, which the CAM never hands out.
  assign unc_st_ready_o = pick_ok[UncPick] && unc_fifo_ready;
  assign unc_accept     = unc_st_valid_i && unc_st_ready_o;

  // ALLOCATIONS
  always_comb begin
    for (int k = 0; k < NumCamAlloc; k++) begin
      alloc[k].valid     = cam_alloc[k];
      alloc[k].id        = cam_alloc_id[k];
      alloc[k].op        = cam_alloc_op[k];
      alloc[k].prefetch  = cam_alloc_prefetch[k];
      alloc[k].load      = cam_alloc_load[k];
      alloc[k].line      = cam_alloc_line[k];
      alloc[k].word      = cam_alloc_word[k];
      alloc[k].be        = cam_alloc_be[k];
      alloc[k].thread    = cam_alloc_thread[k];
      alloc[k].sib_evict = cam_alloc_sib_evict[k];
    end
    alloc[UncPick].valid     = unc_accept;
    alloc[UncPick].id        = pick_id[UncPick];
    alloc[UncPick].op        = REQ_WRITE_UNCACHED;
    alloc[UncPick].prefetch  = 1'b0;
    alloc[UncPick].load      = 1'b0;
    alloc[UncPick].line      = unc_st_i.addr[PaW-1:OffW];
    alloc[UncPick].word      = unc_st_i.addr[5:3];
    alloc[UncPick].be        = unc_st_i.be;
    alloc[UncPick].thread    = unc_st_i.thread;
    alloc[UncPick].sib_evict = 1'b0;
  end

  // BEATS
  assign rd_in_range = (rdat_i.id < FabIdW'(NumMshr));
  assign rd_id = rd_in_range ? rdat_i.id[MshrIdW-1:0] : '0;
  assign rd_mshr = mshr_at(mshr_q, rd_id);

  assign rd_expect = (rd_mshr.phase == MS_ISSUED) && (rd_mshr.op != REQ_WRITE_UNCACHED);
  assign rd_bad_id    = rdat_valid_i
                        && (!rd_in_range || rd_mshr.phase == MS_FREE
                            || rd_mshr.phase == MS_QUEUED);
  assign rd_bad_op = rdat_valid_i && !rd_bad_id && !rd_expect;
  assign rd_dup = rdat_valid_i && rd_expect && rd_mshr.beats[rdat_i.beat];
  assign rd_first = (rd_mshr.beats == 2'b00);
  assign rd_free_slot = slot_index(fb_free & (~fb_free + 1'b1));
  assign rd_no_slot = rd_first && (fb_free == '0);
  assign rd_slot = rd_first ? rd_free_slot : rd_mshr.slot;

  always_comb begin
    unique case (rd_mshr.op)
      REQ_READ_SHARED: rd_bad_state = (rdat_i.state == MESI_I);
      REQ_READ_UNIQUE: rd_bad_state = (rdat_i.state == MESI_I) || (rdat_i.state == MESI_S);
      REQ_UPGRADE:     rd_bad_state = (rdat_i.state != MESI_M);
      default:         rd_bad_state = 1'b0;
    endcase
    if (!rd_first && rdat_i.state != rd_mshr.mesi && rd_mshr.op != REQ_READ_UNCACHED) begin
      rd_bad_state = 1'b1;
    end
  end

  assign rd_accept = rdat_valid_i && rd_expect && !rd_dup && !rd_bad_state && !rd_no_slot;
  assign rd_last   = (rd_mshr.op == REQ_READ_UNCACHED)
                     || ((rd_mshr.beats | (2'b01 << rdat_i.beat)) == 2'b11);
  assign rd_done = rd_accept && rd_last;

  // A load joining at the last beat promotes the fill, and the lower port names its thread
  always_comb begin
    rd_joins          = '0;
    rd_promoted       = 1'b0;
    rd_promote_thread = rd_mshr.thread;
    for (int p = NumLdPorts - 1; p >= 0; p--) begin
      if (mjoin[p] && mjoin_id[p] == rd_id) begin
        rd_joins        = rd_joins + 1'b1;
        rd_promoted     = 1'b1;
        if (rd_mshr.prefetch) begin
          rd_promote_thread = join_thread[p];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= '0;
    end else begin
      done_q.valid <= rd_done;
      done_q.mshr  <= rd_id;
      done_q.slot  <= rd_slot;
    end
  end

  assign mshr_done_o = done_q;

  // DATALESS RESPONSES
  assign rs_in_range = (rsp_i.id < FabIdW'(NumMshr));
  assign rs_id = rs_in_range ? rsp_i.id[MshrIdW-1:0] : '0;
  assign rs_mshr = mshr_at(mshr_q, rs_id);

  assign rs_grant     = rsp_valid_i && rsp_i.op == RSP_GRANT && rs_in_range
                        && rs_mshr.phase == MS_ISSUED && rs_mshr.op == REQ_UPGRADE
                        && rs_mshr.beats == 2'b00;
  assign rs_write_ack = rsp_valid_i && rsp_i.op == RSP_WRITE_ACK && rs_in_range
                        && rs_mshr.phase == MS_WDAT_SENT;
  assign rs_bad_id    = rsp_valid_i
                        && (!rs_in_range || rs_mshr.phase == MS_FREE
                            || rs_mshr.phase == MS_QUEUED);
  assign rs_bad_op = rsp_valid_i && !rs_bad_id && !rs_grant && !rs_write_ack;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unc_done_q <= 1'b0;
    end else begin
      unc_done_q <= rs_write_ack;
    end
  end

  assign unc_st_done_o = unc_done_q;

  // UPGRADES
  always_comb begin
    logic [NumMshr-1:0] inst_vec;
    logic [NumMshr-1:0] ack_vec;
    for (int m = 0; m < NumMshr; m++) begin
      inst_vec[m] = (mshr_q[m].phase == MS_UPG_INST);
      ack_vec[m]  = (mshr_q[m].phase == MS_UPG_ACK);
    end
    upg_inst_valid = (inst_vec != '0);
    upg_inst_first = inst_vec & (~inst_vec + 1'b1);
    upg_inst_id    = mshr_index(upg_inst_first);
    upg_ack_valid  = (ack_vec != '0);
    upg_ack_first  = ack_vec & (~ack_vec + 1'b1);
    upg_ack_id     = mshr_index(upg_ack_first);
    upg_ack_entry  = mshr_sel(mshr_q, upg_ack_first);
  end

  always_comb begin
    upg_inst            = '0;
    upg_inst.valid      = 1'b1;
    upg_inst.kind       = INST_UPGRADE;
    upg_inst.mshr       = upg_inst_id;
    upg_inst.line       = mshr_sel(mshr_q, upg_inst_first).line;
    upg_inst.state      = MESI_M;
    upg_inst.poison     = 1'b0;
    upg_inst.prefetch   = 1'b0;
    upg_inst.thread     = mshr_sel(mshr_q, upg_inst_first).thread;
    upg_inst.sib_evict  = 1'b1;

    // A grant that found no S copy keeps this L1 listed, and the line is asked for again.
    upg_ack             = '0;
    upg_ack.op          = SRSP_FILL_ACK;
    upg_ack.line        = upg_ack_entry.line;
    upg_ack.installed   = upg_ack_entry.installed;
    upg_ack.keep_sharer = !upg_ack_entry.installed;
  end

  assign upg_done_hit = inst_done_i.valid && (inst_done_i.kind == INST_UPGRADE);

  // A clean victim whose line has an Upgrade in flight is evicted without a notice, so that
  // the notice cannot reach the L2 after the Upgrade's grant. The grant settles the listing.
  // The line is compared a cycle ahead of evict_i, and an Upgrade that frees or is sent again
  // as another request in that cycle drops out. The compare leaves out an Upgrade allocated in
  // that cycle, because its probe would have passed M1 while the victim's set was held.
  logic [NumMshr-1:0] upg_live;
  logic [NumMshr-1:0] upg_victim_q;

  always_comb begin
    for (int m = 0; m < NumMshr; m++) begin
      upg_live[m] = mshr_cam_en[m] && mshr_q[m].op == REQ_UPGRADE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upg_victim_q <= '0;
    end else begin
      for (int m = 0; m < NumMshr; m++) begin
        upg_victim_q[m] <= evict_next_i.valid && upg_live[m]
                           && mshr_q[m].line == evict_next_i.line;
      end
    end
  end

  assign evict_upgrade_o = |(upg_victim_q & upg_live);

  // OWNERSHIP COMPLETION
  // An installed Upgrade stays in the table for its fill acknowledgement, but it no longer
  // counts as an ownership miss once its completion has been reported.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      own_done_q <= '0;
    end else begin
      own_done_q.valid <= upg_done_hit && inst_done_i.installed;
      own_done_q.mshr  <= inst_done_i.mshr;
    end
  end

  assign own_done_o = own_done_q;

  always_comb begin
    for (int m = 0; m < NumMshr; m++) begin
      logic reported;
      reported = mshr_q[m].installed && mshr_q[m].phase inside {MS_UPG_ACK, MS_UPG_ACK_OUT}
               && !(own_done_q.valid && own_done_q.mshr == MshrIdW'(m));
      own_live_o[m] = !mshr_free[m] && mshr_q[m].op inside {REQ_READ_UNIQUE, REQ_UPGRADE}
                    && !reported;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upg_ack_out_q <= '0;
    end else if (upg_ack_take) begin
      upg_ack_out_q <= upg_ack_id;
    end
  end

  // Loads can merge into an installed Upgrade only after its line was lost again, so the line
  // is read once more after the acknowledgement.
  always_comb begin
    upg_ack_joins = 1'b0;
    for (int p = 0; p < NumLdPorts; p++) begin
      if (mjoin[p] && mjoin_id[p] == upg_ack_out_q) begin
        upg_ack_joins = 1'b1;
      end
    end
  end

  assign upg_reread = upg_ack_sent && mshr_at(mshr_q, upg_ack_out_q).installed
                      && (mshr_at(mshr_q, upg_ack_out_q).count != '0 || upg_ack_joins);

  // TRACKING PULSES
  // Every request takes the threads in TRACK, whatever its kind. A reissue as ReadUnique and a
  // promotion keep the bits, and only pulses clear them.
  always_comb begin
    for (int t = 0; t < NumThreads; t++) begin
      pulse[t] = txn_i[t].commit_q || txn_i[t].abort_q;
    end
  end

  assign alloc_rs_bit = rs_track_i & ~pulse;

  // TABLE UPDATE
  always_comb begin
    for (int m = 0; m < NumMshr; m++) begin
      mshr_d[m] = mshr_q[m];
      mshr_d[m].rs_bit = mshr_q[m].rs_bit & ~pulse;
      alloc_hit[m] = 1'b0;

      // allocation
      for (int k = 0; k < NumPick; k++) begin
        if (alloc[k].valid && alloc[k].id == MshrIdW'(m)) begin
          mshr_d[m]           = '0;
          mshr_d[m].phase     = MS_QUEUED;
          mshr_d[m].op        = alloc[k].op;
          mshr_d[m].prefetch  = alloc[k].prefetch;
          mshr_d[m].line      = alloc[k].line;
          mshr_d[m].word      = alloc[k].word;
          mshr_d[m].be        = alloc[k].be;
          mshr_d[m].count     = CountW'(alloc[k].load);
          mshr_d[m].thread    = alloc[k].thread;
          mshr_d[m].sib_evict = alloc[k].sib_evict;
          mshr_d[m].rs_bit    = alloc_rs_bit;
          alloc_hit[m]        = 1'b1;
        end
      end

      // loads merging
      // A load that promotes a prefetch gives it its thread, the lower port first.
      for (int p = NumLdPorts - 1; p >= 0; p--) begin
        if (mjoin[p] && mjoin_id[p] == MshrIdW'(m)) begin
          mshr_d[m].count     = mshr_d[m].count + 1'b1;
          mshr_d[m].prefetch  = 1'b0;
          if (mshr_q[m].prefetch) begin
            mshr_d[m].thread = join_thread[p];
          end
        end
      end

      // request and data out
      if (req_sent && req_sent_id == MshrIdW'(m)) begin
        mshr_d[m].phase = MS_ISSUED;
      end
      if (wdat_sent && wdat_sent_id == MshrIdW'(m)) begin
        mshr_d[m].phase = MS_WDAT_SENT;
      end

      // beats
      if (rd_accept && rd_id == MshrIdW'(m)) begin
        mshr_d[m].beats  = mshr_q[m].beats | (2'b01 << rdat_i.beat);
        mshr_d[m].slot   = rd_slot;
        mshr_d[m].mesi   = rdat_i.state;
        mshr_d[m].poison = mshr_q[m].poison || rdat_i.poison;
        if (rd_last) begin
          mshr_d[m].phase = MS_FREE;
        end
      end

      // dataless responses
      if (rs_grant && rs_id == MshrIdW'(m)) begin
        mshr_d[m].phase = MS_UPG_INST;
      end
      if (rs_write_ack && rs_id == MshrIdW'(m)) begin
        mshr_d[m].phase = MS_FREE;
      end

      // Upgrade install and acknowledgement
      if (upg_inst_take && upg_inst_id == MshrIdW'(m)) begin
        mshr_d[m].phase = MS_UPG_WAIT;
      end
      if (upg_done_hit && inst_done_i.mshr == MshrIdW'(m)) begin
        mshr_d[m].phase     = MS_UPG_ACK;
        mshr_d[m].installed = inst_done_i.installed;
      end
      if (upg_ack_take && upg_ack_id == MshrIdW'(m)) begin
        mshr_d[m].phase = MS_UPG_ACK_OUT;
      end
      if (upg_ack_sent && upg_ack_out_q == MshrIdW'(m)) begin
        if (!mshr_q[m].installed) begin
          mshr_d[m].phase = MS_QUEUED;
          mshr_d[m].op    = REQ_READ_UNIQUE;
          mshr_d[m].beats = 2'b00;
        end else if (upg_reread) begin
          mshr_d[m].phase     = MS_QUEUED;
          mshr_d[m].op        = REQ_READ_SHARED;
          mshr_d[m].beats     = 2'b00;
          mshr_d[m].sib_evict = 1'b0;
        end else begin
          mshr_d[m].phase = MS_FREE;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int m = 0; m < NumMshr; m++) begin
        mshr_q[m] <= '0;
      end
    end else begin
      for (int m = 0; m < NumMshr; m++) begin
        mshr_q[m] <= mshr_d[m];
      end
    end
  end

  // REQUEST ISSUE
  always_comb begin
    for (int k = 0; k < NumPick; k++) begin
      push[k]    = alloc[k].valid;
      push_id[k] = alloc[k].id;
    end
    push[PushRe]    = upg_ack_sent && (!mshr_at(mshr_q, upg_ack_out_q).installed || upg_reread);
    push_id[PushRe] = upg_ack_out_q;
  end

  tn_mshr_issue #(
      .NumPush (NumPush),
      .UncDepth(UncDepth)
  ) u_issue (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .push_i         (push),
      .push_id_i      (push_id),
      .mshr_op_i      (mshr_op),
      .mshr_line_i    (mshr_line),
      .mshr_word_i    (mshr_word),
      .mshr_be_i      (mshr_be),
      .mshr_wdat_due_i(mshr_wdat_due),
      .unc_push_i     (unc_accept),
      .unc_ready_o    (unc_fifo_ready),
      .unc_id_i       (pick_id[3]),
      .unc_word_i     (unc_st_i.addr[5:3]),
      .unc_data_i     (unc_st_i.data),
      .req_valid_o    (req_valid_o),
      .req_o          (req_o),
      .req_ready_i    (req_ready_i),
      .wdat_valid_o   (wdat_valid_o),
      .wdat_o         (wdat_o),
      .wdat_ready_i   (wdat_ready_i),
      .req_sent_o     (req_sent),
      .req_sent_id_o  (req_sent_id),
      .wdat_sent_o    (wdat_sent),
      .wdat_sent_id_o (wdat_sent_id)
  );

  // FILL BUFFER
  tn_mshr_fb u_fb (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .free_o          (fb_free),
      .take_i          (rd_accept && rd_first),
      .take_slot_i     (rd_free_slot),
      .wr_i            (rd_accept),
      .wr_slot_i       (rd_slot),
      .wr_half_i       (rdat_i.beat),
      .wr_data_i       (rdat_i.data),
      .conv_i          (rd_done),
      .conv_slot_i     (rd_slot),
      .conv_line_i     (rd_mshr.line),
      .conv_mesi_i     (rdat_i.state),
      .conv_poison_i   (rd_mshr.poison || rdat_i.poison),
      .conv_prefetch_i (rd_mshr.prefetch && !rd_promoted),
      .conv_uncached_i (rd_mshr.op == REQ_READ_UNCACHED),
      .conv_count_i    (rd_mshr.count + rd_joins),
      .conv_thread_i   (rd_promote_thread),
      .conv_sib_evict_i(rd_mshr.sib_evict),
      .conv_rs_bit_i   (rd_mshr.rs_bit & ~pulse),
      .wr_marks_i      (rdat_i.marks),
      .split_o         (split),
      .pulse_i         (pulse),
      .ntc_marks_i     (ntc_marks_i),
      .hold_o          (fb_hold),
      .line_o          (fb_line),
      .join_ok_o       (fb_join_ok),
      .promotable_o    (fb_promotable),
      .count_o         (fb_count),
      .join_i          (sjoin),
      .join_slot_i     (sjoin_slot),
      .join_promote_i  (sjoin_promote),
      .join_thread_i   (join_thread),
      .upg_inst_valid_i(upg_inst_valid),
      .upg_inst_i      (upg_inst),
      .upg_inst_take_o (upg_inst_take),
      .inst_req_o      (inst_req_o),
      .inst_ready_i    (inst_ready_i),
      .slot_prefetch_o (slot_prefetch_o),
      .inst_done_i     (inst_done_i),
      .inst_rd_i       (inst_rd_i),
      .inst_rd_data_o  (inst_rd_data_o),
      .evict_i         (evict_i),
      .evict_upgrade_i (evict_upgrade_o),
      .ntc_next_id_i   (ntc_next_id_i),
      .m_query_i       (m_query_i),
      .m_owed_o        (m_owed_o),
      .slot_ready_o    (slot_ready_o),
      .slot_done_i     (slot_done_i),
      .slot_acked_o    (slot_acked_o),
      .fb_rd_req_i     (fb_rd_req_i),
      .fb_rd_rsp_o     (fb_rd_rsp_o),
      .upg_ack_valid_i (upg_ack_valid),
      .upg_ack_i       (upg_ack),
      .upg_ack_take_o  (upg_ack_take),
      .upg_ack_sent_o  (upg_ack_sent),
      .srsp_valid_o    (srsp_valid_o),
      .srsp_o          (srsp_o),
      .srsp_ready_i    (srsp_ready_i),
      .slot_free_o     (slot_free_o)
  );

  // ERRORS
  // A report from RSP waits a cycle behind one from RDAT, and split marks wait behind both, so
  // a poisoned last beat with split marks is logged twice. The split report names the message
  // id, as tn_fabric's reports do. A waiting report that a new one of its kind replaces is
  // still counted, in the next cycle.
  assign rs_err_drop    = (rs_bad_id || rs_bad_op) && rs_err_q.valid && rd_err_q.valid;
  assign split_err_drop = split && split_err_q && (rd_err_q.valid || rs_err_q.valid);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_err_q    <= '0;
      rs_err_q    <= '0;
      split_err_q <= 1'b0;
      split_id_q  <= '0;
      err_q       <= '0;
      err_num_q   <= '0;
    end else begin
      rd_err_q.valid <= 1'b0;
      if (rdat_valid_i && !rd_accept) begin
        rd_err_q.valid <= 1'b1;
        rd_err_q.addr  <= {rd_mshr.line, {OffW{1'b0}}};
        if (rd_bad_id) begin
          rd_err_q.cause <= ERR_FAB_BAD_ID;
        end else if (rd_bad_op) begin
          rd_err_q.cause <= ERR_FAB_BAD_OP;
        end else if (rd_dup) begin
          rd_err_q.cause <= ERR_FAB_DUP_BEAT;
        end else if (rd_bad_state) begin
          rd_err_q.cause <= ERR_FAB_BAD_STATE;
        end else begin
          rd_err_q.cause <= ERR_FAB_CREDIT;
        end
      end else if (rd_accept && rdat_i.poison) begin
        rd_err_q.valid <= 1'b1;
        rd_err_q.addr  <= {rd_mshr.line, {OffW{1'b0}}};
        rd_err_q.cause <= ERR_POISON_FILL;
      end

      if (rs_err_q.valid && !rd_err_q.valid) begin
        rs_err_q.valid <= 1'b0;
      end
      if (rs_bad_id || rs_bad_op) begin
        rs_err_q.valid <= 1'b1;
        rs_err_q.cause <= rs_bad_id ? ERR_FAB_BAD_ID : ERR_FAB_BAD_OP;
        rs_err_q.addr  <= {rs_mshr.line, {OffW{1'b0}}};
      end

      if (split_err_q && !rd_err_q.valid && !rs_err_q.valid) begin
        split_err_q <= 1'b0;
      end
      if (split) begin
        split_err_q <= 1'b1;
        split_id_q  <= rd_id;
      end

      err_q <= rd_err_q.valid ? rd_err_q : rs_err_q.valid ? rs_err_q : split_err;
      err_num_q <= err_num_t'(rd_err_q.valid || rs_err_q.valid || split_err_q)
                   + err_num_t'(rs_err_drop) + err_num_t'(split_err_drop);
    end
  end

  always_comb begin
    split_err       = '0;
    split_err.valid = split_err_q;
    split_err.cause = ERR_FAB_MARK_SPLIT;
    split_err.addr  = PaW'(split_id_q);
  end

  assign err_o = '{num: err_num_q, rep: err_q};

  // EVENTS
  ev_vec_t ev_q;

  assign ack_marked = srsp_valid_o && srsp_ready_i && (srsp_o.victim_marks != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ev_q <= '0;
    end else begin
      ev_q                       <= '0;
      ev_q[EV_BAD_FABRIC]        <= EvCntW'(split);
      ev_q[EV_RSX_MARKED_NOTICE] <= EvCntW'(ack_marked);
    end
  end

  assign ev_o = ev_q;

  // ASSERTIONS
  `TN_ASSERT(UncachedOnlyDemand, unc_accept |-> pick_id[UncPick] < MshrIdW'(NumDemandMshr))
  `TN_ASSERT(GrantInstallOnlyWaiting,
             upg_done_hit |-> mshr_q[inst_done_i.mshr].phase == MS_UPG_WAIT)
  `TN_ASSERT(UpgradeAckOut, upg_ack_sent |-> mshr_q[upg_ack_out_q].phase == MS_UPG_ACK_OUT)
  `TN_ASSERT(ReissueIsUpgrade, push[PushRe] |-> mshr_q[upg_ack_out_q].op == REQ_UPGRADE)
  `TN_ASSERT_KNOWN(OwnRspValidKnown, own_rsp_o.valid)
  `TN_ASSERT_KNOWN(MshrDoneKnown, mshr_done_o.valid)
  `TN_ASSERT_KNOWN(UncStReadyKnown, unc_st_ready_o)
  `TN_ASSERT_KNOWN(RdatValidKnown, rdat_valid_i)
  `TN_ASSERT_KNOWN(RspValidKnown, rsp_valid_i)
  `TN_ASSERT_KNOWN(ErrValidKnown, err_o.rep.valid)
  `TN_ASSERT(ErrCountWithReport, err_o.rep.valid |-> err_o.num != '0)
  for (genvar m = 0; m < NumMshr; m++) begin : g_mshr_checks
    `TN_ASSERT(CountBounded, mshr_q[m].count <= CountW'(MergeMax))
    // Waiting loads leave an entry only with its last beat, for the slot
    `TN_ASSERT(WaitersHandedToSlot,
               mshr_q[m].phase != MS_FREE && mshr_d[m].phase == MS_FREE && mshr_d[m].count != '0
               |-> rd_done && rd_id == MshrIdW'(m))
    `TN_ASSERT(OwnershipMaySibEvict, mshr_q[m].phase != MS_FREE
                                     && mshr_q[m].op inside {REQ_READ_UNIQUE, REQ_UPGRADE}
                                     |-> mshr_q[m].sib_evict)
    `TN_ASSERT(PrefetchNoSibEvict, mshr_q[m].phase != MS_FREE && mshr_q[m].prefetch
                                   |-> !mshr_q[m].sib_evict)
    if (m >= NumDemandMshr) begin : g_pf
      `TN_ASSERT(PrefetchOnlyReadShared,
                 mshr_q[m].phase != MS_FREE |-> mshr_q[m].op == REQ_READ_SHARED)
    end
  end
  `TN_COVER(PromoteMshr, mjoin[0] && mshr_q[mjoin_id[0]].prefetch)
  `TN_COVER(UpgradeReissue, push[PushRe])
  `TN_COVER(UpgradeReread, upg_reread)
  `TN_COVER(OwnDone, own_done_o.valid)
  `TN_ASSERT(OwnDoneLive, own_done_o.valid |-> own_live_o[own_done_o.mshr])
  `TN_ASSERT(OwnDoneOnce, own_done_o.valid |=> !own_live_o[$past(own_done_o.mshr)])
  `TN_COVER(VictimWithUpgrade, evict_upgrade_o)

`ifndef TN_ASSERT_OFF
  // The early compare gives what a compare with evict_i would give
  logic evict_upgrade_now;

  always_comb begin
    evict_upgrade_now = 1'b0;
    for (int m = 0; m < NumMshr; m++) begin
      if (evict_i.valid && upg_live[m] && mshr_q[m].line == evict_i.line) begin
        evict_upgrade_now = 1'b1;
      end
    end
  end

  `TN_ASSERT(EvictAnnounced, evict_i.valid |-> $past(evict_next_i.valid)
                                           && $past(evict_next_i.line) == evict_i.line)
  `TN_ASSERT(EvictUpgradeEarly, evict_upgrade_o == evict_upgrade_now)
`endif
  for (genvar m = 0; m < NumMshr; m++) begin : g_rs_checks
    `TN_ASSERT(RsBitOnlyFromTrack, (mshr_d[m].rs_bit & ~mshr_q[m].rs_bit & ~rs_track_i) == '0)
    `TN_ASSERT(RsBitRisesAtAlloc, (mshr_d[m].rs_bit & ~mshr_q[m].rs_bit) != '0 |-> alloc_hit[m])
    `TN_ASSERT(RsBitPulseClears, (mshr_d[m].rs_bit & pulse) == '0)
  end
  `TN_ASSERT(VictimMarksOnlyWithNotice,
             srsp_valid_o && (srsp_o.victim_marks != '0) |-> srsp_o.victim_valid)
  `TN_ASSERT(SplitOnlyOnCacheableRead, split |-> rd_done && is_cacheable_op(rd_mshr.op))
  `TN_COVER(SplitAnswer, split)
  `TN_COVER(MarkedNoticeSent, ack_marked)
  `TN_COVER(SplitAndPoison, split && rdat_i.poison)

endmodule
