// Single-port RAM with free read data, for proofs that need only the timing

module vt_ram_1rw (
    clk,
    ce,
    we,
    addr,
    wdata,
    rdata
);

  parameter DEPTH = 256;
  parameter WIDTH = 128;
  localparam ADDR_W = $clog2(DEPTH);

  input clk;
  input ce;
  input we;
  input [ADDR_W-1:0] addr;
  input [WIDTH-1:0] wdata;
  output reg [WIDTH-1:0] rdata;

  // left undriven here and made free by setundef in the sby script
  wire [WIDTH-1:0] ram_free_data;

  always @(posedge clk) begin
    if (ce && !we) begin
      rdata <= ram_free_data;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused = ^{addr, wdata};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
