package tn_tb_pkg;
  import tn_pkg::*;

  typedef logic [LineBits-1:0] line_data_t;

  // RSP code 3 was reserved before the read-set extension named it
  localparam rsp_op_e RSP_RESERVED = RSP_CLEAR_ACK;

  // AGENTS SEEN BY THE L2
  localparam int unsigned NumPeers = 3;
  localparam int unsigned AgentDut = 0;

  // Uncached accesses use their own window, so they never alias a cached line.
  localparam logic [PaW-1:0] UncachedBase = 48'h8000_0000_0000;

  // L2 OPERATIONS
  typedef enum int unsigned {
    OP_READ_SHARED,
    OP_READ_UNIQUE,
    OP_UPGRADE,
    OP_READ_UNC,
    OP_WRITE_UNC,
    OP_WRITE_BACK,
    OP_WRITE_CLEAN,
    OP_PEER_READ,
    OP_PEER_WRITE,
    OP_EVICT
  } l2_op_e;

  typedef enum int unsigned {
    ST_WAIT,
    ST_SNOOP,
    ST_FILL_ACK,
    ST_DONE
  } op_state_e;

  // RUN STATE
  longint unsigned cycle;
  int unsigned     failures;
  int unsigned     checks;
  string           first_failure = "";

  // SEEDED GENERATOR
  // xorshift64, so that a seed gives the same stimulus in every simulator
  logic [63:0] rng_state = 64'h9e37_79b9_7f4a_7c15;

  function automatic void seed_rng(int unsigned seed);
    rng_state = 64'h9e37_79b9_7f4a_7c15 ^ {32'h0, seed} ^ ({32'h0, seed} << 29);
    if (rng_state == 0) rng_state = 64'h1;
    repeat (8) void'(rand64());
  endfunction

  function automatic logic [63:0] rand64();
    logic [63:0] x;
    x = rng_state;
    x ^= x << 13;
    x ^= x >> 7;
    x ^= x << 17;
    rng_state = x;
    return x;
  endfunction

  // A value in [0, n)
  function automatic int unsigned rnd(int unsigned n);
    logic [63:0] r;
    if (n <= 1) return 0;
    r = rand64();
    return int'(r[62:31] % n);
  endfunction

  function automatic int unsigned rnd_range(int unsigned low, int unsigned high);
    return low + rnd(high - low + 1);
  endfunction

  function automatic bit chance(int unsigned percent);
    return rnd(100) < percent;
  endfunction

  function automatic line_data_t rand_line();
    line_data_t d;
    for (int i = 0; i < 8; i++) d[i*64+:64] = rand64();
    return d;
  endfunction

  // CHECKS
  function automatic void fail(string reason);
    failures++;
    if (first_failure == "") first_failure = $sformatf("cycle %0d: %s", cycle, reason);
    $error("[%0d] %s", cycle, reason);
  endfunction

  function automatic void check(bit ok, string reason);
    checks++;
    if (!ok) fail(reason);
  endfunction

  function automatic void note(string text);
    $display("[%0d] %s", cycle, text);
  endfunction

  // ADDRESS HELPERS
  function automatic line_addr_t line_of(logic [PaW-1:0] addr);
    return addr[PaW-1:OffW];
  endfunction

  function automatic logic [PaW-1:0] addr_of(line_addr_t line);
    return {line, {OffW{1'b0}}};
  endfunction

  function automatic line_addr_t make_line(int unsigned tag, int unsigned set);
    line_addr_t line;
    line = '0;
    line[SetW-1:0] = set[SetW-1:0];
    line[LineW-1:SetW] = TagW'(tag);
    return line;
  endfunction

  function automatic string mesi_name(mesi_e state);
    return state.name();
  endfunction

  function automatic int unsigned size_bytes(size_e size);
    return 1 << int'(size);
  endfunction

  function automatic logic [63:0] size_mask(size_e size);
    case (size)
      SIZE_1:  return 64'hff;
      SIZE_2:  return 64'hffff;
      SIZE_4:  return 64'hffff_ffff;
      default: return '1;
    endcase
  endfunction

  // Bytes [offset +: size] of a line, right-aligned and zero-extended
  function automatic logic [63:0] line_bytes(line_data_t data, int unsigned offset, size_e size);
    logic [63:0] value;
    value = '0;
    for (int i = 0; i < size_bytes(size); i++) value[i*8+:8] = data[(offset+i)*8+:8];
    return value;
  endfunction

  // SIGNATURE HASH
  function automatic logic [SigIdxW-1:0] sig_index(int unsigned bank, line_addr_t line);
    logic [SigIdxW-1:0] index;
    for (int j = 0; j < SigIdxW; j++) index[j] = ^(line & tn_sig_pkg::SigH3[bank][j]);
    return index;
  endfunction

  // Analytical false-positive rate for n inserted lines
  function automatic real bloom_rate(int unsigned n);
    real miss;
    miss = 1.0;
    for (int i = 0; i < n; i++) miss = miss * (1.0 - 1.0 / 512.0);
    return (1.0 - miss) ** 4;
  endfunction

endpackage
