// Agent reset synchronizer assertions

module vt_sda_rst_sync_chk (
    clk,
    rst_n_in,
    rst_n_out
);

  input clk;
  input rst_n_in;
  input rst_n_out;

  // The synchronizer has no reset, so checks start at the third edge, the
  // first at which its output follows the port.
  logic [1:0] edges;
  initial edges = 2'd0;
  always @(posedge clk) begin
    if (edges != 2'd2) edges <= edges + 2'd1;
  end

  // the port two edges back
  logic [1:0] port_q;
  always @(posedge clk) begin
    port_q <= {port_q[0], rst_n_in};
  end

  a_two_edges :
  assert property (@(posedge clk) edges == 2'd2 |-> rst_n_out == port_q[1]);

endmodule

bind vt_sda_rst_sync vt_sda_rst_sync_chk u_vt_sda_rst_sync_chk (.*);
