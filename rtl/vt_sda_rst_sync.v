// Reset synchronizer of the shootdown agent: assertion and release both two
// rising edges of clk after rst_n_in

module vt_sda_rst_sync (
    clk,
    rst_n_in,
    rst_n_out
);

  input clk;
  input rst_n_in;
  output rst_n_out;

  // The two flops have no reset, because a clear from rst_n_in would assert
  // the agent's reset between clock edges again, inside the setup window of
  // the fabric and APB flops that sample its ports. At power-up the output
  // is unknown until the second edge with rst_n_in low.
  reg [1:0] sync;

  always @(posedge clk) begin
    sync <= {sync[0], rst_n_in};
  end

  assign rst_n_out = sync[1];

endmodule
