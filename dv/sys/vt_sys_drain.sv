// Drain side: one acknowledge per rise of drain_req after a random delay

module vt_sys_drain #(
    parameter int NODE = 0
) (
    input logic clk,
    input logic rst_n,
    input longint unsigned cycle,
    input logic hang,
    input logic drain_req,
    output logic drain_ack
);

  int unsigned delay_max = 20;
  int unsigned errors;
  int unsigned drains;

  bit armed;
  bit acked;
  bit ack_next;
  bit req_q;
  longint unsigned due;
  longint unsigned ack_cycle;

  function automatic void fail(string text);
    errors++;
    if (errors <= 20) $display("ERROR drain %0d cycle %0d: %s", NODE, cycle, text);
  endfunction

  initial drain_ack = 1'b0;

  always @(negedge clk) begin
    ack_next = 0;
    if (!rst_n) begin
      armed = 0;
      acked = 0;
      req_q = 0;
    end else begin
      if (drain_ack) begin
        acked = 1;
        ack_cycle = cycle;
        drains++;
      end
      if (req_q && !drain_req && armed && !acked) fail("drain_req fell before drain_ack");
      if (acked && drain_req && cycle == ack_cycle + 1)
        fail("drain_req high in the cycle after drain_ack");
      if (!drain_req) begin
        armed = 0;
        acked = 0;
      end else if (!armed && !acked) begin
        armed = 1;
        due   = cycle + 1 + longint'($urandom_range(delay_max));
      end
      ack_next = drain_req && armed && !acked && cycle + 1 >= due && !drain_ack && !hang;
      req_q = drain_req;
    end
  end

  always @(posedge clk) drain_ack <= ack_next && rst_n;

endmodule
