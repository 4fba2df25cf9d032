package tn_ref_model;
  import tn_pkg::*;
  import tn_tb_pkg::*;

  // ===========================================================================
  // TRANSACTION STATE
  // ===========================================================================
  bit              txn_active;  // a transaction is running and no abort was seen
  bit              txn_aborting;
  int unsigned     txn_depth;
  bit              read_set[line_addr_t];
  bit              write_set[line_addr_t];
  longint unsigned isolation_broken[line_addr_t];
  longint unsigned retire_cycle[line_addr_t];
  bit              uncacheable_seen;
  bit              noticed_retire_seen;
  bit              plain_on_write_set;  // a plain store to a write-set line, not yet followed
  bit              txn_behind_plain;    // a transactional store taken after such a plain store
  bit              plain_suspended;     // such a plain store met the suspended flag, so its drain may abort
  bit              uncorr_seen;
  bit              poison_seen;
  bit              explicit_pending;
  bit              nest_pending;
  int unsigned     commits;
  int unsigned     aborts[cause_e];
  line_addr_t      sig_lines[$];  // read-set lines inserted into the signature

  // Suspend and resume
  bit              susp_flag;  // the cache's suspended flag, as TXN_STATUS.SUSPENDED shows it
  bit              aborting_at_ack;  // an abort waited for the acknowledgement now on the port
  bit              illegal_pending;  // a command or access that aborts with cause illegal sequence
  bit              susp_conflict_possible;  // a suspended access met the transaction's data
  longint unsigned abort_epoch;  // moves at every commit and abort
  longint unsigned susp_abort_due;  // a suspended access must have aborted the transaction by this cycle
  string           susp_abort_why;
  cause_e          last_cause;
  int unsigned     susp_uncached_failed;  // suspended uncached loads answered LDERR_UNCACHEABLE

  typedef struct {
    txn_cmd_e          cmd;
    string             row;
    bit                flag_before;
    bit                active;
    bit                aborting;
    txn_rsp_e          kind;
    cause_e            cause;
    int unsigned       depth;
    txn_mode_e         mode;
    txn_mode_e         abort_mode;  // mode of an ABORT decided in the same cycle
    err_e              err;  // ERR_NONE when nothing is logged
    bit                flag_after;
    longint unsigned   at;
  } cmd_expect_t;

  cmd_expect_t     cmd_history[$];

  // Snoops that reached this L1 while the transaction ran
  typedef struct {
    line_addr_t      line;
    snp_op_e         op;
    bit              evict;
    longint unsigned sent;
    longint unsigned answered;
  } snoop_t;

  snoop_t snoops[$];

  // ===========================================================================
  // MEMORY IMAGE AND PENDING STORES
  // ===========================================================================
  // The image holds each line as the L2 has serialized it. Stores of this core
  // stay pending until a line that this L1 hands to the L2 shows them, because
  // the drain itself cannot be seen from the ports.
  typedef struct {
    longint unsigned seq;
    logic [PaW-1:0]  addr;
    logic [63:0]     data;
    logic [7:0]      be;
    bit              txn;
    bit              committed;
    bit              uncached;
    bit              drained;  // known to be in the cache: the store side was idle after it
    longint unsigned known_at;  // cycle it became known to be in the cache
    longint unsigned cycle;
    bit              susp;
    bit              susp_on_w;  // suspended store to a write-set line: its drain must abort
    longint unsigned epoch;
    bit              maybe_dropped;  // suspended uncached store that may have aborted the transaction
  } store_t;

  line_data_t image[line_addr_t];
  bit         poisoned[line_addr_t];
  store_t     pending[$];
  longint unsigned store_seq;
  longint unsigned visible_seq;  // one past the youngest store the L2 has seen
  line_addr_t shown_lines[$];  // lines the L2 took with stores, for the L2 model's order check
  logic [63:0] init_salt = 64'h5bd1_e995_0f1e_2d3c;

  // Debug trace of one line, +TRACE_LINE=<hex line address>
  line_addr_t trace_line = '1;
  bit         trace_all = 0;

  function automatic void trace(line_addr_t line, string text);
    if (line == trace_line || trace_all) $display("[%0d] model line %h: %s", cycle, line, text);
  endfunction

  function automatic line_data_t initial_line(line_addr_t line);
    line_data_t d;
    logic [63:0] x;
    x = {22'h0, line} ^ init_salt;
    for (int i = 0; i < 8; i++) begin
      x = x * 64'h9e37_79b9_7f4a_7c15 + 64'd1442695040888963407;
      d[i*64+:64] = x ^ (x >> 29);
    end
    return d;
  endfunction

  function automatic line_data_t global_line(line_addr_t line);
    if (!image.exists(line)) image[line] = initial_line(line);
    return image[line];
  endfunction

  function automatic line_data_t apply_store(line_data_t d, store_t s);
    int unsigned base;
    base = int'(s.addr[OffW-1:0]);
    for (int b = 0; b < 8; b++) if (s.be[b]) d[(base+b)*8+:8] = s.data[b*8+:8];
    return d;
  endfunction

  // The line as this core must see it
  function automatic line_data_t core_line(line_addr_t line);
    line_data_t d;
    d = global_line(line);
    foreach (pending[i])
      if (!pending[i].uncached && line_of(pending[i].addr) == line) d = apply_store(d, pending[i]);
    return d;
  endfunction

  function automatic logic [63:0] core_value(logic [PaW-1:0] addr, size_e size);
    return line_bytes(core_line(line_of(addr)), int'(addr[OffW-1:0]), size);
  endfunction

  // What a suspended load may see: no transactional store before its commit
  function automatic logic [63:0] susp_value(logic [PaW-1:0] addr, size_e size);
    line_data_t d;
    d = global_line(line_of(addr));
    foreach (pending[i])
      if (!pending[i].uncached && line_of(pending[i].addr) == line_of(addr) && (!pending[i].txn || pending[i].committed))
        d = apply_store(d, pending[i]);
    return line_bytes(d, int'(addr[OffW-1:0]), size);
  endfunction

  // A suspended load must replay when its bytes overlap a live transactional store, or when a
  // transactional store to its line is known to have drained (the line is W)
  function automatic bit txn_data_met(logic [PaW-1:0] addr, size_e size);
    logic [PaW-1:0] first, last;
    if (!txn_active || txn_aborting) return 0;
    first = addr;
    last = addr + size_bytes(size) - 1;
    foreach (pending[i]) begin
      if (!pending[i].txn || pending[i].committed || pending[i].uncached || pending[i].cycle >= cycle) continue;
      if (line_of(pending[i].addr) != line_of(addr)) continue;
      if (pending[i].drained) return 1;
      for (int b = 0; b < 8; b++)
        if (pending[i].be[b] && pending[i].addr + b >= first && pending[i].addr + b <= last) return 1;
    end
    return 0;
  endfunction

  // A load fully covered by one pending store is forwarded
  function automatic bit covered_by_store(logic [PaW-1:0] addr, size_e size);
    logic [7:0] need;
    need = '0;
    for (int b = 0; b < size_bytes(size); b++) need[int'(addr[2:0])+b] = 1'b1;
    foreach (pending[i])
      if (!pending[i].uncached && pending[i].addr[PaW-1:3] == addr[PaW-1:3] && (need & ~pending[i].be) == 0)
        return 1;
    return 0;
  endfunction

  // ===========================================================================
  // LOAD WINDOWS
  // ===========================================================================
  // Every value that the bytes of an outstanding load take between its request
  // and its response is accepted.
  typedef struct {
    bit              open;
    int unsigned     port;
    logic [PaW-1:0]  addr;
    size_e           size;
    bit              txn;
    bit              uncached;
    logic [63:0]     values[$];
    longint unsigned start;
    bit              susp;
    bit              nonspec;
    bit              must_replay;  // a suspended load that met the transaction's data
    bit              w_at_open;  // its line was in the write set when it was taken
    bit              waiting;  // answered MISS: a wake-up that meets the transaction's data aborts it
    longint unsigned epoch;
  } window_t;

  window_t windows[LqDepth];

  typedef struct {
    int unsigned     lq;
    logic [PaW-1:0]  addr;
    size_e           size;
    logic [63:0]     seen;
    logic [63:0]     values[$];
    longint unsigned deadline;
  } suspect_t;

  suspect_t suspects[$];
  int unsigned loads_checked;

  function automatic void add_value(ref logic [63:0] values[$], input logic [63:0] value);
    foreach (values[i]) if (values[i] == value) return;
    values.push_back(value);
  endfunction

  function automatic logic [63:0] load_value(logic [PaW-1:0] addr, size_e size, bit uncached, bit susp = 0);
    if (uncached) return line_bytes(global_line(line_of(addr)), int'(addr[OffW-1:0]), size);
    if (susp) return susp_value(addr, size);
    return core_value(addr, size);
  endfunction

  function automatic void window_open(int unsigned lq, int unsigned port, logic [PaW-1:0] addr, size_e size,
                                      bit txn, bit uncached, bit susp = 0, bit nonspec = 0);
    windows[lq].susp = susp;
    windows[lq].nonspec = nonspec;
    windows[lq].waiting = 0;
    windows[lq].epoch = abort_epoch;
    windows[lq].w_at_open = txn_active && write_set.exists(line_of(addr));
    windows[lq].must_replay = susp && !uncached && txn_data_met(addr, size);
    if (susp && nonspec && windows[lq].w_at_open) susp_conflict_possible = 1;
    if (susp && uncached && txn_active) uncacheable_seen = 1;
    // Both flags: logged and counted, run as a suspended plain load, and an active transaction aborts
    if (susp && txn) begin
      count(EV_BAD_TXN);
      if (txn_active) illegal_pending = 1;
    end
    windows[lq].open = 1;
    windows[lq].port = port;
    windows[lq].addr = addr;
    windows[lq].size = size;
    windows[lq].txn = txn;
    windows[lq].uncached = uncached;
    windows[lq].values.delete();
    windows[lq].start = cycle;
    windows[lq].values.push_back(load_value(addr, size, uncached, susp));
    trace(line_of(addr), $sformatf("LQ %0d opens %h size %0d value %h", lq, addr, size_bytes(size),
                                   windows[lq].values[0]));
  endfunction

  function automatic void window_close(int unsigned lq);
    windows[lq].open = 0;
    windows[lq].values.delete();
  endfunction

  // Called after every change of the values this core sees in a line
  function automatic void line_changed(line_addr_t line, bit late);
    for (int lq = 0; lq < LqDepth; lq++)
      if (windows[lq].open && line_of(windows[lq].addr) == line)
        add_value(windows[lq].values, load_value(windows[lq].addr, windows[lq].size, windows[lq].uncached,
                                                 windows[lq].susp));
    if (late)
      foreach (suspects[i])
        if (line_of(suspects[i].addr) == line) add_value(suspects[i].values, core_value(suspects[i].addr, suspects[i].size));
  endfunction

  // A HIT: the value must be one the window saw. An abort reaches the load pipes
  // a few cycles before its response reaches the core, so a mismatch waits four
  // cycles for an abort before it fails.
  function automatic void load_hit(int unsigned lq, logic [63:0] data);
    suspect_t s;
    bit found;
    if (!windows[lq].open) begin
      fail($sformatf("HIT for LQ %0d with no outstanding load", lq));
      return;
    end
    loads_checked++;
    checks++;
    found = 0;
    foreach (windows[lq].values[i]) if (windows[lq].values[i] == data) found = 1;
    if (!found) begin
      s.lq = lq;
      s.addr = windows[lq].addr;
      s.size = windows[lq].size;
      s.seen = data;
      s.values = windows[lq].values;
      s.deadline = cycle + 4;
      suspects.push_back(s);
    end
    window_close(lq);
  endfunction

  function automatic void tick();
    for (int i = suspects.size() - 1; i >= 0; i--) begin
      bit found;
      found = 0;
      foreach (suspects[i].values[j]) if (suspects[i].values[j] == suspects[i].seen) found = 1;
      if (found) suspects.delete(i);
      else if (cycle >= suspects[i].deadline) begin
        string list;
        list = "";
        foreach (suspects[i].values[j]) list = {list, $sformatf(" %h", suspects[i].values[j])};
        fail($sformatf("load LQ %0d addr %h size %0d returned %h, accepted:%s", suspects[i].lq, suspects[i].addr,
                       size_bytes(suspects[i].size), suspects[i].seen, list));
        if (suspects[i].size == SIZE_8)
          foreach (image[l])
            for (int w = 0; w < 8; w++)
              if (image[l][w*64+:64] == suspects[i].seen) note($sformatf("the value is word %0d of line %h", w, l));
        suspects.delete(i);
      end
    end
  endfunction

  // ===========================================================================
  // STORES
  // ===========================================================================
  // Returns 1 when the store is kept, 0 when the specification drops it
  function automatic bit store_accepted(st_req_t st);
    store_t s;
    if (st.addr[2:0] != 0 || st.be == 0) return 0;
    if (st.txn && st.susp) begin
      count(EV_BAD_TXN);
      if (txn_active) illegal_pending = 1;
      return 0;
    end
    if (st.txn && !txn_active) return 0;
    if (st.uncached && txn_active && !st.susp) begin
      uncacheable_seen = 1;
      return 0;
    end
    s.susp = st.susp;
    s.susp_on_w = st.susp && !st.uncached && txn_active && write_set.exists(line_of(st.addr));
    s.epoch = abort_epoch;
    s.maybe_dropped = 0;
    if (s.susp_on_w) susp_conflict_possible = 1;
    // Whether a suspended uncached store inside a transaction aborts it is left open, so both are taken
    if (st.susp && st.uncached && txn_active) begin
      uncacheable_seen = 1;
      s.maybe_dropped = 1;
    end
    s.seq = store_seq++;
    s.addr = st.addr;
    s.data = st.data;
    s.be = st.be;
    s.txn = st.txn;
    s.committed = 0;
    s.uncached = st.uncached;
    s.drained = 0;
    s.known_at = 0;
    s.cycle = cycle;
    pending.push_back(s);
    trace(line_of(st.addr), $sformatf("store %h be %h data %h txn %0b", st.addr, st.be, st.data, st.txn));
    if (st.txn) mark_write(line_of(st.addr));
    // A plain store that meets a write-set line with a transactional store behind it may abort (conflict)
    if (!st.txn && txn_active && write_set.exists(line_of(st.addr))) plain_on_write_set = 1;
    if (st.txn && plain_on_write_set) txn_behind_plain = 1;
    if (plain_on_write_set && susp_flag) plain_suspended = 1;
    if (!st.uncached) line_changed(line_of(st.addr), 0);
    return 1;
  endfunction

  // The store side reported idle: every cached store accepted before is in the cache
  function automatic void stores_drained(longint unsigned before_cycle);
    foreach (pending[i])
      if (!pending[i].uncached && pending[i].cycle < before_cycle && !pending[i].drained) begin
        pending[i].drained = 1;
        pending[i].known_at = cycle;
        if (pending[i].susp_on_w && pending[i].epoch == abort_epoch && txn_active && susp_abort_due == 0) begin
          susp_abort_due = cycle + 6;
          susp_abort_why = $sformatf("the suspended store to W line %h drained and the transaction did not abort",
                                     line_of(pending[i].addr));
        end
      end
  endfunction

  // Store data whose enabled bytes all differ from what the core sees now, so
  // that the drained prefix of the pending stores can be read off a line.
  function automatic logic [63:0] fresh_store_data(logic [PaW-1:0] addr, logic [7:0] be);
    logic [63:0] now;
    logic [63:0] data;
    now = core_value({addr[PaW-1:3], 3'b000}, SIZE_8);
    data = rand64();
    for (int b = 0; b < 8; b++)
      if (data[b*8+:8] == now[b*8+:8]) data[b*8+:8] = now[b*8+:8] ^ 8'h5a;
    return data;
  endfunction

  function automatic bit has_pending(line_addr_t line);
    foreach (pending[i]) if (!pending[i].uncached && line_of(pending[i].addr) == line) return 1;
    return 0;
  endfunction

  // Lines other than this one that hold a store older than the youngest the L2
  // has seen. This L1 must own them, or a younger store became visible first.
  function automatic void older_store_lines(line_addr_t line, ref line_addr_t lines[$]);
    bit listed[line_addr_t];
    lines.delete();
    foreach (pending[i]) begin
      if (pending[i].seq >= visible_seq) break;
      if (pending[i].uncached || (pending[i].txn && !pending[i].committed)) continue;
      if (line_of(pending[i].addr) == line || listed.exists(line_of(pending[i].addr))) continue;
      listed[line_of(pending[i].addr)] = 1;
      lines.push_back(line_of(pending[i].addr));
    end
  endfunction

  // ===========================================================================
  // SERIALIZATION ORDER FROM THE L2
  // ===========================================================================
  // The L1 handed a line to the L2 (snoop data, WriteBack or WriteClean). It must
  // be the image with a prefix of this core's pending stores to the line, and
  // the prefix never includes a transactional store that has not committed.
  function automatic void dut_line(line_addr_t line, line_data_t data, string what, longint unsigned left);
    int unsigned idx[$];
    line_data_t d;
    int best;
    int must;
    foreach (pending[i]) if (!pending[i].uncached && line_of(pending[i].addr) == line) idx.push_back(i);
    // Stores known to be in the line must be in its data, and so must every
    // store older than one the L2 has already seen (TSO). A WriteClean holds the
    // line from before a transaction's first write, and that transaction may
    // commit before the L2 takes it, so no transactional store is required there.
    must = 0;
    foreach (idx[k]) begin
      if (pending[idx[k]].txn && (!pending[idx[k]].committed || what == "WriteClean")) break;
      if ((pending[idx[k]].drained || pending[idx[k]].txn) && pending[idx[k]].known_at < left) must = k + 1;
      if (pending[idx[k]].seq < visible_seq) must = k + 1;
    end
    d = global_line(line);
    best = (d == data) ? 0 : -1;
    for (int k = 0; k < idx.size(); k++) begin
      if (pending[idx[k]].txn && !pending[idx[k]].committed) break;
      d = apply_store(d, pending[idx[k]]);
      if (d == data) best = k + 1;
    end
    checks++;
    if (best < 0) begin
      d = global_line(line);
      for (int k = 0; k < idx.size(); k++) d = apply_store(d, pending[idx[k]]);
      if (d == data) fail($sformatf("%s of line %h carries transactional data before its commit", what, line));
      else fail($sformatf("%s of line %h matches no order of this core's stores", what, line));
      image[line] = data;
      for (int k = idx.size() - 1; k >= 0; k--) if (!pending[idx[k]].txn) pending.delete(idx[k]);
      line_changed(line, 0);
      return;
    end
    if (best < must)
      fail($sformatf("%s of line %h lacks %0d stores that had drained, committed or been passed by a younger one",
                     what, line, must - best));
    if (best > 0 && pending[idx[best-1]].seq >= visible_seq) visible_seq = pending[idx[best-1]].seq + 1;
    if (best > 0) shown_lines.push_back(line);
    image[line] = data;
    trace(line, $sformatf("%s takes %0d of %0d pending stores", what, best, idx.size()));
    for (int k = best - 1; k >= 0; k--) pending.delete(idx[k]);
  endfunction

  // A poisoned line handed to the L2. Its bits are not checked, because a word of it
  // holds an uncorrectable error, and every later load of it fails.
  function automatic void poisoned_line(line_addr_t line, line_data_t data, string what);
    image[line] = data;
    for (int i = pending.size() - 1; i >= 0; i--)
      if (!pending[i].uncached && line_of(pending[i].addr) == line && (!pending[i].txn || pending[i].committed))
        pending.delete(i);
    trace(line, $sformatf("%s poisoned", what));
    line_changed(line, 0);
  endfunction

  // A dirty line lost with its tag: the stores that had drained into it are gone
  function automatic void dirty_lost(line_addr_t line);
    for (int i = pending.size() - 1; i >= 0; i--)
      if (!pending[i].uncached && !pending[i].txn && line_of(pending[i].addr) == line) pending.delete(i);
    trace(line, "dirty data lost with its tag");
    line_changed(line, 1);
  endfunction

  // A peer's write, serialized after this L1 gave the line up
  // snooped: cycle the L2 sent this L1 its SnpInvalid, 0 when it sent none
  function automatic void peer_write(line_addr_t line, logic [63:0] byte_mask, line_data_t data,
                                     longint unsigned snooped);
    line_data_t d;
    d = global_line(line);
    for (int b = 0; b < 64; b++) if (byte_mask[b]) d[b*8+:8] = data[b*8+:8];
    image[line] = d;
    trace(line, $sformatf("peer write mask %h", byte_mask));
    // A retire close to the snoop may be ordered after the snoop's check.
    if (txn_active && read_set.exists(line) && (snooped == 0 || retire_cycle[line] + 2 < snooped))
      isolation_broken[line] = cycle;
    line_changed(line, 0);
  endfunction

  // WriteUncached taken by the L2: the oldest pending uncached store
  function automatic void uncached_write(logic [PaW-1:0] addr, logic [7:0] be, logic [63:0] data);
    int found;
    found = -1;
    for (int i = 0; i < pending.size(); i++) begin
      if (!pending[i].uncached) continue;
      // A suspended uncached store that the cache dropped with an abort never comes
      if (pending[i].maybe_dropped && (pending[i].addr != addr || pending[i].be != be)) begin
        pending.delete(i);
        i--;
        continue;
      end
      found = i;
      break;
    end
    checks++;
    if (found < 0) begin
      fail($sformatf("WriteUncached to %h with no uncached store pending", addr));
      return;
    end
    if (pending[found].addr != addr || pending[found].be != be ||
        ((pending[found].data ^ data) & be_mask(be)) != 0)
      fail($sformatf("WriteUncached %h be %h data %h, expected %h be %h data %h", addr, be, data,
                     pending[found].addr, pending[found].be, pending[found].data));
    image[line_of(addr)] = apply_store(global_line(line_of(addr)), pending[found]);
    pending.delete(found);
  endfunction

  function automatic logic [63:0] be_mask(logic [7:0] be);
    logic [63:0] m;
    for (int b = 0; b < 8; b++) m[b*8+:8] = {8{be[b]}};
    return m;
  endfunction

  // Reset of this L1: its buffered stores and dirty lines are lost
  function automatic void dut_reset();
    pending.delete();
    suspects.delete();
    for (int lq = 0; lq < LqDepth; lq++) window_close(lq);
    txn_reset();
    counts_clear();
  endfunction

  // ===========================================================================
  // TRANSACTIONS
  // ===========================================================================
  function automatic void txn_reset();
    txn_active = 0;
    txn_aborting = 0;
    txn_depth = 0;
    susp_flag = 0;
    aborting_at_ack = 0;
    susp_abort_due = 0;
    last_cause = CAUSE_NONE;
    txn_clear();
  endfunction

  function automatic void txn_clear();
    read_set.delete();
    write_set.delete();
    isolation_broken.delete();
    retire_cycle.delete();
    snoops.delete();
    uncacheable_seen = 0;
    noticed_retire_seen = 0;
    plain_on_write_set = 0;
    txn_behind_plain = 0;
    plain_suspended = 0;
    uncorr_seen = 0;
    poison_seen = 0;
    explicit_pending = 0;
    nest_pending = 0;
    illegal_pending = 0;
    susp_conflict_possible = 0;
    sig_lines.delete();
  endfunction

  function automatic void mark_write(line_addr_t line);
    if (txn_active) write_set[line] = 1;
  endfunction

  function automatic void retired_txn_load(line_addr_t line);
    if (!txn_active) return;
    read_set[line] = 1;
    if (!retire_cycle.exists(line)) retire_cycle[line] = cycle;
  endfunction

  // Snoops count from the cycle they are sent, because the abort they raise can
  // reach the core before their response reaches the L2.
  function automatic void snoop_sent(line_addr_t line, snp_op_e op, bit evict);
    snoop_t s;
    if (!txn_active) return;
    s.line = line;
    s.op = op;
    s.evict = evict;
    s.sent = cycle;
    s.answered = 0;
    snoops.push_back(s);
  endfunction

  function automatic bit signature_hit(line_addr_t line);
    bit [511:0] banks[SigBanks];
    foreach (banks[k]) banks[k] = '0;
    foreach (read_set[l]) for (int k = 0; k < SigBanks; k++) banks[k][sig_index(k, l)] = 1'b1;
    for (int k = 0; k < SigBanks; k++) if (!banks[k][sig_index(k, line)]) return 0;
    return 1;
  endfunction

  // Lines of the write set per set, for capacity
  function automatic bit write_set_overflows();
    int unsigned per_set[NumSets];
    foreach (per_set[s]) per_set[s] = 0;
    foreach (write_set[l]) per_set[line_set(l)]++;
    foreach (per_set[s]) if (per_set[s] >= NumWays) return 1;
    return 0;
  endfunction

  // Whether a cause can be justified by what the model has seen
  function automatic bit cause_allowed(cause_e cause, output string why);
    why = "";
    case (cause)
      CAUSE_EXPLICIT: return explicit_pending;
      CAUSE_NEST: return nest_pending;
      CAUSE_UNCACHEABLE: return uncacheable_seen;
      CAUSE_UNCORR: return uncorr_seen;
      CAUSE_POISON: return poison_seen;
      CAUSE_ILLEGAL: return illegal_pending;
      CAUSE_CONFLICT: begin
        if (noticed_retire_seen || txn_behind_plain || plain_suspended || susp_conflict_possible) return 1;
        foreach (windows[lq])
          if (windows[lq].open && windows[lq].susp && windows[lq].waiting && write_set.exists(line_of(windows[lq].addr)))
            return 1;
        foreach (snoops[i]) begin
          if (write_set.exists(snoops[i].line)) return 1;
          if (snoops[i].op == SNP_INVALID && !snoops[i].evict && read_set.exists(snoops[i].line)) return 1;
        end
        why = "no snoop hit the read or write set";
        return 0;
      end
      CAUSE_SIGNATURE: begin
        foreach (snoops[i])
          if (snoops[i].op == SNP_INVALID && !snoops[i].evict && signature_hit(snoops[i].line)) return 1;
        why = "no peer SnpInvalid hit the signature of the read set";
        return 0;
      end
      CAUSE_CAPACITY: begin
        if (write_set_overflows()) return 1;
        foreach (snoops[i])
          if (snoops[i].op == SNP_INVALID && snoops[i].evict &&
              (read_set.exists(snoops[i].line) || write_set.exists(snoops[i].line) || signature_hit(snoops[i].line)))
            return 1;
        why = "no write-set overflow and no L2 eviction of the read or write set";
        return 0;
      end
      default: return 0;
    endcase
  endfunction

  // A snoop or write that must have aborted the transaction
  function automatic bit abort_required(output string why);
    // A write serialized in the last few cycles may follow the commit decision.
    foreach (isolation_broken[l])
      if (isolation_broken[l] + 4 < cycle) begin
        why = $sformatf("a peer wrote line %h of the read or write set", l);
        return 1;
      end
    return 0;
  endfunction

  function automatic void txn_begin_sent();
    if (txn_depth == MaxNest) nest_pending = 1;
  endfunction

  function automatic void txn_abort_sent();
    explicit_pending = 1;
  endfunction

  function automatic void txn_begin_seen(int unsigned depth);
    if (!txn_active && depth == 1) begin
      txn_clear();
      txn_active = 1;
    end
    txn_depth = depth;
  endfunction

  function automatic void txn_commit_seen();
    string why;
    line_addr_t touched[$];
    if (abort_required(why)) fail($sformatf("transaction committed although %s", why));
    if (susp_abort_due != 0) fail($sformatf("transaction committed although %s", susp_abort_why));
    if (susp_flag) fail("a transaction committed while the suspended flag was set");
    foreach (pending[i])
      if (pending[i].txn) begin
        pending[i].committed = 1;
        pending[i].known_at = cycle;
        touched.push_back(line_of(pending[i].addr));
      end
    txn_active = 0;
    txn_depth = 0;
    commits++;
    abort_epoch++;
    susp_abort_due = 0;
    txn_clear();
    // Suspended loads in flight may now see the committed data
    foreach (touched[i]) line_changed(touched[i], 0);
  endfunction

  function automatic void txn_abort_seen(cause_e cause);
    string why;
    line_addr_t touched[$];
    if (!cause_allowed(cause, why)) fail($sformatf("abort with cause %s that nothing raised: %s", cause.name(), why));
    aborts[cause]++;
    last_cause = cause;
    abort_epoch++;
    susp_abort_due = 0;
    for (int i = pending.size() - 1; i >= 0; i--)
      if (pending[i].txn && !pending[i].committed) begin
        touched.push_back(line_of(pending[i].addr));
        pending.delete(i);
      end
    txn_active = 0;
    txn_aborting = 1;
    txn_depth = 0;
    txn_clear();
    foreach (touched[i]) line_changed(touched[i], 1);
  endfunction

  function automatic void txn_ack_sent();
    aborting_at_ack = txn_aborting;
    txn_aborting = 0;
  endfunction

  // ===========================================================================
  // SUSPEND AND RESUME
  // ===========================================================================
  function automatic int unsigned cause_rank(cause_e cause);
    case (cause)
      CAUSE_UNCORR: return 0;
      CAUSE_POISON: return 1;
      CAUSE_CONFLICT: return 2;
      CAUSE_SIGNATURE: return 3;
      CAUSE_CAPACITY: return 4;
      CAUSE_UNCACHEABLE: return 5;
      CAUSE_NEST: return 6;
      CAUSE_ILLEGAL: return 7;
      CAUSE_EXPLICIT: return 8;
      default: return 9;
    endcase
  endfunction

  function automatic bit outranks(cause_e a, cause_e b);
    return cause_rank(a) < cause_rank(b);
  endfunction

  // The legality table. A command taken in a cycle is judged against the state after the
  // responses seen up to that cycle and before an acknowledgement in the same cycle.
  function automatic cmd_expect_t txn_command_taken(txn_cmd_e cmd, bit ack_in_cycle);
    cmd_expect_t e;
    bit aborting;
    aborting = txn_aborting || (ack_in_cycle && aborting_at_ack);
    e.cmd = cmd;
    e.flag_before = susp_flag;
    e.active = txn_active;
    e.aborting = aborting;
    e.cause = CAUSE_NONE;
    e.depth = txn_active ? txn_depth : 0;
    e.mode = TMODE_NONE;
    e.abort_mode = TMODE_NONE;
    e.err = ERR_NONE;
    e.at = cycle;
    case (cmd)
      TCMD_SUSPEND:
      if (!susp_flag && (txn_active || aborting)) begin
        e.row = "TSUSPEND taken";
        e.kind = TRSP_SUSPEND;
        e.mode = TMODE_SUSPENDED;
        e.abort_mode = TMODE_SUSPENDED;
        susp_flag = 1;
        if (plain_on_write_set) plain_suspended = 1;
        count(EV_TXN_SUSPEND);
      end else begin
        e.row = susp_flag ? "TSUSPEND while suspended" : "TSUSPEND with no transaction";
        e.kind = TRSP_ILLEGAL;
        e.err = ERR_TXN_SUSPEND;
      end
      TCMD_RESUME:
      if (susp_flag) begin
        e.row = "TRESUME taken";
        e.kind = TRSP_RESUME;
        e.mode = TMODE_RESUMED;
        e.abort_mode = TMODE_RESUMED;
        susp_flag = 0;
      end else begin
        e.row = "TRESUME while not suspended";
        e.kind = TRSP_ILLEGAL;
        e.err = ERR_TXN_RESUME;
      end
      TCMD_BEGIN, TCMD_END:
      if (susp_flag && txn_active) begin
        e.row = "suspended, transaction active";
        e.kind = TRSP_ABORT;
        e.cause = CAUSE_ILLEGAL;
        e.err = ERR_TXN_SUSPENDED;
        illegal_pending = 1;
      end else if (susp_flag) begin
        e.row = "suspended, no transaction";
        e.kind = TRSP_ILLEGAL;
        e.err = ERR_TXN_SUSPENDED;
      end else if (aborting) begin
        e.row = "aborting";
        e.kind = TRSP_ILLEGAL;
        e.err = ERR_TXN_ABORTING;
      end else if (cmd == TCMD_BEGIN) begin
        e.row = txn_depth == MaxNest ? "TBEGIN at depth 15" : "TBEGIN";
        e.kind = txn_depth == MaxNest ? TRSP_ABORT : TRSP_BEGIN;
        e.cause = txn_depth == MaxNest ? CAUSE_NEST : CAUSE_NONE;
        e.depth = txn_depth == MaxNest ? 0 : (txn_active ? txn_depth : 0) + 1;
      end else if (!txn_active) begin
        e.row = "TEND with no transaction";
        e.kind = TRSP_ILLEGAL;
        e.err = ERR_TXN_NO_BEGIN;
      end else begin
        e.row = txn_depth > 1 ? "inner TEND" : "outermost TEND";
        e.kind = txn_depth > 1 ? TRSP_NESTED_END : TRSP_COMMIT;
        e.depth = txn_depth > 1 ? txn_depth - 1 : 0;
      end
      default:
      if (aborting) begin
        e.row = "TABORT while aborting";
        e.kind = TRSP_ILLEGAL;
        e.err = ERR_TXN_ABORTING;
      end else begin
        e.row = "TABORT";
        e.kind = TRSP_ABORT;
        e.cause = CAUSE_EXPLICIT;
        e.depth = 0;
      end
    endcase
    if (e.kind inside {TRSP_ABORT, TRSP_COMMIT} && cmd != TCMD_ABORT) e.depth = 0;
    if (e.err != ERR_NONE) count(EV_BAD_TXN);
    e.flag_after = susp_flag;
    cmd_history.push_back(e);
    trace_all_note($sformatf("%s judged as %s: expect %s", cmd.name(), e.row, e.kind.name()));
    return e;
  endfunction

  function automatic void trace_all_note(string text);
    if (trace_all) $display("[%0d] model: %s", cycle, text);
  endfunction

  // The acknowledgement on the port in the cycle just judged applies after any command in it
  function automatic void txn_ack_applied();
    if (aborting_at_ack) susp_flag = 0;
    aborting_at_ack = 0;
  endfunction

  // A load's first answer that is not a replay
  function automatic void first_answer(int unsigned lq, ld_kind_e kind);
    if (kind == LD_MISS) windows[lq].waiting = 1;
    if (!windows[lq].open || !windows[lq].must_replay || windows[lq].epoch != abort_epoch) return;
    if ((windows[lq].addr & (size_bytes(windows[lq].size) - 1)) != 0) return;
    checks++;
    fail($sformatf("suspended load LQ %0d of %h met the active transaction's data and answered %s, expected REPLAY RPL_TXN",
                   lq, windows[lq].addr, kind.name()));
  endfunction

  function automatic void rpl_txn_check(int unsigned lq, bit nonspec);
    line_addr_t line;
    line = line_of(windows[lq].addr);
    checks++;
    if (!windows[lq].open) return;
    if (!windows[lq].susp) fail($sformatf("LQ %0d without susp answered REPLAY RPL_TXN", lq));
    else if (!windows[lq].w_at_open && !(txn_active && write_set.exists(line)))
      fail($sformatf("suspended load LQ %0d of %h answered RPL_TXN, but its line is outside the write set", lq,
                     windows[lq].addr));
    if (nonspec && windows[lq].susp && txn_active && !txn_aborting && windows[lq].epoch == abort_epoch) begin
      susp_conflict_possible = 1;
      if (susp_abort_due == 0) begin
        susp_abort_due = cycle + 6;
        susp_abort_why = $sformatf("the nonspec suspended load LQ %0d of %h met the transaction's data", lq,
                                   windows[lq].addr);
      end
    end
  endfunction

  // A waiting suspended load cannot be replayed: a wake-up that meets the transaction's data aborts it
  function automatic void susp_wakeup(int unsigned lq);
    if (!windows[lq].open || !windows[lq].susp || windows[lq].uncached) return;
    if (!txn_data_met(windows[lq].addr, windows[lq].size) || susp_abort_due != 0) return;
    susp_abort_due = cycle + 6;
    susp_abort_why = $sformatf("the waiting suspended load LQ %0d of %h woke up on the transaction's data", lq,
                               windows[lq].addr);
  endfunction

  // Every cycle: an abort that a suspended access must raise has come
  function automatic void susp_tick();
    if (susp_abort_due != 0 && cycle > susp_abort_due) begin
      if (txn_active && !txn_aborting) fail($sformatf("no abort although %s", susp_abort_why));
      susp_abort_due = 0;
    end
  endfunction

  // TXN_STATUS bits that the model knows: DEPTH (outside an abort), ACTIVE, ABORTING, SUSPENDED
  function automatic logic [31:0] status_expected();
    logic [31:0] v;
    v = '0;
    v[3:0] = txn_active ? 4'(txn_depth) : 4'd0;
    v[8] = txn_active;
    v[9] = txn_aborting;
    v[10] = susp_flag;
    return v;
  endfunction

  // ===========================================================================
  // EVENT COUNTS
  // ===========================================================================
  // Every event is counted once, however many of its kind share a cycle. Events
  // seen at the ports are counted by the error tests' monitor, and the signature
  // events by the tests that know which lines left the cache.
  longint unsigned ev_expected[EV_COUNT];

  function automatic void count(event_e ev, int unsigned n = 1);
    ev_expected[ev] += n;
  endfunction

  function automatic void counts_clear();
    foreach (ev_expected[e]) ev_expected[e] = 0;
  endfunction

  // Lines held only through prefetch or unretired loads, for EV_SNP_SPEC_SAFE.
  // The tests that check it report what the ports show: prefetch fills installed,
  // demand loads, loads that read a line and the retires, squashes and notices
  // that release them.
  bit         spec_prefetched[line_addr_t];
  line_addr_t spec_read[int unsigned];  // line read by each unretired, unnoticed LQ id

  function automatic void spec_prefetch_installed(line_addr_t line);
    spec_prefetched[line] = 1;
  endfunction

  function automatic void spec_demand(line_addr_t line);
    spec_prefetched.delete(line);
  endfunction

  function automatic void spec_load_read(int unsigned lq, line_addr_t line);
    spec_read[lq] = line;
  endfunction

  function automatic void spec_load_released(int unsigned lq);
    spec_read.delete(lq);
  endfunction

  function automatic void spec_line_left(line_addr_t line);
    spec_prefetched.delete(line);
  endfunction

  function automatic bit spec_held(line_addr_t line);
    if (spec_prefetched.exists(line)) return 1;
    foreach (spec_read[lq]) if (spec_read[lq] == line) return 1;
    return 0;
  endfunction

  // A snoop checked while the line is present or not; returns whether it counts
  function automatic bit spec_snoop(line_addr_t line, bit present);
    if (!txn_active || !present || read_set.exists(line) || write_set.exists(line) || !spec_held(line)) return 0;
    count(EV_SNP_SPEC_SAFE);
    return 1;
  endfunction

  function automatic bit sig_holds(line_addr_t line);
    bit [511:0] banks[SigBanks];
    if (sig_lines.size() == 0) return 0;
    foreach (banks[k]) banks[k] = '0;
    foreach (sig_lines[i]) for (int k = 0; k < SigBanks; k++) banks[k][sig_index(k, sig_lines[i])] = 1'b1;
    for (int k = 0; k < SigBanks; k++) if (!banks[k][sig_index(k, line)]) return 0;
    return 1;
  endfunction

  // A read-set line left the cache while the transaction ran
  function automatic void sig_insert(line_addr_t line);
    sig_lines.push_back(line);
    count(EV_SIG_INSERT);
  endfunction

  // A lookup by an install or a snoop to an absent line; returns whether it hits
  function automatic bit sig_lookup(line_addr_t line);
    bit hit;
    hit = sig_holds(line);
    if (hit) count(EV_SIG_HIT);
    return hit;
  endfunction

endpackage
