// Fabric model of one network: random delay and order, backpressure at the
// outputs, every accepted message delivered exactly once to its DST

module vt_sys_fabric #(
    parameter string NAME = "req",
    parameter int NODES = 2,
    parameter int NODE_W = 1,
    parameter int W = 13
) (
    input logic clk,
    input logic rst_n,
    input longint unsigned cycle,
    input logic [NODES-1:0] tx_valid,
    output logic [NODES-1:0] tx_ready,
    input logic [NODES-1:0][W-1:0] tx_msg,
    output logic [NODES-1:0] rx_valid,
    input logic [NODES-1:0] rx_ready,
    output logic [NODES-1:0][W-1:0] rx_msg
);

  typedef struct {
    bit [W-1:0] msg;
    int dst;
    longint unsigned due;
  } item_t;

  int unsigned delay_min = 1;
  int unsigned delay_max = 30;
  int unsigned stall_pct = 25;
  int unsigned errors;
  longint unsigned accepted;
  longint unsigned delivered;

  bit trace = $test$plusargs("TRACE_FABRIC");
  item_t flight[$];
  bit showing[NODES];
  bit [W-1:0] shown[NODES];
  bit ready_next[NODES];
  bit waiting[NODES];
  bit [W-1:0] held[NODES];

  function automatic void fail(string text);
    errors++;
    if (errors <= 20) $display("ERROR fabric %s cycle %0d: %s", NAME, cycle, text);
  endfunction

  function automatic bit idle();
    bit any;
    any = flight.size() != 0;
    for (int n = 0; n < NODES; n++) any |= showing[n];
    return !any;
  endfunction

  initial begin
    tx_ready = '0;
    rx_valid = '0;
    rx_msg   = '0;
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      flight.delete();
      for (int n = 0; n < NODES; n++) begin
        showing[n] = 0;
        ready_next[n] = 0;
        waiting[n] = 0;
      end
    end else begin
      for (int n = 0; n < NODES; n++) begin
        // a presented message stays unchanged until taken
        if (waiting[n] && (!tx_valid[n] || tx_msg[n] != held[n]))
          fail($sformatf("node %0d withdrew or changed a message before its transfer", n));
        if (tx_valid[n] && tx_ready[n]) begin
          item_t item;
          item.msg = tx_msg[n];
          item.dst = int'(tx_msg[n][NODE_W-1:0]);
          item.due = cycle + longint'($urandom_range(delay_max, delay_min));
          if (int'(tx_msg[n][2*NODE_W-1:NODE_W]) != n)
            fail($sformatf("node %0d sent a message with SRC %0d", n, tx_msg[n][2*NODE_W-1:NODE_W]
                 ));
          if (item.dst >= NODES) fail($sformatf("node %0d sent to node %0d", n, item.dst));
          else flight.push_back(item);
          accepted++;
          if (trace) $display("fabric %s cycle %0d: node %0d sent %h", NAME, cycle, n, tx_msg[n]);
        end
        waiting[n] = tx_valid[n] && !tx_ready[n];
        held[n] = tx_msg[n];
        ready_next[n] = $urandom_range(99) >= stall_pct;
      end

      for (int d = 0; d < NODES; d++) begin
        if (rx_valid[d] && rx_ready[d]) begin
          showing[d] = 0;
          delivered++;
          if (trace) $display("fabric %s cycle %0d: node %0d took %h", NAME, cycle, d, rx_msg[d]);
        end
        if (!showing[d]) begin
          int due_list[$];
          due_list.delete();
          foreach (flight[k])
          if (flight[k].dst == d && flight[k].due <= cycle) due_list.push_back(k);
          if (due_list.size() != 0) begin
            int pick;
            pick = due_list[$urandom_range(due_list.size()-1)];
            shown[d] = flight[pick].msg;
            showing[d] = 1;
            flight.delete(pick);
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    for (int n = 0; n < NODES; n++) begin
      tx_ready[n] <= ready_next[n] && rst_n;
      rx_valid[n] <= showing[n] && rst_n;
      rx_msg[n]   <= shown[n];
    end
  end

endmodule
