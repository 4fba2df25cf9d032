`define LEAD tn_tb_top.u_core
`define SIBLING tn_tb_top.u_core1

// Thread 0's instance drives the load, store, retire and squash ports and keeps the LQ for both
// threads. Each thread's instance drives its own transaction port.
module tn_core_bfm
  import tn_pkg::*;
  import tn_tb_pkg::*;
#(
  parameter int unsigned Thread = 0
) (
  input  logic                                  clk_i,
  input  logic                                  rst_ni,

  // LOADS
  output logic      [NumLdPorts-1:0]            ld_req_valid_o,
  input  logic      [NumLdPorts-1:0]            ld_req_ready_i,
  output ld_req_t   [NumLdPorts-1:0]            ld_req_o,
  input  logic      [NumLdPorts-1:0]            ld_rsp_valid_i,
  input  ld_rsp_t   [NumLdPorts-1:0]            ld_rsp_i,
  input  logic      [NumLdPorts-1:0]            ld_cor_valid_i,
  input  ld_cor_t   [NumLdPorts-1:0]            ld_cor_i,

  // STORES
  output logic                                  st_req_valid_o,
  input  logic                                  st_req_ready_i,
  output st_req_t                               st_req_o,
  input  logic                                  st_idle_i,

  // RETIRE, SQUASH AND NOTICES
  output logic      [NumRetire-1:0]             ret_valid_o,
  output logic      [NumRetire-1:0][LqIdW-1:0]  ret_lq_id_o,
  output logic                                  sq_valid_o,
  output logic      [LqDepth-1:0]               sq_mask_o,
  input  logic                                  ntc_valid_i,
  input  logic      [LqDepth-1:0]               ntc_mask_i,

  // TRANSACTIONS
  output logic                                  txn_cmd_valid_o,
  input  logic                                  txn_cmd_ready_i,
  output txn_cmd_t                              txn_cmd_o,
  input  logic                                  txn_rsp_valid_i,
  input  txn_rsp_t                              txn_rsp_i,
  output logic                                  txn_abort_ack_o
);

  // ===========================================================================
  // KNOBS
  // ===========================================================================
  int unsigned retire_min = 2;
  int unsigned retire_max = 20;
  int unsigned squash_delay_max = 12;
  bit          auto_ack = 1;
  int unsigned ack_min = 2;
  int unsigned ack_max = 10;
  bit          allow_uncorr = 0;
  bit          allow_poison = 0;
  bit          check_latency = 1;
  bit          hold_retire = 0;  // tests that retire by hand
  bit          park_next = 0;  // the next loads stay unretired
  bit          judge_all = 0;  // check every command against the model, not only TSUSPEND and TRESUME
  bit          resume_before_ack = 0;  // an abort while suspended is acted on at TRESUME, then acknowledged
  bit          nonspec_reissue = 1;  // a suspended load replayed with RPL_TXN goes again as nonspec
  logic [LqDepth-1:0] squash_with_request = '0;  // squashed in the cycle its request is driven
  longint unsigned cmd_hold_until = 0;  // a command is not driven before this cycle

  // ===========================================================================
  // LOAD QUEUE
  // ===========================================================================
  typedef enum int unsigned {
    LQ_FREE,
    LQ_QUEUED,
    LQ_FLIGHT,
    LQ_WAIT,
    LQ_DONE,
    LQ_QUARANTINE
  } lq_state_e;

  typedef struct {
    lq_state_e       state;
    int unsigned     port;
    logic [PaW-1:0]  addr;
    size_e           size;
    bit              txn;
    bit              susp;
    bit              nonspec;
    bit              uncached;
    logic [PcW-1:0]  pc;
    bit              wrong_path;
    bit              parked;  // held unretired until the test lets it go
    bit              noticed;
    bit              needs_notice;
    bit              forwarded;
    bit              first_rsp;
    thread_t         thread;
    longint unsigned accepted;
    longint unsigned answered;
    longint unsigned retire_at;
    longint unsigned free_at;
    ld_kind_e        kind;
    ld_err_e         err;
    logic [63:0]     data;
    int unsigned     replays;
    int unsigned     tag;  // caller's handle
    longint unsigned retired_at;
  } lq_t;

  typedef struct {
    int unsigned     lq;
    longint unsigned due;
  } flight_t;

  lq_t         lq[LqDepth];
  int unsigned issue_q[NumLdPorts][$];
  flight_t     flight[NumLdPorts][$];
  flight_t     cor_due[NumLdPorts][$];
  st_req_t     store_q[$];
  int unsigned retire_q[$];
  logic [LqDepth-1:0] squash_pending;
  int unsigned next_tag;

  // Results by caller handle
  ld_kind_e    result_kind[int unsigned];
  ld_err_e     result_err[int unsigned];
  logic [63:0] result_data[int unsigned];
  bit          result_rpl_txn[int unsigned];  // the load met the transaction's data at least once
  bit          result_woke[int unsigned];  // the load was answered after a MISS at least once
  longint unsigned result_latency[int unsigned];

  // STATISTICS
  int unsigned hits, misses, errors, notices, retires, squashes, loads_accepted, stores_accepted;
  int unsigned replay_count[8];
  int unsigned corrections;
  int unsigned replay_cycles[8];
  int unsigned retire_races;  // cycles with at least one replay of the cause
  bit          in_reset;
  logic [7:0]  replay_seen;
  int unsigned wakeups;

  // TRANSACTIONS
  bit          cmd_busy;
  bit          cmd_send;
  bit          cmd_taken;
  int          driven_lq[NumLdPorts];
  txn_cmd_e    cmd_kind;
  bit          cmd_answered;
  txn_rsp_t    cmd_rsp;
  bit          aborted_wait;
  longint unsigned ack_at;
  txn_rsp_t    txn_log[$];
  longint unsigned txn_log_at[$];  // cycle of each response in txn_log
  int unsigned model_depth;

  // SUSPEND AND RESUME
  bit          judge_now;
  bit          expect_valid;  // a response is due in the next cycle for the command judged
  longint unsigned expect_edge;
  tn_ref_model::cmd_expect_t expected;
  bit          ack_driven;  // the acknowledgement is on the port in this cycle
  bit          abort_unacked;
  bit          internal_cmd;  // a TRESUME the model sends on its own before acknowledging
  int unsigned rpl_txn_seen;
  int unsigned rpl_txn_nonspec;
  int unsigned mode_aborts;  // ABORT responses that also answered a TSUSPEND or TRESUME
  txn_rsp_t    mode_log[$];  // responses to TSUSPEND and TRESUME
  longint unsigned mode_log_at[$];
  longint unsigned last_ack_at;
  longint unsigned cmd_taken_at;
  bit          extra_send;  // a second command, sent while an outermost TEND waits for its commit
  txn_cmd_e    extra_kind;
  int unsigned illegal_mode_aborts;  // illegal TSUSPEND or TRESUME answered by an ABORT of the same cycle

  function automatic void lq_reset();
    for (int i = 0; i < LqDepth; i++) begin
      lq[i].state = LQ_FREE;
      lq[i].noticed = 0;
      lq[i].needs_notice = 0;
      lq[i].replays = 0;
    end
    for (int p = 0; p < NumLdPorts; p++) begin
      issue_q[p].delete();
      flight[p].delete();
      cor_due[p].delete();
    end
    store_q.delete();
    retire_q.delete();
    squash_pending = '0;
    squash_with_request = '0;
    cmd_busy = 0;
    cmd_send = 0;
    cmd_kind = TCMD_BEGIN;
    aborted_wait = 0;
    judge_now = 0;
    expect_valid = 0;
    ack_driven = 0;
    abort_unacked = 0;
    internal_cmd = 0;
    extra_send = 0;
    cmd_hold_until = 0;
    foreach (driven_lq[p]) driven_lq[p] = -1;
    model_depth = 0;
  endfunction

  initial lq_reset();

  // ===========================================================================
  // CALLS FROM TESTS
  // ===========================================================================
  function automatic int free_lq();
    int start;
    start = int'(rnd(LqDepth));
    for (int k = 0; k < LqDepth; k++) begin
      int i;
      i = (start + k) % LqDepth;
      if (lq[i].state == LQ_FREE) return i;
    end
    return -1;
  endfunction

  function automatic int unsigned free_count();
    int unsigned n;
    n = 0;
    foreach (lq[i]) if (lq[i].state == LQ_FREE) n++;
    return n;
  endfunction

  // Queue a load; returns a handle for its result, or -1 when no LQ id is free
  function automatic int load(int unsigned port, logic [PaW-1:0] addr, size_e size, bit txn = 0, bit uncached = 0,
                              bit wrong_path = 0, logic [PcW-1:0] pc = '0, int forced_lq = -1, bit susp = 0,
                              bit nonspec = 0, thread_t thread = Thread);
    int i;
    if (Thread != 0) return `LEAD.load(port, addr, size, txn, uncached, wrong_path, pc, forced_lq, susp, nonspec, thread);
    i = forced_lq >= 0 ? forced_lq : free_lq();
    if (i < 0) return -1;
    lq[i].state = LQ_QUEUED;
    lq[i].port = port;
    lq[i].addr = addr;
    lq[i].size = size;
    lq[i].txn = txn;
    lq[i].susp = susp;
    lq[i].nonspec = nonspec;
    lq[i].uncached = uncached;
    lq[i].pc = pc;
    lq[i].wrong_path = wrong_path;
    lq[i].parked = park_next;
    lq[i].noticed = 0;
    lq[i].needs_notice = 0;
    lq[i].forwarded = 0;
    lq[i].first_rsp = 1;
    lq[i].replays = 0;
    lq[i].thread = thread;
    lq[i].tag = next_tag++;
    issue_q[port].push_back(i);
    return int'(lq[i].tag);
  endfunction

  function automatic void store(logic [PaW-1:0] addr, logic [63:0] data, logic [7:0] be, bit txn = 0,
                                bit uncached = 0, bit susp = 0, thread_t thread = Thread);
    st_req_t s;
    if (Thread != 0) begin
      `LEAD.store(addr, data, be, txn, uncached, susp, thread);
      return;
    end
    s.addr = addr;
    s.data = data;
    s.be = be;
    s.txn = txn;
    s.susp = susp;
    s.uncached = uncached;
    s.thread = thread;
    store_q.push_back(s);
  endfunction

  // A suspended load waits while an older transactional store to its bytes is still queued,
  // so that the cache sees the store and replays the load
  function automatic bit txn_store_queued(logic [PaW-1:0] addr, size_e size, thread_t thread);
    foreach (store_q[k])
      if (store_q[k].thread == thread && store_q[k].txn && !store_q[k].susp &&
          store_q[k].addr[PaW-1:3] == addr[PaW-1:3])
        for (int b = 0; b < size_bytes(size); b++) if (store_q[k].be[int'(addr[2:0]) + b]) return 1;
    return 0;
  endfunction

  // Loads of the thread that have not yet retired or been squashed
  function automatic int unsigned open_loads(thread_t thread);
    int unsigned n;
    n = 0;
    foreach (lq[i]) if (lq[i].thread == thread && lq[i].state inside {LQ_QUEUED, LQ_FLIGHT, LQ_WAIT, LQ_DONE}) n++;
    return n;
  endfunction

  function automatic bit is_waiting(int tag);
    int i;
    i = lq_of_tag(tag);
    return i >= 0 && lq[i].state == LQ_WAIT;
  endfunction

  function automatic bit id_free(int unsigned i);
    return lq[i].state == LQ_FREE;
  endfunction

  function automatic bit answered_hit(int unsigned i);
    return lq[i].state == LQ_DONE && lq[i].kind == LD_HIT;
  endfunction

  function automatic int unsigned stores_queued(thread_t thread);
    int unsigned n;
    n = 0;
    foreach (store_q[k]) if (store_q[k].thread == thread) n++;
    return n;
  endfunction

  function automatic void squash(logic [LqDepth-1:0] mask);
    squash_pending |= mask;
  endfunction

  function automatic void retire_now(int unsigned id);
    retire_q.push_back(id);
  endfunction

  function automatic bit result_ready(int tag);
    return result_kind.exists(tag);
  endfunction

  function automatic int unsigned in_flight();
    int unsigned n;
    n = 0;
    foreach (lq[i]) if (lq[i].state inside {LQ_QUEUED, LQ_FLIGHT, LQ_WAIT}) n++;
    return n;
  endfunction

  function automatic int unsigned outstanding();
    int unsigned n;
    n = 0;
    foreach (lq[i]) if (!(lq[i].state inside {LQ_FREE, LQ_QUARANTINE})) n++;
    return n + store_q.size();
  endfunction

  // Neither retired nor squashed
  function automatic bit tag_open(int tag);
    int i;
    i = lq_of_tag(tag);
    return i >= 0 && lq[i].state inside {LQ_QUEUED, LQ_FLIGHT, LQ_WAIT, LQ_DONE};
  endfunction

  function automatic int lq_of_tag(int tag);
    foreach (lq[i]) if (lq[i].state != LQ_FREE && lq[i].tag == tag) return i;
    return -1;
  endfunction

  // Called by the L2 when it has taken a line from this L1 by SnpInvalid
  function automatic void line_lost(line_addr_t line);
    foreach (lq[i])
      if (lq[i].state == LQ_DONE && lq[i].kind == LD_HIT && !lq[i].forwarded && !lq[i].uncached &&
          line_of(lq[i].addr) == line && lq[i].answered < cycle)
        lq[i].needs_notice = 1;
  endfunction

  function automatic void retire_txn_read(int unsigned i);
    tn_ref_model::retired_txn_load(line_of(lq[i].addr), lq[i].thread);
    if (!lq[i].forwarded) tn_ref_model::retired_read(lq[i].thread, lq[i].addr, lq[i].size, lq[i].data, i);
  endfunction

  // ===========================================================================
  // RESPONSES
  // ===========================================================================
  function automatic bit misaligned(logic [PaW-1:0] addr, size_e size);
    return (addr & (size_bytes(size) - 1)) != 0;
  endfunction

  function automatic void finish(int unsigned i, ld_kind_e kind, ld_err_e err, logic [63:0] data);
    lq[i].kind = kind;
    lq[i].err = err;
    lq[i].data = data;
    lq[i].answered = cycle;
    lq[i].state = LQ_DONE;
    lq[i].retire_at = cycle + rnd_range(retire_min, retire_max);
    result_kind[lq[i].tag] = kind;
    result_err[lq[i].tag] = err;
    result_data[lq[i].tag] = data;
    result_latency[lq[i].tag] = cycle - lq[i].accepted;
    if (lq[i].wrong_path) begin
      lq[i].retire_at = cycle + rnd(squash_delay_max);
    end
  endfunction

  function automatic void response(int unsigned p, ld_rsp_t r, bit wakeup);
    int unsigned i;
    i = r.lq_id;
    if (lq[i].state == LQ_QUARANTINE) return;
    if (!(lq[i].state inside {LQ_FLIGHT, LQ_WAIT})) begin
      fail($sformatf("port %0d response %s for LQ %0d that is not outstanding", p, r.kind.name(), i));
      return;
    end
    if (lq[i].port != p) fail($sformatf("LQ %0d answered on port %0d, issued on %0d", i, p, lq[i].port));
    tn_ref_model::trace(line_of(lq[i].addr), $sformatf("LQ %0d answered %s %s%s", i, r.kind.name(), r.replay.name(),
                                                     wakeup ? " after waiting" : ""));
    if (!wakeup && r.kind != LD_REPLAY) tn_ref_model::first_answer(i, r.kind);
    if (wakeup) result_woke[lq[i].tag] = 1;
    // A waiting load may also be sent back when its replay meets a W line it may not read
    if (wakeup && r.kind != LD_HIT && r.kind != LD_ERROR && !(r.kind == LD_REPLAY && r.replay == RPL_TXN))
      fail($sformatf("waiting LQ %0d answered %s %s", i, r.kind.name(), r.replay.name()));
    case (r.kind)
      LD_HIT: begin
        if (misaligned(lq[i].addr, lq[i].size)) fail($sformatf("misaligned load LQ %0d answered HIT", i));
        else if (lq[i].uncached && lq[i].first_rsp) fail($sformatf("uncached load LQ %0d hit without a miss", i));
        else begin
          if (wakeup) tn_ref_model::susp_wakeup(i);
          tn_ref_model::load_hit(i, r.data);
          if (!lq[i].forwarded && !lq[i].uncached &&
              tn_ref_model::stale_read(lq[i].addr, lq[i].size, r.data, lq[i].thread, tn_ref_model::read_upto[i]))
            lq[i].needs_notice = 1;
        end
        hits++;
        if (wakeup) wakeups++;
        finish(i, LD_HIT, LDERR_NONE, r.data);
      end
      LD_MISS: begin
        misses++;
        if (misaligned(lq[i].addr, lq[i].size)) fail($sformatf("misaligned load LQ %0d answered MISS", i));
        lq[i].state = LQ_WAIT;
        lq[i].first_rsp = 0;
      end
      LD_REPLAY: begin
        replay_count[r.replay]++;
        replay_seen[r.replay] = 1'b1;
        if (r.replay == RPL_NONE) fail($sformatf("REPLAY of LQ %0d with no cause", i));
        if (r.replay == RPL_TXN) begin
          rpl_txn_seen++;
          if (lq[i].nonspec) rpl_txn_nonspec++;
          result_rpl_txn[lq[i].tag] = 1;
          tn_ref_model::rpl_txn_check(i, lq[i].nonspec);
        end
        tn_ref_model::window_close(i);
        lq[i].replays++;
        // A wrong-path load that met the transaction's data is squashed, never issued as nonspec
        if (r.replay == RPL_TXN && lq[i].wrong_path) begin
          finish(i, LD_REPLAY, LDERR_NONE, '0);
          return;
        end
        if (r.replay == RPL_TXN && nonspec_reissue) lq[i].nonspec = 1;
        if (lq[i].replays > 2000) fail($sformatf("LQ %0d replayed 2000 times", i));
        lq[i].state = LQ_QUEUED;
        issue_q[p].push_back(i);
      end
      LD_ERROR: begin
        errors++;
        tn_ref_model::window_close(i);
        check_error(i, r.err);
        finish(i, LD_ERROR, r.err, '0);
      end
      default: ;
    endcase
  endfunction

  function automatic void check_error(int unsigned i, ld_err_e err);
    bit ok;
    line_addr_t line;
    line = line_of(lq[i].addr);
    if (misaligned(lq[i].addr, lq[i].size)) begin
      check(err == LDERR_MISALIGNED, $sformatf("misaligned load LQ %0d gave %s", i, err.name()));
      return;
    end
    case (err)
      LDERR_POISON: ok = allow_poison || tn_tb_top.u_l2.poison_lines.exists(line);
      LDERR_UNCORR: ok = allow_uncorr;
      LDERR_UNCACHEABLE:
      ok = lq[i].uncached && (tn_ref_model::thread_active(lq[i].thread) || (lq[i].txn && !lq[i].susp));
      default: ok = 0;
    endcase
    check(ok, $sformatf("load LQ %0d addr %h answered ERROR %s", i, lq[i].addr, err.name()));
    if (err == LDERR_UNCORR) tn_ref_model::uncorr_found(line);
    tn_ref_model::load_error_seen(lq[i].thread, err, lq[i].txn, lq[i].susp, lq[i].uncached);
    tn_ref_model::late_error(i, lq[i].thread, err, lq[i].txn, lq[i].susp, lq[i].uncached);
  endfunction

  function automatic void correction(int unsigned p, ld_cor_t c);
    int unsigned i;
    ld_rsp_t r;
    i = c.lq_id;
    corrections++;
    if (lq[i].state == LQ_QUARANTINE) return;
    r.lq_id = c.lq_id;
    r.kind = LD_HIT;
    r.replay = RPL_NONE;
    r.err = LDERR_NONE;
    r.data = c.data;
    response(p, r, lq[i].state == LQ_WAIT);
  endfunction

  // ===========================================================================
  // TRANSACTION RESPONSES
  // ===========================================================================
  function automatic bit answers_command(txn_rsp_t r);
    if (!cmd_busy || cmd_answered) return 0;
    if (r.kind != TRSP_ABORT) return 1;
    // An abort decided in the cycle the command was taken answers it, whatever its cause
    if (cmd_taken && cycle == cmd_taken_at + 1) return 1;
    case (cmd_kind)
      TCMD_END: return model_depth == 1;
      TCMD_ABORT: return r.cause == CAUSE_EXPLICIT;
      TCMD_BEGIN: return r.cause == CAUSE_NEST;
      default: return 0;
    endcase
  endfunction

  function automatic bit mode_command(txn_cmd_e cmd);
    return cmd inside {TCMD_SUSPEND, TCMD_RESUME};
  endfunction

  // The response in the cycle after a judged command answers it
  function automatic void check_answer(txn_rsp_t r);
    string what;
    what = $sformatf("%s (%s) answered %s cause %s depth %0d mode %s", expected.cmd.name(), expected.row, r.kind.name(),
                     r.cause.name(), r.depth, r.mode.name());
    checks++;
    if (r.kind == TRSP_ABORT && expected.kind != TRSP_ABORT) begin
      // An abort decided in the cycle the command was taken answers it too
      if (!expected.active) fail($sformatf("%s, but no transaction was active to abort", what));
      else if (r.mode != expected.abort_mode || r.depth != 0)
        fail($sformatf("%s, expected an ABORT to carry mode %s at depth 0", what, expected.abort_mode.name()));
      if (r.mode != TMODE_NONE) mode_aborts++;
      if (expected.kind == TRSP_ILLEGAL && mode_command(expected.cmd)) illegal_mode_aborts++;
      return;
    end
    if (r.kind != expected.kind) begin
      fail($sformatf("%s, expected %s", what, expected.kind.name()));
      return;
    end
    case (r.kind)
      TRSP_ABORT: begin
        if (expected.cause != CAUSE_NONE && r.cause != expected.cause && !tn_ref_model::outranks(r.cause, expected.cause))
          fail($sformatf("%s, expected cause %s", what, expected.cause.name()));
        if (r.mode != expected.abort_mode || r.depth != 0)
          fail($sformatf("%s, expected mode %s at depth 0", what, expected.abort_mode.name()));
      end
      TRSP_ILLEGAL:
      if (r.cause != CAUSE_ILLEGAL || r.mode != TMODE_NONE || r.depth != expected.depth)
        fail($sformatf("%s, expected cause CAUSE_ILLEGAL depth %0d mode TMODE_NONE", what, expected.depth));
      TRSP_COMMIT: ;
      default:
      if (r.depth != expected.depth || r.mode != expected.mode)
        fail($sformatf("%s, expected depth %0d mode %s", what, expected.depth, expected.mode.name()));
    endcase
  endfunction

  function automatic void txn_response(txn_rsp_t r);
    bit judged;
    txn_log.push_back(r);
    txn_log_at.push_back(cycle);
    note($sformatf("thread %0d transaction response %s cause %s depth %0d mode %s", Thread, r.kind.name(),
                   r.cause.name(), r.depth, r.mode.name()));
    judged = expect_valid && cycle == expect_edge + 1;
    if (judged) begin
      expect_valid = 0;
      check_answer(r);
      if (mode_command(expected.cmd)) begin
        mode_log.push_back(r);
        mode_log_at.push_back(cycle);
      end
    end else if (r.mode != TMODE_NONE) fail($sformatf("response %s carries mode %s with no TSUSPEND or TRESUME taken",
                                                      r.kind.name(), r.mode.name()));
    if (internal_cmd && judged) begin
      internal_cmd = 0;
      cmd_busy = 0;
    end else if (judged && cmd_busy && !cmd_answered) begin
      cmd_answered = 1;
      cmd_rsp = r;
    end else if (cmd_busy && mode_command(cmd_kind)) begin
      // Only the response in the cycle after it was taken answers a mode command
    end else if (answers_command(r)) begin
      cmd_answered = 1;
      cmd_rsp = r;
    end
    case (r.kind)
      TRSP_BEGIN: begin
        tn_ref_model::txn_begin_seen(r.depth, Thread);
        model_depth = r.depth;
      end
      TRSP_NESTED_END: begin
        tn_ref_model::txn_depth_seen(r.depth, Thread);
        model_depth = r.depth;
      end
      TRSP_COMMIT: begin
        tn_ref_model::txn_commit_seen(Thread);
        model_depth = 0;
      end
      TRSP_ABORT: begin
        tn_ref_model::txn_abort_seen(r.cause, Thread);
        model_depth = 0;
        `LEAD.drop_txn_work(Thread);
        if (auto_ack) abort_unacked = 1;
      end
      default: ;
    endcase
  endfunction

  // After an abort the thread drops its transactional loads and stores. Suspended ones run on.
  function automatic void drop_txn_work(thread_t thread);
    for (int k = store_q.size() - 1; k >= 0; k--)
      if (store_q[k].thread == thread && store_q[k].txn && !store_q[k].susp) store_q.delete(k);
    foreach (lq[i])
      if (lq[i].thread == thread && lq[i].txn && !lq[i].susp &&
          lq[i].state inside {LQ_QUEUED, LQ_FLIGHT, LQ_WAIT, LQ_DONE}) begin
        if (lq[i].state == LQ_QUEUED) begin
          for (int p = 0; p < NumLdPorts; p++)
            for (int k = issue_q[p].size() - 1; k >= 0; k--) if (issue_q[p][k] == i) issue_q[p].delete(k);
          lq[i].state = LQ_FREE;
          result_kind[lq[i].tag] = LD_REPLAY;
        end else squash_pending[i] = 1'b1;
      end
  endfunction

  task automatic txn_command(txn_cmd_e cmd, output txn_rsp_t rsp, input int unsigned timeout = 4000);
    longint unsigned start;
    if (cmd == TCMD_BEGIN) tn_ref_model::txn_begin_sent(Thread);
    if (cmd == TCMD_ABORT) tn_ref_model::txn_abort_sent(Thread);
    while (cmd_busy) @(posedge clk_i);
    cmd_busy = 1;
    cmd_kind = cmd;
    cmd_answered = 0;
    cmd_taken = 0;
    cmd_send = 1;
    start = cycle;
    while (!cmd_taken && cycle - start < timeout) @(posedge clk_i);
    if (!cmd_taken) fail($sformatf("%s not taken", cmd.name()));
    start = cycle;
    while (!cmd_answered && cycle - start < timeout) @(posedge clk_i);
    if (!cmd_answered) fail($sformatf("no response to %s", cmd.name()));
    rsp = cmd_rsp;
    cmd_busy = 0;
  endtask

  // ===========================================================================
  // CYCLE
  // ===========================================================================
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      if (!in_reset) lq_reset();
      in_reset <= 1'b1;
      ld_req_valid_o <= '0;
      ld_req_o <= '0;
      st_req_valid_o <= 1'b0;
      st_req_o <= '0;
      ret_valid_o <= '0;
      ret_lq_id_o <= '0;
      sq_valid_o <= 1'b0;
      sq_mask_o <= '0;
      txn_cmd_valid_o <= 1'b0;
      txn_cmd_o <= '0;
      txn_abort_ack_o <= 1'b0;
    end else begin
      in_reset <= 1'b0;
      if (Thread == 0) cycle_work();
    end
  end

  // The transaction port of this instance's thread, and its store side's idle flag
  task automatic port_work();
    // An idle store side has drained every store of the thread taken two or more cycles ago
    if (st_idle_i) tn_ref_model::stores_drained(cycle - 2, Thread);

    // TRANSACTION COMMANDS AND RESPONSES
    if (txn_cmd_valid_o && txn_cmd_ready_i) begin
      if (cmd_send) begin
        cmd_taken = 1;
        cmd_send = 0;
      end else extra_send = 0;
      judge_now = 1;
      cmd_taken_at = cycle;
    end
    if (txn_rsp_valid_i) txn_response(txn_rsp_i);
    if (expect_valid && cycle > expect_edge + 1) begin
      expect_valid = 0;
      fail($sformatf("%s (%s) got no response in the cycle after it was taken", expected.cmd.name(), expected.row));
    end

    // The command is judged against the state after this edge's response and before an
    // acknowledgement on the port in the same cycle, which applies after it.
    if (judge_now) begin
      judge_now = 0;
      expected = tn_ref_model::txn_command_taken(txn_cmd_o.cmd, ack_driven, Thread);
      if (mode_command(txn_cmd_o.cmd) || judge_all || expected.flag_before) begin
        if (!(expected.cmd == TCMD_END && expected.kind == TRSP_COMMIT)) begin
          expect_valid = 1;
          expect_edge = cycle;
        end
      end
    end
    if (ack_driven) tn_ref_model::txn_ack_applied(Thread);
    ack_driven = 0;
    if (abort_unacked) begin
      if (resume_before_ack && tn_ref_model::thread_suspended(Thread)) begin
        if (!cmd_busy) begin
          cmd_busy = 1;
          internal_cmd = 1;
          cmd_kind = TCMD_RESUME;
          cmd_answered = 0;
          cmd_taken = 0;
          cmd_send = 1;
        end
      end else if (!internal_cmd) begin
        abort_unacked = 0;
        aborted_wait = 1;
        ack_at = cycle + rnd_range(ack_min, ack_max);
      end
    end

    txn_cmd_valid_o <= (cmd_send || extra_send) && !(txn_cmd_valid_o && txn_cmd_ready_i) && cycle >= cmd_hold_until;
    txn_cmd_o.cmd <= !cmd_send && extra_send ? extra_kind : cmd_kind;
    txn_abort_ack_o <= 1'b0;
    if (aborted_wait && cycle >= ack_at) begin
      aborted_wait = 0;
      txn_abort_ack_o <= 1'b1;
      ack_driven = 1;
      last_ack_at = cycle;
      tn_ref_model::txn_ack_sent(Thread);
    end
    tn_ref_model::susp_tick(Thread);
  endtask

  // A store of one thread is known to be in the cache. Loads of the other thread that read its
  // line before it was written must get a notice before they retire.
  function automatic void sibling_drains();
    while (tn_ref_model::known_drains.size() != 0) begin
      tn_ref_model::store_t s;
      s = tn_ref_model::known_drains.pop_front();
      foreach (lq[i])
        if (lq[i].state == LQ_DONE && lq[i].kind == LD_HIT && lq[i].thread != s.thread && !lq[i].forwarded &&
            !lq[i].uncached && line_of(lq[i].addr) == line_of(s.addr) &&
            longint'(s.seq) > tn_ref_model::read_upto[i] &&
            tn_ref_model::stale_against(lq[i].addr, lq[i].size, lq[i].data, s)) begin
          lq[i].needs_notice = 1;
          tn_ref_model::trace(line_of(s.addr), $sformatf("LQ %0d of thread %0d read the line before a store of thread %0d",
                                                       i, lq[i].thread, s.thread));
        end
    end
  endfunction

  task automatic cycle_work();
    logic [LqDepth-1:0] squash_now;
    logic [LqDepth-1:0] with_request;
    int unsigned retired;

    replay_seen = '0;

    // LOAD HANDSHAKES OF THE EDGE
    for (int p = 0; p < NumLdPorts; p++)
      if (ld_req_valid_o[p] && ld_req_ready_i[p] && driven_lq[p] >= 0) begin
        int unsigned i;
        flight_t f;
        i = driven_lq[p];
        for (int k = issue_q[p].size() - 1; k >= 0; k--) if (issue_q[p][k] == i) issue_q[p].delete(k);
        if (lq[i].state == LQ_FREE) squash_pending[i] = 1'b1;
        lq[i].state = LQ_FLIGHT;
        lq[i].accepted = cycle;
        lq[i].noticed = 0;
        lq[i].needs_notice = 0;
        lq[i].forwarded = tn_ref_model::covered_by_store(lq[i].addr, lq[i].size, lq[i].thread);
        loads_accepted++;
        tn_ref_model::window_open(i, p, lq[i].addr, lq[i].size, lq[i].txn, lq[i].uncached, lq[i].susp,
                                  lq[i].nonspec, lq[i].thread);
        f.lq = i;
        f.due = cycle + 3;
        flight[p].push_back(f);
        if (squash_with_request[i]) begin
          squash_with_request[i] = 1'b0;
          tn_ref_model::window_close(i);
          void'(flight[p].pop_back());
          result_kind[lq[i].tag] = LD_REPLAY;
          result_err[lq[i].tag] = LDERR_NONE;
          result_data[lq[i].tag] = '0;
          result_latency[lq[i].tag] = 0;
          lq[i].state = LQ_QUARANTINE;
          lq[i].free_at = cycle + 8;
          squashes++;
        end
      end

    // RESPONSES
    for (int p = 0; p < NumLdPorts; p++) begin
      bit head_due;
      head_due = flight[p].size() != 0 && flight[p][0].due == cycle;
      if (ld_rsp_valid_i[p]) begin
        if (head_due && ld_rsp_i[p].lq_id == flight[p][0].lq) begin
          void'(flight[p].pop_front());
          response(p, ld_rsp_i[p], 0);
          head_due = 0;
        end else response(p, ld_rsp_i[p], 1);
      end
      if (head_due) begin
        flight_t f;
        f = flight[p].pop_front();
        f.due = cycle + 1;
        cor_due[p].push_back(f);
      end
      if (flight[p].size() != 0 && flight[p][0].due < cycle) begin
        fail($sformatf("port %0d lost the response slot of LQ %0d", p, flight[p][0].lq));
        void'(flight[p].pop_front());
      end
      if (ld_cor_valid_i[p]) begin
        if (cor_due[p].size() != 0 && cor_due[p][0].due == cycle && cor_due[p][0].lq == ld_cor_i[p].lq_id)
          void'(cor_due[p].pop_front());
        else if (lq[ld_cor_i[p].lq_id].state != LQ_WAIT && lq[ld_cor_i[p].lq_id].state != LQ_QUARANTINE)
          fail($sformatf("port %0d correction for LQ %0d out of its slot", p, ld_cor_i[p].lq_id));
        correction(p, ld_cor_i[p]);
      end
      if (cor_due[p].size() != 0 && cor_due[p][0].due <= cycle) begin
        flight_t f;
        f = cor_due[p].pop_front();
        if (lq[f.lq].state == LQ_FLIGHT && check_latency)
          fail($sformatf("port %0d: LQ %0d got no response three or four cycles after its request", p, f.lq));
      end
    end

    for (int c = 0; c < 8; c++) if (replay_seen[c]) replay_cycles[c]++;

    // NOTICES
    if (ntc_valid_i) begin
      for (int i = 0; i < LqDepth; i++)
        if (ntc_mask_i[i]) begin
          notices++;
          if (lq[i].state inside {LQ_FLIGHT, LQ_WAIT, LQ_DONE}) lq[i].noticed = 1;
          else if (lq[i].state == LQ_QUARANTINE && lq[i].txn && cycle <= lq[i].retired_at + 2) begin
            // The notice met the retire on the port, or came in the cycle after it from an eviction
            // in the retire's own cycle, which orders the eviction first. Either way the core could
            // not issue the load again.
            retire_races++;
            tn_ref_model::noticed_retire(lq[i].thread);
            note($sformatf("notice of LQ %0d %0d cycles after its retire was driven", i, cycle - lq[i].retired_at));
          end
          else if (lq[i].state == LQ_FREE) fail($sformatf("notice for LQ %0d that is not tracked", i));
        end
    end

    // STORE HANDSHAKE
    if (st_req_valid_o && st_req_ready_i && store_q.size() != 0) begin
      st_req_t s;
      s = store_q.pop_front();
      stores_accepted++;
      void'(tn_ref_model::store_accepted(s));
    end

    // TRANSACTION PORTS
    port_work();
    `SIBLING.port_work();
    tn_ref_model::late_requests();
    sibling_drains();

    // QUARANTINE
    foreach (lq[i]) if (lq[i].state == LQ_QUARANTINE && cycle >= lq[i].free_at) lq[i].state = LQ_FREE;

    // RETIRE, REISSUE AND SQUASH
    retired = 0;
    ret_valid_o <= '0;
    while (retire_q.size() != 0 && retired < NumRetire) begin
      int unsigned i;
      i = retire_q.pop_front();
      ret_valid_o[retired] <= 1'b1;
      ret_lq_id_o[retired] <= LqIdW'(i);
      retired++;
      if (lq[i].state == LQ_DONE) begin
        if (lq[i].txn && !lq[i].susp && lq[i].kind == LD_HIT) begin
          if (lq[i].noticed) tn_ref_model::noticed_retire(lq[i].thread);
          retire_txn_read(i);
        end
        lq[i].retired_at = cycle;
        lq[i].state = LQ_QUARANTINE;
        lq[i].free_at = cycle + 4;
      end
    end
    for (int i = 0; i < LqDepth && !hold_retire; i++) begin
      if (lq[i].state != LQ_DONE || cycle < lq[i].retire_at || lq[i].parked) continue;
      if (lq[i].wrong_path) begin
        squash_pending[i] = 1'b1;
        continue;
      end
      if (lq[i].noticed && lq[i].kind == LD_HIT) begin
        tn_ref_model::window_close(i);
        lq[i].state = LQ_QUEUED;
        lq[i].first_rsp = 1;
        issue_q[lq[i].port].push_back(i);
        continue;
      end
      if (retired == NumRetire) continue;
      if (lq[i].needs_notice)
        fail($sformatf("LQ %0d of thread %0d read line %h, which the L2 took away or the other thread wrote, and got no notice",
                       i, lq[i].thread, line_of(lq[i].addr)));
      if (lq[i].txn && !lq[i].susp && lq[i].kind == LD_HIT) retire_txn_read(i);
      tn_ref_model::trace(line_of(lq[i].addr), $sformatf("LQ %0d retires", i));
      ret_valid_o[retired] <= 1'b1;
      ret_lq_id_o[retired] <= LqIdW'(i);
      retired++;
      retires++;
      lq[i].retired_at = cycle;
      lq[i].state = LQ_QUARANTINE;
      lq[i].free_at = cycle + 4;
    end
    // Wrong-path loads still waiting are squashed after a while too
    foreach (lq[i])
      if (lq[i].wrong_path && lq[i].state == LQ_WAIT && cycle - lq[i].accepted > 3 + squash_delay_max)
        squash_pending[i] = 1'b1;
    squash_now = '0;
    foreach (lq[i])
      if (squash_pending[i] && lq[i].state inside {LQ_FLIGHT, LQ_WAIT, LQ_DONE}) begin
        squash_now[i] = 1'b1;
        tn_ref_model::window_close(i);
        for (int p = 0; p < NumLdPorts; p++) begin
          for (int k = flight[p].size() - 1; k >= 0; k--) if (flight[p][k].lq == i) flight[p].delete(k);
          for (int k = cor_due[p].size() - 1; k >= 0; k--) if (cor_due[p][k].lq == i) cor_due[p].delete(k);
        end
        if (!result_kind.exists(lq[i].tag)) begin
          result_kind[lq[i].tag] = LD_REPLAY;
          result_err[lq[i].tag] = LDERR_NONE;
          result_data[lq[i].tag] = '0;
          result_latency[lq[i].tag] = 0;
        end
        lq[i].state = LQ_QUARANTINE;
        lq[i].free_at = cycle + 8;
        squashes++;
      end
    squash_pending = '0;
    sq_valid_o <= |squash_now;
    sq_mask_o <= squash_now;

    // DRIVE LOADS AND STORES
    with_request = '0;
    for (int p = 0; p < NumLdPorts; p++) begin
      if (issue_q[p].size() != 0 && !(lq[issue_q[p][0]].susp && txn_store_queued(lq[issue_q[p][0]].addr,
                                                                                  lq[issue_q[p][0]].size,
                                                                                  lq[issue_q[p][0]].thread))) begin
        ld_req_t r;
        int unsigned i;
        i = issue_q[p][0];
        r.lq_id = LqIdW'(i);
        r.addr = lq[i].addr;
        r.size = lq[i].size;
        r.txn = lq[i].txn;
        r.susp = lq[i].susp;
        r.nonspec = lq[i].nonspec;
        r.uncached = lq[i].uncached;
        r.pc = lq[i].pc;
        r.thread = lq[i].thread;
        ld_req_valid_o[p] <= 1'b1;
        ld_req_o[p] <= r;
        driven_lq[p] = i;
        if (squash_with_request[i]) with_request[i] = 1'b1;
      end else begin
        ld_req_valid_o[p] <= 1'b0;
        driven_lq[p] = -1;
      end
    end
    if (with_request != 0) begin
      sq_valid_o <= 1'b1;
      sq_mask_o <= squash_now | with_request;
    end
    if (store_q.size() != 0) begin
      st_req_valid_o <= 1'b1;
      st_req_o <= store_q[0];
    end else st_req_valid_o <= 1'b0;
  endtask

endmodule
