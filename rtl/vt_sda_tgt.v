// Shootdown target. Requests from other agents wait in a queue of TQ_DEPTH
// entries, each kept until its answer leaves. Well-formed entries go to the
// fence sequencer one at a time in queue order, a drain covers the batch of
// entries applied before it started, and answers leave in queue order. An
// entry that outlives its limit is answered with an error, once no TLB fence
// of it is left on the port.

module vt_sda_tgt (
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

  // clock, reset and strap
  input clk;
  input rst_n;
  input [NODE_W-1:0] node_id;

  // configuration
  input [TIMEOUT_W-1:0] reg_timeout;

  // fabric requests in
  input fab_req_rx_valid;
  output fab_req_rx_ready;
  input [REQ_W-1:0] fab_req_rx_msg;

  // fabric answers out
  output fab_rsp_tx_valid;
  input fab_rsp_tx_ready;
  output [RSP_W-1:0] fab_rsp_tx_msg;

  // jobs to the sequencer
  output tgt_job_valid;
  input seq_job_ready;
  output [FT_W-1:0] tgt_job_type;
  output tgt_job_asid_valid;
  output [ASID_W-1:0] tgt_job_asid;
  output tgt_job_vmid_valid;
  output [VMID_W-1:0] tgt_job_vmid;
  output tgt_job_addr_valid;
  output [VPN_W-1:0] tgt_job_start;
  output [PAGES_W-1:0] tgt_job_count;
  output tgt_job_abort;
  input seq_job_done;

  // hart drain
  output drain_req;
  input drain_ack;

  // event
  output tgt_err_limit;

  localparam [TQ_W:0] TQ_FULL = TQ_DEPTH;
  localparam [TQ_W-1:0] TQ_ONE = 1;
  localparam TAG_W = NODE_W + GEN_W + OP_W;
  localparam JOB_W = FT_W + 1 + ASID_W + 1 + VMID_W + 1 + VPN_W + PAGES_W;

  // queue pointers
  reg [TQ_W:0] tgt_count_q;
  reg [TQ_W-1:0] tgt_head_q;
  reg [TQ_W-1:0] tgt_tail_q;
  reg [TQ_W:0] tgt_todo_q;
  reg [TQ_W-1:0] tgt_next_q;

  // entry state
  reg [TQ_DEPTH-1:0] tgt_used_q;
  reg [TQ_DEPTH-1:0] tgt_bad_q;
  reg [TQ_DEPTH-1:0] tgt_queued_q;
  reg [TQ_DEPTH-1:0] tgt_applied_q;
  reg [TQ_DEPTH-1:0] tgt_batch_q;
  reg [TQ_DEPTH-1:0] tgt_drained_q;
  reg [TQ_DEPTH-1:0] tgt_limit_q;
  reg [TIMEOUT_W-1:0] tgt_age_q[0:TQ_DEPTH-1];

  // entry fields, written at acceptance and read while the entry is used
  reg [TAG_W-1:0] tgt_tag_q[0:TQ_DEPTH-1];
  reg [JOB_W-1:0] tgt_job_q[0:TQ_DEPTH-1];

  // sequencer, drain and answer stage
  reg tgt_busy_q;
  reg [TQ_W-1:0] tgt_seq_q;
  reg tgt_drain_q;
  reg tgt_rsp_valid_q;
  reg [RSP_W-1:0] tgt_rsp_msg_q;
  reg tgt_limit_ev_q;

  // acceptance
  wire tgt_accept = fab_req_rx_valid && fab_req_rx_ready;
  wire [FT_W-1:0] tgt_rx_type = fab_req_rx_msg[REQ_TYPE_LSB+:FT_W];
  wire tgt_rx_bad = tgt_rx_type == FT_RESERVED ||
      (tgt_rx_type == FT_HVVMA && !fab_req_rx_msg[REQ_VMID_VALID_BIT]);
  wire [TAG_W-1:0] tgt_rx_tag = {
    fab_req_rx_msg[REQ_SRC_LSB+:NODE_W],
    fab_req_rx_msg[REQ_GEN_LSB+:GEN_W],
    fab_req_rx_msg[REQ_OP_LSB+:OP_W]
  };
  wire [JOB_W-1:0] tgt_rx_job = {
    tgt_rx_type,
    fab_req_rx_msg[REQ_ASID_VALID_BIT],
    fab_req_rx_msg[REQ_ASID_LSB+:ASID_W],
    fab_req_rx_msg[REQ_VMID_VALID_BIT],
    fab_req_rx_msg[REQ_VMID_LSB+:VMID_W],
    fab_req_rx_msg[REQ_ADDR_VALID_BIT],
    fab_req_rx_msg[REQ_START_LSB+:VPN_W],
    fab_req_rx_msg[REQ_COUNT_LSB+:PAGES_W]
  };

  wire [TQ_DEPTH-1:0] tgt_tail_onehot = {{(TQ_DEPTH - 1) {1'b0}}, 1'b1} << tgt_tail_q;
  wire [TQ_DEPTH-1:0] tgt_head_onehot = {{(TQ_DEPTH - 1) {1'b0}}, 1'b1} << tgt_head_q;
  wire [TQ_DEPTH-1:0] tgt_alloc = {TQ_DEPTH{tgt_accept}} & tgt_tail_onehot;

  // Ready comes from the count alone, gated by the reset so that it is low
  // in reset and high in the first cycle out of it.
  assign fab_req_rx_ready = rst_n && tgt_count_q != TQ_FULL;

  // an entry is freed when its answer leaves
  wire tgt_rsp_take = tgt_rsp_valid_q && fab_rsp_tx_ready;
  wire [TQ_DEPTH-1:0] tgt_free = {TQ_DEPTH{tgt_rsp_take}} & tgt_head_onehot;

  // drain acknowledge, limits and answers, per entry
  wire tgt_drain_done = tgt_drain_q && drain_ack;
  wire tgt_timeout_on = reg_timeout != {TIMEOUT_W{1'b0}};
  wire [TQ_DEPTH-1:0] tgt_drained_now = tgt_drained_q | ({TQ_DEPTH{tgt_drain_done}} & tgt_batch_q);
  wire [TQ_DEPTH-1:0] tgt_seq_onehot = {{(TQ_DEPTH - 1) {1'b0}}, 1'b1} << tgt_seq_q;
  wire [TQ_DEPTH-1:0] tgt_in_seq = {TQ_DEPTH{tgt_busy_q}} & tgt_seq_onehot;
  reg [TQ_DEPTH-1:0] tgt_limit_now;

  always @* begin : p_limit
    integer i;
    for (i = 0; i < TQ_DEPTH; i = i + 1) begin
      tgt_limit_now[i] = tgt_used_q[i] && (tgt_limit_q[i] ||
          (!tgt_drained_now[i] && tgt_timeout_on && tgt_age_q[i] >= reg_timeout));
    end
  end

  // An entry may be answered once drained, malformed, or at its limit with
  // none of its fences on the TLB port.
  wire [TQ_DEPTH-1:0] tgt_due = tgt_used_q &
      (tgt_drained_now | tgt_bad_q | (tgt_limit_now & ~tgt_in_seq));

  // jobs in queue order, passing over malformed entries and those at their
  // limit one a cycle
  wire tgt_next_some = tgt_todo_q != {(TQ_W + 1) {1'b0}};
  wire tgt_next_queued = tgt_queued_q[tgt_next_q];
  wire tgt_next_skip = tgt_next_some && (!tgt_next_queued || tgt_limit_now[tgt_next_q]);

  assign tgt_job_valid = !tgt_busy_q && tgt_next_some && tgt_next_queued &&
      !tgt_limit_now[tgt_next_q];
  assign {tgt_job_type,
          tgt_job_asid_valid,
          tgt_job_asid,
          tgt_job_vmid_valid,
          tgt_job_vmid,
          tgt_job_addr_valid,
          tgt_job_start,
          tgt_job_count} = tgt_job_q[tgt_next_q];

  wire tgt_job_take = tgt_job_valid && seq_job_ready;
  wire tgt_next_step = tgt_job_take || tgt_next_skip;

  assign tgt_job_abort = tgt_busy_q && tgt_limit_now[tgt_seq_q];

  // The sequencer ends a job in the cycle of its last acknowledge, so the
  // entry counts as applied for a drain decided in that cycle.
  wire [TQ_DEPTH-1:0] tgt_applied_now = tgt_applied_q |
      ({TQ_DEPTH{seq_job_done && !tgt_job_abort}} & tgt_seq_onehot);
  wire [TQ_DEPTH-1:0] tgt_to_drain = tgt_used_q & tgt_applied_now & ~tgt_drained_q & ~tgt_free;
  wire tgt_drain_start = !tgt_drain_q && (|tgt_to_drain);

  // answer stage: the head once it is due, and the entry behind it while the
  // head's answer leaves
  wire [TQ_W-1:0] tgt_send = tgt_rsp_valid_q ? tgt_head_q + TQ_ONE : tgt_head_q;
  wire tgt_rsp_load = (!tgt_rsp_valid_q || fab_rsp_tx_ready) && tgt_due[tgt_send];
  wire tgt_send_err = tgt_bad_q[tgt_send] || tgt_limit_now[tgt_send];
  wire [NODE_W-1:0] tgt_send_src;
  wire [GEN_W-1:0] tgt_send_gen;
  wire [OP_W-1:0] tgt_send_op;

  assign {tgt_send_src, tgt_send_gen, tgt_send_op} = tgt_tag_q[tgt_send];

  wire [TQ_DEPTH-1:0] tgt_next_onehot = {{(TQ_DEPTH - 1) {1'b0}}, 1'b1} << tgt_next_q;

  // pointers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tgt_count_q <= {(TQ_W + 1) {1'b0}};
      tgt_head_q  <= {TQ_W{1'b0}};
      tgt_tail_q  <= {TQ_W{1'b0}};
      tgt_todo_q  <= {(TQ_W + 1) {1'b0}};
      tgt_next_q  <= {TQ_W{1'b0}};
    end else begin
      tgt_count_q <= tgt_count_q + {{TQ_W{1'b0}}, tgt_accept} - {{TQ_W{1'b0}}, tgt_rsp_take};
      tgt_todo_q  <= tgt_todo_q + {{TQ_W{1'b0}}, tgt_accept} - {{TQ_W{1'b0}}, tgt_next_step};
      if (tgt_accept) tgt_tail_q <= tgt_tail_q + TQ_ONE;
      if (tgt_rsp_take) tgt_head_q <= tgt_head_q + TQ_ONE;
      if (tgt_next_step) tgt_next_q <= tgt_next_q + TQ_ONE;
    end
  end

  // entry flags
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tgt_used_q <= {TQ_DEPTH{1'b0}};
      tgt_bad_q <= {TQ_DEPTH{1'b0}};
      tgt_queued_q <= {TQ_DEPTH{1'b0}};
      tgt_applied_q <= {TQ_DEPTH{1'b0}};
      tgt_drained_q <= {TQ_DEPTH{1'b0}};
      tgt_limit_q <= {TQ_DEPTH{1'b0}};
    end else begin
      tgt_used_q <= (tgt_used_q & ~tgt_free) | tgt_alloc;
      tgt_bad_q <= (tgt_bad_q & ~tgt_alloc) | ({TQ_DEPTH{tgt_rx_bad}} & tgt_alloc);
      tgt_queued_q <= (tgt_queued_q & ~({TQ_DEPTH{tgt_next_step}} & tgt_next_onehot)) |
          ({TQ_DEPTH{!tgt_rx_bad}} & tgt_alloc);
      tgt_applied_q <= tgt_applied_now & ~tgt_alloc;
      tgt_drained_q <= tgt_drained_now & ~tgt_alloc;
      tgt_limit_q <= tgt_limit_now & ~tgt_alloc;
    end
  end

  // Ages count from 1 in the cycle after acceptance and stop at the top.
  always @(posedge clk or negedge rst_n) begin : p_age
    integer i;
    if (!rst_n) begin
      for (i = 0; i < TQ_DEPTH; i = i + 1) tgt_age_q[i] <= {TIMEOUT_W{1'b0}};
    end else begin
      for (i = 0; i < TQ_DEPTH; i = i + 1) begin
        if (tgt_alloc[i]) begin
          tgt_age_q[i] <= {{(TIMEOUT_W - 1) {1'b0}}, 1'b1};
        end else if (tgt_used_q[i] && !(&tgt_age_q[i])) begin
          tgt_age_q[i] <= tgt_age_q[i] + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (tgt_accept) begin
      tgt_tag_q[tgt_tail_q] <= tgt_rx_tag;
      tgt_job_q[tgt_tail_q] <= tgt_rx_job;
    end
  end

  // job in the sequencer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tgt_busy_q <= 1'b0;
      tgt_seq_q  <= {TQ_W{1'b0}};
    end else begin
      if (tgt_job_take) begin
        tgt_busy_q <= 1'b1;
        tgt_seq_q  <= tgt_next_q;
      end else if (seq_job_done) begin
        tgt_busy_q <= 1'b0;
      end
    end
  end

  // A batch bit is cleared when its entry is freed, so that a request that
  // reuses the entry is never drained by the running drain.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tgt_drain_q <= 1'b0;
      tgt_batch_q <= {TQ_DEPTH{1'b0}};
    end else begin
      if (tgt_drain_start) begin
        tgt_drain_q <= 1'b1;
        tgt_batch_q <= tgt_to_drain;
      end else if (tgt_drain_done) begin
        tgt_drain_q <= 1'b0;
        tgt_batch_q <= {TQ_DEPTH{1'b0}};
      end else begin
        tgt_batch_q <= tgt_batch_q & ~tgt_free;
      end
    end
  end

  assign drain_req = tgt_drain_q;

  // answer stage
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tgt_rsp_valid_q <= 1'b0;
      tgt_rsp_msg_q   <= {RSP_W{1'b0}};
      tgt_limit_ev_q  <= 1'b0;
    end else begin
      if (tgt_rsp_load) begin
        tgt_rsp_valid_q <= 1'b1;
        tgt_rsp_msg_q   <= {tgt_send_err, tgt_send_op, tgt_send_gen, node_id, tgt_send_src};
      end else if (tgt_rsp_take) begin
        tgt_rsp_valid_q <= 1'b0;
      end
      tgt_limit_ev_q <= tgt_rsp_load && tgt_limit_now[tgt_send] && !tgt_bad_q[tgt_send];
    end
  end

  assign fab_rsp_tx_valid = tgt_rsp_valid_q;
  assign fab_rsp_tx_msg = tgt_rsp_msg_q;
  assign tgt_err_limit = tgt_limit_ev_q;

endmodule
