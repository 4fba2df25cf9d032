// Random test of the RAM wrappers over shapes that take each tiling path.
module tn_ram_tb;

  localparam int unsigned NumChecks = 11;
  localparam int unsigned WatchdogCycles = 20000;

  logic                        clk;
  logic        [NumChecks-1:0] done;
  int unsigned                 errors[NumChecks];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // TWO-PORT SHAPES
  tn_ram_1r1w_check #(
      .Depth(128),
      .Width(288)
  ) u_1r1w_128x288 (
    .clk_i   (clk),
    .done_o  (done[0]),
    .errors_o(errors[0])
  );

  tn_ram_1r1w_check #(
      .Depth(200),
      .Width(70)
  ) u_1r1w_200x70 (
    .clk_i   (clk),
    .done_o  (done[1]),
    .errors_o(errors[1])
  );

  tn_ram_1r1w_check #(
      .Depth(300),
      .Width(64)
  ) u_1r1w_300x64 (
    .clk_i   (clk),
    .done_o  (done[2]),
    .errors_o(errors[2])
  );

  tn_ram_1r1w_check #(
      .Depth(16),
      .Width(8)
  ) u_1r1w_16x8 (
    .clk_i   (clk),
    .done_o  (done[3]),
    .errors_o(errors[3])
  );

  // ONE-PORT SHAPES
  tn_ram_1p_check #(
      .Depth(128),
      .Width(64)
  ) u_1p_128x64 (
    .clk_i   (clk),
    .done_o  (done[4]),
    .errors_o(errors[4])
  );

  tn_ram_1p_check #(
      .Depth(300),
      .Width(40)
  ) u_1p_300x40 (
    .clk_i   (clk),
    .done_o  (done[5]),
    .errors_o(errors[5])
  );

  tn_ram_1p_check #(
      .Depth(64),
      .Width(512)
  ) u_1p_64x512 (
    .clk_i   (clk),
    .done_o  (done[6]),
    .errors_o(errors[6])
  );

  tn_ram_1p_check #(
      .Depth(256),
      .Width(256)
  ) u_1p_256x256 (
    .clk_i   (clk),
    .done_o  (done[7]),
    .errors_o(errors[7])
  );

  tn_ram_1p_check #(
      .Depth(256),
      .Width(32)
  ) u_1p_256x32 (
    .clk_i   (clk),
    .done_o  (done[8]),
    .errors_o(errors[8])
  );

  tn_ram_1p_check #(
      .Depth(2048),
      .Width(39)
  ) u_1p_2048x39 (
    .clk_i   (clk),
    .done_o  (done[9]),
    .errors_o(errors[9])
  );

  tn_ram_1p_check #(
      .Depth(32),
      .Width(16)
  ) u_1p_32x16 (
    .clk_i   (clk),
    .done_o  (done[10]),
    .errors_o(errors[10])
  );

  // RESULT
  initial begin
    int unsigned total;
    int unsigned cycles;

    total  = 0;
    cycles = 0;
    while (done !== '1 && cycles < WatchdogCycles) begin
      @(posedge clk);
      cycles++;
    end

    if (done !== '1) begin
      $error("watchdog: checks not done after %0d cycles (done %b)", cycles, done);
      total++;
    end
    foreach (errors[check]) begin
      total += errors[check];
    end

    if (total == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", total);
    end
    $finish;
  end

endmodule
