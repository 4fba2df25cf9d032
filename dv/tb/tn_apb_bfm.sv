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

  initial begin
    psel_o = 1'b0;
    penable_o = 1'b0;
    pwrite_o = 1'b0;
    paddr_o = '0;
    pwdata_o = '0;
  end

  task automatic access(input bit write, input logic [ApbAddrW-1:0] addr, input logic [ApbDataW-1:0] wdata,
                        output logic [ApbDataW-1:0] rdata, output bit err);
    int unsigned waits;
    psel_o <= 1'b1;
    penable_o <= 1'b0;
    pwrite_o <= write;
    paddr_o <= addr;
    pwdata_o <= wdata;
    @(posedge clk_i);
    penable_o <= 1'b1;
    @(posedge clk_i);
    waits = 0;
    while (!pready_i && waits < 100) begin
      @(posedge clk_i);
      waits++;
    end
    if (!pready_i) fail($sformatf("APB access to %h never completed", addr));
    rdata = prdata_i;
    err = pslverr_i;
    psel_o <= 1'b0;
    penable_o <= 1'b0;
    pwrite_o <= 1'b0;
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
