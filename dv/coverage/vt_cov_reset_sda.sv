// Coverage counts of the agent builds start once the power-on reset is applied

module vt_cov_reset_sda (
    input logic clk,
    input logic rst_n
);

  // tb_sda holds rst_n low from time zero, so there is no falling edge to
  // wait for. The agent samples rst_n on two rising edges before its flops
  // take their reset values, so we clear the counters at the falling edge
  // after the second rising edge with rst_n low.
  initial begin
    @(posedge clk);
    while (rst_n !== 1'b0) @(posedge clk);
    @(posedge clk);
    @(negedge clk);
    $c("Verilated::threadContextp()->coveragep()->zero();");
  end

endmodule

bind tb_sda vt_cov_reset_sda u_cov_reset (
    .clk  (clk),
    .rst_n(rst_n[0])
);
