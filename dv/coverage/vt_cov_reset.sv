// Coverage counts start at the power-on reset

module vt_cov_reset (
    input logic rst_n
);

  // Every flop and memory starts from a random value, so the combinational
  // blocks evaluated at time zero would otherwise count arms that no
  // stimulus has reached. We clear the counters when rst_n first falls.
  initial begin
    @(negedge rst_n);
    $c("Verilated::threadContextp()->coveragep()->zero();");
  end

endmodule

bind tb_top vt_cov_reset u_cov_reset (.rst_n(rst_n));
