// Core model pins: reset and the fence port

module vt_core_model
  import vt_model_pkg::*;
  import vt_tb_pkg::*;
(
    input logic clk,
    input longint unsigned cycle,
    input logic init_done,
    output logic rst_n = reset_from_zero() ? 1'b0 : 1'b1,
    output logic fence_valid,
    output vt_fence_t fence,
    input logic fence_ready,
    input logic fence_ack
);

  vt_core core;

  // Power-on reset falls at time 1, so that every flop sees a reset edge
  // whatever value it started with. With +RESET_AT_ZERO, or a test named
  // reset_zero_*, rst_n is low from time zero instead and never falls before
  // its first release; the flops then reset at the first rising clock edge.
  initial begin
    core = new();
    fence_valid = 1'b0;
    fence = '0;
    if (!reset_from_zero()) begin
      #1;
      rst_n = 1'b0;
    end
  end

  // Assert rst_n a little after a rising edge and release it a little after
  // a later one, so both edges fall between clock edges.
  initial begin
    forever begin
      @(posedge clk);
      if (core.reset_cycles != 0) begin
        #2;
        rst_n = 1'b0;
        if (core.board != null) core.board.reset(cycle);
        repeat (core.reset_cycles) @(posedge clk);
        #3;
        rst_n = 1'b1;
        core.reset_cycles = 0;
        core.resets_done++;
      end
    end
  end

  always @(negedge clk) core.step(cycle, rst_n, init_done, fence_valid, fence_ready, fence_ack);

  always @(posedge clk) begin
    core.after_ack();
    fence_valid <= core.present_now && rst_n;
    fence <= core.current;
  end

endmodule
