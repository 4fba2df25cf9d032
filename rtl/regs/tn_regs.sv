// APB registers, event counters, error log and interrupt.
module tn_regs
  import tn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // APB
    input  logic                psel_i,
    input  logic                penable_i,
    input  logic                pwrite_i,
    input  logic [ApbAddrW-1:0] paddr_i,
    input  logic [ApbDataW-1:0] pwdata_i,
    output logic [ApbDataW-1:0] prdata_o,
    output logic                pready_o,
    output logic                pslverr_o,
    output logic                irq_o,

    // BLOCK
    output cfg_t                          cfg_o,
    input  ev_vec_t                       ev_i,
    input  sev_vec_t                      sev_i,
    input  err_bundle_t  [ NumErrSrc-1:0] err_i,
    input  txn_state_t   [NumThreads-1:0] txn_i,
    input  cause_e       [NumThreads-1:0] last_cause_i,
    input  thread_mask_t                  st_idle_i,
    input  rs_state_e    [NumThreads-1:0] rs_state_i
);

  `include "tn_assert.svh"

  // REGISTER MAP
  typedef logic [ApbAddrW-1:0] addr_t;
  typedef logic [ApbDataW-1:0] data_t;

  localparam addr_t AddrCtrl = 12'h000;
  localparam addr_t AddrPfCtrl = 12'h004;
  localparam addr_t AddrErrInj = 12'h008;
  localparam addr_t AddrTxnStatus = 12'h010;
  localparam addr_t AddrStStatus = 12'h014;
  localparam addr_t AddrErrLog = 12'h020;
  localparam addr_t AddrErrAddrLo = 12'h024;
  localparam addr_t AddrErrAddrHi = 12'h028;
  localparam addr_t AddrErrCount = 12'h02c;
  localparam addr_t AddrIrqEnable = 12'h030;
  localparam addr_t AddrIrqStatus = 12'h034;
  localparam addr_t AddrTxnStatus1 = 12'h040;
  localparam addr_t AddrCntBase = 12'h100;
  localparam addr_t AddrSevBase = 12'h300;

  // Counter windows 0x100 to 0x1fc and 0x300 to 0x3fc. Thread 1's status and counters are
  // placed outside the released map, whose unmapped offsets must keep answering pslverr.
  // One bank holds both windows, with the two-thread counters after EV_COUNT.
  localparam int unsigned CntIdxW = 6;
  localparam int unsigned NumCnt = EV_COUNT + SEV_COUNT;
  localparam int unsigned CntSelW = $clog2(EV_COUNT + (1 << CntIdxW));
  localparam int unsigned SrcW = $clog2(NumErrSrc);
  localparam int unsigned ErrCountW = 32;
  localparam int unsigned ErrSumW = $clog2(NumErrSrc * ((1 << ErrNumW) - 1) + 1);
  localparam int unsigned IrqErr = 0;
  localparam int unsigned IrqCntWrap = 1;
  localparam int unsigned NumIrq = 2;

  // Control fields and their reset values
  localparam logic [2:0] DegreeMin = 3'd1;
  localparam logic [2:0] DegreeMax = 3'd4;

  localparam cfg_t CfgReset = '{
      pf_nextline: 1'b1,
      pf_stride: 1'b1,
      pf_degree: 3'd4,
      pf_distance: PfDistW'(8),
      pf_thr_low: HistW'(4),
      pf_thr_high: HistW'(8),
      scrub_en: 1'b1,
      inj_data: 2'd0,
      inj_tag: 1'b0,
      rs_ext: 1'b0
  };

  logic unused_inputs;

  assign unused_inputs = ^{pwdata_i[31:29], pwdata_i[23:21], pwdata_i[15:13], pwdata_i[7],
                           pwdata_i[3:2]};

  // APB PHASES
  // Read data and the address check are taken in the setup phase, so the access phase drives
  // both from flops with no wait state. They are taken again while an access waits for the
  // end of reset.
  logic  sample;
  logic  access;
  logic  write;
  logic  ready_q;
  data_t rdata_q;
  logic  addr_err_q;
  data_t rdata;
  logic  addr_err;

  assign access = psel_i && penable_i && ready_q;
  assign sample = psel_i && !access;
  assign write  = access && pwrite_i && !addr_err_q;

  // WRITE DECODE
  logic               cnt_window;
  logic               sev_window;
  logic [CntIdxW-1:0] cnt_index;
  logic               cnt_mapped;
  logic [CntSelW-1:0] cnt_sel;  // bank entry of the addressed counter
  logic               wr_ctrl;
  logic               wr_pf_ctrl;
  logic               wr_err_inj;
  logic               wr_err_log;
  logic               wr_irq_enable;
  logic               wr_irq_status;
  logic [ NumCnt-1:0] wr_cnt;

  assign cnt_window = (paddr_i[ApbAddrW-1:CntIdxW+2] == AddrCntBase[ApbAddrW-1:CntIdxW+2]);
  assign sev_window = (paddr_i[ApbAddrW-1:CntIdxW+2] == AddrSevBase[ApbAddrW-1:CntIdxW+2]);
  assign cnt_index = paddr_i[CntIdxW+1:2];

  assign wr_ctrl = write && paddr_i == AddrCtrl;
  assign wr_pf_ctrl = write && paddr_i == AddrPfCtrl;
  assign wr_err_inj = write && paddr_i == AddrErrInj;
  assign wr_err_log = write && paddr_i == AddrErrLog;
  assign wr_irq_enable = write && paddr_i == AddrIrqEnable;
  assign wr_irq_status = write && paddr_i == AddrIrqStatus;

  // An unmapped offset of the first window would otherwise select a two-thread counter
  assign cnt_mapped = (cnt_window && 32'(cnt_index) < EV_COUNT)
                      || (sev_window && 32'(cnt_index) < SEV_COUNT);
  assign cnt_sel = CntSelW'(cnt_index) + (sev_window ? CntSelW'(EV_COUNT) : '0);

  for (genvar index = 0; index < NumCnt; index++) begin : gen_wr_cnt
    assign wr_cnt[index] = write && cnt_mapped && cnt_sel == CntSelW'(index);
  end

  // CONFIGURATION
  cfg_t       cfg_q;
  logic [2:0] degree_wr;

  always_comb begin
    degree_wr = pwdata_i[6:4];
    if (degree_wr < DegreeMin) begin
      degree_wr = DegreeMin;
    end else if (degree_wr > DegreeMax) begin
      degree_wr = DegreeMax;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= CfgReset;
    end else begin
      if (wr_ctrl) begin
        cfg_q.scrub_en <= pwdata_i[0];
        cfg_q.rs_ext   <= pwdata_i[1];
      end
      if (wr_pf_ctrl) begin
        cfg_q.pf_nextline <= pwdata_i[0];
        cfg_q.pf_stride   <= pwdata_i[1];
        cfg_q.pf_degree   <= degree_wr;
        cfg_q.pf_thr_low  <= pwdata_i[8+:HistW];
        cfg_q.pf_thr_high <= pwdata_i[16+:HistW];
        cfg_q.pf_distance <= (pwdata_i[24+:PfDistW] == '0) ? PfDistW'(1) : pwdata_i[24+:PfDistW];
      end
      if (wr_err_inj) begin
        cfg_q.inj_data <= pwdata_i[1:0];
        cfg_q.inj_tag  <= pwdata_i[4];
      end
    end
  end

  assign cfg_o = cfg_q;

  // ERROR LOG
  logic                              err_any;
  logic    [               SrcW-1:0] err_first;
  err_e                              err_first_cause;
  logic    [                PaW-1:0] err_first_addr;
  thread_t                           err_first_thread;
  logic    [            ErrSumW-1:0] err_num;  // reports counted in this cycle
  logic                              log_clear;
  logic                              log_valid_q;
  err_e                              log_cause_q;
  logic    [               SrcW-1:0] log_src_q;
  logic    [                PaW-1:0] log_addr_q;
  thread_t                           log_thread_q;
  logic    [          ErrCountW-1:0] log_count_q;
  logic    [            ErrCountW:0] log_count_sum;

  always_comb begin
    err_any          = 1'b0;
    err_first        = '0;
    err_first_cause  = ERR_NONE;
    err_first_addr   = '0;
    err_first_thread = '0;
    err_num          = '0;
    for (int src = NumErrSrc - 1; src >= 0; src--) begin
      if (err_i[src].rep.valid) begin
        err_any          = 1'b1;
        err_first        = SrcW'(src);
        err_first_cause  = err_i[src].rep.cause;
        err_first_addr   = err_i[src].rep.addr;
        err_first_thread = err_i[src].rep.thread;
      end
    end
    for (int src = 0; src < NumErrSrc; src++) begin
      err_num = err_num + ErrSumW'(err_i[src].num);
    end
  end

  assign log_clear     = wr_err_log && pwdata_i[0];
  assign log_count_sum = {1'b0, log_count_q} + (ErrCountW + 1)'(err_num);

  // A clear and new reports in one cycle leave the new reports logged, so none is lost.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_valid_q <= 1'b0;
      log_cause_q <= ERR_NONE;
      log_src_q <= '0;
      log_addr_q <= '0;
      log_thread_q <= '0;
      log_count_q <= '0;
    end else begin
      if (err_any && (log_clear || !log_valid_q)) begin
        log_valid_q <= 1'b1;
        log_cause_q <= err_first_cause;
        log_src_q <= err_first;
        log_addr_q <= err_first_addr;
        log_thread_q <= err_first_thread;
      end else if (log_clear) begin
        log_valid_q <= 1'b0;
        log_cause_q <= ERR_NONE;
        log_src_q <= '0;
        log_addr_q <= '0;
        log_thread_q <= '0;
      end

      if (log_clear) begin
        log_count_q <= ErrCountW'(err_num);
      end else if (log_count_sum[ErrCountW]) begin
        log_count_q <= '1;
      end else begin
        log_count_q <= log_count_sum[ErrCountW-1:0];
      end
    end
  end

  // EVENT COUNTERS
  // Events are registered once here, because they arrive as a sum over every unit.
  ev_cnt_t [NumCnt-1:0]           ev_q;  // event_e, then smt_event_e
  logic    [NumCnt-1:0][CntW-1:0] cnt_q;
  logic    [NumCnt-1:0][  CntW:0] cnt_sum;
  logic    [NumCnt-1:0]           cnt_wrap;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ev_q <= '0;
    end else begin
      ev_q <= {sev_i, ev_i};
    end
  end

  for (genvar index = 0; index < NumCnt; index++) begin : gen_cnt
    assign cnt_sum[index]  = {1'b0, cnt_q[index]} + (CntW + 1)'(ev_q[index]);
    assign cnt_wrap[index] = cnt_sum[index][CntW] && !wr_cnt[index];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cnt_q[index] <= '0;
      end else if (wr_cnt[index]) begin
        cnt_q[index] <= CntW'(ev_q[index]);
      end else if (ev_q[index] != '0) begin
        cnt_q[index] <= cnt_sum[index][CntW-1:0];
      end
    end
  end

  // INTERRUPT
  logic [NumIrq-1:0] irq_enable_q;
  logic [NumIrq-1:0] irq_status_q;
  logic [NumIrq-1:0] irq_set;
  logic [NumIrq-1:0] irq_clear;

  assign irq_set[IrqErr]     = (err_num != '0);
  assign irq_set[IrqCntWrap] = |cnt_wrap;
  assign irq_clear           = wr_irq_status ? pwdata_i[NumIrq-1:0] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_enable_q <= '0;
      irq_status_q <= '0;
    end else begin
      if (wr_irq_enable) begin
        irq_enable_q <= pwdata_i[NumIrq-1:0];
      end
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
    end
  end

  assign irq_o = |(irq_status_q & irq_enable_q);

  // READ MUX
  // The pulses and the epoch are not shown
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic data_t txn_status(txn_state_t txn, cause_e last_cause, rs_state_e rs_state);
    data_t status;
    status             = '0;
    status[DepthW-1:0] = txn.depth;
    status[8]          = txn.active;
    status[9]          = txn.aborting;
    status[10]         = txn.suspended;
    status[13:12]      = rs_state;
    status[16+:CauseW] = last_cause;
    return status;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    rdata    = '0;
    addr_err = 1'b0;
    if (paddr_i[1:0] != 2'b00) begin
      addr_err = 1'b1;
    end else if (cnt_window || sev_window) begin
      if (cnt_mapped) begin
        for (int index = 0; index < NumCnt; index++) begin
          if (cnt_sel == CntSelW'(index)) begin
            rdata = cnt_q[index];
          end
        end
      end else begin
        addr_err = 1'b1;
      end
    end else begin
      unique case (paddr_i)
        AddrCtrl: begin
          rdata[0] = cfg_q.scrub_en;
          rdata[1] = cfg_q.rs_ext;
        end
        AddrPfCtrl: begin
          rdata[0]           = cfg_q.pf_nextline;
          rdata[1]           = cfg_q.pf_stride;
          rdata[6:4]         = cfg_q.pf_degree;
          rdata[8+:HistW]    = cfg_q.pf_thr_low;
          rdata[16+:HistW]   = cfg_q.pf_thr_high;
          rdata[24+:PfDistW] = cfg_q.pf_distance;
        end
        AddrErrInj: begin
          rdata[1:0] = cfg_q.inj_data;
          rdata[4]   = cfg_q.inj_tag;
        end
        AddrTxnStatus: begin
          rdata = txn_status(txn_i[0], last_cause_i[0], rs_state_i[0]);
        end
        AddrTxnStatus1: begin
          rdata = txn_status(txn_i[1], last_cause_i[1], rs_state_i[1]);
        end
        AddrStStatus: begin
          rdata[0] = &st_idle_i;
        end
        AddrErrLog: begin
          rdata[0]               = log_valid_q;
          rdata[8+:$bits(err_e)] = log_cause_q;
          rdata[16+:SrcW]        = log_src_q;
          rdata[24+:ThreadW]     = log_thread_q;
        end
        AddrErrAddrLo: begin
          rdata = log_addr_q[ApbDataW-1:0];
        end
        AddrErrAddrHi: begin
          rdata[PaW-ApbDataW-1:0] = log_addr_q[PaW-1:ApbDataW];
        end
        AddrErrCount: begin
          rdata = log_count_q;
        end
        AddrIrqEnable: begin
          rdata[NumIrq-1:0] = irq_enable_q;
        end
        AddrIrqStatus: begin
          rdata[NumIrq-1:0] = irq_status_q;
        end
        default: begin
          addr_err = 1'b1;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q    <= 1'b0;
      rdata_q    <= '0;
      addr_err_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
      if (sample) begin
        rdata_q    <= rdata;
        addr_err_q <= addr_err;
      end
    end
  end

  assign pready_o  = ready_q;
  assign prdata_o  = (access && !pwrite_i) ? rdata_q : '0;
  assign pslverr_o = access && addr_err_q;

  // ASSERTIONS
  `TN_ASSERT_INIT(CountersFitWindow, EV_COUNT <= (1 << CntIdxW))
  `TN_ASSERT_INIT(SmtCountersFitWindow, SEV_COUNT <= (1 << CntIdxW))
  `TN_ASSERT_INIT(ErrorAddrFitsTwoWords, PaW <= 2 * ApbDataW)
  `TN_ASSERT_KNOWN(ApbSelectKnown, {psel_i, penable_i})
  `TN_ASSERT(ApbEnableNeedsSelect, penable_i |-> psel_i)
  `TN_ASSERT(ApbSetupThenAccess, psel_i && !penable_i && ready_q |=> psel_i && penable_i)
  `TN_ASSERT(ApbAddrStable, psel_i && penable_i |-> $stable(paddr_i) && $stable(pwrite_i))
  `TN_ASSERT_NEVER(ErrorOutsideAccess, pslverr_o && !(psel_i && penable_i))
  `TN_ASSERT(DegreeInRange, cfg_q.pf_degree >= DegreeMin && cfg_q.pf_degree <= DegreeMax)
  for (genvar src = 0; src < NumErrSrc; src++) begin : gen_err_assert
    `TN_ASSERT(ReportHasCause, err_i[src].rep.valid |-> err_i[src].rep.cause != ERR_NONE)
    `TN_ASSERT(ReportCounted, err_i[src].rep.valid |-> err_i[src].num != '0)
  end
  `TN_ASSERT(LoggedErrorCounted, log_valid_q |-> log_count_q != '0)
  `TN_ASSERT_INIT(CountSumFits, ErrCountW > ErrSumW)
  for (genvar index = 0; index < EV_COUNT; index++) begin : gen_ev_assert
    `TN_ASSERT(EventsWithinBound, ev_i[index] <= EvCntW'(ev_max(event_e'(index))))
  end
  for (genvar index = 0; index < SEV_COUNT; index++) begin : gen_sev_assert
    `TN_ASSERT(SmtEventsSingle, sev_i[index] <= EvCntW'(1))
  end
  `TN_COVER(ErrorsSameCycle, err_num > 1)
  `TN_COVER(CounterWraps, |cnt_wrap[EV_COUNT-1:0])
  `TN_COVER(TwoLoadHitEvents, ev_q[EV_LD0_HIT] != '0 && ev_q[EV_LD1_HIT] != '0)
  `TN_COVER(TwoReplayEvents, ev_q[EV_RPL_BANK] > 1 || ev_q[EV_RPL_MSHR_FULL] > 1)
  `TN_COVER(TwoSignatureHits, ev_q[EV_SIG_HIT] > 1)
  `TN_COVER(SeveralNotices, ev_q[EV_NOTICE] > 1)
  `TN_COVER(ClearWithNewError, log_clear && err_any)
  `TN_COVER(SmtCounterWraps, |cnt_wrap[NumCnt-1:EV_COUNT])
  `TN_COVER(ThreadOneErrorLogged, err_any && err_first_thread != '0 && !log_valid_q)

endmodule
