// Random reads and writes on one tn_ram_1p against a reference array.
module tn_ram_1p_check #(
  parameter  int unsigned Depth  = 128,
  parameter  int unsigned Width  = 64,
  parameter  int unsigned Cycles = 3000,
  localparam int unsigned AddrW  = $clog2(Depth)
) (
  input  logic        clk_i,
  output logic        done_o,
  output int unsigned errors_o
);

  localparam int unsigned MaxReports = 5;

  logic             en;
  logic             we;
  logic [AddrW-1:0] addr;
  logic [Width-1:0] wdata;
  logic [Width-1:0] rdata;

  tn_ram_1p #(
      .Depth(Depth),
      .Width(Width)
  ) u_dut (
    .clk_i  (clk_i),
    .en_i   (en),
    .we_i   (we),
    .addr_i (addr),
    .wdata_i(wdata),
    .rdata_o(rdata)
  );

  logic        [Width-1:0] reference    [Depth];
  logic        [Width-1:0] expected;
  logic                    expect_valid;
  int unsigned             reads;

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] word = '0;
    for (int unsigned index = 0; index < Width; index += 32) begin
      word = Width'({word, $urandom()});
    end
    return word;
  endfunction

  // The last read stays on rdata through write and idle cycles.
  task automatic check_read();
    if (expect_valid && rdata !== expected) begin
      if (errors_o < MaxReports) begin
        $error("%m: read data %h, expected %h", rdata, expected);
      end
      errors_o++;
    end
  endtask

  task automatic apply(input logic enable, input logic write);
    en = enable;
    we = write;
    if (enable && write) begin
      reference[addr] = wdata;
    end else if (enable) begin
      expected     = reference[addr];
      expect_valid = 1'b1;
      reads++;
    end
  endtask

  initial begin
    done_o       = 1'b0;
    errors_o     = 0;
    reads        = 0;
    expect_valid = 1'b0;
    en           = 1'b0;
    we           = 1'b0;
    addr         = '0;
    wdata        = '0;

    // FILL
    for (int unsigned row = 0; row < Depth; row++) begin
      @(negedge clk_i);
      addr  = AddrW'(row);
      wdata = random_word();
      apply(1'b1, 1'b1);
    end

    // RANDOM TRAFFIC
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk_i);
      check_read();
      addr  = AddrW'($urandom_range(Depth - 1, 0));
      wdata = random_word();
      apply($urandom_range(3, 0) != 0, $urandom_range(1, 0) == 1);
    end

    @(negedge clk_i);
    check_read();
    apply(1'b0, 1'b0);
    @(negedge clk_i);
    check_read();

    if (reads == 0) begin
      $error("%m: no read was checked");
      errors_o++;
    end
    done_o = 1'b1;
  end

endmodule
