// Target assertions

module vt_sda_tgt_chk (
    clk,
    rst_n,
    node_id,
    reg_timeout,
    fab_req_rx_valid,
    fab_req_rx_ready,
    fab_req_rx_msg,
    fab_rsp_tx_valid,
    fab_rsp_tx_ready,
    fab_rsp_tx_msg,
    tgt_job_valid,
    seq_job_ready,
    tgt_job_type,
    tgt_job_asid_valid,
    tgt_job_asid,
    tgt_job_vmid_valid,
    tgt_job_vmid,
    tgt_job_addr_valid,
    tgt_job_start,
    tgt_job_count,
    tgt_job_abort,
    seq_job_done,
    drain_req,
    drain_ack,
    tgt_err_limit
);

  `include "vt_sda_defs.vh"

  localparam JOB_W = FT_W + 1 + ASID_W + 1 + VMID_W + 1 + VPN_W + PAGES_W;
  localparam TAG_W = NODE_W + GEN_W + OP_W;

  // An entry at its limit is presented within this many cycles in which the
  // fabric holds no answer back and no job at its limit, its own or an older
  // one, is in the sequencer.
  localparam LIMIT_WAIT = TQ_DEPTH;

  input clk;
  input rst_n;
  input [NODE_W-1:0] node_id;
  input [TIMEOUT_W-1:0] reg_timeout;
  input fab_req_rx_valid;
  input fab_req_rx_ready;
  input [REQ_W-1:0] fab_req_rx_msg;
  input fab_rsp_tx_valid;
  input fab_rsp_tx_ready;
  input [RSP_W-1:0] fab_rsp_tx_msg;
  input tgt_job_valid;
  input seq_job_ready;
  input [FT_W-1:0] tgt_job_type;
  input tgt_job_asid_valid;
  input [ASID_W-1:0] tgt_job_asid;
  input tgt_job_vmid_valid;
  input [VMID_W-1:0] tgt_job_vmid;
  input tgt_job_addr_valid;
  input [VPN_W-1:0] tgt_job_start;
  input [PAGES_W-1:0] tgt_job_count;
  input tgt_job_abort;
  input seq_job_done;
  input drain_req;
  input drain_ack;
  input tgt_err_limit;

  // Checks start at the first clock edge seen in reset, because before it
  // every flop, the reset synchronizer included, holds a random value.
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end
  wire check_on = rst_n && reset_seen;

  wire accept = fab_req_rx_valid && fab_req_rx_ready;
  wire answer = fab_rsp_tx_valid && fab_rsp_tx_ready;
  wire job_take = tgt_job_valid && seq_job_ready;

  wire [FT_W-1:0] rx_type = fab_req_rx_msg[REQ_TYPE_LSB+:FT_W];
  wire rx_malformed = rx_type == FT_RESERVED ||
      (rx_type == FT_HVVMA && !fab_req_rx_msg[REQ_VMID_VALID_BIT]);
  wire [TAG_W-1:0] rx_tag = {
    fab_req_rx_msg[REQ_SRC_LSB+:NODE_W],
    fab_req_rx_msg[REQ_GEN_LSB+:GEN_W],
    fab_req_rx_msg[REQ_OP_LSB+:OP_W]
  };
  wire [JOB_W-1:0] rx_job = {
    rx_type,
    fab_req_rx_msg[REQ_ASID_VALID_BIT],
    fab_req_rx_msg[REQ_ASID_LSB+:ASID_W],
    fab_req_rx_msg[REQ_VMID_VALID_BIT],
    fab_req_rx_msg[REQ_VMID_LSB+:VMID_W],
    fab_req_rx_msg[REQ_ADDR_VALID_BIT],
    fab_req_rx_msg[REQ_START_LSB+:VPN_W],
    fab_req_rx_msg[REQ_COUNT_LSB+:PAGES_W]
  };
  wire [JOB_W-1:0] job_fields = {
    tgt_job_type,
    tgt_job_asid_valid,
    tgt_job_asid,
    tgt_job_vmid_valid,
    tgt_job_vmid,
    tgt_job_addr_valid,
    tgt_job_start,
    tgt_job_count
  };
  wire [TAG_W-1:0] tx_tag = {
    fab_rsp_tx_msg[RSP_DST_LSB+:NODE_W],
    fab_rsp_tx_msg[RSP_GEN_LSB+:GEN_W],
    fab_rsp_tx_msg[RSP_OP_LSB+:OP_W]
  };

  // Shadow queue in acceptance order. Its own ages, limits, applies and
  // drains follow the rules at the ports, independent of the design's.
  reg [TAG_W-1:0] sh_tag[TQ_DEPTH];
  reg [JOB_W-1:0] sh_job[TQ_DEPTH];
  reg [TIMEOUT_W-1:0] sh_age[TQ_DEPTH];
  reg [TQ_DEPTH-1:0] sh_mal;
  reg [TQ_DEPTH-1:0] sh_started;
  reg [TQ_DEPTH-1:0] sh_limit;
  reg [TQ_DEPTH-1:0] sh_applied;
  reg [TQ_DEPTH-1:0] sh_batch;
  reg [TQ_DEPTH-1:0] sh_drained;
  reg [TQ_DEPTH-1:0] sh_shown;
  reg [TQ_W:0] sh_count;
  reg [TQ_W-1:0] sh_head;
  reg [TQ_W-1:0] sh_tail;
  reg job_on;
  reg [TQ_W-1:0] job_pos;
  reg drain_on;
  reg drain_low;
  reg [1:0] head_wait;
  reg job_stalled;
  reg [JOB_W-1:0] job_stalled_fields;
  reg rx_stalled;
  reg [REQ_W-1:0] rx_stalled_msg;
  reg tx_stalled;
  reg [RSP_W-1:0] tx_stalled_msg;

  // The fabric may drop a waiting request once rst_n falls, up to two edges
  // before the agent's reset. A dropped request fails only if the agent is
  // not in reset two edges later.
  wire rx_drop = rx_stalled && !(fab_req_rx_valid && fab_req_rx_msg == rx_stalled_msg);
  reg [1:0] rx_dropped;

  function automatic [TQ_W-1:0] wrap(input [TQ_W:0] position);
    wrap = position >= TQ_DEPTH ? TQ_W'(position - TQ_DEPTH) : position[TQ_W-1:0];
  endfunction

  // limit now: not drained, not answered yet, age at the current TIMEOUT. A
  // drain may be acknowledged in the cycle it is requested.
  logic [TQ_DEPTH-1:0] valid_now;
  logic [TQ_DEPTH-1:0] batch_now;
  logic [TQ_DEPTH-1:0] drained_now;
  logic [TQ_DEPTH-1:0] limit_now;
  logic [TQ_DEPTH-1:0] due;
  int oldest_due;

  always_comb begin
    oldest_due = -1;
    for (int k = 0; k < TQ_DEPTH; k++) begin
      int p;
      p = (int'(sh_head) + k) % TQ_DEPTH;
      valid_now[p] = k < int'(sh_count);
      batch_now[p] = drain_on ? sh_batch[p] :
          drain_req && valid_now[p] && sh_applied[p] && !sh_drained[p];
      drained_now[p] = valid_now[p] && (sh_drained[p] || (batch_now[p] && drain_req && drain_ack));
      limit_now[p] = valid_now[p] && (sh_limit[p] ||
          (!sh_shown[p] && !drained_now[p] && reg_timeout != '0 && sh_age[p] >= reg_timeout));
      due[p] = valid_now[p] && !sh_started[p] && !sh_shown[p] && !sh_mal[p] && !limit_now[p];
      if (oldest_due < 0 && due[p]) oldest_due = p;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sh_count <= '0;
      sh_head <= '0;
      sh_tail <= '0;
      job_on <= 1'b0;
      job_pos <= '0;
      drain_on <= 1'b0;
      drain_low <= 1'b0;
      job_stalled <= 1'b0;
      rx_stalled <= 1'b0;
      rx_dropped <= 2'b00;
      tx_stalled <= 1'b0;
      sh_started <= '0;
      sh_limit <= '0;
      sh_applied <= '0;
      sh_batch <= '0;
      sh_drained <= '0;
      sh_shown <= '0;
    end else begin
      job_stalled <= tgt_job_valid && !seq_job_ready;
      rx_stalled <= fab_req_rx_valid && !fab_req_rx_ready;
      rx_dropped <= {rx_dropped[0], rx_drop};
      tx_stalled <= fab_rsp_tx_valid && !fab_rsp_tx_ready;

      sh_limit <= sh_limit | limit_now;
      sh_drained <= sh_drained | drained_now;
      for (int p = 0; p < TQ_DEPTH; p++) begin
        if (valid_now[p] && sh_age[p] != '1) sh_age[p] <= sh_age[p] + 1'b1;
      end

      // drains: the batch is every entry applied before the cycle of the rise
      if (drain_req && drain_ack) begin
        drain_on <= 1'b0;
        sh_batch <= '0;
      end else if (drain_req && !drain_on) begin
        drain_on <= 1'b1;
        sh_batch <= batch_now;
      end
      drain_low <= drain_req && drain_ack;

      if (job_take) begin
        job_on <= 1'b1;
        job_pos <= TQ_W'(oldest_due);
        sh_started[oldest_due] <= 1'b1;
      end else if (seq_job_done) begin
        job_on <= 1'b0;
        if (!tgt_job_abort) sh_applied[job_pos] <= 1'b1;
      end

      if (fab_rsp_tx_valid) sh_shown[sh_head] <= 1'b1;

      if (accept) begin
        sh_tag[sh_tail] <= rx_tag;
        sh_job[sh_tail] <= rx_job;
        sh_mal[sh_tail] <= rx_malformed;
        sh_age[sh_tail] <= TIMEOUT_W'(1);
        sh_started[sh_tail] <= 1'b0;
        sh_limit[sh_tail] <= 1'b0;
        sh_applied[sh_tail] <= 1'b0;
        sh_batch[sh_tail] <= 1'b0;
        sh_drained[sh_tail] <= 1'b0;
        sh_shown[sh_tail] <= 1'b0;
        sh_tail <= wrap(sh_tail + 1'b1);
      end
      if (answer) sh_head <= wrap(sh_head + 1'b1);
      sh_count <= sh_count + {{TQ_W{1'b0}}, accept} - {{TQ_W{1'b0}}, answer};
    end
  end

  always @(posedge clk) begin
    job_stalled_fields <= job_fields;
    rx_stalled_msg <= fab_req_rx_msg;
    tx_stalled_msg <= fab_rsp_tx_msg;
  end

  // handshakes
  a_rx_hold :
  assert property (@(posedge clk) disable iff (!check_on) !rx_dropped[1]);

  a_tx_hold :
  assert property (@(posedge clk) disable iff (!check_on)
      tx_stalled |-> fab_rsp_tx_valid && fab_rsp_tx_msg == tx_stalled_msg);

  a_job_hold :
  assert property (@(posedge clk) disable iff (!check_on)
      job_stalled |-> tgt_job_valid && job_fields == job_stalled_fields);

  // queue bounds
  a_count :
  assert property (@(posedge clk) disable iff (!check_on) sh_count <= TQ_DEPTH);

  a_ready_room :
  assert property (@(posedge clk) disable iff (!check_on)
      fab_req_rx_ready == (sh_count != TQ_DEPTH));

  // every accepted request answered once, in order
  a_answer_queued :
  assert property (@(posedge clk) disable iff (!check_on) fab_rsp_tx_valid |-> sh_count != 0);

  a_answer_order :
  assert property (@(posedge clk) disable iff (!check_on)
      fab_rsp_tx_valid |-> tx_tag == sh_tag[sh_head] &&
      fab_rsp_tx_msg[RSP_SRC_LSB+:NODE_W] == node_id);

  // An answer is due: drained, malformed, or at its limit with no fence of
  // it in the sequencer.
  a_answer_due :
  assert property (@(posedge clk) disable iff (!check_on)
      fab_rsp_tx_valid && !sh_shown[sh_head] |->
      sh_drained[sh_head] || sh_mal[sh_head] ||
      (sh_limit[sh_head] && !(job_on && job_pos == sh_head)));

  a_answer_status :
  assert property (@(posedge clk) disable iff (!check_on)
      fab_rsp_tx_valid |-> fab_rsp_tx_msg[RSP_ERR_BIT] == (sh_mal[sh_head] || sh_limit[sh_head]));

  a_limit_event :
  assert property (@(posedge clk) disable iff (!check_on)
      tgt_err_limit == (fab_rsp_tx_valid && !sh_shown[sh_head] && sh_limit[sh_head] &&
                        !sh_mal[sh_head]));

  // jobs in queue order, one at a time
  a_job_due :
  assert property (@(posedge clk) disable iff (!check_on)
      job_take |-> !job_on && oldest_due >= 0 && job_fields == sh_job[oldest_due]);

  a_job_done_open :
  assert property (@(posedge clk) disable iff (!check_on) seq_job_done |-> job_on);

  a_abort_limit :
  assert property (@(posedge clk) disable iff (!check_on)
      tgt_job_abort |-> job_on && limit_now[job_pos]);

  a_abort_held :
  assert property (@(posedge clk) disable iff (!check_on)
      job_on && limit_now[job_pos] |-> tgt_job_abort);

  // drain handshake and batches
  a_drain_held :
  assert property (@(posedge clk) disable iff (!check_on) drain_on |-> drain_req);

  a_drain_low_after_ack :
  assert property (@(posedge clk) disable iff (!check_on) drain_low |-> !drain_req);

  a_drain_batch :
  assert property (@(posedge clk) disable iff (!check_on)
      drain_req && !drain_on |->
      (valid_now & sh_applied & ~sh_drained) != '0);

  // An oldest entry that is due is presented within two cycles.
  wire head_due = sh_count != 0 && !sh_shown[sh_head] &&
      (sh_drained[sh_head] || sh_mal[sh_head] ||
       (sh_limit[sh_head] && !(job_on && job_pos == sh_head)));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) head_wait <= 2'd0;
    else if (head_due && !fab_rsp_tx_valid && head_wait != 2'd3) head_wait <= head_wait + 2'd1;
    else if (!head_due || fab_rsp_tx_valid) head_wait <= 2'd0;
  end

  a_head_answered :
  assert property (@(posedge clk) disable iff (!check_on) head_wait <= 2'd2);

  // cycles an entry at its limit waits for its answer
  int late[TQ_DEPTH];
  logic [TQ_DEPTH-1:0] late_over;
  wire tx_held = fab_rsp_tx_valid && !fab_rsp_tx_ready;
  wire job_at_limit = job_on && limit_now[job_pos];
  logic [TQ_DEPTH-1:0] held;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < TQ_DEPTH; p++) late[p] <= 0;
    end else begin
      for (int p = 0; p < TQ_DEPTH; p++) begin
        if (accept && sh_tail == TQ_W'(p)) late[p] <= 0;
        else if (limit_now[p] && !sh_shown[p] && !(fab_rsp_tx_valid && sh_head == TQ_W'(p)) &&
                 !tx_held && !held[p])
          late[p] <= late[p] + 1;
      end
    end
  end

  // held by its own or an older job at its limit in the sequencer
  always_comb begin
    for (int p = 0; p < TQ_DEPTH; p++) begin
      late_over[p] = late[p] > LIMIT_WAIT;
      held[p] = job_at_limit &&
          (int'(job_pos) - int'(sh_head) + TQ_DEPTH) % TQ_DEPTH <=
          (p - int'(sh_head) + TQ_DEPTH) % TQ_DEPTH;
    end
  end

  a_limit_answered :
  assert property (@(posedge clk) disable iff (!check_on) late_over == '0);

endmodule

bind vt_sda_tgt vt_sda_tgt_chk #(
    .NODES(NODES),
    .OPS(OPS),
    .CQ_DEPTH(CQ_DEPTH),
    .TQ_DEPTH(TQ_DEPTH),
    .PAGES_W(PAGES_W),
    .GEN_W(GEN_W),
    .TIMEOUT_W(TIMEOUT_W),
    .RANGE_MAX_RESET(RANGE_MAX_RESET),
    .TIMEOUT_RESET(TIMEOUT_RESET)
) u_vt_sda_tgt_chk (.*);
