// Single-port RAM wrapper for the ASAP7 flow
//
// We map each supported shape onto one fakeram macro. The macro holds its
// read data until the next read, like the behavioral model. Any other shape
// stops elaboration, because the flow refuses large inferred arrays.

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
  output [WIDTH-1:0] rdata;

  generate
    if (DEPTH == 256 && WIDTH == 128) begin : g_256x128
      fakeram_256x128 u_macro (
          .clk(clk),
          .ce_in(ce),
          .we_in(we),
          .addr_in(addr),
          .wd_in(wdata),
          .rd_out(rdata)
      );
    end else if (DEPTH == 64 && WIDTH <= 256) begin : g_64x256
      wire [255:0] rdata_wide;

      fakeram7_64x256 u_macro (
          .clk(clk),
          .ce_in(ce),
          .we_in(we),
          .addr_in(addr),
          .wd_in({{(256 - WIDTH) {1'b0}}, wdata}),
          .rd_out(rdata_wide)
      );

      assign rdata = rdata_wide[WIDTH-1:0];
    end else begin : g_unsupported
      unsupported_ram_shape u_error ();
    end
  endgenerate

endmodule
