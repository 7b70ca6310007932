// Simulation models of the ASAP7 fakeram macros used by the netlist

// The platform ships Liberty and LEF views of these macros but no Verilog, so
// the gate-level runs use this model. It follows rtl/vt_ram_1rw.v: read data
// appears the cycle after a read and holds through writes and idle cycles.
module vt_fakeram_model (
    clk,
    ce_in,
    we_in,
    addr_in,
    wd_in,
    rd_out
);

  parameter DEPTH = 256;
  parameter WIDTH = 128;
  localparam ADDR_W = $clog2(DEPTH);

  input clk;
  input ce_in;
  input we_in;
  input [ADDR_W-1:0] addr_in;
  input [WIDTH-1:0] wd_in;
  output reg [WIDTH-1:0] rd_out;

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end
  end

endmodule

module fakeram_256x128 (
    clk,
    ce_in,
    we_in,
    addr_in,
    wd_in,
    rd_out
);

  input clk;
  input ce_in;
  input we_in;
  input [7:0] addr_in;
  input [127:0] wd_in;
  output [127:0] rd_out;

  vt_fakeram_model #(
      .DEPTH(256),
      .WIDTH(128)
  ) u_model (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );

endmodule

module fakeram7_64x256 (
    clk,
    ce_in,
    we_in,
    addr_in,
    wd_in,
    rd_out
);

  input clk;
  input ce_in;
  input we_in;
  input [5:0] addr_in;
  input [255:0] wd_in;
  output [255:0] rd_out;

  vt_fakeram_model #(
      .DEPTH(64),
      .WIDTH(256)
  ) u_model (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );

endmodule
