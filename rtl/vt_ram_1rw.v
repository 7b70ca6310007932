// Single-port RAM, behavioral model for simulation
//
// Read data appears the cycle after a read and holds until the next read.
// A write leaves the read data unchanged. Synthesis replaces this file with
// the wrapper in syn/, which maps it onto the ASAP7 fakeram macro.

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

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  always @(posedge clk) begin
    if (ce && we) begin
      mem[addr] <= wdata;
    end
    if (ce && !we) begin
      rdata <= mem[addr];
    end
  end

endmodule
