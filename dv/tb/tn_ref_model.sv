package tn_ref_model;
  import tn_pkg::*;
  import tn_tb_pkg::*;

  // ===========================================================================
  // THREAD 0 AS THE SINGLE-THREAD TESTS READ IT
  // ===========================================================================
  // Each thread keeps its state in its own txn_thread below. Thread 0 copies these into the
  // package after every change, so that tests written for one thread read them as before.
  bit              txn_active;  // a transaction is running and no abort was seen
  bit              txn_aborting;
  int unsigned     txn_depth;
  bit              susp_flag;  // the cache's suspended flag, as TXN_STATUS.SUSPENDED shows it
  bit              read_set[line_addr_t];
  int unsigned     susp_uncached_failed;  // suspended uncached loads answered LDERR_UNCACHEABLE

  // Thread 0 reads these two from here, because tests set and clear them
  bit              uncorr_seen;
  bit              explicit_pending;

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
    thread_t           thread;
  } cmd_expect_t;

  cmd_expect_t     cmd_history[$];

  // Snoops that reached this L1 while a transaction ran
  typedef struct {
    line_addr_t      line;
    snp_op_e         op;
    bit              evict;
    longint unsigned sent;
    longint unsigned answered;
  } snoop_t;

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
    thread_t         thread;
    bit              other_active;  // the other thread's transaction ran when the store was taken
    longint unsigned other_epoch;
    logic [1:0]      other_column;  // isolation column against the other thread's sets when taken
    longint          place_lo;  // seq of the store of its thread that may have created its entry, earliest
    longint          place_hi;  // and latest
    bit              spent_maybe;  // the image may already hold it under a later store of the other thread
  } store_t;

  line_data_t image[line_addr_t];
  bit         poisoned[line_addr_t];
  store_t     pending[$];
  longint unsigned store_seq;
  longint unsigned visible_seq[NumThreads];  // one past the youngest store of the thread the L2 has seen
  longint unsigned visible_at[NumThreads][$];  // cycle of each rise of visible_seq
  longint unsigned visible_was[NumThreads][$];  // visible_seq after that rise
  line_addr_t shown_lines[$];  // lines the L2 took with stores, for the L2 model's order check
  logic [63:0] init_salt = 64'h5bd1_e995_0f1e_2d3c;

  // Stores that became known to be written into the cache, for the other thread's notices
  store_t     known_drains[$];

  // Transactional stores whose drain check may still hold back the other thread's loads of the
  // line. The check is not seen at the ports. It comes after the store was taken, and no later
  // than the cycle before st_idle_o shows the store drained, the cycle before the commit decision,
  // or the abort decision itself, because a drain dropped after its check keeps its window.
  typedef struct {
    thread_t         thread;
    line_addr_t      line;
    longint unsigned seq;
    longint unsigned taken;
    bit              closed;
    longint unsigned last_check;  // valid once closed
  } txn_drain_t;

  txn_drain_t txn_drains[$];
  localparam int unsigned DrainWindow = 5;  // lookups after the check that are still sent back

  function automatic void txn_drain_taken(store_t s);
    txn_drain_t d;
    d.thread = s.thread;
    d.line = line_of(s.addr);
    d.seq = s.seq;
    d.taken = s.cycle;
    d.closed = 0;
    d.last_check = 0;
    txn_drains.push_back(d);
  endfunction

  // No check of the store comes after last_check. seq < 0 closes every open drain of the thread.
  function automatic void txn_drain_close(thread_t t, longint seq, longint unsigned last_check);
    foreach (txn_drains[i])
      if (txn_drains[i].thread == t && !txn_drains[i].closed && (seq < 0 || txn_drains[i].seq == seq)) begin
        txn_drains[i].closed = 1;
        txn_drains[i].last_check = last_check;
      end
    for (int i = txn_drains.size() - 1; i >= 0; i--)
      if (txn_drains[i].closed && txn_drains[i].last_check + DrainWindow + 8 < cycle) txn_drains.delete(i);
  endfunction

  // A drain of thread t on the line may have been checked up to five cycles before the lookup
  function automatic bit txn_drain_window(line_addr_t line, thread_t t, longint unsigned lookup);
    foreach (txn_drains[i])
      if (txn_drains[i].thread == t && txn_drains[i].line == line && txn_drains[i].taken < lookup &&
          (!txn_drains[i].closed || lookup <= txn_drains[i].last_check + DrainWindow))
        return 1;
    return 0;
  endfunction

  // Cells of the isolation table that an access of one thread reached, for the cover points
  typedef enum logic [1:0] {
    ISO_LOAD,
    ISO_LOAD_NONSPEC,
    ISO_DRAIN
  } iso_row_e;

  typedef enum logic [1:0] {
    ISO_W,
    ISO_R,
    ISO_NONE
  } iso_column_e;

  typedef enum logic [1:0] {
    ISO_PLAIN,
    ISO_TXN,
    ISO_SUSP
  } iso_kind_e;

  typedef struct packed {
    iso_row_e    row;
    iso_column_e column;
    iso_kind_e   kind;
  } iso_event_t;

  iso_event_t iso_events[$];

  function automatic void iso_seen(iso_row_e row, iso_column_e column, bit txn, bit susp);
    iso_event_t e;
    e.row = row;
    e.column = column;
    e.kind = susp ? ISO_SUSP : txn ? ISO_TXN : ISO_PLAIN;
    iso_events.push_back(e);
    if (iso_events.size() > 256) void'(iso_events.pop_front());
  endfunction

  // Debug trace of one line, +TRACE_LINE=<hex line address>
  line_addr_t trace_line = '1;
  bit         trace_all = 0;

  function automatic void trace(line_addr_t line, string text);
    if (line == trace_line || trace_all) $display("[%0d] model line %h: %s", cycle, line, text);
  endfunction

  function automatic void trace_all_note(string text);
    if (trace_all) $display("[%0d] model: %s", cycle, text);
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

  // A store of the other thread that a load may see once it is in the cache
  function automatic bit sibling_visible(store_t s, thread_t t);
    return s.thread != t && !s.uncached && (!s.txn || s.committed);
  endfunction

  typedef int unsigned index_q_t[$];
  typedef logic [63:0] value_q_t[$];

  // Pending stores of the other thread to a line that a load of thread t may see, oldest first
  function automatic index_q_t sibling_stores(line_addr_t line, thread_t t);
    index_q_t idx;
    foreach (pending[i]) if (sibling_visible(pending[i], t) && line_of(pending[i].addr) == line) idx.push_back(i);
    return idx;
  endfunction

  // ===========================================================================
  // ORDER OF THE TWO THREADS' STORES TO ONE BYTE
  // ===========================================================================
  // Two threads' stores to one byte take effect in the order their entries were created, and a
  // store that merged takes the place of its entry (the seq of the store of its thread that
  // created it). Whether a store merged cannot be seen at the ports. A store merges only into the
  // entry of its thread's previous store on the same 32-byte row, so the places of a row's stores
  // depend on that row alone. Each row keeps every choice of places (a world) that agrees with
  // all the loads and lines seen so far, and each reading keeps the worlds in which one of its
  // matching views holds. place_lo and place_hi of a store are its lowest and highest place over
  // the worlds of its row.
  int unsigned shared_stores;  // stores taken over a pending store of the other thread to one of their bytes
  int unsigned orders_open;  // such pairs whose order was open when one of them was taken
  int unsigned orders_fixed;  // open pairs that a load or a line settled
  int unsigned spent_marked;  // stores that a line handed to the L2 may already hold
  int unsigned worlds_most;  // most worlds that one row held
  int unsigned orders_loosened;  // stores taken out of the worlds of a row that held too many

  typedef enum int unsigned {
    ORDER_FIRST,   // a before b
    ORDER_SECOND,  // b before a
    ORDER_OPEN
  } order_e;

  function automatic order_e order_of(store_t a, store_t b);
    if (a.place_hi < b.place_lo) return ORDER_FIRST;
    if (b.place_hi < a.place_lo) return ORDER_SECOND;
    return ORDER_OPEN;
  endfunction

  function automatic int pending_index(longint unsigned seq);
    foreach (pending[i]) if (pending[i].seq == seq) return i;
    return -1;
  endfunction

  typedef index_q_t thread_lists_t[NumThreads];
  typedef int writers_t[NumThreads][64];

  // One reading's order of store pairs: first[k] takes effect before second[k]
  typedef struct {
    longint unsigned first[$];
    longint unsigned second[$];
  } pairs_t;

  typedef pairs_t pairs_q_t[$];
  typedef logic [PaW-6:0] row_addr_t;
  typedef longint place_q_t[$];

  localparam int unsigned MaxWorlds = 4096;

  class store_row;
    longint unsigned seqs[$];  // stores of the row whose place differs between worlds
    place_q_t        worlds[$];  // a place for each of seqs
  endclass

  store_row rows[row_addr_t];
  place_q_t loose_places[longint unsigned];  // places of a store that left its row's worlds with several

  function automatic row_addr_t row_of(logic [PaW-1:0] addr);
    return addr[PaW-1:5];
  endfunction

  class store_orders;
    static function int column(store_row r, longint unsigned seq);
      foreach (r.seqs[k]) if (r.seqs[k] == seq) return k;
      return -1;
    endfunction

    static function bit same_world(place_q_t a, place_q_t b);
      if (a.size() != b.size()) return 0;
      foreach (a[k]) if (a[k] != b[k]) return 0;
      return 1;
    endfunction

    static function void dedupe(store_row r);
      int listed[longint][$];  // kept worlds by a hash of their places
      place_q_t kept[$];
      foreach (r.worlds[w]) begin
        place_q_t world;
        longint key;
        bit found;
        world = r.worlds[w];
        key = 0;
        foreach (world[k]) key = key * 64'd1000003 + world[k];
        found = 0;
        if (listed.exists(key)) begin
          int same_key[$];
          same_key = listed[key];
          foreach (same_key[x]) if (same_world(kept[same_key[x]], world)) found = 1;
        end
        if (found) continue;
        listed[key].push_back(kept.size());
        kept.push_back(world);
      end
      r.worlds = kept;
    endfunction

    // A pair of open order on one byte, or the youngest store of the other thread, which a later
    // store may merge into
    static function bit still_open(int i);
      int youngest;
      youngest = -1;
      foreach (pending[j]) if (pending[j].thread != pending[i].thread) youngest = j;
      foreach (pending[j]) begin
        if (pending[j].thread == pending[i].thread || pending[j].uncached) continue;
        if (row_of(pending[j].addr) != row_of(pending[i].addr)) continue;
        if (j != youngest && (pending[j].addr[PaW-1:3] != pending[i].addr[PaW-1:3] ||
                              (pending[j].be & pending[i].be) == 0))
          continue;
        if (order_of(pending[i], pending[j]) == ORDER_OPEN) return 1;
      end
      return 0;
    endfunction

    // Places of one thread that no place of the other thread separates give every order alike, so
    // each is replaced by the lowest of them. Later stores take a new place or copy one of these.
    static function void canonical(row_addr_t row, store_row r);
      bit changed;
      changed = 1;
      while (changed) begin
        changed = 0;
        for (int t = 0; t < NumThreads; t++) begin
          longint others[$];
          longint lowest[int];
          int owner[$];
          foreach (r.seqs[k]) owner.push_back(int'(pending[pending_index(r.seqs[k])].thread));
          foreach (r.seqs[k]) if (owner[k] != t) foreach (r.worlds[w]) others.push_back(r.worlds[w][k]);
          foreach (pending[i])
            if (int'(pending[i].thread) != t && !pending[i].uncached && row_of(pending[i].addr) == row &&
                column(r, pending[i].seq) < 0) begin
              others.push_back(pending[i].place_lo);
              others.push_back(pending[i].place_hi);
            end
          others.sort();
          foreach (r.seqs[k])
            if (owner[k] == t)
              foreach (r.worlds[w]) begin
                int gap;
                gap = gap_of(others, r.worlds[w][k]);
                if (!lowest.exists(gap) || r.worlds[w][k] < lowest[gap]) lowest[gap] = r.worlds[w][k];
              end
          foreach (r.seqs[k])
            if (owner[k] == t)
              foreach (r.worlds[w]) begin
                longint place;
                place = lowest[gap_of(others, r.worlds[w][k])];
                if (place != r.worlds[w][k]) begin
                  r.worlds[w][k] = place;
                  changed = 1;
                end
              end
        end
      end
    endfunction

    // How many of the sorted places lie below the place
    static function int gap_of(longint sorted[$], longint place);
      int low;
      int high;
      low = 0;
      high = sorted.size();
      while (low < high) begin
        int middle;
        middle = (low + high) / 2;
        if (sorted[middle] < place) low = middle + 1;
        else high = middle;
      end
      return low;
    endfunction

    // Ranges from the worlds. A store leaves the worlds once it is no longer pending, or once its
    // place can change no order that a later reading may show: one place in every world, or no
    // open pair left and not the youngest store of its thread, which a later store may merge into.
    // A store that leaves with several places keeps them for a store that merges into it later.
    static function void tidy(row_addr_t row);
      store_row r;
      bit changed;
      if (!rows.exists(row)) return;
      r = rows[row];
      for (int k = r.seqs.size() - 1; k >= 0; k--)
        if (pending_index(r.seqs[k]) < 0) begin
          r.seqs.delete(k);
          foreach (r.worlds[w]) r.worlds[w].delete(k);
        end
      canonical(row, r);
      for (int k = r.seqs.size() - 1; k >= 0; k--) begin
        int i;
        i = pending_index(r.seqs[k]);
        if (i >= 0) begin
          longint low;
          longint high;
          low = r.worlds[0][k];
          high = low;
          foreach (r.worlds[w]) begin
            if (r.worlds[w][k] < low) low = r.worlds[w][k];
            if (r.worlds[w][k] > high) high = r.worlds[w][k];
          end
          pending[i].place_lo = low;
          pending[i].place_hi = high;
        end
      end
      changed = 1;
      while (changed) begin
        changed = 0;
        for (int k = r.seqs.size() - 1; k >= 0; k--) begin
          int i;
          bit youngest;
          i = pending_index(r.seqs[k]);
          youngest = 0;
          if (i >= 0) begin
            youngest = 1;
            for (int j = i + 1; j < pending.size(); j++) if (pending[j].thread == pending[i].thread) youngest = 0;
          end
          if (i < 0 || pending[i].place_lo == pending[i].place_hi || (!youngest && !still_open(i))) begin
            if (i >= 0 && pending[i].place_lo != pending[i].place_hi) begin
              bit listed[longint];
              foreach (r.worlds[w]) listed[r.worlds[w][k]] = 1;
              foreach (listed[place]) loose_places[r.seqs[k]].push_back(place);
            end
            r.seqs.delete(k);
            foreach (r.worlds[w]) r.worlds[w].delete(k);
            changed = 1;
          end
        end
      end
      dedupe(r);
      if (r.seqs.size() == 0) rows.delete(row);
    endfunction

    // Store i was taken, and may have merged into the entry of store `previous` of its thread
    static function void taken(int i, int previous);
      row_addr_t row;
      store_row r;
      place_q_t grown[$];
      int k;
      row = row_of(pending[i].addr);
      foreach (loose_places[seq]) if (pending_index(seq) < 0) loose_places.delete(seq);
      if (!rows.exists(row)) begin
        place_q_t none;
        r = new();
        r.worlds.push_back(none);
        rows[row] = r;
      end
      r = rows[row];
      k = column(r, pending[previous].seq);
      // A previous store that left the worlds with several places passes on each of them, without
      // their ties to the other stores of the row
      foreach (r.worlds[w]) begin
        place_q_t own;
        place_q_t choices;
        if (k >= 0) choices.push_back(r.worlds[w][k]);
        else if (loose_places.exists(pending[previous].seq)) choices = loose_places[pending[previous].seq];
        else choices.push_back(pending[previous].place_lo);
        foreach (choices[c]) begin
          place_q_t merged;
          merged = r.worlds[w];
          merged.push_back(choices[c]);
          grown.push_back(merged);
        end
        own = r.worlds[w];
        own.push_back(longint'(pending[i].seq));
        grown.push_back(own);
      end
      r.seqs.push_back(pending[i].seq);
      r.worlds = grown;
      tidy(row);
      if (!rows.exists(row)) return;
      if (r.worlds.size() > worlds_most) worlds_most = r.worlds.size();

      // Too many worlds: the oldest store leaves them, and its pairs no longer narrow them
      while (r.worlds.size() > MaxWorlds) begin
        bit listed[longint];
        foreach (r.worlds[w]) listed[r.worlds[w][0]] = 1;
        foreach (listed[place]) loose_places[r.seqs[0]].push_back(place);
        r.seqs.delete(0);
        foreach (r.worlds[w]) void'(r.worlds[w].pop_front());
        dedupe(r);
        orders_loosened++;
      end
    endfunction

    // -1 where the worlds do not hold the place: the store is no longer pending, or it left the
    // worlds with several places
    static function longint place_in(store_row r, int w, longint unsigned seq);
      int i;
      int k;
      k = column(r, seq);
      if (k >= 0) return r.worlds[w][k];
      i = pending_index(seq);
      return i < 0 || loose_places.exists(seq) ? -1 : pending[i].place_lo;
    endfunction

    static function int unsigned open_pairs(row_addr_t row);
      int unsigned n;
      n = 0;
      foreach (pending[i])
        for (int j = i + 1; j < pending.size(); j++)
          if (pending[i].thread != pending[j].thread && !pending[i].uncached && !pending[j].uncached &&
              row_of(pending[i].addr) == row && pending[i].addr[PaW-1:3] == pending[j].addr[PaW-1:3] &&
              (pending[i].be & pending[j].be) != 0 && order_of(pending[i], pending[j]) == ORDER_OPEN)
            n++;
      return n;
    endfunction

    // Keeps, in each row, the worlds in which every pair of at least one reading holds. A pair of
    // a store that is no longer pending holds in every world.
    static function void narrow(pairs_q_t readings, string what);
      row_addr_t touched[$];
      bit listed[row_addr_t];
      foreach (readings[x])
        foreach (readings[x].first[p]) begin
          int i;
          i = pending_index(readings[x].first[p]);
          if (i < 0 || listed.exists(row_of(pending[i].addr))) continue;
          listed[row_of(pending[i].addr)] = 1;
          touched.push_back(row_of(pending[i].addr));
        end
      foreach (touched[t]) begin
        row_addr_t row;
        store_row r;
        place_q_t kept[$];
        int unsigned open_before;
        row = touched[t];
        tidy(row);
        if (!rows.exists(row)) continue;
        r = rows[row];
        foreach (r.worlds[w]) begin
          bit any;
          any = 0;
          foreach (readings[x]) begin
            bit all;
            all = 1;
            foreach (readings[x].first[p]) begin
              int i;
              longint first;
              longint second;
              i = pending_index(readings[x].first[p]);
              if (i < 0 || row_of(pending[i].addr) != row) continue;
              first = place_in(r, w, readings[x].first[p]);
              second = place_in(r, w, readings[x].second[p]);
              if (first >= 0 && second >= 0 && first > second) all = 0;
            end
            if (all) begin
              any = 1;
              break;
            end
          end
          if (any) kept.push_back(r.worlds[w]);
        end
        if (kept.size() == 0) begin
          fail($sformatf("%s: no order of the two threads' stores to row %h agrees with it and with every load and line before",
                         what, row));
          rows.delete(row);
          continue;
        end
        if (kept.size() == r.worlds.size()) continue;
        open_before = open_pairs(row);
        r.worlds = kept;
        tidy(row);
        orders_fixed += open_before - open_pairs(row);
        trace_all_note($sformatf("%s leaves %0d orders of row %h", what, kept.size(), row));
      end
    endfunction
  endclass

  function automatic logic [7:0] store_byte(int unsigned i, int unsigned b);
    return pending[i].data[(b-int'(pending[i].addr[OffW-1:0]))*8+:8];
  endfunction

  // Stores of thread t at the head of its stores to the line that the image may already hold
  function automatic int unsigned spent_head(index_q_t idx);
    int unsigned n;
    n = 0;
    while (n < idx.size() && pending[idx[n]].spent_maybe) n++;
    return n;
  endfunction

  // One way in which a load's bytes may read, with the store pairs whose order it takes
  typedef struct {
    logic [63:0]     value;
    int unsigned     spent[NumThreads];  // head stores of each thread taken as held by the image
    int unsigned     count;  // stores of the other thread seen
    int unsigned     pairs;
    longint unsigned first[8];
    longint unsigned second[8];
  } view_t;

  typedef view_t view_q_t[$];

  // The other thread's stores known to be written come first in its order, so they are always seen
  function automatic int unsigned sibling_floor(index_q_t idx);
    int unsigned lowest;
    lowest = 0;
    foreach (idx[k]) if (pending[idx[k]].drained) lowest = k + 1;
    return lowest;
  endfunction

  // Kept in a class, whose methods Verilator builds once. Expanded at every call as package
  // functions, they made the largest C++ file of the coverage build five times larger.
  class store_views;
    // The last store of each thread among `applied` that writes each byte of the line, -1 for none
    static function writers_t byte_writers(thread_lists_t applied);
      writers_t writer;
      for (int t = 0; t < NumThreads; t++) for (int b = 0; b < 64; b++) writer[t][b] = -1;
      for (int t = 0; t < NumThreads; t++)
        foreach (applied[t][k]) begin
          int unsigned i;
          int unsigned base;
          i = applied[t][k];
          base = int'(pending[i].addr[OffW-1:0]);
          for (int b = 0; b < 8; b++) if (pending[i].be[b]) writer[t][base+b] = i;
        end
      return writer;
    endfunction

    static function void add_views(ref view_q_t views, input line_addr_t line, input thread_lists_t applied,
                                      input int unsigned offset, input int unsigned bytes, input int unsigned own_spent,
                                      input int unsigned sibling_spent, input int unsigned count, input thread_t t);
      writers_t writer;
      line_data_t base;
      int pair_writer[8][NumThreads];
      int unsigned pairs;
      base = global_line(line);
      writer = byte_writers(applied);
      pairs = 0;
      for (int b = offset; b < offset + bytes; b++)
        if (writer[0][b] >= 0 && writer[1][b] >= 0 && order_of(pending[writer[0][b]], pending[writer[1][b]]) == ORDER_OPEN) begin
          bit listed;
          listed = 0;
          for (int p = 0; p < pairs; p++) if (pair_writer[p][0] == writer[0][b] && pair_writer[p][1] == writer[1][b]) listed = 1;
          if (!listed) begin
            pair_writer[pairs][0] = writer[0][b];
            pair_writer[pairs][1] = writer[1][b];
            pairs++;
          end
        end
      // Bit p of the choice set: thread 0's store of pair p comes first
      for (int choice = 0; choice < (1 << pairs); choice++) begin
        view_t v;
        v.value = '0;
        for (int b = offset; b < offset + bytes; b++) begin
          int w0;
          int w1;
          int last;
          w0 = writer[0][b];
          w1 = writer[1][b];
          if (w0 < 0) last = w1;
          else if (w1 < 0) last = w0;
          else
            case (order_of(pending[w0], pending[w1]))
              ORDER_FIRST: last = w1;
              ORDER_SECOND: last = w0;
              default: begin
                last = w0;
                for (int p = 0; p < pairs; p++)
                  if (pair_writer[p][0] == w0 && pair_writer[p][1] == w1 && choice[p]) last = w1;
              end
            endcase
          v.value[(b-offset)*8+:8] = last < 0 ? base[b*8+:8] : store_byte(last, b);
        end
        v.spent[t] = own_spent;
        v.spent[!t] = sibling_spent;
        v.count = count;
        v.pairs = pairs;
        for (int p = 0; p < pairs; p++) begin
          v.first[p] = pending[pair_writer[p][choice[p] ? 0 : 1]].seq;
          v.second[p] = pending[pair_writer[p][choice[p] ? 1 : 0]].seq;
        end
        views.push_back(v);
      end
    endfunction

    // Every way a load of thread t may read its bytes now: its own stores, the other thread's
    // stores it may see up to any count from the ones known to be written (all of them with
    // `all_seen`), and each head store that the image may hold taken as held or not. A suspended
    // load never sees its own uncommitted transactional stores.
    // Own stores taken in the load's cycle (`taken`) or later may be left out, as a tail in program
    // order. A change that the model learns late, such as the other thread's commit decided in the
    // load's cycle, is then also combined with the own stores as they stood when the load was taken.
    static function view_q_t load_views(logic [PaW-1:0] addr, size_e size, bit susp, thread_t t, bit all_seen = 0,
                                        longint taken = -1);
      view_q_t views;
      index_q_t own;
      index_q_t sibling;
      line_addr_t line;
      int unsigned own_spent;
      int unsigned own_older;
      int unsigned sibling_spent;
      int unsigned lowest;
      line = line_of(addr);
      foreach (pending[i]) begin
        if (pending[i].uncached || line_of(pending[i].addr) != line) continue;
        if (pending[i].thread == t) begin
          if (!susp || !pending[i].txn || pending[i].committed) own.push_back(i);
        end else if (sibling_visible(pending[i], t)) sibling.push_back(i);
      end
      own_spent = spent_head(own);
      own_older = own.size();
      if (taken >= 0)
        foreach (own[k])
          if (longint'(pending[own[k]].cycle) >= taken) begin
            own_older = k;
            break;
          end
      sibling_spent = spent_head(sibling);
      lowest = all_seen ? sibling.size() : sibling_floor(sibling);
      for (int own_first = 0; own_first <= own_spent; own_first++)
        for (int own_last = own_first > own_older ? own_first : own_older; own_last <= own.size(); own_last++)
          for (int sibling_first = 0; sibling_first <= sibling_spent; sibling_first++)
            for (int count = sibling_first > lowest ? sibling_first : lowest; count <= sibling.size(); count++) begin
              thread_lists_t applied;
              for (int k = own_first; k < own_last; k++) applied[t].push_back(own[k]);
              for (int k = sibling_first; k < count; k++) applied[!t].push_back(sibling[k]);
              add_views(views, line, applied, int'(addr[OffW-1:0]), size_bytes(size), own_first, sibling_first, count,
                        t);
            end
      return views;
    endfunction

    // What the matching views of a load agree on: head stores held by the image or not
    static function void views_learnt(line_addr_t line, view_q_t matched);
      for (int t = 0; t < NumThreads; t++) begin
        index_q_t idx;
        int unsigned low;
        int unsigned high;
        low = matched[0].spent[t];
        high = low;
        foreach (matched[v]) begin
          if (matched[v].spent[t] < low) low = matched[v].spent[t];
          if (matched[v].spent[t] > high) high = matched[v].spent[t];
        end
        foreach (pending[i])
          if (pending[i].thread == t && !pending[i].uncached && line_of(pending[i].addr) == line) idx.push_back(i);
        for (int k = 0; k < spent_head(idx); k++) if (k >= high) pending[idx[k]].spent_maybe = 0;
        for (int k = int'(low) - 1; k >= 0; k--) begin
          trace(line, $sformatf("thread %0d store %h is held by the image", t, pending[idx[k]].addr));
          pending.delete(idx[k]);
        end
      end
    endfunction
  endclass

  // One value the core may see, with every store seen
  function automatic logic [63:0] core_value(logic [PaW-1:0] addr, size_e size, thread_t t = 0);
    view_q_t views;
    views = store_views::load_views(addr, size, 0, t, 1);
    return views[0].value;
  endfunction

  // Every value a load of thread t may return now
  function automatic void add_value(ref logic [63:0] values[$], input logic [63:0] value);
    foreach (values[i]) if (values[i] == value) return;
    values.push_back(value);
  endfunction

  function automatic value_q_t load_values(logic [PaW-1:0] addr, size_e size, bit uncached, bit susp, thread_t t);
    value_q_t values;
    view_q_t views;
    if (uncached) begin
      values.push_back(line_bytes(global_line(line_of(addr)), int'(addr[OffW-1:0]), size));
      return values;
    end
    views = store_views::load_views(addr, size, susp, t);
    foreach (views[v]) add_value(values, views[v].value);
    return values;
  endfunction

  function automatic void add_values(ref logic [63:0] values[$], input value_q_t more);
    foreach (more[i]) add_value(values, more[i]);
  endfunction

  // A suspended load must replay when its bytes overlap a live transactional store of its
  // thread, or when such a store to its line is known to have drained (the line is W)
  function automatic bit own_data_met(logic [PaW-1:0] addr, size_e size, thread_t t,
                                      longint unsigned taken_before = cycle);
    logic [PaW-1:0] first, last;
    first = addr;
    last = addr + size_bytes(size) - 1;
    foreach (pending[i]) begin
      if (pending[i].thread != t) continue;
      if (!pending[i].txn || pending[i].committed || pending[i].uncached || pending[i].cycle >= taken_before) continue;
      if (line_of(pending[i].addr) != line_of(addr)) continue;
      if (pending[i].drained && pending[i].known_at <= taken_before) return 1;
      for (int b = 0; b < 8; b++)
        if (pending[i].be[b] && pending[i].addr + b >= first && pending[i].addr + b <= last) return 1;
    end
    return 0;
  endfunction

  // A transactional store of thread t to the line is known to be in the cache, so the line is W
  function automatic bit known_w(line_addr_t line, thread_t t);
    foreach (pending[i])
      if (pending[i].thread == t && pending[i].txn && !pending[i].committed && !pending[i].uncached &&
          pending[i].drained && line_of(pending[i].addr) == line)
        return 1;
    return 0;
  endfunction

  // The other thread's transactional store to the line was known to be in the cache by this cycle
  function automatic bit known_w_by(line_addr_t line, thread_t t, longint unsigned by);
    foreach (pending[i])
      if (pending[i].thread == t && pending[i].txn && !pending[i].committed && !pending[i].uncached &&
          pending[i].drained && pending[i].known_at <= by && line_of(pending[i].addr) == line)
        return 1;
    return 0;
  endfunction

  // A load fully covered by one pending store of its own thread is forwarded
  function automatic bit covered_by_store(logic [PaW-1:0] addr, size_e size, thread_t t = 0);
    logic [7:0] need;
    need = '0;
    for (int b = 0; b < size_bytes(size); b++) need[int'(addr[2:0])+b] = 1'b1;
    foreach (pending[i])
      if (pending[i].thread == t && !pending[i].uncached && pending[i].addr[PaW-1:3] == addr[PaW-1:3] &&
          (need & ~pending[i].be) == 0)
        return 1;
    return 0;
  endfunction

  function automatic bit has_pending(line_addr_t line);
    foreach (pending[i]) if (!pending[i].uncached && line_of(pending[i].addr) == line) return 1;
    return 0;
  endfunction

  function automatic bit thread_has_pending(line_addr_t line, thread_t t);
    foreach (pending[i])
      if (pending[i].thread == t && !pending[i].uncached && line_of(pending[i].addr) == line) return 1;
    return 0;
  endfunction

  // A load of the other thread of bytes [addr, addr + size) returned data that lacks the store's
  // bytes. A byte that shows a store of the loading thread which may take effect after it is not
  // stale, and neither is a store that the image may hold under a later one.
  function automatic bit stale_against(logic [PaW-1:0] addr, size_e size, logic [63:0] data, store_t s);
    int current;
    current = pending_index(s.seq);
    if (current >= 0) s = pending[current];
    if (s.spent_maybe) return 0;
    for (int b = 0; b < 8; b++) begin
      logic [PaW-1:0] byte_addr;
      logic [7:0] value;
      byte_addr = s.addr + b;
      if (!s.be[b] || byte_addr < addr || byte_addr >= addr + size_bytes(size)) continue;
      value = data[(byte_addr-addr)*8+:8];
      if (value != s.data[b*8+:8] && !passed_by_reader(s, byte_addr, value)) return 1;
    end
    return 0;
  endfunction

  function automatic bit passed_by_reader(store_t s, logic [PaW-1:0] byte_addr, logic [7:0] value);
    foreach (pending[i])
      if (pending[i].thread != s.thread && !pending[i].uncached && pending[i].addr[PaW-1:3] == byte_addr[PaW-1:3] &&
          pending[i].be[byte_addr[2:0]] && pending[i].data[byte_addr[2:0]*8+:8] == value &&
          order_of(pending[i], s) != ORDER_FIRST)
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
    longint          uptos[$];  // for each value, the youngest store of the other thread it may include, -1 for none
    longint unsigned start;
    bit              susp;
    bit              nonspec;
    bit              must_replay;  // a suspended load that met the transaction's data
    bit              w_at_open;  // its line was in the write set when it was taken
    bit              active_at_open;  // its thread's transaction was active when it was taken
    bit              waiting;  // answered MISS
    longint unsigned epoch;
    thread_t         thread;
    bit              sibling_w;  // its line was in the other thread's write set when it was taken
    bit              sibling_must;  // the other thread's W line was known to be in the cache
    longint unsigned sibling_epoch;
  } window_t;

  window_t windows[LqDepth];

  // The pair orders of every view that gave a value of the window, for the reading that its answer makes
  logic [63:0] window_view_values[LqDepth][$];
  pairs_t      window_view_pairs[LqDepth][$];
  bit          window_view_keys[LqDepth][string];

  // Sequence number of the youngest store of the other thread that a HIT included, -1 for none
  longint          read_upto[LqDepth];

  typedef struct {
    int unsigned     lq;
    logic [PaW-1:0]  addr;
    size_e           size;
    logic [63:0]     seen;
    logic [63:0]     values[$];
    longint unsigned deadline;
    bit              susp;
    thread_t         thread;
  } suspect_t;

  suspect_t suspects[$];
  int unsigned loads_checked;

  // Adds what the window's load may read now, with the youngest store of the other thread in each
  function automatic void window_values(int unsigned lq);
    view_q_t views;
    index_q_t sibling;
    if (windows[lq].uncached) begin
      if (!uncached_store_ahead(lq))
        add_window_value(lq, line_bytes(global_line(line_of(windows[lq].addr)), int'(windows[lq].addr[OffW-1:0]),
                                        windows[lq].size), -1);
      return;
    end
    views = store_views::load_views(windows[lq].addr, windows[lq].size, windows[lq].susp, windows[lq].thread, 0,
                                    longint'(windows[lq].start));
    sibling = sibling_stores(line_of(windows[lq].addr), windows[lq].thread);
    foreach (views[v]) begin
      add_window_value(lq, views[v].value, views[v].count == 0 ? -1 : longint'(pending[sibling[views[v].count-1]].seq));
      add_window_view(lq, views[v]);
    end
  endfunction

  // An uncached store of either thread taken by the load's request, and not yet written, that
  // writes one of its bytes. The ReadUncached goes after it, so the image does not hold the value
  // yet. A suspended uncached store that an abort may have dropped is left out.
  function automatic bit uncached_store_ahead(int unsigned lq);
    logic [PaW-1:0] first, last;
    first = windows[lq].addr;
    last = first + size_bytes(windows[lq].size) - 1;
    foreach (pending[i]) begin
      if (!pending[i].uncached || pending[i].maybe_dropped || pending[i].cycle > windows[lq].start) continue;
      for (int b = 0; b < 8; b++)
        if (pending[i].be[b] && pending[i].addr + b >= first && pending[i].addr + b <= last) return 1;
    end
    return 0;
  endfunction

  function automatic void add_window_view(int unsigned lq, view_t v);
    pairs_t pairs;
    string key;
    key = $sformatf("%h", v.value);
    for (int p = 0; p < v.pairs; p++) begin
      pairs.first.push_back(v.first[p]);
      pairs.second.push_back(v.second[p]);
      key = {key, $sformatf(" %0d<%0d", v.first[p], v.second[p])};
    end
    if (window_view_keys[lq].exists(key)) return;
    window_view_keys[lq][key] = 1;
    window_view_values[lq].push_back(v.value);
    window_view_pairs[lq].push_back(pairs);
  endfunction

  function automatic void add_window_value(int unsigned lq, logic [63:0] value, longint upto);
    foreach (windows[lq].values[i])
      if (windows[lq].values[i] == value) begin
        if (upto > windows[lq].uptos[i]) windows[lq].uptos[i] = upto;
        return;
      end
    windows[lq].values.push_back(value);
    windows[lq].uptos.push_back(upto);
  endfunction

  // Called after every change of the values this core sees in a line
  function automatic void line_changed(line_addr_t line, bit late);
    for (int lq = 0; lq < LqDepth; lq++)
      if (windows[lq].open && line_of(windows[lq].addr) == line)
        window_values(lq);
    if (late)
      foreach (suspects[i])
        if (line_of(suspects[i].addr) == line)
          add_values(suspects[i].values, load_values(suspects[i].addr, suspects[i].size, 0, 0, suspects[i].thread));
  endfunction

  // ===========================================================================
  // EVENT COUNTS
  // ===========================================================================
  // Every event is counted once, however many of its kind share a cycle. Events
  // seen at the ports are counted by the error tests' monitor, and the signature
  // events by the tests that know which lines left the cache.
  longint unsigned ev_expected[EV_COUNT];
  longint unsigned sev_expected[SEV_COUNT];
  longint unsigned stale_unsure;  // dropped requests that the ports do not show were raised

  function automatic void count(event_e ev, int unsigned n = 1);
    ev_expected[ev] += n;
  endfunction

  function automatic void count_smt(smt_event_e ev, int unsigned n = 1);
    sev_expected[ev] += n;
  endfunction

  function automatic void counts_clear();
    foreach (ev_expected[e]) ev_expected[e] = 0;
    foreach (sev_expected[e]) sev_expected[e] = 0;
    stale_unsure = 0;
  endfunction

  // ===========================================================================
  // READ-SET EXTENSION: STATE FOLLOWED FROM THE PORTS
  // ===========================================================================
  // An entry is live from its eviction point, before its message leaves, so a pulse can come
  // first. Each thread then keeps every reading of its state that the ports still allow, and a
  // later message, clear or acknowledgement removes the readings that it contradicts.
  localparam int unsigned RsClearSlack = 3;    // cycles a due clear may trail the first cycle it could be taken
  localparam int unsigned RsAllocWindow = 64;  // cycles an MSHR may be allocated before its request leaves
  localparam int unsigned RsUnseenLimit = 256; // cycles a marked entry may wait to send its message

  typedef struct {
    rs_state_e       state;
    bit              marked;
    bit              unseen;  // CLEAR_WAIT with a marked entry whose message has not left yet
    longint unsigned pulse_at;
    longint unsigned due_at;  // first cycle a clear carrying the thread could be taken, 0 for none
    longint unsigned idle_at[$];  // mark checks of unsure verdict that found this reading IDLE
  } rs_reading_t;
  typedef rs_reading_t rs_reading_q_t[$];

  typedef struct {
    bit                notice;
    logic [FabIdW-1:0] id;
    line_addr_t        line;
    thread_mask_t      marks;
    longint unsigned   at;
  } rs_entry_t;

  typedef struct {
    err_e            err;
    logic [PaW-1:0]  addr;
    longint unsigned at;
  } rsx_error_t;

  // A mark check whose verdict waits for the thread's readings to agree. The beat fields serve
  // the second beat of an answer, whose split also depends on the first beat's checks.
  typedef struct {
    longint unsigned id;
    rsx_error_t      err;        // reported when a mark of an IDLE thread is found
    thread_mask_t    marks;
    thread_mask_t    sure_idle;  // marks of threads IDLE in every reading
    longint unsigned query[NumThreads];  // ids of the readings' verdicts, 0 for none
    bit              split;      // also compare with the first beat
    bit              old;        // a snoop's marks counted as maybe old, taken back if every one is bad
    rsx_error_t      split_err;
    thread_mask_t    first_marks;
    thread_mask_t    first_idle;
    longint unsigned first_query[NumThreads];
  } rs_check_t;

  typedef struct {
    bit              valid;
    snp_op_e         op;
    bit              evict;
    line_addr_t      line;
    thread_mask_t    marks;     // bad marks removed
    thread_mask_t    hit_sure;  // mark hits of threads in TRACK in every reading
    thread_mask_t    old_sure;  // marks of threads out of TRACK in every reading
    thread_mask_t    hit_maybe; // threads whose check may find a mark hit
    longint unsigned query[NumThreads];  // verdicts on the marks of threads that may be IDLE
    longint unsigned at;        // cycle on snp_i
    longint unsigned epoch[NumThreads];
  } rs_snoop_t;

  rs_reading_q_t   rs_read[NumThreads];
  bit              rs_ext_ctrl;
  bit              rs_ext_ever;
  bit              rs_txn[NumThreads];
  bit              rs_begin_ctrl[NumThreads];
  bit              rs_active[NumThreads];
  longint unsigned rs_epoch[NumThreads];
  longint unsigned rs_pulse_at[NumThreads];
  longint unsigned rs_freed_at[NumThreads];  // two cycles after the acknowledgement that freed an entry holding the thread
  rs_entry_t       rs_entries[$];
  bit              rs_clear_busy;
  thread_mask_t    rs_clear_threads;
  longint unsigned rs_clear_free_from;
  bit              rs_ack_pending;
  longint unsigned rs_ack_at;
  int              rs_req_credits;
  longint unsigned rs_last_maybe_track[NumThreads];
  longint unsigned rs_sure_track_since[NumThreads];  // 0 while some reading is out of TRACK
  logic [3:0]      rs_state_hist[NumThreads][4];  // states allowed in the last four cycles, newest first
  rs_snoop_t       rs_snoops[1 << SnpIdW];
  req_op_e         rs_req_op[1 << FabIdW];
  line_addr_t      rs_req_line[1 << FabIdW];
  longint unsigned rs_req_at[1 << FabIdW];
  logic [1:0]      rs_beat_seen[1 << FabIdW];  // beats of the answer taken so far
  thread_mask_t    rs_beat_marks[1 << FabIdW];
  thread_mask_t    rs_fill_marks[line_addr_t];
  longint unsigned rs_fill_req_at[line_addr_t];
  longint unsigned rs_abort_due[NumThreads];
  cause_e          rs_abort_cause[NumThreads];
  string           rs_abort_why[NumThreads];
  longint unsigned rsx_bad_unsure;  // mark checks not counted yet, each of which may count one
  thread_mask_t    l2_marks[line_addr_t];
  thread_mask_t    rs_last_clear;
  thread_mask_t    l2_clear_mask;  // a clear the L2 model took, compared a cycle later
  longint unsigned l2_clear_at;
  bit              l2_clear_pending;

  // Bounds of the counters the ports do not fix
  longint unsigned rsx_min[EV_COUNT];
  longint unsigned rsx_max[EV_COUNT];
  longint unsigned rsx_smt_min[SEV_COUNT];
  longint unsigned rsx_smt_max[SEV_COUNT];
  rsx_error_t      rsx_errors[$];

  // Verdicts of mark checks on threads that may be IDLE
  longint unsigned rs_query_next;
  int              rs_verdict[longint unsigned];  // 1 IDLE, 0 not IDLE, -1 open, -2 lost by a merge
  rs_check_t       rs_checks[$];
  longint unsigned rs_beat_query[1 << FabIdW][NumThreads];
  thread_mask_t    rs_beat_idle[1 << FabIdW];
  longint unsigned rs_beat_port_at[line_addr_t];  // cycle of an answer's second beat on rdat_i
  thread_mask_t    rs_beat_raw[1 << FabIdW];  // first beat's marks as they came
  longint unsigned rs_open_queries[NumThreads][$];
  bit              rs_fill_unsure[line_addr_t];  // the answer's marks wait for a verdict
  longint unsigned rsx_checks_lost;

  // Counting inputs that the ports leave open
  longint unsigned rs_log_cleared_at;
  bit              rs_sig_track_open;  // a signature insert of a thread in TRACK became possible
  longint unsigned rs_upgrade_last;    // last cycle an Upgrade was in flight
  longint unsigned rs_mark_abort_at[NumThreads];  // cycle of the abort response judged for the mark counters
  longint unsigned rs_abort_epoch[NumThreads];    // epoch that the abort response ended
  bit              rs_mark_sure[NumThreads];
  bit              rs_mark_maybe[NumThreads];
  longint unsigned rs_mark_hit_until[NumThreads];  // last cycle an abort may follow a possible mark hit

  // STATE QUERIES
  function automatic logic [3:0] rs_states_now(thread_t t);
    logic [3:0] m;
    m = '0;
    for (int i = 0; i < rs_read[t].size(); i++) m[rs_read[t][i].state] = 1'b1;
    if (rs_read[t].size() == 0) m[RS_IDLE] = 1'b1;
    return m;
  endfunction

  function automatic rs_state_e rs_state(thread_t t);
    return rs_read[t].size() == 0 ? RS_IDLE : rs_read[t][0].state;
  endfunction

  function automatic bit rs_state_possible(thread_t t, rs_state_e s);
    logic [3:0] m;
    m = rs_states_now(t);
    return m[s];
  endfunction

  function automatic bit rs_state_known(thread_t t);
    return $countones(rs_states_now(t)) == 1;
  endfunction

  function automatic bit rs_marked(thread_t t);
    if (rs_read[t].size() == 0) return 0;
    for (int i = 0; i < rs_read[t].size(); i++) if (!rs_read[t][i].marked || rs_read[t][i].state != RS_TRACK) return 0;
    return 1;
  endfunction

  function automatic thread_mask_t rs_clear_mask();
    return rs_clear_busy ? rs_clear_threads : '0;
  endfunction

  function automatic bit rs_any_track(thread_t t);
    logic [3:0] m;
    m = rs_states_now(t);
    return m[RS_TRACK];
  endfunction

  function automatic bit rs_all_track(thread_t t);
    return rs_states_now(t) == 4'b0010;
  endfunction

  function automatic bit rs_all_idle(thread_t t);
    return rs_states_now(t) == 4'b0001;
  endfunction

  function automatic bit rs_holds(thread_t t);
    foreach (rs_entries[i]) if (rs_entries[i].marks[t]) return 1;
    return 0;
  endfunction

  function automatic bit rs_ready(thread_t t, rs_reading_t r, longint unsigned at);
    return r.state == RS_CLEAR_WAIT && !r.unseen && !rs_holds(t) && rs_freed_at[t] <= at && r.pulse_at + 1 <= at;
  endfunction

  // Readings that state the same thing are kept once
  function automatic void rs_dedupe(thread_t t);
    for (int i = rs_read[t].size() - 1; i > 0; i--)
      for (int j = 0; j < i; j++)
        if (rs_read[t][i].state == rs_read[t][j].state && rs_read[t][i].marked == rs_read[t][j].marked &&
            rs_read[t][i].unseen == rs_read[t][j].unseen && rs_read[t][i].pulse_at == rs_read[t][j].pulse_at) begin
          if (rs_read[t][i].due_at != 0 && (rs_read[t][j].due_at == 0 || rs_read[t][i].due_at < rs_read[t][j].due_at))
            rs_read[t][j].due_at = rs_read[t][i].due_at;
          rs_merge_idle(t, j, i);
          rs_read[t].delete(i);
          break;
        end
  endfunction

  // Two readings that merge keep the verdicts they agree on. The others can no longer be told,
  // so their checks stay within the bounds.
  function automatic void rs_merge_idle(thread_t t, int into, int from);
    longint unsigned kept[$];
    longint unsigned gone[$];
    longint unsigned both[$];
    kept = rs_read[t][into].idle_at;
    gone = rs_read[t][from].idle_at;
    foreach (kept[k]) begin
      bit found;
      found = 0;
      foreach (gone[g]) if (gone[g] == kept[k]) found = 1;
      if (found) both.push_back(kept[k]);
      else rs_verdict[kept[k]] = -2;
    end
    foreach (gone[g]) begin
      bit found;
      found = 0;
      foreach (kept[k]) if (kept[k] == gone[g]) found = 1;
      if (!found) rs_verdict[gone[g]] = -2;
    end
    rs_read[t][into].idle_at = both;
  endfunction

  // A verdict on whether thread t is IDLE now, given once its readings agree
  function automatic longint unsigned rs_query(thread_t t);
    longint unsigned q;
    rs_query_next++;
    q = rs_query_next;
    rs_verdict[q] = -1;
    rs_open_queries[t].push_back(q);
    for (int i = 0; i < rs_read[t].size(); i++)
      if (rs_read[t][i].state == RS_IDLE) rs_read[t][i].idle_at.push_back(q);
    return q;
  endfunction

  function automatic void rs_settle(thread_t t);
    if (rs_read[t].size() != 1 || rs_open_queries[t].size() == 0) return;
    for (int k = 0; k < rs_read[t][0].idle_at.size(); k++)
      if (rs_verdict[rs_read[t][0].idle_at[k]] == -1) rs_verdict[rs_read[t][0].idle_at[k]] = 1;
    for (int k = 0; k < rs_open_queries[t].size(); k++)
      if (rs_verdict[rs_open_queries[t][k]] == -1) rs_verdict[rs_open_queries[t][k]] = 0;
    rs_open_queries[t].delete();
    rs_read[t][0].idle_at.delete();
  endfunction

  function automatic int rs_verdict_of(longint unsigned q);
    return q == 0 ? 0 : rs_verdict[q];
  endfunction

  // Errors in the order they were found
  function automatic void rs_error(rsx_error_t e);
    int at;
    at = rsx_errors.size();
    while (at > 0 && rsx_errors[at-1].at > e.at) at--;
    rsx_errors.insert(at, e);
  endfunction

  // Checks whose verdicts have all come in are counted now
  function automatic void rs_decide();
    for (int t = 0; t < NumThreads; t++) rs_settle(thread_t'(t));
    for (int i = 0; i < rs_checks.size(); i++) begin
      rs_check_t c;
      thread_mask_t idle;
      thread_mask_t first_idle;
      bit open;
      bit lost;
      c = rs_checks[i];
      idle = c.sure_idle;
      first_idle = c.first_idle;
      open = 0;
      lost = 0;
      for (int t = 0; t < NumThreads; t++) begin
        int v;
        v = rs_verdict_of(c.query[t]);
        open |= v == -1;
        lost |= v == -2;
        idle[t] |= v == 1;
        v = c.split ? rs_verdict_of(c.first_query[t]) : 0;
        open |= v == -1;
        lost |= v == -2;
        first_idle[t] |= v == 1;
      end
      if (open && !lost) continue;
      rs_checks.delete(i);
      i--;
      if (c.old) begin
        if (!lost && (c.marks & ~idle) == '0) rsx_max[EV_RSX_OLD_MARK]--;
        continue;
      end
      if (lost) begin
        rsx_checks_lost++;
        continue;
      end
      rsx_bad_unsure--;
      if (!c.split && (c.marks & idle) != '0) begin
        count(EV_BAD_FABRIC);
        rs_error(c.err);
      end
      if (c.split && (c.first_marks & ~first_idle) != (c.marks & ~idle)) begin
        count(EV_BAD_FABRIC);
        rs_error(c.split_err);
      end
    end
  endfunction

  // A snoop with marks that are not of a thread surely in TRACK up to its answer counts in the
  // upper bound of EV_RSX_OLD_MARK. A bad mark is removed first and is not old, so the count is
  // taken back once the verdicts show every such mark bad.
  function automatic void rs_old_maybe(thread_mask_t marks, longint unsigned query[NumThreads]);
    rs_check_t c;
    bit pending;
    if (marks == '0) return;
    rsx_max[EV_RSX_OLD_MARK]++;
    pending = 0;
    for (int t = 0; t < NumThreads; t++)
      if (marks[t]) begin
        int v;
        v = rs_verdict_of(query[t]);
        if (query[t] == 0 || v == 0 || v == -2) return;
        pending |= v == -1;
      end
    if (!pending) begin
      rsx_max[EV_RSX_OLD_MARK]--;
      return;
    end
    c.old = 1;
    c.split = 0;
    c.marks = marks;
    c.sure_idle = '0;
    c.query = query;
    c.err = '{err: ERR_NONE, addr: '0, at: cycle};
    for (int t = 0; t < NumThreads; t++) c.first_query[t] = 0;
    rs_checks.push_back(c);
  endfunction

  // The mark checks that wait for a verdict, 0 once every check since cycle from is counted
  function automatic int unsigned rsx_undecided(longint unsigned from = 0);
    int unsigned n;
    n = 0;
    foreach (rs_checks[i]) if (!rs_checks[i].old && rs_checks[i].err.at >= from) n++;
    return n;
  endfunction

  // Keeps the readings that allow what the port showed; when none does, the failure is reported
  // and the thread goes on from the state the port implies.
  function automatic void rs_keep(thread_t t, rs_reading_q_t kept, rs_state_e fallback, string what);
    rs_reading_t r;
    if (kept.size() != 0) begin
      rs_read[t] = kept;
      rs_dedupe(t);
      return;
    end
    fail($sformatf("thread %0d, tracking state %0b (bit per state): %s", t, rs_states_now(t), what));
    for (int k = 0; k < rs_open_queries[t].size(); k++) rs_verdict[rs_open_queries[t][k]] = -2;
    rs_open_queries[t].delete();
    r.state = fallback;
    r.marked = fallback == RS_CLEAR_WAIT;
    r.unseen = 0;
    r.pulse_at = rs_pulse_at[t];
    r.due_at = 0;
    rs_read[t] = {r};
  endfunction

  // ===========================================================================
  // ONE THREAD'S TRANSACTION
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

  // A transactional load that retired, kept to judge the other thread's later drains
  typedef struct {
    logic [PaW-1:0]  addr;
    size_e           size;
    logic [63:0]     data;
    longint          upto;
    longint unsigned at;
  } retired_read_t;

  class txn_thread;
    thread_t         id;
    txn_thread       other;
    bit              active;
    bit              aborting;
    int unsigned     depth;
    bit              rset[line_addr_t];
    bit              wset[line_addr_t];
    longint unsigned wset_ended[line_addr_t];  // cycle in which a commit or abort took the line out of wset
    longint unsigned isolation_broken[line_addr_t];  // a peer wrote a read-set line
    longint unsigned sibling_broken[line_addr_t];  // the other thread's drain met the read or write set
    longint unsigned retire_cycle[line_addr_t];
    bit              sibling_touched[line_addr_t];  // the other thread stored to the line, or met it nonspec
    bit              may_read[line_addr_t];  // an install looked the line up in the previous transaction
    retired_read_t   retired_reads[$];
    bit              uncacheable_seen;
    bit              noticed_retire_seen;
    bit              plain_on_write_set;  // a plain store to a write-set line, not yet followed
    bit              txn_behind_plain;    // a transactional store taken after such a plain store
    bit              plain_suspended;     // such a plain store met the suspended flag, so its drain may abort
    bit              uncorr_own;
    longint unsigned uncorr_due;  // a double-bit error was found in a line retired into the read set
    bit              poison_seen;
    bit              explicit_own;
    bit              nest_pending;
    bit              illegal_pending;  // a command or access that aborts with cause illegal sequence
    bit              susp_conflict_possible;  // a suspended access met the transaction's data
    int unsigned     commits;
    int unsigned     aborts[cause_e];
    line_addr_t      sig_lines[$];  // read-set lines inserted into the signature
    bit              susp;
    bit              aborting_at_ack;  // an abort waited for the acknowledgement now on the port
    longint unsigned epoch;  // moves at every commit and abort
    longint unsigned begun_at;  // cycle of the last BEGIN response at depth 1
    longint unsigned ended_at;  // cycle of the last COMMIT or ABORT response
    longint unsigned susp_abort_due;  // a suspended access must have aborted the transaction by this cycle
    string           susp_abort_why;
    longint unsigned sibling_due;  // the other thread's access must have aborted the transaction by this cycle
    longint unsigned sibling_request;  // cycle in which that access's request reached the transaction unit
    string           sibling_why;
    cause_e          last_cause;
    int unsigned     susp_uncached;
    snoop_t          snoops[$];
    bit              rsx_now[line_addr_t];     // lines read since the last outermost BEGIN
    bit              rsx_before[line_addr_t];  // lines read in the transaction before
    bit              mark_inv[line_addr_t];    // peer SnpInvalids with a possible mark hit
    bit              mark_evict[line_addr_t];  // L2 evictions with a possible mark hit
    bit              marked_gone[line_addr_t];  // lines that left with the thread's mark while it was surely in TRACK
    bit              rsx_terms = 1;

    function new(thread_t thread);
      id = thread;
      reset();
    endfunction

    // THREAD 0'S COPY
    function void publish();
      if (id != 0) return;
      txn_active = active;
      txn_aborting = aborting;
      txn_depth = depth;
      susp_flag = susp;
      susp_uncached_failed = susp_uncached;
    endfunction

    function bit uncorr();
      return id == 0 ? uncorr_seen : uncorr_own;
    endfunction

    function void set_uncorr(bit value);
      if (id == 0) uncorr_seen = value;
      else uncorr_own = value;
    endfunction

    function bit explicit_flag();
      return id == 0 ? explicit_pending : explicit_own;
    endfunction

    function void set_explicit(bit value);
      if (id == 0) explicit_pending = value;
      else explicit_own = value;
    endfunction

    // STATE
    function void reset();
      active = 0;
      aborting = 0;
      depth = 0;
      susp = 0;
      aborting_at_ack = 0;
      susp_abort_due = 0;
      sibling_due = 0;
      last_cause = CAUSE_NONE;
      begun_at = 0;
      ended_at = 0;
      wset_ended.delete();
      clear();
      publish();
    endfunction

    function void wset_end();
      foreach (wset[l]) wset_ended[l] = cycle;
    endfunction

    function void clear();
      rset.delete();
      if (id == 0) read_set.delete();
      wset.delete();
      isolation_broken.delete();
      sibling_broken.delete();
      retire_cycle.delete();
      sibling_touched.delete();
      may_read.delete();
      retired_reads.delete();
      snoops.delete();
      uncacheable_seen = 0;
      noticed_retire_seen = 0;
      plain_on_write_set = 0;
      txn_behind_plain = 0;
      plain_suspended = 0;
      set_uncorr(0);
      uncorr_due = 0;
      poison_seen = 0;
      set_explicit(0);
      nest_pending = 0;
      illegal_pending = 0;
      susp_conflict_possible = 0;
      sig_lines.delete();
    endfunction

    function void add_read(line_addr_t line);
      rset[line] = 1;
      rsx_now[line] = 1;
      if (id == 0) read_set[line] = 1;
      if (!retire_cycle.exists(line)) retire_cycle[line] = cycle;
    endfunction

    function void mark_write(line_addr_t line);
      if (active) wset[line] = 1;
    endfunction

    function void retired_load(line_addr_t line);
      if (!active) return;
      add_read(line);
      if (thread_has_pending(line, other.id)) sibling_touched[line] = 1;
    endfunction

    // Snoops count from the cycle they are sent, because the abort they raise can
    // reach the core before their response reaches the L2.
    function void snoop_sent(line_addr_t line, snp_op_e op, bit evict);
      snoop_t s;
      if (!active) return;
      s.line = line;
      s.op = op;
      s.evict = evict;
      s.sent = cycle;
      s.answered = 0;
      snoops.push_back(s);
    endfunction

    function bit signature_hit(line_addr_t line);
      bit [511:0] banks[SigBanks];
      foreach (banks[k]) banks[k] = '0;
      foreach (rset[l]) for (int k = 0; k < SigBanks; k++) banks[k][sig_index(k, l)] = 1'b1;
      for (int k = 0; k < SigBanks; k++) if (!banks[k][sig_index(k, line)]) return 0;
      return 1;
    endfunction

    // Write-set lines per set, for capacity. The other thread's W ways count, because a fill
    // takes a W way only when every way of the set is W.
    function bit write_set_overflows();
      int unsigned own[NumSets];
      int unsigned sibling[NumSets];
      foreach (own[s]) begin
        own[s] = 0;
        sibling[s] = 0;
      end
      foreach (wset[l]) own[line_set(l)]++;
      if (other.active || other.aborting) foreach (other.wset[l]) sibling[line_set(l)]++;
      foreach (own[s]) if (own[s] != 0 && own[s] + sibling[s] >= NumWays) return 1;
      return 0;
    endfunction

    // Whether a cause can be justified by what the model has seen
    function bit cause_allowed(cause_e cause, output string why);
      why = "";
      case (cause)
        CAUSE_EXPLICIT: return explicit_flag();
        CAUSE_NEST: return nest_pending;
        CAUSE_UNCACHEABLE: return uncacheable_seen;
        CAUSE_UNCORR: return uncorr();
        CAUSE_POISON: return poison_seen;
        CAUSE_ILLEGAL: return illegal_pending;
        CAUSE_CONFLICT: begin
          if (noticed_retire_seen || txn_behind_plain || plain_suspended || susp_conflict_possible) return 1;
          foreach (windows[lq])
            if (windows[lq].open && windows[lq].thread == id && windows[lq].susp && windows[lq].waiting &&
                wset.exists(line_of(windows[lq].addr)) && windows[lq].nonspec)
              return 1;
          foreach (snoops[i]) begin
            if (!rsx_terms && marked_gone.exists(snoops[i].line)) continue;
            if (wset.exists(snoops[i].line)) return 1;
            if (snoops[i].op == SNP_INVALID && !snoops[i].evict &&
                (rset.exists(snoops[i].line) || may_read.exists(snoops[i].line)))
              return 1;
          end
          foreach (sibling_touched[l]) if (rset.exists(l) || wset.exists(l)) return 1;
          if (rsx_terms) foreach (mark_inv[l]) if (mark_line_read(l)) return 1;
          why = "no snoop hit the read or write set and no access of the other thread met it";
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
            if (snoops[i].op == SNP_INVALID && snoops[i].evict && !(!rsx_terms && marked_gone.exists(snoops[i].line)) &&
                (rset.exists(snoops[i].line) || wset.exists(snoops[i].line) || signature_hit(snoops[i].line)))
              return 1;
          if (rsx_terms) foreach (mark_evict[l]) if (mark_line_read(l)) return 1;
          why = "no write-set overflow and no L2 eviction of the read or write set";
          return 0;
        end
        default: return 0;
      endcase
    endfunction

    // A line that a mark can name: read in this transaction, or set R by a signature hit
    function bit mark_line_read(line_addr_t line);
      return rset.exists(line) || may_read.exists(line) || sig_holds(line) || signature_hit(line);
    endfunction

    function void rsx_begin();
      rsx_before = rsx_now;
      rsx_now.delete();
      mark_inv.delete();
      mark_evict.delete();
      marked_gone.delete();
    endfunction

    // An abort that only a mark hit explains was raised through a mark. Without the mark terms, a
    // snoop of a line that left with the thread's mark explains nothing either, because every
    // SnpInvalid of that line in the same TRACK period carries the mark or meets its entry.
    function void mark_abort(cause_e cause);
      string unused;
      bit plain;
      bit with_marks;
      if (!(cause inside {CAUSE_CONFLICT, CAUSE_CAPACITY})) return;
      with_marks = cause_allowed(cause, unused);
      rsx_terms = 0;
      plain = cause_allowed(cause, unused);
      rsx_terms = 1;
      if (plain || !with_marks) return;
      rs_mark_abort(id, 1);
    endfunction

    // A snoop or write that must have aborted the transaction
    function bit abort_required(output string why);
      // A write serialized in the last few cycles may follow the commit decision.
      foreach (isolation_broken[l])
        if (isolation_broken[l] + 4 < cycle) begin
          why = $sformatf("a peer wrote line %h of the read or write set", l);
          return 1;
        end
      foreach (sibling_broken[l])
        if (sibling_broken[l] + 4 < cycle) begin
          why = $sformatf("a store of thread %0d was written into line %h of the read or write set", other.id, l);
          return 1;
        end
      return 0;
    endfunction

    // TRANSACTION RESPONSES
    function void begin_sent();
      if (depth == MaxNest) nest_pending = 1;
    endfunction

    function void abort_sent();
      set_explicit(1);
    endfunction

    function void begin_seen(int unsigned new_depth);
      if (!active && new_depth == 1) begin
        clear();
        active = 1;
        begun_at = cycle;
      end
      depth = new_depth;
      publish();
    endfunction

    function void depth_seen(int unsigned new_depth);
      depth = new_depth;
      publish();
    endfunction

    function void commit_seen();
      string why;
      line_addr_t touched[$];
      if (abort_required(why)) fail($sformatf("thread %0d: transaction committed although %s", id, why));
      if (susp_abort_due != 0) fail($sformatf("thread %0d: transaction committed although %s", id, susp_abort_why));
      if (sibling_due != 0 && cycle > sibling_request)
        fail($sformatf("thread %0d: transaction committed in cycle %0d although %s in cycle %0d", id, cycle,
                       sibling_why, sibling_request));
      if (susp) fail($sformatf("thread %0d: a transaction committed while the suspended flag was set", id));
      if (uncorr_due != 0 && uncorr_due + 4 < cycle)
        fail($sformatf("thread %0d: transaction committed although a double-bit error was found in cycle %0d in a line of its read set",
                       id, uncorr_due));
      txn_drain_close(id, -1, cycle - 2);
      foreach (pending[i])
        if (pending[i].thread == id && pending[i].txn) begin
          pending[i].committed = 1;
          pending[i].known_at = cycle;
          touched.push_back(line_of(pending[i].addr));
          if (!pending[i].drained) begin
            pending[i].drained = 1;
            known_drains.push_back(pending[i]);
            other.sibling_written(pending[i]);
          end
        end
      active = 0;
      depth = 0;
      commits++;
      epoch++;
      ended_at = cycle;
      susp_abort_due = 0;
      sibling_due = 0;
      wset_end();
      clear();
      publish();
      // Suspended loads in flight, and the other thread's loads, may now see the committed data
      foreach (touched[i]) line_changed(touched[i], 0);
    endfunction

    function void abort_seen(cause_e cause);
      string why;
      line_addr_t touched[$];
      mark_abort(cause);
      if (!cause_allowed(cause, why))
        fail($sformatf("thread %0d: abort with cause %s that nothing raised: %s", id, cause.name(), why));
      aborts[cause]++;
      last_cause = cause;
      epoch++;
      ended_at = cycle;
      susp_abort_due = 0;
      sibling_due = 0;
      txn_drain_close(id, -1, cycle - 1);
      for (int i = pending.size() - 1; i >= 0; i--)
        if (pending[i].thread == id && pending[i].txn && !pending[i].committed) begin
          touched.push_back(line_of(pending[i].addr));
          pending.delete(i);
        end
      active = 0;
      aborting = 1;
      depth = 0;
      wset_end();
      clear();
      publish();
      foreach (touched[i]) line_changed(touched[i], 1);
    endfunction

    function void ack_sent();
      aborting_at_ack = aborting;
      aborting = 0;
      publish();
    endfunction

    // The acknowledgement on the port in the cycle just judged applies after any command in it
    function void ack_applied();
      if (aborting_at_ack) susp = 0;
      aborting_at_ack = 0;
      publish();
    endfunction

    // The legality table. A command taken in a cycle is judged against the state after the
    // responses seen up to that cycle and before an acknowledgement in the same cycle.
    function cmd_expect_t command_taken(txn_cmd_e cmd, bit ack_in_cycle);
      cmd_expect_t e;
      bit is_aborting;
      is_aborting = aborting || (ack_in_cycle && aborting_at_ack);
      e.cmd = cmd;
      e.thread = id;
      e.flag_before = susp;
      e.active = active;
      e.aborting = is_aborting;
      e.cause = CAUSE_NONE;
      e.depth = active ? depth : 0;
      e.mode = TMODE_NONE;
      e.abort_mode = TMODE_NONE;
      e.err = ERR_NONE;
      e.at = cycle;
      case (cmd)
        TCMD_SUSPEND:
        if (!susp && (active || is_aborting)) begin
          e.row = "TSUSPEND taken";
          e.kind = TRSP_SUSPEND;
          e.mode = TMODE_SUSPENDED;
          e.abort_mode = TMODE_SUSPENDED;
          susp = 1;
          if (plain_on_write_set) plain_suspended = 1;
          if (id == 0) count(EV_TXN_SUSPEND);
          else count_smt(SEV_T1_TXN_SUSPEND);
        end else begin
          e.row = susp ? "TSUSPEND while suspended" : "TSUSPEND with no transaction";
          e.kind = TRSP_ILLEGAL;
          e.err = ERR_TXN_SUSPEND;
        end
        TCMD_RESUME:
        if (susp) begin
          e.row = "TRESUME taken";
          e.kind = TRSP_RESUME;
          e.mode = TMODE_RESUMED;
          e.abort_mode = TMODE_RESUMED;
          susp = 0;
        end else begin
          e.row = "TRESUME while not suspended";
          e.kind = TRSP_ILLEGAL;
          e.err = ERR_TXN_RESUME;
        end
        TCMD_BEGIN, TCMD_END:
        if (susp && active) begin
          e.row = "suspended, transaction active";
          e.kind = TRSP_ABORT;
          e.cause = CAUSE_ILLEGAL;
          e.err = ERR_TXN_SUSPENDED;
          illegal_pending = 1;
        end else if (susp) begin
          e.row = "suspended, no transaction";
          e.kind = TRSP_ILLEGAL;
          e.err = ERR_TXN_SUSPENDED;
        end else if (is_aborting) begin
          e.row = "aborting";
          e.kind = TRSP_ILLEGAL;
          e.err = ERR_TXN_ABORTING;
        end else if (cmd == TCMD_BEGIN) begin
          e.row = depth == MaxNest ? "TBEGIN at depth 15" : "TBEGIN";
          e.kind = depth == MaxNest ? TRSP_ABORT : TRSP_BEGIN;
          e.cause = depth == MaxNest ? CAUSE_NEST : CAUSE_NONE;
          e.depth = depth == MaxNest ? 0 : (active ? depth : 0) + 1;
        end else if (!active) begin
          e.row = "TEND with no transaction";
          e.kind = TRSP_ILLEGAL;
          e.err = ERR_TXN_NO_BEGIN;
        end else begin
          e.row = depth > 1 ? "inner TEND" : "outermost TEND";
          e.kind = depth > 1 ? TRSP_NESTED_END : TRSP_COMMIT;
          e.depth = depth > 1 ? depth - 1 : 0;
        end
        default:
        if (is_aborting) begin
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
      e.flag_after = susp;
      cmd_history.push_back(e);
      trace_all_note($sformatf("thread %0d %s judged as %s: expect %s", id, cmd.name(), e.row, e.kind.name()));
      publish();
      return e;
    endfunction

    // ABORTS OTHERS MUST RAISE
    // A load of the other thread met a W line of this one with nonspec. Its request reached the
    // transaction unit with its response, so a commit decided in that cycle or later is wrong.
    function void sibling_request_seen(int unsigned lq, longint unsigned request_epoch);
      if (!active || aborting || request_epoch != epoch) return;
      sibling_touched[line_of(windows[lq].addr)] = 1;
      if (sibling_due != 0) return;
      sibling_due = cycle + 6;
      sibling_request = cycle;
      sibling_why = $sformatf("the nonspec load LQ %0d of thread %0d met W line %h", lq, other.id,
                              line_of(windows[lq].addr));
    endfunction

    // A store of the other thread is known to be in the cache. It was checked against this
    // thread's sets at its drain, which came after it was taken and before now.
    function void sibling_written(store_t s);
      line_addr_t line;
      bit broken;
      line = line_of(s.addr);
      if (!active || aborting || s.uncached) return;
      broken = 0;
      if (rset.exists(line) && retire_cycle[line] < s.cycle) broken = 1;
      foreach (pending[i])
        if (pending[i].thread == id && pending[i].txn && !pending[i].committed &&
            line_of(pending[i].addr) == line && order_of(pending[i], s) == ORDER_FIRST)
          broken = 1;
      foreach (retired_reads[i])
        if (line_of(retired_reads[i].addr) == line && longint'(s.seq) > retired_reads[i].upto &&
            stale_against(retired_reads[i].addr, retired_reads[i].size, retired_reads[i].data, s))
          broken = 1;
      if (broken && !sibling_broken.exists(line)) begin
        sibling_broken[line] = cycle;
        trace(line, $sformatf("thread %0d store %h is in the cache: thread %0d must abort", s.thread, s.addr, id));
      end
    endfunction

    // The column of the isolation table that a drain of the other thread found
    function iso_column_e drain_column(store_t s);
      line_addr_t line;
      line = line_of(s.addr);
      foreach (pending[i])
        if (pending[i].thread == id && pending[i].txn && !pending[i].committed &&
            line_of(pending[i].addr) == line && order_of(pending[i], s) == ORDER_FIRST)
          return ISO_W;
      if (rset.exists(line) && retire_cycle[line] < s.cycle) return ISO_R;
      return ISO_NONE;
    endfunction

    // Every cycle: an abort that an access must raise has come
    function void tick();
      if (susp_abort_due != 0 && cycle > susp_abort_due) begin
        if (active && !aborting) fail($sformatf("thread %0d: no abort although %s", id, susp_abort_why));
        susp_abort_due = 0;
      end
      if (sibling_due != 0 && cycle > sibling_due) begin
        if (active && !aborting) fail($sformatf("thread %0d: no abort although %s", id, sibling_why));
        sibling_due = 0;
      end
      foreach (sibling_broken[l])
        if (active && !aborting && sibling_broken[l] + 8 < cycle) begin
          fail($sformatf("thread %0d: no abort although a store of thread %0d was written into line %h of its sets",
                         id, other.id, l));
          sibling_broken.delete(l);
          break;
        end
    endfunction

    // TXN_STATUS bits that the model knows: DEPTH (outside an abort), ACTIVE, ABORTING, SUSPENDED, and
    // RS_STATE when the ports leave one reading
    function logic [31:0] status_expected();
      logic [31:0] v;
      v = '0;
      v[3:0] = active ? 4'(depth) : 4'd0;
      v[8] = active;
      v[9] = aborting;
      v[10] = susp;
      v[13:12] = rs_state(id);
      return v;
    endfunction

    // SIGNATURE
    function bit sig_holds(line_addr_t line);
      bit [511:0] banks[SigBanks];
      if (sig_lines.size() == 0) return 0;
      foreach (banks[k]) banks[k] = '0;
      foreach (sig_lines[i]) for (int k = 0; k < SigBanks; k++) banks[k][sig_index(k, sig_lines[i])] = 1'b1;
      for (int k = 0; k < SigBanks; k++) if (!banks[k][sig_index(k, line)]) return 0;
      return 1;
    endfunction
  endclass

  txn_thread thr[NumThreads];

  function automatic txn_thread th(thread_t t);
    if (thr[0] == null) begin
      for (int i = 0; i < NumThreads; i++) thr[i] = new(thread_t'(i));
      thr[0].other = thr[1];
      thr[1].other = thr[0];
    end
    return thr[t];
  endfunction

  // ===========================================================================
  // LATE ABORT REQUESTS
  // ===========================================================================
  // A load raises its abort request in the cycle c of its answer, two cycles after its tag
  // lookup. At the ports a thread is active from its BEGIN response at depth 1 up to the cycle
  // before its COMMIT or ABORT response, and its epoch changes with that BEGIN. A request is
  // dropped when its target is not active in c or gave that BEGIN in c - 1 or c. A dropped
  // request aimed at the other thread counts in EV_STALE_CONFLICT, and one aimed at the load's
  // own thread counts only while that thread is active. Requests are judged after the
  // transaction responses of c.
  typedef struct {
    thread_t         target;
    bit              own;
    bit              sure;  // the answer shows that the request was raised
    bit              must;  // the target must abort for it when it is taken
    int unsigned     lq;
    string           why;
  } late_request_t;

  typedef enum logic [1:0] {
    LATE_TAKEN,
    LATE_ENDED,  // dropped, the target was not active
    LATE_NEXT    // dropped, the target had begun its next transaction
  } late_fate_e;

  typedef struct {
    longint unsigned at;
    thread_t         target;
    bit              own;
    bit              sure;
    int unsigned     lq;
    late_fate_e      fate;
  } late_seen_t;

  late_request_t   late_q[$];
  late_seen_t      late_log[$];
  longint unsigned late_open_at[LqDepth];
  bit              late_w_known[LqDepth];  // the other thread's W on the line was known at acceptance

  function automatic void late_open(int unsigned lq);
    txn_thread sibling;
    sibling = th(windows[lq].thread).other;
    late_open_at[lq] = cycle;
    late_w_known[lq] = !windows[lq].uncached && sibling.active && !sibling.aborting &&
                       known_w_by(line_of(windows[lq].addr), sibling.id, cycle - 3);
  endfunction

  // Before the transaction responses of the cycle: the thread was active at the lookup
  function automatic bit late_active_at_lookup(txn_thread t);
    longint unsigned lookup;
    lookup = cycle - 2;
    if (t.begun_at == 0 || t.begun_at > lookup) return 0;
    return !(t.ended_at >= t.begun_at && t.ended_at <= lookup);
  endfunction

  // Before the transaction responses of the cycle: the transaction of the load's acceptance
  // still ran at its lookup
  function automatic bit late_same_since_open(txn_thread t, int unsigned lq);
    return late_active_at_lookup(t) && !(t.ended_at > late_open_at[lq] && t.ended_at + 2 <= cycle);
  endfunction

  function automatic void late_request(int unsigned lq, thread_t target, bit sure, bit must, string why);
    late_request_t r;
    r.target = target;
    r.own = target == windows[lq].thread;
    r.sure = sure;
    r.must = must;
    r.lq = lq;
    r.why = why;
    late_q.push_back(r);
  endfunction

  // A transactional load that read poison or an uncorrectable word aims its request at its own
  // transaction. Whether a load taken outside a transaction raises one is not specified.
  function automatic void late_error(int unsigned lq, thread_t t, ld_err_e err, bit txn, bit susp, bit uncached);
    late_request_t r;
    if (!(err inside {LDERR_POISON, LDERR_UNCORR}) || !txn || susp || uncached) return;
    r.target = t;
    r.own = 1;
    r.sure = late_active_at_lookup(th(t));
    r.must = 0;
    r.lq = lq;
    r.why = "";
    late_q.push_back(r);
  endfunction

  // Called once a cycle, after both transaction ports
  function automatic void late_requests();
    while (late_q.size() != 0) begin
      late_request_t r;
      late_seen_t seen;
      txn_thread target;
      bit begun;
      r = late_q.pop_front();
      target = th(r.target);
      begun = target.begun_at != 0 && target.begun_at + 1 >= cycle;
      seen.at = cycle;
      seen.target = r.target;
      seen.own = r.own;
      seen.sure = r.sure;
      seen.lq = r.lq;
      if (target.active && !begun) begin
        seen.fate = LATE_TAKEN;
        if (r.must && r.own) begin
          target.susp_conflict_possible = 1;
          if (target.susp_abort_due == 0) begin
            target.susp_abort_due = cycle + 6;
            target.susp_abort_why = r.why;
          end
        end else if (r.must) target.sibling_request_seen(r.lq, target.epoch);
      end else begin
        seen.fate = target.active ? LATE_NEXT : LATE_ENDED;
        if (!r.own || target.active) begin
          if (r.sure) count(EV_STALE_CONFLICT);
          else stale_unsure++;
        end
      end
      late_log.push_back(seen);
      if (late_log.size() > 256) void'(late_log.pop_front());
    end
  endfunction

  // ===========================================================================
  // LOADS
  // ===========================================================================
  function automatic void window_open(int unsigned lq, int unsigned port, logic [PaW-1:0] addr, size_e size,
                                      bit txn, bit uncached, bit susp = 0, bit nonspec = 0, thread_t t = 0);
    txn_thread own;
    txn_thread sibling;
    line_addr_t line;
    own = th(t);
    sibling = own.other;
    line = line_of(addr);
    windows[lq].thread = t;
    windows[lq].susp = susp;
    windows[lq].nonspec = nonspec;
    windows[lq].waiting = 0;
    windows[lq].epoch = own.epoch;
    windows[lq].w_at_open = own.active && own.wset.exists(line);
    windows[lq].active_at_open = own.active;
    windows[lq].must_replay = susp && !uncached && own.active && !own.aborting && own_data_met(addr, size, t);
    windows[lq].sibling_w = !uncached && (sibling.active || sibling.aborting) && sibling.wset.exists(line);
    windows[lq].sibling_must = !uncached && sibling.active && !sibling.aborting && known_w(line, sibling.id);
    windows[lq].sibling_epoch = sibling.epoch;
    if (susp && nonspec && windows[lq].w_at_open) own.susp_conflict_possible = 1;
    if (nonspec && windows[lq].sibling_w && sibling.active) sibling.sibling_touched[line] = 1;
    if (susp && uncached && own.active) own.uncacheable_seen = 1;
    // Both flags: logged and counted, run as a suspended plain load, and an active transaction aborts
    if (susp && txn) begin
      count(EV_BAD_TXN);
      if (own.active) own.illegal_pending = 1;
    end
    windows[lq].open = 1;
    windows[lq].port = port;
    windows[lq].addr = addr;
    windows[lq].size = size;
    windows[lq].txn = txn;
    windows[lq].uncached = uncached;
    windows[lq].values.delete();
    windows[lq].uptos.delete();
    window_view_values[lq].delete();
    window_view_pairs[lq].delete();
    window_view_keys[lq].delete();
    windows[lq].start = cycle;
    late_open(lq);
    window_values(lq);
    if (windows[lq].values.size() == 0)
      trace(line, $sformatf("LQ %0d thread %0d opens %h size %0d behind an uncached store", lq, t, addr, size_bytes(size)));
    else
      trace(line, $sformatf("LQ %0d thread %0d opens %h size %0d value %h", lq, t, addr, size_bytes(size),
                            windows[lq].values[0]));
  endfunction

  // The load pipe reads the transaction state in the cycle after it takes a load, so a BEGIN
  // response up to that cycle counts. A load that read no active transaction runs as plain, even
  // when a transaction has begun by its answer or its retire.
  function automatic bit read_in_txn(int unsigned lq);
    txn_thread own;
    own = th(windows[lq].thread);
    if (windows[lq].active_at_open) return 1;
    return own.begun_at != 0 && own.begun_at >= windows[lq].start && own.begun_at <= windows[lq].start + 1;
  endfunction

  // The retire of a transactional load puts its line into the read set only when the load read
  // the transaction that is still running. A BEGIN response one cycle later than the pipe can
  // see is taken as unsure, so the line may then be read without being required.
  function automatic void retired_txn_window(int unsigned lq, line_addr_t line, thread_t t);
    txn_thread own;
    own = th(t);
    if (read_in_txn(lq) && windows[lq].epoch == own.epoch) own.retired_load(line);
    else if (own.active && own.begun_at == windows[lq].start + 2) own.may_read[line] = 1;
  endfunction

  function automatic void window_close(int unsigned lq);
    windows[lq].open = 0;
    windows[lq].values.delete();
    windows[lq].uptos.delete();
    window_view_values[lq].delete();
    window_view_pairs[lq].delete();
    window_view_keys[lq].delete();
  endfunction

  function automatic void drain_known(int unsigned i);
    txn_thread sibling;
    if (pending[i].txn && !pending[i].committed)
      txn_drain_close(pending[i].thread, longint'(pending[i].seq), cycle - 1);
    pending[i].drained = 1;
    pending[i].known_at = cycle;
    if (pending[i].uncached) return;
    known_drains.push_back(pending[i]);
    sibling = th(pending[i].thread).other;
    // A drain that aborted the other thread becomes known only after that abort, so its cell is the
    // one that the store met when it was taken
    if (sibling.active && !sibling.aborting)
      iso_seen(ISO_DRAIN, sibling.drain_column(pending[i]), pending[i].txn, pending[i].susp);
    else if (pending[i].other_active && sibling.epoch == pending[i].other_epoch + 1 &&
             sibling.last_cause == CAUSE_CONFLICT && pending[i].other_column != 2'(ISO_NONE))
      iso_seen(ISO_DRAIN, iso_column_e'(pending[i].other_column), pending[i].txn, pending[i].susp);
    trace(line_of(pending[i].addr), $sformatf("thread %0d store %h known in the cache", pending[i].thread,
                                             pending[i].addr));
    sibling.sibling_written(pending[i]);
  endfunction

  // Which of the other thread's stores a HIT of thread t shows. A load that saw one of them
  // shows that every older store of that thread is in the cache too (TSO).
  function automatic void sibling_seen(int unsigned lq, logic [63:0] data);
    view_q_t views;
    view_q_t matched;
    index_q_t idx;
    int unsigned lowest_match;
    int unsigned highest_match;
    line_addr_t line;
    read_upto[lq] = -1;
    if (windows[lq].uncached) return;
    // The value may be from earlier in the window, before a later store of the load's own thread
    foreach (windows[lq].values[i])
      if (windows[lq].values[i] == data && windows[lq].uptos[i] > read_upto[lq]) read_upto[lq] = windows[lq].uptos[i];
    begin
      pairs_q_t readings;
      for (int k = 0; k < window_view_values[lq].size(); k++)
        if (window_view_values[lq][k] == data) readings.push_back(window_view_pairs[lq][k]);
      if (readings.size() != 0)
        store_orders::narrow(readings, $sformatf("HIT %h of LQ %0d of thread %0d at %h", data, lq, windows[lq].thread,
                                                 windows[lq].addr));
    end
    line = line_of(windows[lq].addr);
    views = store_views::load_views(windows[lq].addr, windows[lq].size, windows[lq].susp, windows[lq].thread, 0,
                                    longint'(windows[lq].start));
    foreach (views[v]) if (views[v].value == data) matched.push_back(views[v]);
    if (matched.size() == 0) return;
    idx = sibling_stores(line, windows[lq].thread);
    lowest_match = matched[0].count;
    highest_match = matched[0].count;
    foreach (matched[v]) begin
      if (matched[v].count < lowest_match) lowest_match = matched[v].count;
      if (matched[v].count > highest_match) highest_match = matched[v].count;
    end
    if (highest_match > 0 && longint'(pending[idx[highest_match-1]].seq) > read_upto[lq])
      read_upto[lq] = longint'(pending[idx[highest_match-1]].seq);
    if (lowest_match > sibling_floor(idx)) begin
      longint unsigned newest;
      newest = pending[idx[lowest_match-1]].seq;
      for (int i = 0; i < pending.size(); i++)
        if (pending[i].thread != windows[lq].thread && pending[i].seq <= newest && !pending[i].drained &&
            (!pending[i].txn || pending[i].committed))
          drain_known(i);
    end
    store_views::views_learnt(line, matched);
  endfunction

  // A byte of a HIT of thread t that only an uncommitted transactional store of the other thread
  // holds. Such data must never reach the other thread, so this fails at once, noticed or not.
  function automatic int sibling_spec_byte(int unsigned lq, logic [63:0] data);
    logic [PaW-1:0] first;
    first = windows[lq].addr;
    foreach (pending[i]) begin
      if (pending[i].thread == windows[lq].thread || !pending[i].txn || pending[i].committed || pending[i].uncached)
        continue;
      if (line_of(pending[i].addr) != line_of(first)) continue;
      for (int b = 0; b < 8; b++) begin
        logic [PaW-1:0] byte_addr;
        int unsigned k;
        bit accepted;
        byte_addr = pending[i].addr + b;
        if (!pending[i].be[b] || byte_addr < first || byte_addr >= first + size_bytes(windows[lq].size)) continue;
        k = int'(byte_addr - first);
        if (data[k*8+:8] != pending[i].data[b*8+:8]) continue;
        accepted = 0;
        foreach (windows[lq].values[v]) if (windows[lq].values[v][k*8+:8] == data[k*8+:8]) accepted = 1;
        if (!accepted) return i;
      end
    end
    return -1;
  endfunction

  // A HIT: the value must be one the window saw. An abort reaches the load pipes
  // a few cycles before its response reaches the core, so a mismatch waits four
  // cycles for an abort before it fails.
  function automatic void load_hit(int unsigned lq, logic [63:0] data);
    suspect_t s;
    bit found;
    read_upto[lq] = -1;
    if (!windows[lq].open) begin
      fail($sformatf("HIT for LQ %0d with no outstanding load", lq));
      return;
    end
    loads_checked++;
    checks++;
    if (!windows[lq].uncached) begin
      int spec;
      spec = sibling_spec_byte(lq, data);
      checks++;
      if (spec >= 0)
        fail($sformatf("LQ %0d of thread %0d addr %h returned %h with bytes of thread %0d's uncommitted transactional store %h data %h",
                       lq, windows[lq].thread, windows[lq].addr, data, pending[spec].thread, pending[spec].addr,
                       pending[spec].data));
    end
    found = 0;
    foreach (windows[lq].values[i]) if (windows[lq].values[i] == data) found = 1;
    if (!found) begin
      s.lq = lq;
      s.addr = windows[lq].addr;
      s.size = windows[lq].size;
      s.seen = data;
      s.values = windows[lq].values;
      s.deadline = cycle + 4;
      s.susp = windows[lq].susp;
      s.thread = windows[lq].thread;
      suspects.push_back(s);
    end else sibling_seen(lq, data);
    begin
      txn_thread sibling;
      line_addr_t line;
      sibling = th(windows[lq].thread).other;
      line = line_of(windows[lq].addr);
      if (!windows[lq].uncached && sibling.active && !sibling.aborting && !sibling.wset.exists(line))
        iso_seen(windows[lq].nonspec ? ISO_LOAD_NONSPEC : ISO_LOAD, sibling.rset.exists(line) ? ISO_R : ISO_NONE,
                 windows[lq].txn, windows[lq].susp);
    end
    window_close(lq);
  endfunction

  // A HIT of thread t that lacks a store of the other thread already known to be in the cache
  function automatic bit stale_read(logic [PaW-1:0] addr, size_e size, logic [63:0] data, thread_t t, longint upto);
    foreach (pending[i])
      if (sibling_visible(pending[i], t) && pending[i].drained && line_of(pending[i].addr) == line_of(addr) &&
          longint'(pending[i].seq) > upto && stale_against(addr, size, data, pending[i]))
        return 1;
    return 0;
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
        fail($sformatf("load LQ %0d of thread %0d addr %h size %0d returned %h, accepted:%s", suspects[i].lq,
                       suspects[i].thread, suspects[i].addr, size_bytes(suspects[i].size), suspects[i].seen, list));
        if (suspects[i].size == SIZE_8)
          foreach (image[l])
            for (int w = 0; w < 8; w++)
              if (image[l][w*64+:64] == suspects[i].seen) note($sformatf("the value is word %0d of line %h", w, l));
        suspects.delete(i);
      end
    end
  endfunction

  // A load's first answer that is not a replay
  function automatic void first_answer(int unsigned lq, ld_kind_e kind);
    txn_thread own;
    own = th(windows[lq].thread);
    if (kind == LD_MISS) windows[lq].waiting = 1;
    if (!windows[lq].open || (windows[lq].addr & (size_bytes(windows[lq].size) - 1)) != 0) return;
    if (windows[lq].must_replay && windows[lq].epoch == own.epoch) begin
      checks++;
      fail($sformatf("suspended load LQ %0d of %h met the active transaction's data and answered %s, expected REPLAY RPL_TXN",
                     lq, windows[lq].addr, kind.name()));
    end else if (windows[lq].sibling_must && windows[lq].sibling_epoch == own.other.epoch) begin
      checks++;
      fail($sformatf("LQ %0d of thread %0d read %h, a W line of thread %0d known to be in the cache, and answered %s, expected REPLAY RPL_TXN",
                     lq, windows[lq].thread, windows[lq].addr, own.other.id, kind.name()));
    end
  endfunction

  // Every way of the set is in the other thread's write set, so a fill for the load may be declined
  function automatic bit sibling_fills_set(line_addr_t line, txn_thread sibling);
    int unsigned n;
    n = 0;
    foreach (sibling.wset[l]) if (line_set(l) == line_set(line)) n++;
    return n >= NumWays;
  endfunction

  // The answer comes two cycles after the tag lookup, for a load from the core and for a replay
  // from the load tracking table alike.
  function automatic void rpl_txn_check(int unsigned lq, bit nonspec);
    line_addr_t line;
    txn_thread own;
    txn_thread sibling;
    bit own_data;
    bit sibling_data;
    bit declined;
    bit drain_window;
    bit own_sure;
    line = line_of(windows[lq].addr);
    checks++;
    if (!windows[lq].open) return;
    own = th(windows[lq].thread);
    sibling = own.other;
    // As for the other thread, a lookup in the cycle of the own thread's decision is answered up
    // to two cycles after the decision's response
    own_data = windows[lq].susp && (windows[lq].w_at_open || (own.active && own.wset.exists(line)) ||
                                    (own.wset_ended.exists(line) && cycle <= own.wset_ended[line] + 2) ||
                                    windows[lq].must_replay || (own.active && own_data_met(windows[lq].addr,
                                                                                            windows[lq].size,
                                                                                            own.id)));
    // A load checked in the cycle of the other thread's decision is answered up to two cycles after
    // the decision's response
    sibling_data = windows[lq].sibling_w || ((sibling.active || sibling.aborting) && sibling.wset.exists(line)) ||
                   (sibling.wset_ended.exists(line) && cycle <= sibling.wset_ended[line] + 2);
    declined = windows[lq].waiting && sibling_fills_set(line, sibling);
    drain_window = txn_drain_window(line, sibling.id, cycle - 2);
    if (!own_data && !sibling_data && !declined && !drain_window) begin
      if (!windows[lq].susp)
        fail($sformatf("LQ %0d of thread %0d answered REPLAY RPL_TXN, but %h is in no write set of the other thread and no transactional drain of it can be near",
                       lq, own.id, windows[lq].addr));
      else fail($sformatf("suspended load LQ %0d of %h answered RPL_TXN, but its line is outside the write set", lq,
                          windows[lq].addr));
    end
    // A suspended load can meet its own data and the other thread's W line at once, and then
    // aims a request at each thread
    own_sure = late_same_since_open(own, lq) && windows[lq].must_replay;
    if (nonspec && own_data && late_active_at_lookup(own))
      late_request(lq, own.id, own_sure || (!sibling_data && !declined && !drain_window), own_sure || !sibling_data,
                   $sformatf("the nonspec suspended load LQ %0d of %h met the transaction's data", lq,
                             windows[lq].addr));
    // A suspended load that also met its own data may have been replayed before the other
    // thread's store reached the line, so the other thread must abort only where its W was known.
    // A lookup up to four cycles after a transactional drain's check comes before the write and
    // raises nothing. The check comes before st_idle_o shows the store, so a lookup four or more
    // cycles after the store was known comes after the write and must abort.
    if (nonspec && sibling_data && !declined && late_active_at_lookup(sibling))
      late_request(lq, sibling.id, (late_w_known[lq] && late_same_since_open(sibling, lq)) ||
                                   known_w_by(line, sibling.id, cycle - 6),
                   (!own_data || windows[lq].sibling_must) && known_w_by(line, sibling.id, cycle - 6), "");
    if (sibling_data && !own_data) iso_seen(nonspec ? ISO_LOAD_NONSPEC : ISO_LOAD, ISO_W, windows[lq].txn,
                                            windows[lq].susp);
  endfunction

  // A waiting suspended load whose replay meets its transaction's data is answered REPLAY with
  // RPL_TXN. The single-thread rule of a HIT after an abort is no longer allowed. The replay
  // enters the load pipe three cycles before its answer, or four on the correction lane, so only
  // stores taken before the earlier of the two must be seen.
  function automatic void susp_wakeup(int unsigned lq);
    txn_thread own;
    if (!windows[lq].open || !windows[lq].susp || windows[lq].uncached) return;
    own = th(windows[lq].thread);
    if (!own.active || own.aborting || !own_data_met(windows[lq].addr, windows[lq].size, own.id, cycle - 4)) return;
    fail($sformatf("waiting suspended load LQ %0d of %h woke up as a HIT on its transaction's data, expected REPLAY RPL_TXN",
                   lq, windows[lq].addr));
  endfunction

  // ===========================================================================
  // STORES
  // ===========================================================================
  // Returns 1 when the store is kept, 0 when the specification drops it
  function automatic bit store_accepted(st_req_t st);
    store_t s;
    int previous;
    txn_thread own;
    txn_thread sibling;
    line_addr_t line;
    own = th(st.thread);
    sibling = own.other;
    line = line_of(st.addr);
    if (st.addr[2:0] != 0 || st.be == 0) return 0;
    if (st.txn && st.susp) begin
      count(EV_BAD_TXN);
      if (own.active) own.illegal_pending = 1;
      return 0;
    end
    if (st.txn && !own.active) return 0;
    if (st.uncached && own.active && !st.susp) begin
      own.uncacheable_seen = 1;
      return 0;
    end
    s.thread = st.thread;
    s.susp = st.susp;
    s.susp_on_w = st.susp && !st.uncached && own.active && own.wset.exists(line);
    s.epoch = own.epoch;
    s.maybe_dropped = 0;
    if (s.susp_on_w) own.susp_conflict_possible = 1;
    // Whether a suspended uncached store inside a transaction aborts it is left open, so both are taken
    if (st.susp && st.uncached && own.active) begin
      own.uncacheable_seen = 1;
      s.maybe_dropped = 1;
    end
    s.other_active = sibling.active && !sibling.aborting;
    s.other_epoch = sibling.epoch;
    s.other_column = '0;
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
    s.place_lo = longint'(s.seq);
    s.place_hi = longint'(s.seq);
    s.spent_maybe = 0;
    // It may merge into the youngest entry of its thread, which holds the thread's youngest store
    previous = -1;
    for (int i = pending.size() - 1; i >= 0; i--)
      if (pending[i].thread == st.thread) begin
        if (!pending[i].uncached && !st.uncached && !pending[i].drained && !pending[i].committed &&
            pending[i].addr[PaW-1:5] == st.addr[PaW-1:5] && pending[i].txn == st.txn && pending[i].susp == st.susp &&
            (!st.txn || pending[i].epoch == s.epoch)) begin
          s.place_lo = pending[i].place_lo;
          previous = i;
        end
        break;
      end
    begin
      bit over;
      bit open;
      over = 0;
      open = 0;
      foreach (pending[i])
        if (pending[i].thread != st.thread && !pending[i].uncached && pending[i].addr[PaW-1:3] == st.addr[PaW-1:3] &&
            (pending[i].be & st.be) != 0) begin
          over = 1;
          if (order_of(pending[i], s) == ORDER_OPEN) open = 1;
        end
      shared_stores += over;
      orders_open += open;
    end
    if (s.other_active) s.other_column = sibling.drain_column(s);
    pending.push_back(s);
    if (previous >= 0) store_orders::taken(pending.size() - 1, previous);
    if (s.txn && !s.uncached) txn_drain_taken(s);
    trace(line, $sformatf("thread %0d store %h be %h data %h txn %0b", st.thread, st.addr, st.be, st.data, st.txn));
    if (st.txn) begin
      own.mark_write(line);
      if (thread_has_pending(line, sibling.id)) own.sibling_touched[line] = 1;
    end
    if (!st.uncached && sibling.active) sibling.sibling_touched[line] = 1;
    // A plain store that meets a write-set line with a transactional store behind it may abort (conflict)
    if (!st.txn && own.active && own.wset.exists(line)) own.plain_on_write_set = 1;
    if (st.txn && own.plain_on_write_set) own.txn_behind_plain = 1;
    if (own.plain_on_write_set && own.susp) own.plain_suspended = 1;
    if (!st.uncached) line_changed(line, 0);
    return 1;
  endfunction

  // The store side of thread t reported idle: every cached store of t accepted before is in the cache
  function automatic void stores_drained(longint unsigned before_cycle, thread_t t = 0);
    txn_thread own;
    own = th(t);
    for (int i = 0; i < pending.size(); i++)
      if (pending[i].thread == t && !pending[i].uncached && pending[i].cycle < before_cycle && !pending[i].drained) begin
        drain_known(i);
        if (pending[i].susp_on_w && pending[i].epoch == own.epoch && own.active && own.susp_abort_due == 0) begin
          own.susp_abort_due = cycle + 6;
          own.susp_abort_why = $sformatf("the suspended store to W line %h drained and the transaction did not abort",
                                         line_of(pending[i].addr));
        end
      end
  endfunction

  // Store data whose enabled bytes all differ from what the core sees now, so
  // that the drained prefix of the pending stores can be read off a line.
  function automatic logic [63:0] fresh_store_data(logic [PaW-1:0] addr, logic [7:0] be, thread_t t = 0);
    logic [63:0] now;
    logic [63:0] data;
    now = core_value({addr[PaW-1:3], 3'b000}, SIZE_8, t);
    data = rand64();
    for (int b = 0; b < 8; b++)
      if (data[b*8+:8] == now[b*8+:8]) data[b*8+:8] = now[b*8+:8] ^ 8'h5a;
    return data;
  endfunction

  // Lines other than this one that hold a store older than the youngest of its thread the L2
  // has seen. This L1 must own them, or a younger store became visible first. A store that a line
  // handed to the L2 may already hold is left out.
  typedef line_addr_t line_q_t[$];

  function automatic line_q_t older_store_lines(line_addr_t line);
    line_q_t lines;
    bit listed[line_addr_t];
    foreach (pending[i]) begin
      if (pending[i].seq >= visible_seq[pending[i].thread]) continue;
      if (pending[i].uncached || (pending[i].txn && !pending[i].committed) || pending[i].spent_maybe) continue;
      if (line_of(pending[i].addr) == line || listed.exists(line_of(pending[i].addr))) continue;
      listed[line_of(pending[i].addr)] = 1;
      lines.push_back(line_of(pending[i].addr));
    end
    return lines;
  endfunction

  // ===========================================================================
  // SERIALIZATION ORDER FROM THE L2
  // ===========================================================================
  // The L1 handed a line to the L2 (snoop data, WriteBack or WriteClean). It must be the image
  // with each thread's stores to the line applied from after the head stores that the image may
  // hold up to some count, in the order of their places. No count takes a transactional store
  // that has not committed, and a store left out must take effect after every store of the other
  // thread on its bytes that the line shows.
  typedef struct {
    int unsigned     count[NumThreads];
    longint unsigned first[$];  // store pairs that this reading places, earlier one first
    longint unsigned second[$];
  } reading_t;

  typedef reading_t reading_q_t[$];

  function automatic bit place_pair(ref reading_t r, input longint unsigned first, input longint unsigned second);
    for (int k = 0; k < r.first.size(); k++) begin
      if (r.first[k] == second && r.second[k] == first) return 0;
      if (r.first[k] == first && r.second[k] == second) return 1;
    end
    r.first.push_back(first);
    r.second.push_back(second);
    return 1;
  endfunction

  class line_views;
    static function bit line_reads(line_addr_t line, line_data_t data, thread_lists_t idx,
                                      int unsigned spent[NumThreads], ref reading_t r);
      thread_lists_t applied;
      writers_t writer;
      int left_out[NumThreads][64];
      line_data_t base;
      base = global_line(line);
      r.first.delete();
      r.second.delete();
      for (int t = 0; t < NumThreads; t++) for (int k = spent[t]; k < r.count[t]; k++) applied[t].push_back(idx[t][k]);
      writer = store_views::byte_writers(applied);
      for (int b = 0; b < 64; b++) begin
        logic [7:0] seen;
        int w0;
        int w1;
        seen = data[b*8+:8];
        w0 = writer[0][b];
        w1 = writer[1][b];
        if (w0 < 0 && w1 < 0) begin
          if (seen != base[b*8+:8]) return 0;
        end else if (w0 < 0 || w1 < 0) begin
          if (seen != store_byte(w0 < 0 ? w1 : w0, b)) return 0;
        end else
          case (order_of(pending[w0], pending[w1]))
            ORDER_FIRST: if (seen != store_byte(w1, b)) return 0;
            ORDER_SECOND: if (seen != store_byte(w0, b)) return 0;
            default:
            if (seen == store_byte(w0, b) && seen == store_byte(w1, b)) ;
            else if (seen == store_byte(w1, b)) begin
              if (!place_pair(r, pending[w0].seq, pending[w1].seq)) return 0;
            end else if (seen == store_byte(w0, b)) begin
              if (!place_pair(r, pending[w1].seq, pending[w0].seq)) return 0;
            end else return 0;
          endcase
      end

      // Stores left out, against the other thread's stores that the line shows
      for (int t = 0; t < NumThreads; t++) for (int b = 0; b < 64; b++) left_out[t][b] = -1;
      for (int t = 0; t < NumThreads; t++)
        for (int k = r.count[t]; k < idx[t].size(); k++) begin
          int unsigned i;
          int unsigned offset;
          i = idx[t][k];
          if (pending[i].txn) continue;
          offset = int'(pending[i].addr[OffW-1:0]);
          for (int b = 0; b < 8; b++) if (pending[i].be[b] && left_out[t][offset+b] < 0) left_out[t][offset+b] = i;
        end
      for (int t = 0; t < NumThreads; t++)
        for (int b = 0; b < 64; b++) begin
          int x;
          int y;
          x = left_out[t][b];
          y = writer[t == 0 ? 1 : 0][b];
          if (x < 0 || y < 0) continue;
          case (order_of(pending[x], pending[y]))
            ORDER_FIRST: return 0;
            ORDER_OPEN: if (!place_pair(r, pending[y].seq, pending[x].seq)) return 0;
            default: ;
          endcase
        end
      return 1;
    endfunction

    static function reading_q_t line_readings(line_addr_t line, line_data_t data, thread_lists_t idx,
                                                 int unsigned spent[NumThreads], int unsigned lower[NumThreads],
                                                 int unsigned limit[NumThreads]);
      reading_q_t found;
      for (int s0 = 0; s0 <= spent[0]; s0++)
        for (int s1 = 0; s1 <= spent[1]; s1++)
          for (int k0 = s0 > lower[0] ? s0 : lower[0]; k0 <= limit[0]; k0++)
            for (int k1 = s1 > lower[1] ? s1 : lower[1]; k1 <= limit[1]; k1++) begin
              reading_t r;
              int unsigned from[NumThreads];
              from[0] = s0;
              from[1] = s1;
              r.count[0] = k0;
              r.count[1] = k1;
              if (line_reads(line, data, idx, from, r)) found.push_back(r);
            end
      return found;
    endfunction
  endclass

  // visible_seq of thread t before cycle at
  function automatic longint unsigned visible_before(thread_t t, longint unsigned at);
    for (int i = visible_at[t].size() - 1; i >= 0; i--) if (visible_at[t][i] < at) return visible_was[t][i];
    return 0;
  endfunction

  function automatic void dut_line(line_addr_t line, line_data_t data, string what, longint unsigned left);
    thread_lists_t idx;
    int unsigned limit[NumThreads];
    int unsigned must[NumThreads];
    int unsigned spent[NumThreads];
    int unsigned low[NumThreads];
    int unsigned high[NumThreads];
    reading_q_t found;
    foreach (pending[i]) if (!pending[i].uncached && line_of(pending[i].addr) == line) idx[pending[i].thread].push_back(i);
    // Stores known to be in the line must be in its data, and so must every
    // store older than one the L2 has already seen (TSO). A WriteClean holds the
    // line from before a transaction's first write, and that transaction may
    // commit before the L2 takes it, so no transactional store is required there.
    // The line also stays in this L1, where an older store can be written after the
    // WriteClean left and before the L2 sees a younger one, so a WriteClean is held
    // only to the stores the L2 had seen when it left.
    for (int t = 0; t < NumThreads; t++) begin
      longint unsigned seen;
      seen = what == "WriteClean" ? visible_before(thread_t'(t), left) : visible_seq[t];
      must[t] = 0;
      limit[t] = idx[t].size();
      for (int k = 0; k < idx[t].size(); k++) begin
        store_t s;
        s = pending[idx[t][k]];
        if (s.txn && (!s.committed || what == "WriteClean")) break;
        if ((s.drained || s.txn) && s.known_at < left) must[t] = k + 1;
        if (s.seq < seen) must[t] = k + 1;
      end
      for (int k = 0; k < idx[t].size(); k++)
        if (pending[idx[t][k]].txn && !pending[idx[t][k]].committed) begin
          limit[t] = k;
          break;
        end
      spent[t] = spent_head(idx[t]);
    end
    checks++;
    found = line_views::line_readings(line, data, idx, spent, must, limit);
    if (found.size() == 0) begin
      int unsigned none[NumThreads];
      foreach (none[t]) none[t] = 0;
      found = line_views::line_readings(line, data, idx, spent, none, limit);
      if (found.size() != 0)
        for (int t = 0; t < NumThreads; t++)
          if (found[found.size()-1].count[t] < must[t])
            fail($sformatf("%s of line %h lacks stores of thread %0d that had drained, committed or been passed by a younger one",
                           what, line, t));
    end
    if (found.size() == 0) begin
      int unsigned all[NumThreads];
      foreach (all[t]) all[t] = idx[t].size();
      if (line_views::line_readings(line, data, idx, spent, all, all).size() != 0)
        fail($sformatf("%s of line %h carries transactional data before its commit", what, line));
      else fail($sformatf("%s of line %h matches no order of this core's stores", what, line));
      image[line] = data;
      for (int i = pending.size() - 1; i >= 0; i--)
        if (!pending[i].uncached && !pending[i].txn && line_of(pending[i].addr) == line) pending.delete(i);
      line_changed(line, 0);
      return;
    end

    // What every reading takes: stores below the lowest count are in the image, and those up to the
    // highest may be
    foreach (low[t]) begin
      low[t] = found[0].count[t];
      high[t] = low[t];
      foreach (found[r]) begin
        if (found[r].count[t] < low[t]) low[t] = found[r].count[t];
        if (found[r].count[t] > high[t]) high[t] = found[r].count[t];
      end
      if (low[t] > 0 && pending[idx[t][low[t]-1]].seq >= visible_seq[t]) begin
        visible_seq[t] = pending[idx[t][low[t]-1]].seq + 1;
        visible_at[t].push_back(cycle);
        visible_was[t].push_back(visible_seq[t]);
      end
      for (int k = low[t]; k < idx[t].size(); k++) begin
        if (k < high[t] && !pending[idx[t][k]].spent_maybe) spent_marked++;
        pending[idx[t][k]].spent_maybe = k < high[t];
      end
    end
    if (low[0] + low[1] > 0) shown_lines.push_back(line);
    image[line] = data;
    trace(line, $sformatf("%s takes %0d to %0d and %0d to %0d of %0d and %0d pending stores in %0d readings", what,
                          low[0], high[0], low[1], high[1], idx[0].size(), idx[1].size(), found.size()));
    begin
      int unsigned drop[$];
      pairs_q_t readings;
      foreach (found[r]) begin
        pairs_t pairs;
        pairs.first = found[r].first;
        pairs.second = found[r].second;
        readings.push_back(pairs);
      end
      store_orders::narrow(readings, $sformatf("%s of line %h", what, line));
      for (int t = 0; t < NumThreads; t++) for (int k = 0; k < low[t]; k++) drop.push_back(idx[t][k]);
      drop.rsort();
      foreach (drop[k]) pending.delete(drop[k]);
    end
    line_changed(line, 0);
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

  // A dirty line lost with its tag: the stores that had drained into it, committed ones too, are gone
  function automatic void dirty_lost(line_addr_t line);
    for (int i = pending.size() - 1; i >= 0; i--)
      if (!pending[i].uncached && (!pending[i].txn || pending[i].committed) && line_of(pending[i].addr) == line)
        pending.delete(i);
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
    for (int t = 0; t < NumThreads; t++) begin
      txn_thread own;
      own = th(thread_t'(t));
      if (own.active && own.rset.exists(line) && (snooped == 0 || own.retire_cycle[line] + 2 < snooped))
        own.isolation_broken[line] = cycle;
    end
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
    line_changed(line_of(addr), 0);
  endfunction

  function automatic logic [63:0] be_mask(logic [7:0] be);
    logic [63:0] m;
    for (int b = 0; b < 8; b++) m[b*8+:8] = {8{be[b]}};
    return m;
  endfunction

  // Reset of this L1: its buffered stores and dirty lines are lost
  function automatic void dut_reset();
    pending.delete();
    rows.delete();
    loose_places.delete();
    suspects.delete();
    known_drains.delete();
    txn_drains.delete();
    late_q.delete();
    for (int lq = 0; lq < LqDepth; lq++) window_close(lq);
    for (int t = 0; t < NumThreads; t++) th(thread_t'(t)).reset();
    counts_clear();
  endfunction

  // ===========================================================================
  // TRANSACTIONS
  // ===========================================================================
  function automatic void txn_reset(thread_t t = 0);
    th(t).reset();
  endfunction

  function automatic void retired_txn_load(line_addr_t line, thread_t t = 0);
    th(t).retired_load(line);
  endfunction

  // A retired transactional HIT, kept to judge the other thread's later drains of its line
  function automatic void retired_read(thread_t t, logic [PaW-1:0] addr, size_e size, logic [63:0] data,
                                       int unsigned lq);
    retired_read_t r;
    txn_thread own;
    own = th(t);
    if (!own.active) return;
    r.addr = addr;
    r.size = size;
    r.data = data;
    r.upto = read_upto[lq];
    r.at = cycle;
    own.retired_reads.push_back(r);
  endfunction

  function automatic void noticed_retire(thread_t t = 0);
    txn_thread own;
    own = th(t);
    own.noticed_retire_seen = 1;
  endfunction

  // An install near the end of the thread's last transaction may have put the line into the read
  // set of the one now running, which a peer's write then aborts
  function automatic void install_may_read(line_addr_t line, thread_t t);
    txn_thread own;
    own = th(t);
    own.may_read[line] = 1;
  endfunction

  // A test placed an uncorrectable error or a lost tag on a line in the thread's sets
  function automatic void uncorr_allowed(thread_t t);
    th(t).set_uncorr(1);
  endfunction

  // A double-bit error found by any load aborts every active transaction that holds the line in
  // its read or write set. A retire or a drain close to the error may be ordered either way, so
  // only a line retired four or more cycles before requires the abort.
  function automatic void uncorr_found(line_addr_t line);
    for (int t = 0; t < NumThreads; t++) begin
      txn_thread own;
      own = th(thread_t'(t));
      if (!own.active || !(own.rset.exists(line) || own.wset.exists(line))) continue;
      own.set_uncorr(1);
      if (own.rset.exists(line) && own.retire_cycle.exists(line) && own.retire_cycle[line] + 4 <= cycle &&
          own.uncorr_due == 0)
        own.uncorr_due = cycle;
    end
  endfunction

  // A load's own error that raises an abort of its thread
  function automatic void load_error_seen(thread_t t, ld_err_e err, bit txn, bit susp, bit uncached);
    txn_thread own;
    own = th(t);
    if (err == LDERR_UNCACHEABLE && own.active) own.uncacheable_seen = 1;
    if (err == LDERR_UNCACHEABLE && susp) begin
      own.susp_uncached++;
      own.publish();
    end
    if (err == LDERR_POISON && own.active && txn) own.poison_seen = 1;
    if (err == LDERR_UNCORR && own.active && txn) own.set_uncorr(1);
  endfunction

  function automatic void snoop_sent(line_addr_t line, snp_op_e op, bit evict);
    for (int t = 0; t < NumThreads; t++) th(thread_t'(t)).snoop_sent(line, op, evict);
  endfunction

  function automatic bit signature_hit(line_addr_t line, thread_t t = 0);
    return th(t).signature_hit(line);
  endfunction

  function automatic bit write_set_overflows(thread_t t = 0);
    return th(t).write_set_overflows();
  endfunction

  function automatic void txn_begin_sent(thread_t t = 0);
    th(t).begin_sent();
  endfunction

  function automatic void txn_abort_sent(thread_t t = 0);
    th(t).abort_sent();
  endfunction

  function automatic void txn_begin_seen(int unsigned depth, thread_t t = 0);
    th(t).begin_seen(depth);
  endfunction

  function automatic void txn_depth_seen(int unsigned depth, thread_t t = 0);
    th(t).depth_seen(depth);
  endfunction

  function automatic void txn_commit_seen(thread_t t = 0);
    th(t).commit_seen();
  endfunction

  function automatic void txn_abort_seen(cause_e cause, thread_t t = 0);
    th(t).abort_seen(cause);
  endfunction

  function automatic void txn_ack_sent(thread_t t = 0);
    th(t).ack_sent();
  endfunction

  function automatic cmd_expect_t txn_command_taken(txn_cmd_e cmd, bit ack_in_cycle, thread_t t = 0);
    return th(t).command_taken(cmd, ack_in_cycle);
  endfunction

  function automatic void txn_ack_applied(thread_t t = 0);
    th(t).ack_applied();
  endfunction

  function automatic void susp_tick(thread_t t = 0);
    th(t).tick();
  endfunction

  function automatic logic [31:0] status_expected(thread_t t = 0);
    return th(t).status_expected();
  endfunction

  function automatic bit thread_active(thread_t t);
    return th(t).active;
  endfunction

  function automatic bit thread_aborting(thread_t t);
    return th(t).aborting;
  endfunction

  function automatic bit thread_suspended(thread_t t);
    return th(t).susp;
  endfunction

  function automatic int unsigned thread_depth(thread_t t);
    return th(t).depth;
  endfunction

  function automatic bit in_read_set(line_addr_t line, thread_t t);
    txn_thread own;
    own = th(t);
    return own.rset.exists(line);
  endfunction

  function automatic bit in_write_set(line_addr_t line, thread_t t);
    txn_thread own;
    own = th(t);
    return own.wset.exists(line);
  endfunction

  // ===========================================================================
  // SNOOPS HELD ONLY THROUGH PREFETCH OR UNRETIRED LOADS
  // ===========================================================================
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
    txn_thread own;
    own = th(0);
    if (!own.active || !present || own.rset.exists(line) || own.wset.exists(line) || !spec_held(line)) return 0;
    count(EV_SNP_SPEC_SAFE);
    return 1;
  endfunction

  // ===========================================================================
  // SIGNATURE
  // ===========================================================================
  function automatic bit sig_holds(line_addr_t line, thread_t t = 0);
    return th(t).sig_holds(line);
  endfunction

  // A read-set line left the cache while the transaction ran
  function automatic void sig_insert(line_addr_t line, thread_t t = 0);
    txn_thread own;
    own = th(t);
    own.sig_lines.push_back(line);
    count(EV_SIG_INSERT);
  endfunction

  // A lookup by an install or a snoop to an absent line; returns whether it hits
  function automatic bit sig_lookup(line_addr_t line, thread_t t = 0);
    bit hit;
    hit = sig_holds(line, t);
    if (hit) count(EV_SIG_HIT);
    return hit;
  endfunction

  // ===========================================================================
  // READ-SET EXTENSION: EVENTS AT THE PORTS
  // ===========================================================================
  // The monitor calls these once a cycle in this order: commands taken, the CTRL write,
  // transaction responses, rsx_clear_acked, RSP, SRSP, REQ, the snoop and RDAT beat of the
  // previous cycle, the REQ credit and rsx_tick.
  function automatic void rsx_reset();
    rs_reading_t idle;
    idle.state = RS_IDLE;
    idle.marked = 0;
    idle.unseen = 0;
    idle.pulse_at = 0;
    idle.due_at = 0;
    for (int t = 0; t < NumThreads; t++) begin
      rs_read[t] = {idle};
      rs_txn[t] = 0;
      rs_begin_ctrl[t] = 0;
      rs_active[t] = 0;
      rs_pulse_at[t] = 0;
      rs_freed_at[t] = 0;
      rs_last_maybe_track[t] = 0;
      rs_sure_track_since[t] = 0;
      rs_abort_due[t] = 0;
      for (int k = 0; k < 4; k++) rs_state_hist[t][k] = 4'b0001;
      rs_open_queries[t].delete();
      rs_mark_abort_at[t] = 0;
      rs_mark_sure[t] = 0;
      rs_mark_maybe[t] = 0;
      rs_mark_hit_until[t] = 0;
    end

    // The counters and the error log restart from zero
    foreach (rsx_min[e]) rsx_min[e] = 0;
    foreach (rsx_max[e]) rsx_max[e] = 0;
    foreach (rsx_smt_min[e]) rsx_smt_min[e] = 0;
    foreach (rsx_smt_max[e]) rsx_smt_max[e] = 0;
    rsx_errors.delete();
    rsx_bad_unsure = 0;
    rsx_checks_lost = 0;
    rs_checks.delete();
    rs_verdict.delete();
    rs_fill_unsure.delete();
    rs_beat_port_at.delete();
    rs_sig_track_open = 0;
    rs_upgrade_last = 0;
    rs_log_cleared_at = 0;
    rs_ext_ctrl = 0;
    rs_ext_ever = 0;
    rs_entries.delete();
    rs_clear_busy = 0;
    rs_clear_threads = '0;
    rs_last_clear = '0;
    l2_clear_pending = 0;
    rs_clear_free_from = 0;
    rs_ack_pending = 0;
    rs_req_credits = 0;
    foreach (rs_snoops[i]) rs_snoops[i].valid = 0;
    foreach (rs_beat_seen[i]) rs_beat_seen[i] = '0;
    foreach (rs_req_op[i]) rs_req_op[i] = REQ_READ_SET_CLEAR;
    rs_fill_marks.delete();
    rs_fill_req_at.delete();
    l2_marks.delete();
  endfunction

  // CONTROL AND TRANSACTION PORTS
  function automatic void rsx_ctrl_written(bit rs_ext);
    rs_ext_ctrl = rs_ext;
    if (rs_ext) rs_ext_ever = 1;
  endfunction

  function automatic void rsx_command_taken(thread_t t, txn_cmd_e cmd);
    if (cmd == TCMD_BEGIN) rs_begin_ctrl[t] = rs_ext_ctrl;
  endfunction

  function automatic void rsx_response(thread_t t, txn_rsp_t rsp);
    rs_reading_q_t kept;
    case (rsp.kind)
      TRSP_BEGIN:
      if (rsp.depth == 1 && !rs_active[t]) begin
        rs_active[t] = 1;
        rs_txn[t] = rs_begin_ctrl[t];
        th(t).rsx_begin();
        for (int i = 0; i < rs_read[t].size(); i++)
          if (rs_read[t][i].state == RS_IDLE && rs_txn[t]) begin
            rs_read[t][i].state = RS_TRACK;
            rs_read[t][i].marked = 0;
          end
        rs_dedupe(t);
      end
      TRSP_COMMIT, TRSP_ABORT: begin
        if (rsp.kind == TRSP_COMMIT && rs_abort_due[t] != 0)
          fail($sformatf("thread %0d: transaction committed although %s", t, rs_abort_why[t]));
        if (rsp.kind == TRSP_ABORT && rs_abort_due[t] != 0 && rsp.cause != rs_abort_cause[t] &&
            !outranks(rsp.cause, rs_abort_cause[t]))
          fail($sformatf("thread %0d: abort with cause %s although %s, which gives %s", t, rsp.cause.name(),
                         rs_abort_why[t], rs_abort_cause[t].name()));
        if (rsp.kind == TRSP_ABORT) begin
          bit maybe;
          rs_abort_epoch[t] = rs_epoch[t];
          maybe = rs_mark_hit_until[t] >= cycle;
          foreach (rs_snoops[i]) if (rs_snoops[i].valid && rs_snoops[i].hit_maybe[t]) maybe = 1;
          rs_mark_abort(t, rs_abort_due[t] != 0, maybe);
        end
        rs_abort_due[t] = 0;
        rs_active[t] = 0;
        rs_epoch[t]++;
        rs_pulse_at[t] = cycle;
        for (int i = 0; i < rs_read[t].size(); i++) begin
          rs_reading_t r;
          r = rs_read[t][i];
          if (r.state != RS_TRACK) begin
            kept.push_back(r);
            continue;
          end
          r.pulse_at = cycle;
          r.due_at = 0;
          if (!r.marked) begin
            r.state = RS_IDLE;
            kept.push_back(r);
          end
          r.state = RS_CLEAR_WAIT;
          r.unseen = !r.marked;
          kept.push_back(r);
        end
        rs_read[t] = kept;
        rs_dedupe(t);
      end
      default: ;
    endcase
  endfunction

  // A read of TXN_STATUS or TXN_STATUS1. The register can trail the effective state by the
  // pulse cycle, and the read data by one more, so the last four cycles are allowed.
  function automatic bit rs_status_ok(thread_t t, logic [31:0] value, output string why);
    logic [3:0] allowed;
    allowed = '0;
    for (int k = 0; k < 4; k++) allowed |= rs_state_hist[t][k];
    allowed |= rs_states_now(t);
    why = "";
    if (allowed[value[13:12]]) return 1;
    why = $sformatf("RS_STATE of thread %0d reads %0d, the model allows %04b (bit per state)", t, value[13:12],
                    allowed);
    return 0;
  endfunction

  function automatic void rsx_status_read(thread_t t, logic [31:0] value);
    string why;
    check(rs_status_ok(t, value, why), why);
  endfunction

  // MESSAGES OF THIS L1
  function automatic bit rs_line_read(thread_t t, line_addr_t line);
    txn_thread own;
    own = th(t);
    return own.rsx_now.exists(line) || own.rsx_before.exists(line) || own.rset.exists(line) ||
           own.may_read.exists(line) || own.sig_holds(line) || own.signature_hit(line);
  endfunction

  function automatic void rs_marked_message(bit notice, logic [FabIdW-1:0] id, line_addr_t line, thread_mask_t marks,
                                            string what);
    rs_entry_t e;
    if (!rs_ext_ever) fail($sformatf("%s for line %h carries marks %b with CTRL.RS_EXT clear since reset", what, line,
                                     marks));
    for (int t = 0; t < NumThreads; t++) begin
      rs_reading_q_t kept;
      txn_thread own;
      if (!marks[t]) continue;
      own = th(thread_t'(t));
      if (!rs_line_read(thread_t'(t), line))
        fail($sformatf("%s marks thread %0d for line %h, which the thread did not read in its transaction", what, t,
                       line));
      if (rs_all_track(thread_t'(t)) && rs_active[t]) own.marked_gone[line] = 1;
      for (int i = 0; i < rs_read[t].size(); i++) begin
        rs_reading_t r;
        r = rs_read[t][i];
        if (r.state == RS_TRACK) r.marked = 1;
        else if (r.state == RS_CLEAR_WAIT) r.unseen = 0;
        else continue;
        kept.push_back(r);
      end
      rs_keep(thread_t'(t), kept, RS_CLEAR_WAIT,
              $sformatf("%s for line %h marks the thread, which was not in TRACK at the eviction", what, line));
    end
    e.notice = notice;
    e.id = id;
    e.line = line;
    e.marks = marks;
    e.at = cycle;
    rs_entries.push_back(e);
  endfunction

  function automatic void rs_clear_sent(fab_req_t req);
    thread_mask_t mask;
    mask = req.marks;
    if (req.id != '0 || req.addr != '0 || req.be != '0 || req.keep_sharer)
      fail($sformatf("ReadSetClear with id %0d, address %h, byte mask %h, keep-sharer %0b", req.id, req.addr, req.be,
                     req.keep_sharer));
    if (mask == '0) fail("ReadSetClear with an empty thread mask");
    if (rs_clear_busy) fail($sformatf("ReadSetClear %b sent while clear %b is in flight", mask, rs_clear_threads));
    else if (cycle - 1 < rs_clear_free_from)
      fail($sformatf("ReadSetClear taken in cycle %0d, before cycle %0d after the last acknowledgement", cycle - 1,
                     rs_clear_free_from));
    for (int t = 0; t < NumThreads; t++) begin
      rs_reading_q_t kept;
      for (int i = 0; i < rs_read[t].size(); i++) begin
        rs_reading_t r;
        r = rs_read[t][i];
        if (rs_ready(thread_t'(t), r, cycle - 1) != mask[t]) continue;
        if (mask[t]) begin
          r.state = RS_CLEAR_SENT;
          r.due_at = 0;
        end
        kept.push_back(r);
      end
      rs_keep(thread_t'(t), kept, mask[t] ? RS_CLEAR_SENT : rs_state(thread_t'(t)),
              mask[t] ? "a ReadSetClear carries the thread, which was not ready for it" :
                        "a ReadSetClear leaves out the thread, which was ready for it");
    end
    rs_clear_busy = 1;
    rs_clear_threads = mask;
    rs_last_clear = mask;
    count(EV_RSX_CLEAR);
  endfunction

  function automatic void rsx_req_sent(fab_req_t req);
    rs_req_credits--;
    if (req.op == REQ_READ_SET_CLEAR) begin
      rs_clear_sent(req);
      return;
    end
    if (req.op == REQ_WRITE_BACK && req.marks != '0) begin
      if (!req.keep_sharer) fail($sformatf("WriteBack of line %h with marks %b and keep-sharer clear",
                                           line_of(req.addr), req.marks));
      rs_marked_message(0, req.id, line_of(req.addr), req.marks, "WriteBack");
      count(EV_RSX_MARKED_WB);
    end else if (req.marks != '0)
      fail($sformatf("%s of %h carries marks %b", req.op.name(), req.addr, req.marks));
    if (req.op == REQ_UPGRADE) rs_upgrade_sent();
    rs_req_op[req.id] = req.op;
    rs_req_line[req.id] = line_of(req.addr);
    rs_req_at[req.id] = cycle;
    rs_beat_seen[req.id] = '0;
  endfunction

  function automatic void rsx_req_credit();
    rs_req_credits++;
  endfunction

  // Install of an answer whose marks came on RDAT. The MSHR bit of a thread is set only when
  // the thread was in TRACK at the allocation, which the ports place no later than the request.
  function automatic void rs_install(line_addr_t line, bit installed);
    thread_mask_t marks;
    longint unsigned from;
    bit sure_set;
    bit maybe_set;
    bit sure_old;
    bit maybe_old;
    bit unsure;
    longint unsigned req_at;
    longint unsigned beat_at;
    if (!rs_fill_marks.exists(line)) return;
    marks = rs_fill_marks[line];
    req_at = rs_fill_req_at[line];
    from = req_at > RsAllocWindow ? req_at - RsAllocWindow : 0;
    unsure = rs_fill_unsure.exists(line) && rs_fill_unsure[line];
    beat_at = rs_beat_port_at.exists(line) ? rs_beat_port_at[line] : 0;
    rs_fill_marks.delete(line);
    rs_fill_req_at.delete(line);
    rs_fill_unsure.delete(line);
    rs_beat_port_at.delete(line);
    if (!installed || marks == '0) return;
    sure_set = 0;
    maybe_set = 0;
    sure_old = 0;
    maybe_old = 0;
    for (int t = 0; t < NumThreads; t++) begin
      bit sure;
      bit maybe;
      if (!marks[t]) continue;
      sure = rs_sure_track_since[t] != 0 && rs_sure_track_since[t] <= from && !unsure;
      maybe = rs_last_maybe_track[t] >= from && rs_last_maybe_track[t] != 0;
      // A pulse after the request and no later than the last beat clears the slot's bit before
      // the install, whenever the MSHR was allocated
      if (rs_pulse_at[t] > req_at && beat_at != 0 && rs_pulse_at[t] <= beat_at) maybe = 0;
      sure_set |= sure;
      maybe_set |= maybe;
      sure_old |= !maybe && !unsure;
      maybe_old |= !sure;
      if (maybe) install_may_read(line, thread_t'(t));
    end
    if (sure_set) rsx_min[EV_RSX_MARK_INSTALL]++;
    if (maybe_set) rsx_max[EV_RSX_MARK_INSTALL]++;
    if (sure_old) rsx_min[EV_RSX_OLD_MARK]++;
    if (maybe_old) rsx_max[EV_RSX_OLD_MARK]++;
  endfunction

  // A snoop answered. A SnpInvalid whose check surely found a mark hit aborts the thread at
  // that check, which comes before the answer.
  function automatic void rs_snoop_answered(fab_srsp_t srsp);
    rs_snoop_t s;
    thread_mask_t through;
    s = rs_snoops[srsp.snp_id];
    if (!s.valid) return;
    rs_snoops[srsp.snp_id].valid = 0;
    through = '0;
    for (int t = 0; t < NumThreads; t++) begin
      through[t] = s.hit_sure[t] && rs_epoch[t] == s.epoch[t] && rs_sure_track_since[t] != 0 &&
                   rs_sure_track_since[t] <= s.at + 1;
      if (s.hit_maybe[t] && rs_mark_hit_until[t] < cycle + 2) rs_mark_hit_until[t] = cycle + 2;

      // An abort response in the cycle of the answer came from this check, which found the hit
      if (s.op == SNP_INVALID && s.hit_sure[t] && rs_mark_abort_at[t] == cycle && s.epoch[t] == rs_abort_epoch[t] &&
          rs_sure_track_since[t] != 0 && rs_sure_track_since[t] <= s.at + 1)
        rs_mark_abort(thread_t'(t), 1);
    end
    if (s.op == SNP_SHARED && through != '0 && !srsp.shared)
      fail($sformatf("SnpShared of line %h with a mark hit of threads %b answered not shared", s.line, through));
    if (s.op == SNP_INVALID)
      for (int t = 0; t < NumThreads; t++)
        if (through[t] && rs_abort_due[t] == 0) begin
          rs_abort_due[t] = cycle + 2;
          rs_abort_cause[t] = s.evict ? CAUSE_CAPACITY : CAUSE_CONFLICT;
          rs_abort_why[t] = $sformatf("%s of line %h on snp_i in cycle %0d had a mark hit", s.evict ?
                                      "the L2's eviction SnpInvalid" : "a peer's SnpInvalid", s.line, s.at);
        end
    begin
      bit sure_old;
      sure_old = 0;
      for (int t = 0; t < NumThreads; t++)
        if (s.old_sure[t] && rs_last_maybe_track[t] <= s.at) sure_old = 1;
      if (sure_old) rsx_min[EV_RSX_OLD_MARK]++;
      rs_old_maybe(s.marks & ~through, s.query);
    end
  endfunction

  function automatic void rsx_srsp_sent(fab_srsp_t srsp);
    if (srsp.op == SRSP_SNOOP) begin
      if (srsp.victim_marks != '0) fail($sformatf("snoop response %0d carries victim marks", srsp.snp_id));
      rs_snoop_answered(srsp);
      return;
    end
    rs_install(srsp.line, srsp.installed);
    for (int t = 0; t < NumThreads && srsp.installed; t++) begin
      txn_thread own;
      own = th(thread_t'(t));
      own.marked_gone.delete(srsp.line);
    end
    if (!srsp.victim_valid) begin
      if (srsp.victim_marks != '0)
        fail($sformatf("fill acknowledgement of %h carries victim marks %b without a victim", srsp.line,
                       srsp.victim_marks));
      return;
    end
    if (srsp.victim_marks == '0) return;
    rs_marked_message(1, FabIdW'(srsp.notice_id), srsp.victim, srsp.victim_marks, "victim notice");
    count(EV_RSX_MARKED_NOTICE);
  endfunction

  // MESSAGES OF THE L2
  function automatic void rs_entry_freed(bit notice, logic [FabIdW-1:0] id);
    foreach (rs_entries[i])
      if (rs_entries[i].notice == notice && rs_entries[i].id == id) begin
        for (int t = 0; t < NumThreads; t++)
          if (rs_entries[i].marks[t] && rs_freed_at[t] < cycle + 2) rs_freed_at[t] = cycle + 2;
        rs_entries.delete(i);
        return;
      end
  endfunction

  function automatic void rsx_rsp_taken(fab_rsp_t rsp);
    case (rsp.op)
      RSP_GRANT: rs_req_op[rsp.id] = REQ_READ_SET_CLEAR;
      RSP_NOTICE_ACK: rs_entry_freed(1, rsp.id);
      RSP_WRITE_ACK: rs_entry_freed(0, rsp.id);
      RSP_CLEAR_ACK: begin
        rsx_error_t e;
        if (rs_clear_busy && !rs_ack_pending) begin
          rs_clear_busy = 0;
          rs_ack_pending = 1;
          rs_ack_at = cycle;
          rs_clear_free_from = cycle + 2;
          return;
        end
        e = '{err: ERR_FAB_BAD_OP, addr: PaW'(rsp.id), at: cycle};
        count(EV_BAD_FABRIC);
        rs_error(e);
      end
      default: ;
    endcase
  endfunction

  // The marks of threads that are IDLE in every reading in the cycle after the message was on
  // its port. A thread that may be IDLE gets a query, answered once its readings agree, and the
  // check is counted then.
  function automatic thread_mask_t rs_bad(thread_mask_t marks, rsx_error_t err,
                                          output longint unsigned query[NumThreads]);
    thread_mask_t bad;
    rs_check_t c;
    bad = '0;
    for (int t = 0; t < NumThreads; t++) begin
      query[t] = 0;
      if (!marks[t]) continue;
      if (rs_all_idle(thread_t'(t))) bad[t] = 1'b1;
      else if (rs_state_possible(thread_t'(t), RS_IDLE)) query[t] = rs_query(thread_t'(t));
    end
    if (bad != '0) begin
      count(EV_BAD_FABRIC);
      rs_error(err);
      return bad;
    end
    c.split = 0;
    c.old = 0;
    c.err = err;
    c.marks = marks;
    c.sure_idle = '0;
    c.query = query;
    for (int t = 0; t < NumThreads; t++) c.first_query[t] = 0;
    if (query[0] != 0 || query[1] != 0) begin
      rs_checks.push_back(c);
      rsx_bad_unsure++;
    end
    return bad;
  endfunction

  // A snoop on snp_i in the previous cycle
  function automatic void rsx_snoop_seen(fab_snp_t snp);
    rs_snoop_t s;
    thread_mask_t bad;
    thread_mask_t entry_marks;
    thread_mask_t hits;
    longint unsigned query[NumThreads];
    bad = rs_bad(snp.marks, '{err: ERR_FAB_BAD_MARK, addr: {snp.line, {OffW{1'b0}}}, at: cycle}, query);
    entry_marks = '0;
    foreach (rs_entries[i])
      if (rs_entries[i].line == snp.line)
        for (int t = 0; t < NumThreads; t++)
          if (rs_entries[i].marks[t] && rs_entries[i].at > rs_pulse_at[t]) entry_marks[t] = 1'b1;
    s.valid = 1;
    s.op = snp.op;
    s.evict = snp.evict;
    s.line = snp.line;
    s.marks = snp.marks & ~bad;
    s.at = cycle - 1;
    s.query = query;
    hits = s.marks | entry_marks;
    s.hit_sure = '0;
    s.old_sure = '0;
    for (int t = 0; t < NumThreads; t++) begin
      txn_thread own;
      own = th(thread_t'(t));
      s.epoch[t] = rs_epoch[t];
      if (hits[t] && rs_all_track(thread_t'(t))) s.hit_sure[t] = 1'b1;
      if (s.marks[t] && !rs_any_track(thread_t'(t)) && !rs_state_possible(thread_t'(t), RS_IDLE))
        s.old_sure[t] = 1'b1;
      s.hit_maybe[t] = 1'b0;
      if (rs_any_track(thread_t'(t)) && (hits[t] || own.rset.exists(snp.line))) begin
        s.hit_maybe[t] = 1'b1;
        if (snp.op == SNP_INVALID && hits[t]) begin
          if (snp.evict) own.mark_evict[snp.line] = 1;
          else own.mark_inv[snp.line] = 1;
        end
      end
    end
    rs_snoops[snp.id] = s;
  endfunction

  // An RDAT beat on rdat_i in the previous cycle. A duplicate beat, or a beat of an id with
  // no read outstanding, is dropped by the L1 and ignored here.
  function automatic void rsx_rdat_seen(fab_rdat_t rdat);
    thread_mask_t bad;
    thread_mask_t marks;
    longint unsigned query[NumThreads];
    bit unsure;
    rsx_error_t split_err;
    if (!(rs_req_op[rdat.id] inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_UPGRADE})) return;
    if (rs_beat_seen[rdat.id][rdat.beat]) return;
    bad = rs_bad(rdat.marks, '{err: ERR_FAB_BAD_MARK, addr: PaW'(rdat.id), at: cycle}, query);
    marks = rdat.marks & ~bad;
    if (rs_beat_seen[rdat.id] == '0) begin
      rs_beat_seen[rdat.id][rdat.beat] = 1'b1;
      rs_beat_marks[rdat.id] = marks;
      rs_beat_raw[rdat.id] = rdat.marks;
      rs_beat_idle[rdat.id] = bad;
      rs_beat_query[rdat.id] = query;
      return;
    end
    rs_beat_seen[rdat.id] = '0;
    rs_req_op[rdat.id] = REQ_READ_SET_CLEAR;
    rs_beat_port_at[rs_req_line[rdat.id]] = cycle - 1;
    split_err = '{err: ERR_FAB_MARK_SPLIT, addr: PaW'(rdat.id), at: cycle};
    unsure = 0;
    for (int t = 0; t < NumThreads; t++) unsure |= query[t] != 0 || rs_beat_query[rdat.id][t] != 0;
    rs_fill_unsure[rs_req_line[rdat.id]] = unsure;
    if (unsure) begin
      // Whether the beats split waits for the verdicts of both beats. The slot keeps the first
      // beat's marks, and installs with none if they split.
      rs_check_t c;
      marks = rs_beat_marks[rdat.id];
      c.split = 1;
      c.old = 0;
      c.err = split_err;
      c.split_err = split_err;
      c.marks = rdat.marks;
      c.sure_idle = bad;
      c.query = query;
      c.first_marks = rs_beat_raw[rdat.id];
      c.first_idle = rs_beat_idle[rdat.id];
      c.first_query = rs_beat_query[rdat.id];
      rs_checks.push_back(c);
      rsx_bad_unsure++;
    end else if (marks != rs_beat_marks[rdat.id]) begin
      count(EV_BAD_FABRIC);
      rs_error(split_err);
      marks = '0;
    end
    rs_fill_marks[rs_req_line[rdat.id]] = marks;
    rs_fill_req_at[rs_req_line[rdat.id]] = rs_req_at[rdat.id];
  endfunction

  // An acknowledgement taken in the previous cycle moves its threads now, after this cycle's
  // transaction responses, which show a TBEGIN or a decision in the cycle it was taken.
  function automatic void rsx_clear_acked();
    if (rs_ack_pending && cycle == rs_ack_at + 2) begin
      rs_ack_pending = 0;
      for (int t = 0; t < NumThreads; t++) begin
        rs_reading_q_t kept;
        if (!rs_clear_threads[t]) continue;
        for (int i = 0; i < rs_read[t].size(); i++) begin
          rs_reading_t r;
          r = rs_read[t][i];
          if (r.state != RS_CLEAR_SENT) continue;
          if (rs_pulse_at[t] + 1 >= cycle || !rs_active[t] || !rs_txn[t]) r.state = RS_IDLE;
          else begin
            r.state = RS_TRACK;
            r.marked = 0;
          end
          kept.push_back(r);
        end
        rs_keep(thread_t'(t), kept, RS_IDLE, "RSP_CLEAR_ACK for a thread that was not in CLEAR_SENT");
      end
      rs_clear_threads = '0;
    end
  endfunction

  // END OF CYCLE
  function automatic void rsx_tick();
    if (l2_clear_pending && cycle > l2_clear_at) begin
      l2_clear_pending = 0;
      if (l2_clear_mask != rs_last_clear)
        fail($sformatf("the L2 took a ReadSetClear of %b while the port showed %b", l2_clear_mask, rs_last_clear));
    end

    // Clears that are due
    for (int t = 0; t < NumThreads; t++) begin
      rs_reading_q_t kept;
      longint unsigned late;
      late = 0;
      for (int i = 0; i < rs_read[t].size(); i++) begin
        rs_reading_t r;
        r = rs_read[t][i];
        if (r.due_at == 0 && rs_ready(thread_t'(t), r, cycle) && !rs_clear_busy && !rs_ack_pending &&
            cycle >= rs_clear_free_from && rs_req_credits > 0)
          r.due_at = cycle;
        // Without a message by then, no entry was waiting when the pulse came
        if (r.unseen && cycle > r.pulse_at + RsUnseenLimit && rs_read[t].size() > 1) continue;
        if (r.due_at != 0 && cycle > r.due_at + 1 + RsClearSlack) begin
          late = r.due_at;
          continue;
        end
        kept.push_back(r);
      end
      if (late != 0)
        rs_keep(thread_t'(t), kept, RS_CLEAR_SENT,
                $sformatf("ready for a clear with a REQ credit from cycle %0d, and no ReadSetClear came", late));
      else rs_read[t] = kept;
    end

    // Aborts that a mark hit must have raised
    for (int t = 0; t < NumThreads; t++)
      if (rs_abort_due[t] != 0 && cycle > rs_abort_due[t]) begin
        fail($sformatf("thread %0d: no abort although %s", t, rs_abort_why[t]));
        rs_abort_due[t] = 0;
      end

    // Mark aborts judged in an earlier cycle, verdicts that have come in, and the inserts of a
    // thread in TRACK that became possible
    for (int t = 0; t < NumThreads; t++) if (cycle > rs_mark_abort_at[t]) rs_mark_apply(thread_t'(t));
    rs_decide();
    rs_sig_track_note();

    // History for the register reads and the install bounds
    for (int t = 0; t < NumThreads; t++) begin
      for (int k = 3; k > 0; k--) rs_state_hist[t][k] = rs_state_hist[t][k-1];
      rs_state_hist[t][0] = rs_states_now(thread_t'(t));
      if (rs_any_track(thread_t'(t))) rs_last_maybe_track[t] = cycle;
      if (!rs_all_track(thread_t'(t))) rs_sure_track_since[t] = 0;
      else if (rs_sure_track_since[t] == 0) rs_sure_track_since[t] = cycle;
    end
  endfunction

  // CALLS OF THE L2 MODEL
  function automatic void l2_marks_set(line_addr_t line, thread_mask_t marks);
    l2_marks[line] = (l2_marks.exists(line) ? l2_marks[line] : '0) | marks;
  endfunction

  function automatic void l2_marks_removed(line_addr_t line, thread_mask_t marks, string why);
    if (!l2_marks.exists(line)) return;
    l2_marks[line] &= ~marks;
    if (l2_marks[line] == '0) l2_marks.delete(line);
    trace(line, $sformatf("L2 removed marks %b (%s)", marks, why));
  endfunction

  // The L2 model and the monitor run on the same edge, so the comparison waits for the next cycle
  function automatic void l2_clear_taken(thread_mask_t threads);
    l2_clear_mask = threads;
    l2_clear_at = cycle;
    l2_clear_pending = 1;
  endfunction

  function automatic void l2_clear_acked(thread_mask_t threads);
    line_addr_t gone[$];
    foreach (l2_marks[l]) begin
      l2_marks[l] &= ~threads;
      if (l2_marks[l] == '0) gone.push_back(l);
    end
    foreach (gone[i]) l2_marks.delete(gone[i]);
  endfunction

  // SIGNATURE INSERTS OF A THREAD IN TRACK
  // An R victim of a thread in TRACK goes into the signature only when another thread with its R
  // bit is inside a transaction and not in TRACK, or when an Upgrade of the line is in flight.
  // The Upgrade is in flight from its MSHR, which may come RsAllocWindow cycles before its
  // request, until a few cycles after its grant.
  function automatic void rs_sig_track_note();
    bit any_track;
    any_track = 0;
    for (int t = 0; t < NumThreads; t++) any_track |= rs_any_track(thread_t'(t));
    foreach (rs_req_op[i]) if (rs_req_op[i] == REQ_UPGRADE) rs_upgrade_last = cycle;
    for (int t = 0; t < NumThreads; t++)
      if (rs_any_track(thread_t'(t)) && rs_active[1-t] && !rs_all_track(thread_t'(1-t))) rs_sig_track_open = 1;
    if (any_track && rs_upgrade_last != 0 && cycle <= rs_upgrade_last + 16) rs_sig_track_open = 1;
  endfunction

  function automatic void rs_upgrade_sent();
    for (int t = 0; t < NumThreads; t++)
      if (rs_last_maybe_track[t] != 0 && rs_last_maybe_track[t] + RsAllocWindow >= cycle) rs_sig_track_open = 1;
  endfunction

  // MARK ABORTS
  // The txn monitor and this one judge an abort response in the same cycle, so their verdicts
  // are kept apart by cycle and counted once in the next.
  function automatic void rs_mark_abort(thread_t t, bit sure, bit maybe = 1);
    if (rs_mark_abort_at[t] != cycle) begin
      rs_mark_apply(t);
      rs_mark_abort_at[t] = cycle;
    end
    rs_mark_sure[t] |= sure;
    rs_mark_maybe[t] |= maybe || sure;
  endfunction

  function automatic void rs_mark_apply(thread_t t);
    smt_event_e ev;
    ev = t == 0 ? SEV_T0_ABT_MARK : SEV_T1_ABT_MARK;
    if (rs_mark_sure[t]) rsx_smt_min[ev]++;
    if (rs_mark_maybe[t]) rsx_smt_max[ev]++;
    rs_mark_sure[t] = 0;
    rs_mark_maybe[t] = 0;
  endfunction

  // COUNTERS
  // EV_RSX_MARKED_NOTICE, EV_RSX_MARKED_WB and EV_RSX_CLEAR are fixed by the ports and go into
  // ev_expected, and so do the bad marks, split answers and unsolicited clear acknowledgements of
  // EV_BAD_FABRIC once every thread they name has one reading left. The others depend on cycles
  // that the ports do not show (the snoop check, the MSHR allocation, the install point, the
  // eviction point) and are checked against bounds.
  function automatic void rsx_counter_bounds(event_e ev, output longint unsigned low, output longint unsigned high);
    case (ev)
      // A snoop's mark is old when its thread is out of TRACK at S1, whose cycle the ports do not
      // show. An install's mark depends on the slot's bit, set at the MSHR allocation, which the
      // ports place only within RsAllocWindow cycles before the request.
      EV_RSX_OLD_MARK, EV_RSX_MARK_INSTALL: begin
        low = rsx_min[ev];
        high = rsx_max[ev];
      end
      // A clean R victim that goes into the signature leaves no trace at the ports, so once such
      // an insert is possible only the test's comparison with EV_SIG_INSERT bounds it
      EV_RSX_SIG_TRACK: begin
        low = 0;
        high = rs_sig_track_open ? 64'hffff_ffff : 0;
      end
      // A check whose thread still has two readings, or whose readings merged, stays open
      EV_BAD_FABRIC: begin
        low = ev_expected[ev];
        high = ev_expected[ev] + rsx_bad_unsure;
      end
      default: begin
        low = ev_expected[ev];
        high = ev_expected[ev];
      end
    endcase
  endfunction

  function automatic bit rsx_counter_ok(event_e ev, logic [31:0] value, output string why);
    longint unsigned low;
    longint unsigned high;
    why = "";
    rsx_counter_bounds(ev, low, high);
    if (value >= low && value <= high) return 1;
    why = $sformatf("%s reads %0d, the model allows %0d to %0d", ev.name(), value, low, high);
    return 0;
  endfunction

  // SEV_T0_ABT_MARK and SEV_T1_ABT_MARK: at least the aborts of a SnpInvalid whose check surely
  // found a mark hit, or that only a mark hit explains, and at most the aborts that a snoop with a
  // possible mark hit was in flight for. The cycle of the check is not shown at the ports.
  function automatic void rsx_smt_counter_bounds(smt_event_e ev, output longint unsigned low,
                                                 output longint unsigned high);
    low = sev_expected[ev];
    high = sev_expected[ev];
    if (ev inside {SEV_T0_ABT_MARK, SEV_T1_ABT_MARK}) begin
      low = rsx_smt_min[ev];
      high = rsx_smt_max[ev];
    end
  endfunction

  function automatic bit rsx_smt_counter_ok(smt_event_e ev, logic [31:0] value, output string why);
    longint unsigned low;
    longint unsigned high;
    why = "";
    rsx_smt_counter_bounds(ev, low, high);
    if (value >= low && value <= high) return 1;
    why = $sformatf("%s reads %0d, the model allows %0d to %0d", ev.name(), value, low, high);
    return 0;
  endfunction

  // Whether every count is in: no mark abort or check waits, and every thread has one reading
  function automatic bit rsx_settled();
    for (int t = 0; t < NumThreads; t++) if (rs_read[t].size() != 1 || rs_mark_sure[t] || rs_mark_maybe[t]) return 0;
    return rs_checks.size() == 0;
  endfunction

  // ERROR LOG
  localparam int unsigned ErrLogSlack = 3;  // cycles a report may take from its check to the log

  function automatic void rsx_log_cleared();
    rs_log_cleared_at = cycle;
  endfunction

  function automatic int unsigned rsx_err_source(err_e err);
    return err == ERR_FAB_MARK_SPLIT ? 2 : 5;
  endfunction

  // The errors logged since the last clear: their number, and those that may be the logged one
  // (the first and any found within ErrLogSlack cycles of it, which may reach the log in the same
  // cycle). Returns 0 when a report may have met the clear or waits for a verdict.
  function automatic bit rsx_log_expected(output int unsigned n, output rsx_error_t first[$], output string why);
    n = 0;
    first.delete();
    why = "";
    foreach (rs_checks[i])
      if (!rs_checks[i].old && rs_checks[i].err.at + ErrLogSlack >= rs_log_cleared_at) begin
        why = $sformatf("the mark check of cycle %0d waits for a verdict", rs_checks[i].err.at);
        return 0;
      end
    foreach (rsx_errors[i]) begin
      if (rsx_errors[i].at < rs_log_cleared_at && rsx_errors[i].at + ErrLogSlack >= rs_log_cleared_at) begin
        why = $sformatf("%s of cycle %0d may have reached the log with its clear in cycle %0d",
                        rsx_errors[i].err.name(), rsx_errors[i].at, rs_log_cleared_at);
        return 0;
      end
      if (rsx_errors[i].at < rs_log_cleared_at) continue;
      n++;
      if (first.size() == 0 || rsx_errors[i].at <= first[0].at + ErrLogSlack) first.push_back(rsx_errors[i]);
    end
    return 1;
  endfunction

endpackage
