// Unit testbench of the data banks against a bank model that keeps its own SECDED codewords.
module tn_data_tb;
  import tn_pkg::*;

  // Records, indices and some outputs are read only in part
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int unsigned RefCodeW = 72;
  localparam int unsigned RefCheckW = 7;  // Hamming check bits, plus one overall parity bit
  localparam int unsigned MaxReports = 20;
  localparam int unsigned RandomCycles = 20000;
  localparam int unsigned WatchdogCycles = 60000;
  localparam int unsigned HotBanks = 4;
  localparam int unsigned HotRows = 8;

  typedef logic [RefCodeW-1:0] ref_code_t;
  typedef logic [BankW-1:0] bank_t;
  typedef logic [RowAddrW-1:0] row_t;

  typedef struct {
    bit               valid;
    bit               ce;
    bit               ue;
    logic [WordW-1:0] raw;
    logic [WordW-1:0] corrected;
    bank_t            bank;
    row_t             row;
    int unsigned      word;
  } word_exp_t;

  typedef struct {
    bit                  valid;
    bank_t               bank;
    row_t                row;
    logic [RowWords-1:0] ce;
    logic [RowWords-1:0] ue;
    logic [BeatW-1:0]    corrected;
  } row_exp_t;

  logic                                   clk;
  logic                                   rst_n;
  lp_rd_req_t [NumLdPorts-1:0]            lp_rd_req;
  logic       [NumLdPorts-1:0]            lp_bank_busy;
  lp_rd_rsp_t [NumLdPorts-1:0]            lp_rd_rsp;
  logic       [NumLdPorts-1:0][WordW-1:0] lp_cor_data;
  prd_req_t   [1:0]                       prd_req;
  prd_rsp_t   [1:0]                       prd_rsp;
  dwr_req_t   [1:0]                       dwr_req;
  cfg_t                                   cfg;
  ev_vec_t                                ev;

  tn_data u_data (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .lp_rd_req_i   (lp_rd_req),
    .lp_bank_busy_o(lp_bank_busy),
    .lp_rd_rsp_o   (lp_rd_rsp),
    .lp_cor_data_o (lp_cor_data),
    .prd_req_i     (prd_req),
    .prd_rsp_o     (prd_rsp),
    .dwr_req_i     (dwr_req),
    .cfg_i         (cfg),
    .ev_o          (ev)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // REFERENCE SECDED
  // ===========================================================================
  // Extended Hamming code: bit 0 is the overall parity, check bits sit at the
  // power-of-two positions 1 to 64 and data bits fill the other positions in order.
  int unsigned data_pos[WordW];

  function automatic bit is_power_of_two(int unsigned value);
    return value != 0 && (value & (value - 1)) == 0;
  endfunction

  function automatic void ref_map_init();
    int unsigned next = 0;
    for (int unsigned pos = 1; pos < RefCodeW; pos++) begin
      if (!is_power_of_two(pos)) begin
        data_pos[next] = pos;
        next++;
      end
    end
  endfunction

  function automatic ref_code_t ref_encode(logic [WordW-1:0] data);
    ref_code_t code = '0;
    for (int unsigned bit_index = 0; bit_index < WordW; bit_index++) begin
      code[data_pos[bit_index]] = data[bit_index];
    end
    for (int unsigned check = 0; check < RefCheckW; check++) begin
      logic parity = 1'b0;
      for (int unsigned pos = 1; pos < RefCodeW; pos++) begin
        if (!is_power_of_two(pos) && ((pos >> check) & 1) == 1) begin
          parity ^= code[pos];
        end
      end
      code[1 << check] = parity;
    end
    code[0] = ^code[RefCodeW-1:1];
    return code;
  endfunction

  function automatic logic [WordW-1:0] ref_data(ref_code_t code);
    logic [WordW-1:0] data;
    for (int unsigned bit_index = 0; bit_index < WordW; bit_index++) begin
      data[bit_index] = code[data_pos[bit_index]];
    end
    return data;
  endfunction

  // Returns the corrected data; ce for one flipped bit, ue for two
  function automatic logic [WordW-1:0] ref_decode(ref_code_t code, output bit ce, output bit ue);
    int unsigned syndrome = 0;
    logic        overall;
    for (int unsigned pos = 1; pos < RefCodeW; pos++) begin
      if (code[pos]) begin
        syndrome ^= pos;
      end
    end
    overall = ^code;
    ce = 1'b0;
    ue = 1'b0;
    if (overall) begin
      if (syndrome >= RefCodeW) begin
        ue = 1'b1;
      end else begin
        ce = 1'b1;
        code[syndrome] = ~code[syndrome];
      end
    end else if (syndrome != 0) begin
      ue = 1'b1;
    end
    return ref_data(code);
  endfunction

  // Every single flip corrects and a sample of double flips is detected
  function automatic int unsigned ref_self_check();
    int unsigned failures = 0;
    for (int unsigned trial = 0; trial < 8; trial++) begin
      logic [WordW-1:0] data = {$urandom(), $urandom()};
      ref_code_t        code = ref_encode(data);
      bit               ce;
      bit               ue;
      if (ref_decode(code, ce, ue) !== data || ce || ue) failures++;
      for (int unsigned first = 0; first < RefCodeW; first++) begin
        ref_code_t once = code;
        once[first] = ~once[first];
        if (ref_decode(once, ce, ue) !== data || !ce || ue) failures++;
        for (int unsigned second = first + 1; second < RefCodeW; second += 7) begin
          ref_code_t twice = once;
          twice[second] = ~twice[second];
          void'(ref_decode(twice, ce, ue));
          if (ce || !ue) failures++;
        end
      end
    end
    return failures;
  endfunction

  // ===========================================================================
  // BANK MODEL AND CHECKS
  // ===========================================================================
  ref_code_t   bank_model[NumBanks][BankRows][RowWords];
  int unsigned last_write[NumBanks][BankRows];  // cycle of the last write, plus one

  int unsigned cycle;
  int unsigned errors;
  int unsigned checks;
  string       first_error;

  // Plan of the next cycle, filled by the stimulus and applied by step()
  lp_rd_req_t  [NumLdPorts-1:0] plan_lp;
  prd_req_t    [1:0]            plan_prd;
  dwr_req_t    [1:0]            plan_dwr;
  logic        [1:0]            plan_inj;

  // Reads of the previous cycles and their expected results
  prd_req_t    [1:0]            prd_prev;
  word_exp_t                    lp_c2[NumLdPorts];
  word_exp_t                    lp_c3[NumLdPorts];
  row_exp_t                     prd_t2[2];

  // Injection state
  logic        [1:0]            inj_prev;
  bit                           inj_armed;
  logic        [1:0]            inj_value;
  int unsigned                  inj_quiet;  // cycles in which an M write of word 0 is held off
  int unsigned                  inj_spent;

  // Event counts
  int unsigned                  ev_corr_seen;
  int unsigned                  ev_uncorr_seen;
  int unsigned                  ev_corr_exp;
  int unsigned                  ev_uncorr_exp;
  int unsigned                  found_max;  // most error reads found in one cycle
  int unsigned                  ev_corr_found;  // found in this cycle
  int unsigned                  ev_uncorr_found;

  // Coverage tallies
  int unsigned                  cov_busy_pipe;
  int unsigned                  cov_busy_port;
  int unsigned                  cov_shared_row;
  int unsigned                  cov_ce_load;
  int unsigned                  cov_ue_load;
  int unsigned                  cov_ce_row;
  int unsigned                  cov_ue_row;
  int unsigned                  cov_read_after_write;

  function automatic void fail(string text);
    string line;
    line = $sformatf("cycle %0d: %s", cycle, text);
    if (errors == 0) first_error = line;
    if (errors < MaxReports) $display("mismatch: %s", line);
    errors++;
  endfunction

  function automatic void expect_eq(string what, logic [WordW-1:0] seen, logic [WordW-1:0] want);
    checks++;
    if (seen !== want) fail($sformatf("%s: seen %h, expected %h", what, seen, want));
  endfunction

  function automatic void expect_bit(string what, logic seen, logic want);
    checks++;
    if (seen !== want) fail($sformatf("%s: seen %b, expected %b", what, seen, want));
  endfunction

  function automatic word_exp_t model_word(bank_t bank, row_t row, int unsigned word);
    word_exp_t result;
    ref_code_t code = bank_model[bank][row][word];
    result.valid     = 1'b1;
    result.bank      = bank;
    result.row       = row;
    result.word      = word;
    result.raw       = ref_data(code);
    result.corrected = ref_decode(code, result.ce, result.ue);
    return result;
  endfunction

  function automatic row_exp_t model_row(bank_t bank, row_t row);
    row_exp_t result;
    result.valid = 1'b1;
    result.bank  = bank;
    result.row   = row;
    for (int unsigned word = 0; word < RowWords; word++) begin
      word_exp_t one = model_word(bank, row, word);
      result.ce[word] = one.ce;
      result.ue[word] = one.ue;
      result.corrected[word*WordW+:WordW] = one.corrected;
    end
    return result;
  endfunction

  function automatic bit pipe_reads_bank(bank_t bank);
    for (int unsigned pipe = 0; pipe < 2; pipe++) begin
      if (prd_prev[pipe].valid && prd_prev[pipe].bank == bank) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit expected_busy(int unsigned port);
    if (!lp_rd_req[port].valid) return 1'b0;
    if (pipe_reads_bank(lp_rd_req[port].bank)) return 1'b1;
    return port == 1 && lp_rd_req[0].valid && lp_rd_req[0].bank == lp_rd_req[1].bank
        && lp_rd_req[0].row != lp_rd_req[1].row;
  endfunction

  // Outputs of this cycle: busy now, load data of the last two cycles, pipe rows announced at t - 2
  task automatic check_outputs();
    for (int unsigned port = 0; port < NumLdPorts; port++) begin
      if (lp_rd_req[port].valid) begin
        expect_bit($sformatf("lp_bank_busy_o[%0d] (bank %0d row %0d)", port,
                             lp_rd_req[port].bank, lp_rd_req[port].row),
                   lp_bank_busy[port], expected_busy(port));
      end

      if (lp_c2[port].valid) begin
        expect_eq($sformatf("lp_rd_rsp_o[%0d].data (bank %0d row %0d word %0d)", port,
                            lp_c2[port].bank, lp_c2[port].row, lp_c2[port].word),
                  lp_rd_rsp[port].data, lp_c2[port].raw);
        expect_bit($sformatf("lp_rd_rsp_o[%0d].ce (bank %0d row %0d word %0d)", port,
                             lp_c2[port].bank, lp_c2[port].row, lp_c2[port].word),
                   lp_rd_rsp[port].ce, lp_c2[port].ce);
        expect_bit($sformatf("lp_rd_rsp_o[%0d].ue (bank %0d row %0d word %0d)", port,
                             lp_c2[port].bank, lp_c2[port].row, lp_c2[port].word),
                   lp_rd_rsp[port].ue, lp_c2[port].ue);
      end

      if (lp_c3[port].valid && !lp_c3[port].ue) begin
        expect_eq($sformatf("lp_cor_data_o[%0d] (bank %0d row %0d word %0d)", port,
                            lp_c3[port].bank, lp_c3[port].row, lp_c3[port].word),
                  lp_cor_data[port], lp_c3[port].corrected);
      end
    end

    for (int unsigned pipe = 0; pipe < 2; pipe++) begin
      if (prd_t2[pipe].valid) begin
        for (int unsigned word = 0; word < RowWords; word++) begin
          string where;
          where = $sformatf("prd_rsp_o[%0d] word %0d (bank %0d row %0d)", pipe, word,
                            prd_t2[pipe].bank, prd_t2[pipe].row);
          expect_bit({where, " ce"}, prd_rsp[pipe].ce[word], prd_t2[pipe].ce[word]);
          expect_bit({where, " ue"}, prd_rsp[pipe].ue[word], prd_t2[pipe].ue[word]);
          if (!prd_t2[pipe].ue[word]) begin
            expect_eq({where, " data"}, prd_rsp[pipe].data[word*WordW+:WordW],
                      prd_t2[pipe].corrected[word*WordW+:WordW]);
          end
        end
      end
    end

    if (!$isunknown(ev[EV_ECC_CORR])) ev_corr_seen += 32'(ev[EV_ECC_CORR]);
    if (!$isunknown(ev[EV_ECC_UNCORR])) ev_uncorr_seen += 32'(ev[EV_ECC_UNCORR]);
    for (int unsigned index = 0; index < EV_COUNT; index++) begin
      if (index != EV_ECC_CORR && index != EV_ECC_UNCORR && ev[index] !== '0) begin
        fail($sformatf("ev_o[%0d] is %0d; only the ECC events come from the data array", index,
                       ev[index]));
      end
    end
  endtask

  // Every error read found is counted, however many meet in one cycle
  function automatic void count_found();
    ev_corr_exp += ev_corr_found;
    ev_uncorr_exp += ev_uncorr_found;
    if (ev_corr_found + ev_uncorr_found > found_max) found_max = ev_corr_found + ev_uncorr_found;
    ev_corr_found   = 0;
    ev_uncorr_found = 0;
  endfunction

  // Reads of this cycle take the model before its writes; then the writes land
  task automatic update_model();
    row_exp_t row_now[2];

    for (int unsigned port = 0; port < NumLdPorts; port++) begin
      lp_c3[port] = lp_c2[port];
      lp_c2[port].valid = 1'b0;
      if (lp_rd_req[port].valid && !expected_busy(port)) begin
        lp_c2[port] = model_word(lp_rd_req[port].bank, lp_rd_req[port].row,
                                 int'(lp_rd_req[port].word));
        if (last_write[lp_rd_req[port].bank][lp_rd_req[port].row] == cycle) cov_read_after_write++;
        if (lp_c2[port].ce) begin
          cov_ce_load++;
          ev_corr_found++;
        end
        if (lp_c2[port].ue) begin
          cov_ue_load++;
          ev_uncorr_found++;
        end
      end
    end
    if (lp_rd_req[0].valid && lp_rd_req[1].valid && lp_rd_req[0].bank == lp_rd_req[1].bank
        && lp_rd_req[0].row == lp_rd_req[1].row && !pipe_reads_bank(lp_rd_req[0].bank)) begin
      cov_shared_row++;
    end
    for (int unsigned port = 0; port < NumLdPorts; port++) begin
      if (lp_rd_req[port].valid && pipe_reads_bank(lp_rd_req[port].bank)) cov_busy_pipe++;
    end
    if (expected_busy(1) && !pipe_reads_bank(lp_rd_req[1].bank)) cov_busy_port++;

    for (int unsigned pipe = 0; pipe < 2; pipe++) begin
      row_now[pipe].valid = 1'b0;
      if (prd_prev[pipe].valid) begin
        row_now[pipe] = model_row(prd_prev[pipe].bank, prd_prev[pipe].row);
        if (|row_now[pipe].ce) begin
          cov_ce_row++;
          ev_corr_found++;
        end
        if (|row_now[pipe].ue) begin
          cov_ue_row++;
          ev_uncorr_found++;
        end
      end
      prd_t2[pipe] = row_now[pipe];
    end

    count_found();

    for (int unsigned pipe = 0; pipe < 2; pipe++) begin
      if (dwr_req[pipe].valid) begin
        for (int unsigned word = 0; word < RowWords; word++) begin
          if (dwr_req[pipe].words[word]) begin
            ref_code_t code = ref_encode(dwr_req[pipe].data[word*WordW+:WordW]);
            if (pipe == 1 && word == 0 && inj_armed) begin
              code[data_pos[0]] = ~code[data_pos[0]];
              if (inj_value >= 2) code[data_pos[1]] = ~code[data_pos[1]];
              inj_armed = 1'b0;
              inj_spent++;
            end
            bank_model[dwr_req[pipe].bank][dwr_req[pipe].row][word] = code;
            last_write[dwr_req[pipe].bank][dwr_req[pipe].row] = cycle + 1;
          end
        end
      end
    end

    prd_prev = prd_req;
  endtask

  // One clock: drive the plan, check the outputs, advance the model. The stimulus
  // fills the plan after this has run, so it is written once for the whole test.
  initial forever begin
    @(posedge clk);
    #1;
    cycle++;
    lp_rd_req    = plan_lp;
    prd_req      = plan_prd;
    dwr_req      = plan_dwr;
    cfg.inj_data = plan_inj;

    // The injection arms on a change to a nonzero value
    if (plan_inj != inj_prev && plan_inj != 0) begin
      if (inj_armed) fail("testbench: injection re-armed before it was spent");
      inj_armed = 1'b1;
      inj_value = plan_inj;
      inj_quiet = 2;
    end
    inj_prev = plan_inj;

    if (dwr_req[0].valid && dwr_req[1].valid && dwr_req[0].bank == dwr_req[1].bank) begin
      fail("testbench: S and M write one bank");
    end
    if (prd_req[0].valid && prd_req[1].valid && prd_req[0].bank == prd_req[1].bank) begin
      fail("testbench: S and M read one bank");
    end

    #1;
    if (rst_n) begin
      check_outputs();
      update_model();
    end
    if (inj_quiet > 0) inj_quiet--;
    plan_lp  = '0;
    plan_prd = '0;
    plan_dwr = '0;
    if (cycle > WatchdogCycles) begin
      $display("TEST FAILED: watchdog, %0d cycles", cycle);
      $finish;
    end
  end

  task automatic step();
    @(posedge clk);
    #3;
  endtask

  // ===========================================================================
  // STIMULUS HELPERS
  // ===========================================================================
  function automatic logic [BeatW-1:0] random_beat();
    logic [BeatW-1:0] beat;
    for (int unsigned index = 0; index < BeatW / 32; index++) beat[index*32+:32] = $urandom();
    return beat;
  endfunction

  function automatic bank_t random_bank();
    if ($urandom_range(1, 0) == 1) return bank_t'($urandom_range(HotBanks - 1, 0));
    return bank_t'($urandom_range(NumBanks - 1, 0));
  endfunction

  function automatic row_t random_row();
    if ($urandom_range(3, 0) != 0) return row_t'($urandom_range(HotRows - 1, 0));
    return row_t'($urandom_range(BankRows - 1, 0));
  endfunction

  // A row read in this cycle by the RAM: a load now, or a pipe read announced last cycle
  function automatic bit row_read_now(bank_t bank, row_t row);
    for (int unsigned port = 0; port < NumLdPorts; port++) begin
      if (plan_lp[port].valid && plan_lp[port].bank == bank && plan_lp[port].row == row) begin
        return 1'b1;
      end
    end
    for (int unsigned pipe = 0; pipe < 2; pipe++) begin
      if (prd_prev[pipe].valid && prd_prev[pipe].bank == bank && prd_prev[pipe].row == row) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Banks that pipe k reads in this cycle or writes in this plan
  function automatic bit pipe_uses_bank(int unsigned pipe, bank_t bank);
    if (prd_prev[pipe].valid && prd_prev[pipe].bank == bank) return 1'b1;
    if (plan_dwr[pipe].valid && plan_dwr[pipe].bank == bank) return 1'b1;
    return 1'b0;
  endfunction

  // A write of pipe k in this cycle, if a bank and row can be found that keep the rules
  function automatic void plan_write(int unsigned pipe, bit allow_word0, bank_t bank_hint,
                                     row_t row_hint, bit use_hint);
    for (int unsigned attempt = 0; attempt < 16; attempt++) begin
      bank_t bank = use_hint ? bank_hint : random_bank();
      row_t  row = use_hint ? row_hint : random_row();
      if (!pipe_uses_bank(1 - pipe, bank) && !row_read_now(bank, row)) begin
        plan_dwr[pipe].valid = 1'b1;
        plan_dwr[pipe].bank  = bank;
        plan_dwr[pipe].row   = row;
        plan_dwr[pipe].data  = random_beat();
        plan_dwr[pipe].words = ($urandom_range(1, 0) == 1) ? '1
                                                          : RowWords'($urandom_range(15, 1));
        if (!allow_word0) begin
          plan_dwr[pipe].words[0] = 1'b0;
          if (plan_dwr[pipe].words == 0) plan_dwr[pipe].words[1] = 1'b1;
        end
        return;
      end
      if (use_hint) return;
    end
  endfunction

  function automatic void plan_pipe_read(int unsigned pipe, bank_t bank, row_t row);
    if (plan_prd[1-pipe].valid && plan_prd[1-pipe].bank == bank) return;
    plan_prd[pipe].valid = 1'b1;
    plan_prd[pipe].bank  = bank;
    plan_prd[pipe].row   = row;
  endfunction

  function automatic void plan_load(int unsigned port, bank_t bank, row_t row, int unsigned word);
    plan_lp[port].valid = 1'b1;
    plan_lp[port].bank  = bank;
    plan_lp[port].row   = row;
    plan_lp[port].word  = WordSelW'(word);
  endfunction

  // Random traffic of one cycle; reads go first so that writes can avoid their rows
  function automatic void plan_random(bit allow_injection);
    bit arming = 1'b0;
    if (allow_injection && !inj_armed && $urandom_range(199, 0) == 0) begin
      plan_inj = (plan_inj == 0) ? 2'($urandom_range(3, 1)) : 2'd0;
      arming = plan_inj != 0;
    end
    for (int unsigned port = 0; port < NumLdPorts; port++) begin
      if ($urandom_range(9, 0) < 6) begin
        bank_t bank = random_bank();
        row_t  row = random_row();
        if (port == 1 && plan_lp[0].valid && $urandom_range(1, 0) == 1) begin
          bank = plan_lp[0].bank;
          if ($urandom_range(1, 0) == 1) row = plan_lp[0].row;
        end
        plan_load(port, bank, row, $urandom_range(RowWords - 1, 0));
      end
    end
    for (int unsigned pipe = 0; pipe < 2; pipe++) begin
      if ($urandom_range(9, 0) < 3) plan_pipe_read(pipe, random_bank(), random_row());
    end
    for (int unsigned pipe = 0; pipe < 2; pipe++) begin
      if ($urandom_range(9, 0) < 3) begin
        plan_write(pipe, pipe == 0 || (inj_quiet == 0 && !arming), '0, '0, 1'b0);
      end
    end
  endfunction

  // Fill every row, S and M in different banks, so that no read finds an unwritten word
  task automatic fill_banks();
    for (int unsigned row = 0; row < BankRows; row++) begin
      for (int unsigned bank = 0; bank < NumBanks / 2; bank++) begin
        plan_dwr[0] = '{valid: 1'b1, bank: bank_t'(bank), row: row_t'(row),
                        data: random_beat(), words: '1};
        plan_dwr[1] = '{valid: 1'b1, bank: bank_t'(bank + NumBanks / 2), row: row_t'(row),
                        data: random_beat(), words: '1};
        step();
      end
    end
  endtask

  task automatic idle(int unsigned cycles);
    repeat (cycles) step();
  endtask

  // ===========================================================================
  // ERROR INJECTION CASES
  // ===========================================================================
  // Sets ERR_INJ.DATA and waits out the arming
  task automatic set_injection(logic [1:0] value);
    plan_inj = value;
    step();
    idle(2);
  endtask

  // Reads one row every way: both loads of word 0, then the S and the M pipe
  task automatic read_row_all_ways(bank_t bank, row_t row);
    plan_load(0, bank, row, 0);
    plan_load(1, bank, row, 0);
    step();
    plan_load(0, bank, row, $urandom_range(RowWords - 1, 1));
    plan_load(1, bank, row, 0);
    step();
    plan_pipe_read(0, bank, row);
    step();
    plan_pipe_read(1, bank, row);
    step();
    idle(3);
  endtask

  task automatic m_write(bank_t bank, row_t row, logic [RowWords-1:0] words);
    plan_dwr[1] = '{valid: 1'b1, bank: bank, row: row, data: random_beat(), words: words};
    step();
  endtask

  task automatic s_write(bank_t bank, row_t row, logic [RowWords-1:0] words);
    plan_dwr[0] = '{valid: 1'b1, bank: bank, row: row, data: random_beat(), words: words};
    step();
  endtask

  task automatic run_injection_cases();
    int unsigned spent_before;

    // One flip: corrected with ce on every read path, then cleared by a rewrite
    set_injection(2'd1);
    m_write(4'd3, 7'd10, 4'b1110);
    s_write(4'd3, 7'd11, 4'b1111);
    if (!inj_armed) fail("testbench: injection spent by a write without word 0 or an S write");
    m_write(4'd3, 7'd12, 4'b1111);
    if (inj_armed) fail("testbench: injection not spent by the M write of word 0");
    m_write(4'd3, 7'd13, 4'b1111);
    idle(2);
    read_row_all_ways(4'd3, 7'd12);
    read_row_all_ways(4'd3, 7'd13);
    read_row_all_ways(4'd3, 7'd10);
    read_row_all_ways(4'd3, 7'd11);

    // The same value written again does not re-arm
    set_injection(2'd1);
    m_write(4'd5, 7'd20, 4'b0001);
    idle(2);
    read_row_all_ways(4'd5, 7'd20);

    // Two flips from 2, and a change from 2 to 3 arms again
    set_injection(2'd0);
    set_injection(2'd2);
    m_write(4'd6, 7'd30, 4'b0001);
    idle(2);
    read_row_all_ways(4'd6, 7'd30);
    set_injection(2'd3);
    m_write(4'd7, 7'd31, 4'b1111);
    idle(2);
    read_row_all_ways(4'd7, 7'd31);

    // A rewrite of the whole codeword clears the error
    m_write(4'd3, 7'd12, 4'b0001);
    m_write(4'd6, 7'd30, 4'b1111);
    idle(2);
    read_row_all_ways(4'd3, 7'd12);
    read_row_all_ways(4'd6, 7'd30);

    // Read in the cycle after the faulty write, on every path at once
    set_injection(2'd0);
    set_injection(2'd1);
    m_write(4'd9, 7'd40, 4'b1111);
    plan_load(0, 4'd9, 7'd40, 0);
    plan_load(1, 4'd9, 7'd40, 0);
    step();
    idle(3);
    spent_before = inj_spent;

    // Error event burst: four reads with an error in each of two cycles
    set_injection(2'd0);
    set_injection(2'd1);
    m_write(4'd10, 7'd50, 4'b1111);
    set_injection(2'd0);
    set_injection(2'd2);
    m_write(4'd11, 7'd51, 4'b1111);
    idle(2);
    for (int unsigned repeat_index = 0; repeat_index < 2; repeat_index++) begin
      plan_load(0, 4'd9, 7'd40, 0);
      plan_load(1, 4'd9, 7'd40, 0);
      plan_pipe_read(0, 4'd10, 7'd50);
      plan_pipe_read(1, 4'd11, 7'd51);
      step();
    end
    idle(12);
    if (inj_spent != spent_before + 2) fail("testbench: burst rows were not both injected");
  endtask

  // ===========================================================================
  // MAIN
  // ===========================================================================
  initial begin
    int unsigned seed;
    int unsigned self_failures;
    bit          ecc_only;
    string       mode;

    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    mode = "random";
    void'($value$plusargs("mode=%s", mode));
    ecc_only = mode == "ecc";

    ref_map_init();
    cycle = 0;
    errors = 0;
    checks = 0;
    lp_rd_req = '0;
    prd_req = '0;
    dwr_req = '0;
    cfg = '0;
    plan_lp = '0;
    plan_prd = '0;
    plan_dwr = '0;
    plan_inj = '0;
    prd_prev = '0;
    inj_prev = '0;
    inj_armed = 1'b0;
    inj_quiet = 0;
    for (int unsigned index = 0; index < NumLdPorts; index++) begin
      lp_c2[index].valid = 1'b0;
      lp_c3[index].valid = 1'b0;
    end
    for (int unsigned index = 0; index < 2; index++) begin
      prd_t2[index].valid = 1'b0;
    end

    self_failures = ref_self_check();
    if (self_failures != 0) fail($sformatf("reference SECDED self-check: %0d failures", self_failures));

    rst_n = 1'b0;
    repeat (4) step();
    rst_n = 1'b1;
    idle(4);

    fill_banks();
    idle(3);

    if (ecc_only) begin
      run_injection_cases();
    end else begin
      for (int unsigned index = 0; index < RandomCycles; index++) begin
        plan_random(1'b1);
        step();
      end
    end
    idle(16);

    // Events: exact
    if (ev_corr_seen != ev_corr_exp) begin
      fail($sformatf("EV_ECC_CORR counts %0d, expected %0d", ev_corr_seen, ev_corr_exp));
    end
    if (ev_uncorr_seen != ev_uncorr_exp) begin
      fail($sformatf("EV_ECC_UNCORR counts %0d, expected %0d", ev_uncorr_seen, ev_uncorr_exp));
    end

    $display("checks %0d, cycles %0d, error reads in one cycle up to %0d", checks, cycle, found_max);
    $display("cover: busy by pipe %0d, busy by port 0 %0d, shared rows %0d, after write %0d",
             cov_busy_pipe, cov_busy_port, cov_shared_row, cov_read_after_write);
    $display("cover: load ce %0d ue %0d, row ce %0d ue %0d, injections %0d", cov_ce_load,
             cov_ue_load, cov_ce_row, cov_ue_row, inj_spent);
    if (cov_ce_load == 0 || cov_ue_load == 0 || cov_ce_row == 0 || cov_ue_row == 0
        || cov_shared_row == 0 || (!ecc_only && (cov_busy_pipe == 0 || cov_busy_port == 0))) begin
      fail("coverage: a read case was never reached");
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d mismatches in %0d checks, first at %s", errors, checks,
               first_error);
    end
    $finish;
  end

endmodule
