// Hart model: its own fences on the agent's core fence port

module vt_sys_hart
  import vt_model_pkg::*;
#(
    parameter int NODE = 0,
    parameter int ACK_MAX = 34
) (
    input logic clk,
    input logic rst_n,
    input longint unsigned cycle,
    input logic init_done,
    output logic fence_valid,
    output vt_fence_t fence,
    input logic fence_ready,
    input logic fence_ack
);

  localparam int IDLE = 0;
  localparam int PRESENT = 1;
  localparam int WAIT_ACK = 2;

  vt_fence_t requests[$];
  vt_fence_t current;
  int state;
  bit present_now;
  longint unsigned present_cycle;
  int unsigned errors;
  int unsigned fences_done;
  int unsigned max_ack_latency;

  function automatic void fail(string text);
    errors++;
    if (errors <= 20) $display("ERROR hart %0d cycle %0d: %s", NODE, cycle, text);
  endfunction

  function automatic bit idle();
    return state == IDLE && requests.size() == 0;
  endfunction

  initial begin
    fence_valid = 1'b0;
    fence = '0;
    state = IDLE;
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      state = IDLE;
      present_now = 0;
    end else begin
      if (fence_ack && state != WAIT_ACK) fail("core_fence_ack with no fence of the hart");
      case (state)
        IDLE: begin
          if (requests.size() != 0) begin
            current = requests.pop_front();
            present_now = 1;
            present_cycle = cycle + 1;
            state = PRESENT;
          end
        end
        PRESENT: begin
          if (!init_done) present_cycle = cycle + 1;
          if (fence_valid && fence_ready) begin
            present_now = 0;
            state = WAIT_ACK;
          end
        end
        WAIT_ACK: begin
          if (fence_ack) begin
            if (cycle - present_cycle > ACK_MAX)
              fail($sformatf(
                   "hart fence acknowledged %0d cycles after presentation, bound %0d",
                   cycle - present_cycle,
                   ACK_MAX
                   ));
            if (int'(cycle - present_cycle) > max_ack_latency)
              max_ack_latency = int'(cycle - present_cycle);
            fences_done++;
            state = IDLE;
          end else if (fence_ready) begin
            fail("core_fence_ready high while the hart's fence is in progress");
          end
        end
        default: ;
      endcase
    end
  end

  always @(posedge clk) begin
    fence_valid <= present_now && rst_n;
    fence <= current;
  end

endmodule
