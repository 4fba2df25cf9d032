// Random reads and masked writes on one tn_ram_1r1w against a reference array.
module tn_ram_1r1w_check #(
  parameter  int unsigned Depth  = 128,
  parameter  int unsigned Width  = 288,
  parameter  int unsigned Cycles = 3000,
  localparam int unsigned AddrW  = $clog2(Depth)
) (
  input  logic        clk_i,
  output logic        done_o,
  output int unsigned errors_o
);

  localparam int unsigned MaxReports = 5;

  logic             rd_en;
  logic [AddrW-1:0] rd_addr;
  logic [Width-1:0] rd_data;
  logic             wr_en;
  logic [AddrW-1:0] wr_addr;
  logic [Width-1:0] wr_data;
  logic [Width-1:0] wr_mask;

  tn_ram_1r1w #(
      .Depth(Depth),
      .Width(Width)
  ) u_dut (
    .clk_i    (clk_i),
    .rd_en_i  (rd_en),
    .rd_addr_i(rd_addr),
    .rd_data_o(rd_data),
    .wr_en_i  (wr_en),
    .wr_addr_i(wr_addr),
    .wr_data_i(wr_data),
    .wr_mask_i(wr_mask)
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

  function automatic logic [AddrW-1:0] random_addr();
    return AddrW'($urandom_range(Depth - 1, 0));
  endfunction

  // The read issued in the last cycle, or the held value, must be on rd_data now.
  task automatic check_read();
    if (expect_valid && rd_data !== expected) begin
      if (errors_o < MaxReports) begin
        $error("%m: read data %h, expected %h", rd_data, expected);
      end
      errors_o++;
    end
  endtask

  // Expectations are taken before the write, because a read of the row being written sees the old row.
  task automatic apply(input logic read, input logic write);
    rd_en = read;
    wr_en = write;
    if (read) begin
      expected     = reference[rd_addr];
      expect_valid = 1'b1;
      reads++;
    end
    if (write) begin
      reference[wr_addr] = (reference[wr_addr] & ~wr_mask) | (wr_data & wr_mask);
    end
  endtask

  initial begin
    done_o       = 1'b0;
    errors_o     = 0;
    reads        = 0;
    expect_valid = 1'b0;
    rd_en        = 1'b0;
    wr_en        = 1'b0;
    rd_addr      = '0;
    wr_addr      = '0;
    wr_data      = '0;
    wr_mask      = '0;

    // FILL
    for (int unsigned row = 0; row < Depth; row++) begin
      @(negedge clk_i);
      wr_addr = AddrW'(row);
      wr_data = random_word();
      wr_mask = '1;
      apply(1'b0, 1'b1);
    end

    // RANDOM TRAFFIC
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk_i);
      check_read();
      rd_addr = random_addr();
      wr_addr = ($urandom_range(3, 0) == 0) ? rd_addr : random_addr();
      wr_data = random_word();
      wr_mask = random_word();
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
