// Coverage counts of the agent builds start once the power-on reset is applied

module vt_cov_reset_sda (
    input logic clk,
    input logic rst_n
);

  // tb_sda holds rst_n low from time zero, so there is no falling edge to
  // wait for. We clear the counters at the first falling clock edge after a
  // rising one with rst_n low, once every flop has taken its reset value.
  initial begin
    @(posedge clk);
    while (rst_n !== 1'b0) @(posedge clk);
    @(negedge clk);
    $c("Verilated::threadContextp()->coveragep()->zero();");
  end

endmodule

bind tb_sda vt_cov_reset_sda u_cov_reset (
    .clk  (clk),
    .rst_n(rst_n[0])
);
