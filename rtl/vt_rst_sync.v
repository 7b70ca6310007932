// Reset synchronizer: asynchronous assertion, release two clocks later

module vt_rst_sync (
    clk,
    rst_n_in,
    rst_n_out
);

  input clk;
  input rst_n_in;
  output rst_n_out;

  /* verilator lint_off SYNCASYNCNET */  // the last stage is the block's asynchronous reset by design
  reg [1:0] sync;
  /* verilator lint_on SYNCASYNCNET */

  always @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      sync <= 2'b00;
    end else begin
      sync <= {sync[0], 1'b1};
    end
  end

  assign rst_n_out = sync[1];

endmodule
