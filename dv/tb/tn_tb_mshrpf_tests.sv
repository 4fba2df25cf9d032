`include "tn_tb_test.svh"

module tn_tb_mshrpf_tests
  import tn_pkg::*;
  import tn_tb_pkg::*;
(
  input logic clk_i
);

`define CORE tn_tb_top.u_core
`define T tn_tb_top.u_tests

  localparam logic [ApbAddrW-1:0] RegPfCtrl = 12'h004;
  localparam logic [31:0] PfStrideBase = 32'h0008_0402;  // STRIDE, THR_LOW 4, THR_HIGH 8
  localparam int unsigned StreamLoads = 40;

  `TN_TEST("pf_stride_distance", test_stride_distance())

  // ===========================================================================
  // REQ MONITOR
  // ===========================================================================
  bit          watching;
  line_addr_t  demand_line;  // line of the load taken last
  int          stride_lines;  // signed
  int unsigned bound;  // strides
  int unsigned furthest;  // strides, in this stream
  int unsigned prefetches;
  longint unsigned req_seen_at;
  string       stream_name;

  always @(posedge clk_i) begin
    if (tn_tb_top.req_valid) req_seen_at = cycle;
    if (watching && tn_tb_top.req_valid && tn_tb_top.req.op == REQ_READ_SHARED &&
        line_of(tn_tb_top.req.addr) != demand_line) begin
      longint distance;
      longint size;
      int unsigned strides;
      distance = longint'(line_of(tn_tb_top.req.addr)) - longint'(demand_line);
      size = stride_lines;
      if (stride_lines < 0) begin
        distance = -distance;
        size = -size;
      end
      strides = (distance <= 0) ? 0 : int'((distance + size - 1) / size);
      prefetches++;
      if (strides > furthest) furthest = strides;
      check(distance > 0 && strides <= bound,
            $sformatf("%s: prefetch of line %h lies %0d lines from the last load %h, more than %0d strides ahead",
                      stream_name, line_of(tn_tb_top.req.addr), distance, demand_line, bound));
    end
  end

  // ===========================================================================
  // STRIDE DISTANCE
  // ===========================================================================
  // Each load is taken once the previous one is answered and the REQ port has been idle for
  // 24 cycles, so every prefetch REQ follows the training that proposed it and comes before
  // the next load.
  task automatic stride_stream(int unsigned degree, int unsigned distance, int stride, int unsigned run);
    line_addr_t base;
    logic [PcW-1:0] pc;
    int tag;
    base = line_addr_t'(40'h10_0000 + 1024 * run);
    if (stride < 0) base = base + 512;
    pc = PcW'(48'h50_0000 + 4 * run);
    `T.reg_write(RegPfCtrl, PfStrideBase | (32'(distance) << 24) | (32'(degree) << 4));
    stream_name = $sformatf("DEGREE %0d DISTANCE %0d stride %0d", degree, distance, stride);
    stride_lines = stride;
    bound = (distance > degree) ? distance : degree;
    furthest = 0;
    prefetches = 0;
    demand_line = base;
    watching = 1;
    for (int n = 0; n < StreamLoads; n++) begin
      line_addr_t line;
      line = line_addr_t'(longint'(base) + longint'(n) * longint'(stride));
      while (cycle - req_seen_at < 24) @(posedge clk_i);
      demand_line = line;
      tag = -1;
      while (tag < 0) begin
        tag = `CORE.load(0, addr_of(line) + 8, SIZE_8, 0, 0, 0, pc);
        if (tag < 0) @(posedge clk_i);
      end
      while (!`CORE.result_ready(tag)) @(posedge clk_i);
    end
    while (cycle - req_seen_at < 24) @(posedge clk_i);
    watching = 0;
    check(prefetches > 0, $sformatf("%s: no prefetch was sent", stream_name));
    note($sformatf("%s: %0d prefetches, the furthest %0d strides ahead, bound %0d", stream_name, prefetches,
                   furthest, bound));
    `T.wait_quiet();
  endtask

  task automatic test_stride_distance();
    int unsigned run;
    int strides[6] = '{1, 2, 3, -1, -2, -3};
    run = 0;
    for (int unsigned degree = 1; degree <= 4; degree++)
      for (int unsigned distance = 1; distance <= 8; distance++)
        foreach (strides[s]) begin
          stride_stream(degree, distance, strides[s], run);
          run++;
        end
  endtask

endmodule
