module tn_apb_bfm
  import tn_pkg::*;
  import tn_tb_pkg::*;
(
  input  logic                clk_i,
  input  logic                rst_ni,
  output logic                psel_o,
  output logic                penable_o,
  output logic                pwrite_o,
  output logic [ApbAddrW-1:0] paddr_o,
  output logic [ApbDataW-1:0] pwdata_o,
  input  logic [ApbDataW-1:0] prdata_i,
  input  logic                pready_i,
  input  logic                pslverr_i
);

  // REGISTER OFFSETS
  localparam logic [ApbAddrW-1:0] RegCtrl = 12'h000;
  localparam logic [ApbAddrW-1:0] RegPfCtrl = 12'h004;
  localparam logic [ApbAddrW-1:0] RegErrInj = 12'h008;
  localparam logic [ApbAddrW-1:0] RegTxnStatus = 12'h010;
  localparam logic [ApbAddrW-1:0] RegStStatus = 12'h014;
  localparam logic [ApbAddrW-1:0] RegErrLog = 12'h020;
  localparam logic [ApbAddrW-1:0] RegErrAddrLo = 12'h024;
  localparam logic [ApbAddrW-1:0] RegErrAddrHi = 12'h028;
  localparam logic [ApbAddrW-1:0] RegErrCount = 12'h02C;
  localparam logic [ApbAddrW-1:0] RegIrqEnable = 12'h030;
  localparam logic [ApbAddrW-1:0] RegIrqStatus = 12'h034;
  localparam logic [ApbAddrW-1:0] RegCntBase = 12'h100;

  // BUS DRIVER
  // The access task sets the next bus values with blocking assignments, and this process alone
  // drives the port on the falling edge. Verilator keeps one shadow per nonblocking assignment in
  // a task and commits them in source order, so an access that ended and another that started in
  // one time step left psel low under the new penable.
  logic                select_d;
  logic                enable_d;
  logic                write_d;
  logic [ApbAddrW-1:0] addr_d;
  logic [ApbDataW-1:0] wdata_d;

  initial begin
    select_d = 1'b0;
    enable_d = 1'b0;
    write_d = 1'b0;
    addr_d = '0;
    wdata_d = '0;
    psel_o = 1'b0;
    penable_o = 1'b0;
    pwrite_o = 1'b0;
    paddr_o = '0;
    pwdata_o = '0;
  end

  always @(negedge clk_i) begin
    psel_o <= select_d;
    penable_o <= enable_d;
    pwrite_o <= write_d;
    paddr_o <= addr_d;
    pwdata_o <= wdata_d;
  end

  task automatic access(input bit write, input logic [ApbAddrW-1:0] addr, input logic [ApbDataW-1:0] wdata,
                        output logic [ApbDataW-1:0] rdata, output bit err);
    int unsigned waits;
    // A call after the falling edge would miss this cycle's drive
    if (!clk_i) @(posedge clk_i);
    select_d = 1'b1;
    enable_d = 1'b0;
    write_d = write;
    addr_d = addr;
    wdata_d = wdata;
    @(posedge clk_i);
    enable_d = 1'b1;
    @(posedge clk_i);
    waits = 0;
    while (!pready_i && waits < 100) begin
      @(posedge clk_i);
      waits++;
    end
    if (!pready_i) fail($sformatf("APB access to %h never completed", addr));
    rdata = prdata_i;
    err = pslverr_i;
    select_d = 1'b0;
    enable_d = 1'b0;
    write_d = 1'b0;
  endtask

  task automatic write(input logic [ApbAddrW-1:0] addr, input logic [ApbDataW-1:0] data);
    logic [ApbDataW-1:0] rdata;
    bit err;
    access(1, addr, data, rdata, err);
    if (err) fail($sformatf("APB write to %h answered an error", addr));
  endtask

  task automatic read(input logic [ApbAddrW-1:0] addr, output logic [ApbDataW-1:0] data);
    bit err;
    access(0, addr, '0, data, err);
    if (err) fail($sformatf("APB read of %h answered an error", addr));
  endtask

  task automatic read_counter(input event_e ev, output logic [ApbDataW-1:0] data);
    read(RegCntBase + ApbAddrW'(4 * int'(ev)), data);
  endtask

endmodule
