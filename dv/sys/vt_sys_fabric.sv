// Fabric model of one network: random delay and order, backpressure at the
// outputs, every accepted message delivered exactly once to its DST

module vt_sys_fabric
  import vt_sys_pkg::*;
#(
    parameter string NAME = "req",
    parameter int NODES = 2,
    parameter int NODE_W = 1,
    parameter int W = 13
) (
    input logic clk,
    input logic [NODES-1:0] node_rst_n,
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

  // one logged transfer, with its kind from vt_sys_pkg
  typedef struct {
    int kind;
    int node;
    bit [W-1:0] msg;
    longint unsigned cycle;
  } log_t;

  int unsigned delay_min = 1;
  int unsigned delay_max = 30;
  int unsigned stall_pct = 25;
  int unsigned errors;
  longint unsigned accepted;
  longint unsigned delivered;
  longint unsigned discarded;

  // Room for messages to one node, counted from acceptance to delivery
  // (0: unbounded). A bounded room makes a sender wait for its own
  // destination, as a real fabric with per-target credits does.
  int unsigned room = 0;

  // per node: inputs held off, outputs held off
  bit hold_rx[NODES];
  bit hold_tx[NODES];

  bit logging;
  log_t log_list[$];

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

  function automatic int unsigned toward(int d);
    int unsigned count;
    count = showing[d];
    foreach (flight[k]) if (flight[k].dst == d) count++;
    return count;
  endfunction

  function automatic int unsigned from(int n);
    int unsigned count;
    count = 0;
    foreach (flight[k]) if (int'(flight[k].msg[2*NODE_W-1:NODE_W]) == n) count++;
    return count;
  endfunction

  function automatic void note(int kind, int n, bit [W-1:0] msg);
    if (logging) log_list.push_back('{kind: kind, node: n, msg: msg, cycle: cycle});
  endfunction

  // a message that no node sent, delivered to dst after a short delay
  function automatic void inject(int dst, bit [W-1:0] msg);
    flight.push_back('{msg: msg, dst: dst, due: cycle + 2});
    accepted++;
  endfunction

  initial begin
    tx_ready = '0;
    rx_valid = '0;
    rx_msg   = '0;
  end

  always @(negedge clk) begin
    if (node_rst_n == '0) begin
      flight.delete();
      for (int n = 0; n < NODES; n++) begin
        showing[n] = 0;
        ready_next[n] = 0;
        waiting[n] = 0;
      end
    end else begin
      for (int n = 0; n < NODES; n++) begin
        // a node in reset may withdraw what it presented
        if (node_rst_n[n] && waiting[n] && (!tx_valid[n] || tx_msg[n] != held[n]))
          fail($sformatf("node %0d withdrew or changed a message before its transfer", n));
        if (tx_valid[n] && !waiting[n]) note(LOG_PRESENT, n, tx_msg[n]);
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
          note(LOG_SEND, n, tx_msg[n]);
          if (trace) $display("fabric %s cycle %0d: node %0d sent %h", NAME, cycle, n, tx_msg[n]);
        end
        waiting[n] = tx_valid[n] && !tx_ready[n] && node_rst_n[n];
        held[n] = tx_msg[n];
        ready_next[n] = $urandom_range(99) >= stall_pct && !hold_tx[n] && node_rst_n[n];
        if (room != 0)
          ready_next[n] &= tx_valid[n] && int'(tx_msg[n][NODE_W-1:0]) < NODES &&
              toward(int'(tx_msg[n][NODE_W-1:0])) < room;
      end

      for (int d = 0; d < NODES; d++) begin
        // a node in reset loses what was shown to it and what is due to it
        if (!node_rst_n[d]) begin
          if (showing[d]) begin
            showing[d] = 0;
            discarded++;
            note(LOG_DISCARD, d, shown[d]);
          end
          for (int k = flight.size() - 1; k >= 0; k--) begin
            if (flight[k].dst == d && flight[k].due <= cycle) begin
              discarded++;
              note(LOG_DISCARD, d, flight[k].msg);
              flight.delete(k);
            end
          end
          continue;
        end
        if (rx_valid[d] && rx_ready[d]) begin
          showing[d] = 0;
          delivered++;
          note(LOG_DELIVER, d, rx_msg[d]);
          if (trace) $display("fabric %s cycle %0d: node %0d took %h", NAME, cycle, d, rx_msg[d]);
        end
        if (!showing[d] && !hold_rx[d]) begin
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
      tx_ready[n] <= ready_next[n] && node_rst_n[n];
      rx_valid[n] <= showing[n] && node_rst_n[n];
      rx_msg[n]   <= shown[n];
    end
  end

endmodule
