// Formal top for the shootdown target

module vt_sda_tgt_formal (
    clk,
    rst_n,
    node_id,
    reg_timeout,
    fab_req_rx_valid,
    fab_req_rx_msg,
    fab_rsp_tx_ready,
    seq_job_done,
    drain_ack
);

  `include "vt_sda_defs.vh"

  localparam TAG_W = NODE_W + GEN_W + OP_W;

  // An entry at its limit is presented within this many cycles in which the
  // fabric holds no answer back and no job at its limit, its own or an older
  // one, is in the sequencer.
  localparam LIMIT_WAIT = TQ_DEPTH;
  localparam LATE_W = $clog2(LIMIT_WAIT + 2);

  input clk;
  input rst_n;
  input [NODE_W-1:0] node_id;
  input [TIMEOUT_W-1:0] reg_timeout;
  input fab_req_rx_valid;
  input [REQ_W-1:0] fab_req_rx_msg;
  input fab_rsp_tx_ready;
  input seq_job_done;
  input drain_ack;

  wire fab_req_rx_ready;
  wire fab_rsp_tx_valid;
  wire [RSP_W-1:0] fab_rsp_tx_msg;
  wire tgt_job_valid;
  wire [FT_W-1:0] tgt_job_type;
  wire tgt_job_asid_valid;
  wire [ASID_W-1:0] tgt_job_asid;
  wire tgt_job_vmid_valid;
  wire [VMID_W-1:0] tgt_job_vmid;
  wire tgt_job_addr_valid;
  wire [VPN_W-1:0] tgt_job_start;
  wire [PAGES_W-1:0] tgt_job_count;
  wire tgt_job_abort;
  wire drain_req;
  wire tgt_err_limit;

  // The sequencer is idle until it takes a job and may end it at any time.
  reg seq_busy_q;
  wire seq_job_ready = !seq_busy_q;

  vt_sda_tgt #(
      .NODES(NODES),
      .OPS(OPS),
      .CQ_DEPTH(CQ_DEPTH),
      .TQ_DEPTH(TQ_DEPTH),
      .PAGES_W(PAGES_W),
      .GEN_W(GEN_W),
      .TIMEOUT_W(TIMEOUT_W),
      .RANGE_MAX_RESET(RANGE_MAX_RESET),
      .TIMEOUT_RESET(TIMEOUT_RESET)
  ) u_tgt (
      .clk(clk),
      .rst_n(rst_n),
      .node_id(node_id),
      .reg_timeout(reg_timeout),
      .fab_req_rx_valid(fab_req_rx_valid),
      .fab_req_rx_ready(fab_req_rx_ready),
      .fab_req_rx_msg(fab_req_rx_msg),
      .fab_rsp_tx_valid(fab_rsp_tx_valid),
      .fab_rsp_tx_ready(fab_rsp_tx_ready),
      .fab_rsp_tx_msg(fab_rsp_tx_msg),
      .tgt_job_valid(tgt_job_valid),
      .seq_job_ready(seq_job_ready),
      .tgt_job_type(tgt_job_type),
      .tgt_job_asid_valid(tgt_job_asid_valid),
      .tgt_job_asid(tgt_job_asid),
      .tgt_job_vmid_valid(tgt_job_vmid_valid),
      .tgt_job_vmid(tgt_job_vmid),
      .tgt_job_addr_valid(tgt_job_addr_valid),
      .tgt_job_start(tgt_job_start),
      .tgt_job_count(tgt_job_count),
      .tgt_job_abort(tgt_job_abort),
      .seq_job_done(seq_job_done),
      .drain_req(drain_req),
      .drain_ack(drain_ack),
      .tgt_err_limit(tgt_err_limit)
  );

  // reset in the first cycle
  reg first_q = 1'b1;

  always @(posedge clk) first_q <= 1'b0;

  always @* begin
    if (first_q) assume (!rst_n);
  end

  wire accept = fab_req_rx_valid && fab_req_rx_ready;
  wire answer = fab_rsp_tx_valid && fab_rsp_tx_ready;
  wire job_take = tgt_job_valid && seq_job_ready;
  wire [FT_W-1:0] rx_type = fab_req_rx_msg[REQ_TYPE_LSB+:FT_W];
  wire rx_bad = rx_type == FT_RESERVED || (rx_type == FT_HVVMA && !fab_req_rx_msg[REQ_VMID_VALID_BIT]);
  wire [TAG_W-1:0] rx_tag = {
    fab_req_rx_msg[REQ_SRC_LSB+:NODE_W],
    fab_req_rx_msg[REQ_GEN_LSB+:GEN_W],
    fab_req_rx_msg[REQ_OP_LSB+:OP_W]
  };
  wire [TAG_W-1:0] tx_tag = {
    fab_rsp_tx_msg[RSP_DST_LSB+:NODE_W],
    fab_rsp_tx_msg[RSP_GEN_LSB+:GEN_W],
    fab_rsp_tx_msg[RSP_OP_LSB+:OP_W]
  };

  // The entry a job comes from is the target's own next-job entry, and the
  // shadow queue below uses the same numbering from the head.
  wire [TQ_W-1:0] job_entry = u_tgt.tgt_next_q;

  // shadow queue in acceptance order
  reg [TAG_W-1:0] sh_tag_q[0:TQ_DEPTH-1];
  reg [TQ_DEPTH-1:0] sh_bad_q;
  reg [TQ_DEPTH-1:0] sh_applied_q;
  reg [TQ_DEPTH-1:0] sh_batch_q;
  reg [TQ_DEPTH-1:0] sh_drained_q;
  reg [TQ_DEPTH-1:0] sh_limit_q;
  reg [TQ_DEPTH-1:0] sh_shown_q;
  reg [TIMEOUT_W-1:0] sh_age_q[0:TQ_DEPTH-1];
  reg [LATE_W-1:0] sh_late_q[0:TQ_DEPTH-1];
  reg [TQ_W:0] sh_count_q;
  reg [TQ_W-1:0] sh_head_q;
  reg [TQ_W-1:0] sh_tail_q;
  reg [TQ_W-1:0] sh_job_q;
  reg drain_on_q;
  reg drain_low_q;
  reg rx_stalled_q;
  reg [REQ_W-1:0] rx_stalled_msg_q;
  reg tx_stalled_q;
  reg [RSP_W-1:0] tx_stalled_msg_q;

  wire [TQ_DEPTH-1:0] head_onehot = {{(TQ_DEPTH - 1) {1'b0}}, 1'b1} << sh_head_q;
  wire [TQ_DEPTH-1:0] tail_onehot = {{(TQ_DEPTH - 1) {1'b0}}, 1'b1} << sh_tail_q;
  wire [TQ_DEPTH-1:0] job_onehot = {{(TQ_DEPTH - 1) {1'b0}}, 1'b1} << sh_job_q;
  wire [TQ_DEPTH-1:0] alloc = {TQ_DEPTH{accept}} & tail_onehot;
  wire [TQ_DEPTH-1:0] free = {TQ_DEPTH{answer}} & head_onehot;
  wire drain_done = drain_req && drain_ack;
  reg [TQ_DEPTH-1:0] valid;

  // An entry is valid when its distance from the head, modulo the queue
  // size, is below the count.
  always @* begin : p_valid
    integer k;
    reg [TQ_W-1:0] distance;
    for (k = 0; k < TQ_DEPTH; k = k + 1) begin
      distance = TQ_W'(k) - sh_head_q;
      valid[k] = {1'b0, distance} < sh_count_q;
    end
  end

  wire [TQ_DEPTH-1:0] batch_now = drain_on_q ? sh_batch_q : sh_applied_q & ~sh_drained_q & valid;
  wire [TQ_DEPTH-1:0] applied_next = (sh_applied_q |
      ({TQ_DEPTH{seq_job_done && !tgt_job_abort}} & job_onehot)) & ~alloc;
  wire [TQ_DEPTH-1:0] drained_now = sh_drained_q | ({TQ_DEPTH{drain_done}} & batch_now);
  wire [TQ_DEPTH-1:0] drained_next = drained_now & ~alloc;
  wire [TQ_DEPTH-1:0] batch_next = (drain_done ? {TQ_DEPTH{1'b0}} :
      drain_req && !drain_on_q ? batch_now : sh_batch_q) & ~free;

  // limits from the shadow ages, against the TIMEOUT of this cycle
  reg [TQ_DEPTH-1:0] limit_now;
  wire [TQ_DEPTH-1:0] shown_now = sh_shown_q | ({TQ_DEPTH{fab_rsp_tx_valid}} & head_onehot);
  wire tx_held = fab_rsp_tx_valid && !fab_rsp_tx_ready;
  wire job_at_limit = seq_busy_q && |(job_onehot & limit_now);
  wire [TQ_W-1:0] job_distance = sh_job_q - sh_head_q;
  reg [TQ_DEPTH-1:0] late_over;
  reg [TQ_DEPTH-1:0] held;

  always @* begin : p_limit
    integer k;
    for (k = 0; k < TQ_DEPTH; k = k + 1) begin
      limit_now[k] = valid[k] && (sh_limit_q[k] || (!sh_shown_q[k] && !drained_now[k] &&
          reg_timeout != 0 && sh_age_q[k] >= reg_timeout));
      late_over[k] = sh_late_q[k] > LIMIT_WAIT;
    end
  end

  // held by its own or an older job at its limit in the sequencer
  always @* begin : p_held
    integer k;
    reg [TQ_W-1:0] distance;
    for (k = 0; k < TQ_DEPTH; k = k + 1) begin
      distance = TQ_W'(k) - sh_head_q;
      held[k]  = job_at_limit && job_distance <= distance;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_busy_q <= 1'b0;
      sh_bad_q <= {TQ_DEPTH{1'b0}};
      sh_applied_q <= {TQ_DEPTH{1'b0}};
      sh_batch_q <= {TQ_DEPTH{1'b0}};
      sh_drained_q <= {TQ_DEPTH{1'b0}};
      sh_limit_q <= {TQ_DEPTH{1'b0}};
      sh_shown_q <= {TQ_DEPTH{1'b0}};
      sh_count_q <= {(TQ_W + 1) {1'b0}};
      sh_head_q <= {TQ_W{1'b0}};
      sh_tail_q <= {TQ_W{1'b0}};
      sh_job_q <= {TQ_W{1'b0}};
      drain_on_q <= 1'b0;
      drain_low_q <= 1'b0;
      rx_stalled_q <= 1'b0;
      tx_stalled_q <= 1'b0;
    end else begin
      if (job_take) begin
        seq_busy_q <= 1'b1;
        sh_job_q   <= job_entry;
      end else if (seq_job_done) begin
        seq_busy_q <= 1'b0;
      end

      // a drain covers the entries applied before it rose
      if (drain_done) drain_on_q <= 1'b0;
      else if (drain_req) drain_on_q <= 1'b1;
      drain_low_q <= drain_done;

      sh_applied_q <= applied_next;
      sh_drained_q <= drained_next;
      sh_batch_q <= batch_next;
      sh_bad_q <= (sh_bad_q & ~alloc) | ({TQ_DEPTH{rx_bad}} & alloc);
      sh_limit_q <= limit_now & ~alloc;
      sh_shown_q <= shown_now & ~alloc;
      if (accept) begin
        sh_tag_q[sh_tail_q] <= rx_tag;
        sh_tail_q <= sh_tail_q + 1'b1;
      end
      if (answer) sh_head_q <= sh_head_q + 1'b1;
      sh_count_q   <= sh_count_q + {{TQ_W{1'b0}}, accept} - {{TQ_W{1'b0}}, answer};

      rx_stalled_q <= fab_req_rx_valid && !fab_req_rx_ready;
      tx_stalled_q <= fab_rsp_tx_valid && !fab_rsp_tx_ready;
    end
  end

  // Ages count from 1 in the cycle after acceptance and saturate. The late
  // count of an entry runs while it is at its limit and not yet presented.
  always @(posedge clk or negedge rst_n) begin : p_age
    integer k;
    if (!rst_n) begin
      for (k = 0; k < TQ_DEPTH; k = k + 1) begin
        sh_age_q[k]  <= {TIMEOUT_W{1'b0}};
        sh_late_q[k] <= {LATE_W{1'b0}};
      end
    end else begin
      for (k = 0; k < TQ_DEPTH; k = k + 1) begin
        if (alloc[k]) begin
          sh_age_q[k]  <= {{(TIMEOUT_W - 1) {1'b0}}, 1'b1};
          sh_late_q[k] <= {LATE_W{1'b0}};
        end else begin
          if (valid[k] && !(&sh_age_q[k])) sh_age_q[k] <= sh_age_q[k] + 1'b1;
          if (limit_now[k] && !shown_now[k] && !tx_held && !held[k] && !late_over[k])
            sh_late_q[k] <= sh_late_q[k] + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    rx_stalled_msg_q <= fab_req_rx_msg;
    tx_stalled_msg_q <= fab_rsp_tx_msg;
  end

  // environment
  always @* begin
    if (rst_n) begin
      if (rx_stalled_q) assume (fab_req_rx_valid && fab_req_rx_msg == rx_stalled_msg_q);
      if (seq_job_done) assume (seq_busy_q);
      if (drain_ack) assume (drain_req);
    end
  end

  wire head_drained = |(head_onehot & sh_drained_q);
  wire head_bad = |(head_onehot & sh_bad_q);

  always @(posedge clk) begin
    if (rst_n && !first_q) begin
      // queue bounds
      a_count : assert (sh_count_q <= TQ_DEPTH);
      a_ready_room : assert (fab_req_rx_ready == (sh_count_q != TQ_DEPTH));
      a_used : assert (u_tgt.tgt_count_q == sh_count_q && u_tgt.tgt_head_q == sh_head_q);
      // every accepted request is answered once, in order, by this node
      a_answer_queued : assert (!fab_rsp_tx_valid || sh_count_q != 0);
      a_answer_order : assert (!fab_rsp_tx_valid || tx_tag == sh_tag_q[sh_head_q]);
      a_limit_answered : assert (late_over == {TQ_DEPTH{1'b0}});
      a_tx_hold :
      assert (!tx_stalled_q || (fab_rsp_tx_valid && fab_rsp_tx_msg == tx_stalled_msg_q));
      // a done answer only after a drain that covered the entry, an error
      // answer for every malformed request
      a_done_drained : assert (!fab_rsp_tx_valid || fab_rsp_tx_msg[RSP_ERR_BIT] || head_drained);
      a_bad_error : assert (!fab_rsp_tx_valid || !head_bad || fab_rsp_tx_msg[RSP_ERR_BIT]);
      // the drain request is held to its acknowledge and low in the cycle after
      a_drain_held : assert (!drain_on_q || drain_req);
      a_drain_low : assert (!drain_low_q || !drain_req);
      // one job at a time, never from a malformed entry
      a_job_idle : assert (!tgt_job_valid || !seq_busy_q);
      a_job_good :
      assert (!job_take || !(|(({{(TQ_DEPTH - 1) {1'b0}}, 1'b1} << job_entry) & sh_bad_q)));
    end
  end

endmodule
