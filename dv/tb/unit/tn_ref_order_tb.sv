module tn_ref_order_tb;
  import tn_pkg::*;
  import tn_tb_pkg::*;

  localparam int unsigned Rounds = 300;
  localparam int unsigned EventsPerRound = 60;
  localparam int unsigned Words = 3;  // words of each row that the stores use

  // A store as the buffer of this bench holds it. Its place is the seq of the store that created
  // its entry, and entries drain in the order of their places.
  typedef struct {
    longint unsigned seq;
    thread_t         thread;
    logic [PaW-1:0]  addr;
    logic [7:0]      be;
    logic [63:0]     data;
    longint          place;
  } bench_store_t;

  bench_store_t stores[$];
  longint       drained_upto;  // entries with a place up to this one are in the line
  line_addr_t   line;
  int unsigned  loads;
  int unsigned  merges;

  // BUFFER OF THE BENCH
  function automatic void round_start(line_addr_t fresh);
    tn_ref_model::dut_reset();
    stores.delete();
    drained_upto = -1;
    line = fresh;
  endfunction

  function automatic int youngest(thread_t t);
    for (int k = stores.size() - 1; k >= 0; k--) if (stores[k].thread == t) return k;
    return -1;
  endfunction

  // A store merges into its thread's youngest entry when both are on one row and that entry
  // has not drained, if `merge` asks for it
  function automatic int take(thread_t t, logic [PaW-1:0] addr, logic [7:0] be, bit merge);
    st_req_t st;
    bench_store_t s;
    int last;
    last = youngest(t);
    s.seq = tn_ref_model::store_seq;
    s.thread = t;
    s.addr = addr;
    s.be = be;
    s.data = rand64();
    s.place = longint'(s.seq);
    if (merge && last >= 0 && stores[last].addr[PaW-1:5] == addr[PaW-1:5] && stores[last].place > drained_upto) begin
      s.place = stores[last].place;
      merges++;
    end
    st = '0;
    st.addr = addr;
    st.data = s.data;
    st.be = be;
    st.thread = t;
    void'(tn_ref_model::store_accepted(st));
    stores.push_back(s);
    step();
    return stores.size() - 1;
  endfunction

  // The oldest entry still buffered drains. A thread with nothing left buffered shows idle.
  function automatic void drain_one();
    longint next;
    next = -1;
    foreach (stores[k]) if (stores[k].place > drained_upto && (next < 0 || stores[k].place < next)) next = stores[k].place;
    if (next < 0) return;
    drained_upto = next;
    for (int t = 0; t < NumThreads; t++) begin
      bit idle;
      idle = 1;
      foreach (stores[k]) if (int'(stores[k].thread) == t && stores[k].place > drained_upto) idle = 0;
      if (idle) tn_ref_model::stores_drained(cycle + 1, thread_t'(t));
    end
    step();
  endfunction

  // A load of thread t sees the line with every drained entry and its own buffered stores on top
  function automatic logic [63:0] value_of(thread_t t, logic [PaW-1:0] addr, size_e size);
    line_data_t base;
    logic [63:0] value;
    base = tn_ref_model::initial_line(line);
    value = '0;
    for (int b = 0; b < size_bytes(size); b++) begin
      logic [PaW-1:0] byte_addr;
      int last;
      byte_addr = addr + PaW'(b);
      last = -1;
      foreach (stores[k])
        if ((stores[k].place <= drained_upto || stores[k].thread == t) &&
            stores[k].addr[PaW-1:3] == byte_addr[PaW-1:3] && stores[k].be[byte_addr[2:0]] &&
            (last < 0 || stores[k].place > stores[last].place ||
             (stores[k].place == stores[last].place && stores[k].seq > stores[last].seq)))
          last = k;
      value[b*8+:8] = last < 0 ? base[int'(byte_addr[OffW-1:0])*8+:8] : stores[last].data[byte_addr[2:0]*8+:8];
    end
    return value;
  endfunction

  function automatic void load(thread_t t, logic [PaW-1:0] addr, size_e size);
    tn_ref_model::window_open(0, 0, addr, size, 0, 0, 0, 0, t);
    tn_ref_model::load_hit(0, value_of(t, addr, size));
    loads++;
    step();
  endfunction

  function automatic void step();
    cycle++;
    tn_ref_model::tick();
  endfunction

  // The model may leave an order open, but never hold the opposite of the bench's
  function automatic void check_orders(string what);
    foreach (stores[a])
      foreach (stores[b]) begin
        int i;
        int j;
        if (stores[a].thread != 0 || stores[b].thread != 1) continue;
        if (stores[a].addr[PaW-1:3] != stores[b].addr[PaW-1:3] || (stores[a].be & stores[b].be) == 0) continue;
        i = tn_ref_model::pending_index(stores[a].seq);
        j = tn_ref_model::pending_index(stores[b].seq);
        if (i < 0 || j < 0) continue;
        check(tn_ref_model::order_of(tn_ref_model::pending[i], tn_ref_model::pending[j]) !=
              (stores[a].place < stores[b].place ? tn_ref_model::ORDER_SECOND : tn_ref_model::ORDER_FIRST),
              $sformatf("%s: the model holds stores %0d and %0d in the order the buffer did not take", what,
                        stores[a].seq, stores[b].seq));
      end
  endfunction

  // CHAIN OF MERGES
  // Thread 1 stores A (word 1), then B (bytes 4 to 7 of word 0), then C (bytes 0 to 3), each able
  // to merge into the entry before. Thread 0 stores X (word 0) between A and B, and Y (bytes 0
  // to 3) between B and C, behind a store Z of another line so that Y takes its own entry. In the
  // buffer B takes a new entry and C merges into it. The first two loads show C after X and
  // before Y, which only C in B's entry allows, so B must come after X. Ranges of places alone
  // leave B against X open.
  function automatic void check_chain();
    logic [PaW-1:0] word0;
    int a;
    int x;
    int b;
    int i;
    int j;
    round_start(make_line(7000, 3));
    word0 = addr_of(line);
    a = take(1, word0 + 8, 8'hff, 0);
    x = take(0, word0, 8'hff, 0);
    b = take(1, word0, 8'hf0, 0);
    drain_one();
    drain_one();
    void'(take(0, addr_of(make_line(7001, 4)), 8'hff, 0));
    void'(take(0, word0, 8'h0f, 0));
    void'(take(1, word0, 8'h0f, 1));
    drain_one();
    load(1, word0, SIZE_4);
    drain_one();
    drain_one();
    load(1, word0, SIZE_4);
    i = tn_ref_model::pending_index(stores[x].seq);
    j = tn_ref_model::pending_index(stores[b].seq);
    check(i >= 0 && j >= 0 && tn_ref_model::order_of(tn_ref_model::pending[i], tn_ref_model::pending[j]) ==
          tn_ref_model::ORDER_FIRST, "chain: the loads did not settle B after X");
    check(stores[a].place < stores[x].place, "chain: A was not taken first");
    load(0, word0 + 4, SIZE_4);
    repeat (8) step();
    check_orders("chain");
  endfunction

  // RANDOM ROUNDS
  // Both threads store to a few words of the two rows of one line, in bursts to one row, while
  // entries drain one at a time and loads of either thread read the stored words.
  function automatic void random_round(int unsigned round);
    logic [PaW-1:0] last_addr[NumThreads];
    round_start(make_line(8000 + round, round % 128));
    foreach (last_addr[t]) last_addr[t] = addr_of(line);
    for (int e = 0; e < EventsPerRound; e++) begin
      int unsigned pick;
      pick = rnd(100);
      if (pick < 40) begin
        thread_t t;
        logic [PaW-1:0] addr;
        t = thread_t'(rnd(2));
        if (chance(50)) addr = {last_addr[t][PaW-1:5], 5'(8 * rnd(Words))};
        else addr = addr_of(line) + 32 * rnd(2) + 8 * rnd(Words);
        last_addr[t] = addr;
        void'(take(t, addr, chance(70) ? 8'hff : 8'(rnd_range(1, 254)), chance(60)));
      end else if (pick < 65) drain_one();
      else begin
        size_e size;
        logic [PaW-1:0] addr;
        size = size_e'(rnd(4));
        addr = addr_of(line) + 32 * rnd(2) + 8 * rnd(Words) + (rnd(8) & ~(size_bytes(size) - 1));
        load(thread_t'(rnd(2)), addr, size);
      end
    end
    repeat (8) step();
    check_orders($sformatf("round %0d", round));
  endfunction

  initial begin
    int unsigned seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    seed_rng(seed);
    cycle = 1;
    check_chain();
    for (int round = 0; round < Rounds; round++) random_round(round);
    note($sformatf("%0d loads, %0d merges, %0d open pairs settled, at most %0d orders of one row, %0d stores taken out of them",
                   loads, merges, tn_ref_model::orders_fixed, tn_ref_model::worlds_most, tn_ref_model::orders_loosened));
    check(tn_ref_model::orders_fixed != 0, "no load settled an open pair");
    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d of %0d checks, first at %s", failures, checks, first_failure);
    $finish;
  end

endmodule
