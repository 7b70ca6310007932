// L1 flush side: random ready, one acknowledge per flush after a random delay

module vt_sys_flush #(
    parameter int NODE = 0
) (
    input logic clk,
    input logic rst_n,
    input longint unsigned cycle,
    input logic hang,
    input logic flush_valid,
    output logic flush_ready,
    output logic flush_ack
);

  int unsigned ready_pct = 70;
  int unsigned ack_min = 1;
  int unsigned ack_max = 12;
  int unsigned errors;
  int unsigned flushes;

  bit busy;
  bit ready_next;
  bit ack_next;
  longint unsigned due;

  function automatic void fail(string text);
    errors++;
    if (errors <= 20) $display("ERROR l1 flush %0d cycle %0d: %s", NODE, cycle, text);
  endfunction

  initial begin
    flush_ready = 1'b0;
    flush_ack   = 1'b0;
  end

  always @(negedge clk) begin
    ack_next = 0;
    if (!rst_n) begin
      busy = 0;
      ready_next = 0;
    end else begin
      if (busy && flush_valid) fail("flush presented while the previous one is unacknowledged");
      if (flush_ack) busy = 0;
      if (flush_valid && flush_ready && !busy) begin
        busy = 1;
        flushes++;
        due = cycle + longint'($urandom_range(ack_max, ack_min));
      end
      ack_next   = busy && cycle + 1 >= due && !flush_ack && !hang;
      ready_next = !busy && $urandom_range(99) < ready_pct;
    end
  end

  always @(posedge clk) begin
    flush_ready <= ready_next && rst_n;
    flush_ack   <= ack_next && rst_n;
  end

endmodule
