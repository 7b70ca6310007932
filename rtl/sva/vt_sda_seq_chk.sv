// Fence sequencer assertions

module vt_sda_seq_chk (
    clk,
    rst_n,
    core_fence_valid,
    core_fence_ready,
    core_fence_type,
    core_fence_addr_valid,
    core_fence_addr,
    core_fence_asid_valid,
    core_fence_asid,
    core_fence_vmid_valid,
    core_fence_vmid,
    core_fence_ack,
    tlb_fence_valid,
    tlb_fence_ready,
    tlb_fence_type,
    tlb_fence_addr_valid,
    tlb_fence_addr,
    tlb_fence_asid_valid,
    tlb_fence_asid,
    tlb_fence_vmid_valid,
    tlb_fence_vmid,
    tlb_fence_ack,
    l1_flush_valid,
    l1_flush_ready,
    l1_flush_type,
    l1_flush_addr_valid,
    l1_flush_addr,
    l1_flush_asid_valid,
    l1_flush_asid,
    l1_flush_vmid_valid,
    l1_flush_vmid,
    l1_flush_ack,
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
    seq_want,
    seq_offer_core
);

  `include "vt_sda_defs.vh"

  // The TLB acknowledges at most 16 cycles after presentation. A hart fence
  // waits for at most one sequencer fence, and the port is free for a cycle
  // between the two.
  localparam TLB_LIMIT = 16;
  localparam CORE_LIMIT = 2 * TLB_LIMIT + 1;
  localparam AGE_W = 7;
  localparam FIELDS_W = FT_W + 1 + VPN_W + 1 + ASID_W + 1 + VMID_W;

  input clk;
  input rst_n;
  input core_fence_valid;
  input core_fence_ready;
  input [FT_W-1:0] core_fence_type;
  input core_fence_addr_valid;
  input [VPN_W-1:0] core_fence_addr;
  input core_fence_asid_valid;
  input [ASID_W-1:0] core_fence_asid;
  input core_fence_vmid_valid;
  input [VMID_W-1:0] core_fence_vmid;
  input core_fence_ack;
  input tlb_fence_valid;
  input tlb_fence_ready;
  input [FT_W-1:0] tlb_fence_type;
  input tlb_fence_addr_valid;
  input [VPN_W-1:0] tlb_fence_addr;
  input tlb_fence_asid_valid;
  input [ASID_W-1:0] tlb_fence_asid;
  input tlb_fence_vmid_valid;
  input [VMID_W-1:0] tlb_fence_vmid;
  input tlb_fence_ack;
  input l1_flush_valid;
  input l1_flush_ready;
  input [FT_W-1:0] l1_flush_type;
  input l1_flush_addr_valid;
  input [VPN_W-1:0] l1_flush_addr;
  input l1_flush_asid_valid;
  input [ASID_W-1:0] l1_flush_asid;
  input l1_flush_vmid_valid;
  input [VMID_W-1:0] l1_flush_vmid;
  input l1_flush_ack;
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
  input seq_want;
  input seq_offer_core;

  // Checks start at the first clock edge seen in reset, because before it
  // every flop, the reset synchronizer included, holds a random value.
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end
  wire check_on = rst_n && reset_seen;

  wire [FIELDS_W-1:0] core_fields = {
    core_fence_type,
    core_fence_addr_valid,
    core_fence_addr,
    core_fence_asid_valid,
    core_fence_asid,
    core_fence_vmid_valid,
    core_fence_vmid
  };
  wire [FIELDS_W-1:0] tlb_fields = {
    tlb_fence_type,
    tlb_fence_addr_valid,
    tlb_fence_addr,
    tlb_fence_asid_valid,
    tlb_fence_asid,
    tlb_fence_vmid_valid,
    tlb_fence_vmid
  };
  wire [FIELDS_W-1:0] l1_fields = {
    l1_flush_type,
    l1_flush_addr_valid,
    l1_flush_addr,
    l1_flush_asid_valid,
    l1_flush_asid,
    l1_flush_vmid_valid,
    l1_flush_vmid
  };
  wire [FIELDS_W+PAGES_W-1:0] job_fields = {
    tgt_job_type,
    tgt_job_addr_valid,
    tgt_job_start,
    tgt_job_asid_valid,
    tgt_job_asid,
    tgt_job_vmid_valid,
    tgt_job_vmid,
    tgt_job_count
  };

  wire tlb_take = tlb_fence_valid && tlb_fence_ready;
  wire core_take = core_fence_valid && core_fence_ready;
  wire seq_take = tlb_take && !seq_offer_core;
  wire l1_take = l1_flush_valid && l1_flush_ready;
  wire job_take = tgt_job_valid && seq_job_ready;

  // port occupancy, tracked from the handshakes
  reg tlb_offered;
  reg offer_core;
  reg tlb_busy;
  reg tlb_core;
  reg last_core;
  reg core_busy;
  reg l1_offered;
  reg l1_busy;
  reg ready_seen;

  wire tlb_new = tlb_fence_valid && !tlb_offered;
  wire seq_new = tlb_new && !seq_offer_core;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tlb_offered <= 1'b0;
      offer_core <= 1'b0;
      tlb_busy <= 1'b0;
      tlb_core <= 1'b0;
      last_core <= 1'b0;
      core_busy <= 1'b0;
      l1_offered <= 1'b0;
      l1_busy <= 1'b0;
      ready_seen <= 1'b0;
    end else begin
      if (tlb_fence_ready) ready_seen <= 1'b1;
      if (tlb_take) begin
        tlb_offered <= 1'b0;
        tlb_busy <= 1'b1;
        tlb_core <= seq_offer_core;
        last_core <= seq_offer_core;
      end else begin
        if (tlb_fence_valid) tlb_offered <= 1'b1;
        if (tlb_fence_ack) tlb_busy <= 1'b0;
      end
      offer_core <= seq_offer_core;
      if (core_take) core_busy <= 1'b1;
      else if (core_fence_ack) core_busy <= 1'b0;
      if (l1_take) begin
        l1_offered <= 1'b0;
        l1_busy <= 1'b1;
      end else begin
        if (l1_flush_valid) l1_offered <= 1'b1;
        if (l1_flush_ack) l1_busy <= 1'b0;
      end
    end
  end

  // stalled handshakes
  reg tlb_stalled;
  reg core_stalled;
  reg l1_stalled;
  reg job_stalled;
  reg [FIELDS_W-1:0] tlb_stalled_fields;
  reg [FIELDS_W-1:0] core_stalled_fields;
  reg [FIELDS_W-1:0] l1_stalled_fields;
  reg [FIELDS_W+PAGES_W-1:0] job_stalled_fields;

  // The hart is reset by rst_n directly, up to two edges before the agent,
  // and may drop its fence then, which also drops the fence on the TLB
  // port. A dropped fence fails only if the agent is not in reset two edges
  // later.
  wire tlb_drop = tlb_stalled && !(tlb_fence_valid && tlb_fields == tlb_stalled_fields);
  wire core_drop = core_stalled && !(core_fence_valid && core_fields == core_stalled_fields);
  reg [1:0] tlb_dropped;
  reg [1:0] core_dropped;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tlb_stalled  <= 1'b0;
      core_stalled <= 1'b0;
      l1_stalled   <= 1'b0;
      job_stalled  <= 1'b0;
      tlb_dropped  <= 2'b00;
      core_dropped <= 2'b00;
    end else begin
      tlb_stalled  <= tlb_fence_valid && !tlb_fence_ready;
      core_stalled <= core_fence_valid && !core_fence_ready;
      l1_stalled   <= l1_flush_valid && !l1_flush_ready;
      job_stalled  <= tgt_job_valid && !seq_job_ready;
      tlb_dropped  <= {tlb_dropped[0], tlb_drop};
      core_dropped <= {core_dropped[0], core_drop};
    end
  end

  always @(posedge clk) begin
    tlb_stalled_fields  <= tlb_fields;
    core_stalled_fields <= core_fields;
    l1_stalled_fields   <= l1_fields;
    job_stalled_fields  <= job_fields;
  end

  a_tlb_hold :
  assert property (@(posedge clk) disable iff (!check_on) !tlb_dropped[1]);

  a_core_hold :
  assert property (@(posedge clk) disable iff (!check_on) !core_dropped[1]);

  a_l1_hold :
  assert property (@(posedge clk) disable iff (!check_on)
      l1_stalled |-> l1_flush_valid && l1_fields == l1_stalled_fields);

  a_job_hold :
  assert property (@(posedge clk) disable iff (!check_on)
      job_stalled |-> tgt_job_valid && job_fields == job_stalled_fields);

  // one fence on the TLB port from its offer to its acknowledge
  a_tlb_one :
  assert property (@(posedge clk) disable iff (!check_on) tlb_fence_valid |-> !tlb_busy);

  a_tlb_ack_open :
  assert property (@(posedge clk) disable iff (!check_on) tlb_fence_ack |-> tlb_busy);

  a_core_ack_open :
  assert property (@(posedge clk) disable iff (!check_on) core_fence_ack |-> core_busy);

  a_core_ack_route :
  assert property (@(posedge clk) disable iff (!check_on)
      core_fence_ack == (tlb_fence_ack && tlb_busy && tlb_core));

  a_core_through :
  assert property (@(posedge clk) disable iff (!check_on)
      seq_offer_core |-> core_fence_valid && tlb_fence_valid && tlb_fields == core_fields &&
      core_fence_ready == tlb_fence_ready);

  a_core_ready_own :
  assert property (@(posedge clk) disable iff (!check_on) core_fence_ready |-> seq_offer_core);

  // A hart fence that the hart drops in its reset also ends the offer, so
  // this too fails only if the agent is not in reset two edges later.
  wire offer_lost = tlb_offered && !(tlb_fence_valid && seq_offer_core == offer_core);
  reg [1:0] offer_lost_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) offer_lost_q <= 2'b00;
    else offer_lost_q <= {offer_lost_q[0], offer_lost};
  end

  a_offer_keeps_owner :
  assert property (@(posedge clk) disable iff (!check_on) !offer_lost_q[1]);

  // no fence waits at a free port
  a_port_used :
  assert property (@(posedge clk) disable iff (!check_on)
      !tlb_offered && !tlb_busy && (core_fence_valid || seq_want) |-> tlb_fence_valid);

  // At a free port with both waiting, the hart goes first unless the last
  // fence was its own.
  a_tie :
  assert property (@(posedge clk) disable iff (!check_on)
      !tlb_offered && !tlb_busy && core_fence_valid && seq_want |-> seq_offer_core == !last_core);

  // fences of the other side while one side waits
  reg core_waiting;
  reg seq_waiting;
  reg [1:0] core_waits_for;
  reg [1:0] seq_waits_for;

  wire seq_on_port = (tlb_offered && !offer_core) || (tlb_busy && !tlb_core);
  wire core_on_port = (tlb_offered && offer_core) || (tlb_busy && tlb_core);
  wire core_new = tlb_new && seq_offer_core;
  wire core_wait_now = core_fence_valid && !core_on_port && !seq_offer_core;
  wire [1:0] core_waits_now = (core_waiting ? core_waits_for : {1'b0, seq_on_port}) +
      {1'b0, seq_new};
  wire [1:0] seq_waits_now = (seq_waiting ? seq_waits_for : {1'b0, core_on_port}) +
      {1'b0, core_new};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_waiting <= 1'b0;
      seq_waiting <= 1'b0;
      core_waits_for <= 2'd0;
      seq_waits_for <= 2'd0;
    end else begin
      core_waiting <= core_wait_now;
      seq_waiting <= seq_want && !seq_new;
      core_waits_for <= core_wait_now ? core_waits_now : 2'd0;
      seq_waits_for <= seq_want && !seq_new ? seq_waits_now : 2'd0;
    end
  end

  a_core_waits_one :
  assert property (@(posedge clk) disable iff (!check_on) core_wait_now |-> core_waits_now <= 2'd1);

  a_seq_waits_one :
  assert property (@(posedge clk) disable iff (!check_on)
      seq_want && !seq_new |-> seq_waits_now <= 2'd1);

  // hart fence bound, once the TLB has come out of its init pass
  reg [AGE_W-1:0] core_age;
  reg [AGE_W-1:0] tlb_age;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_age <= {AGE_W{1'b0}};
      tlb_age  <= {AGE_W{1'b0}};
    end else begin
      if (core_fence_ack || !ready_seen) core_age <= {AGE_W{1'b0}};
      else if ((core_fence_valid || core_busy) && !(&core_age)) core_age <= core_age + 1'b1;
      if (tlb_fence_ack || !ready_seen) tlb_age <= {AGE_W{1'b0}};
      else if ((tlb_fence_valid || tlb_busy) && !(&tlb_age)) tlb_age <= tlb_age + 1'b1;
    end
  end

  a_tlb_in_time :
  assert property (@(posedge clk) disable iff (!check_on) tlb_fence_ack |-> tlb_age <= TLB_LIMIT);

  a_core_in_time :
  assert property (@(posedge clk) disable iff (!check_on) core_fence_ack |-> core_age <= CORE_LIMIT);

  // jobs
  reg job_on;
  reg job_aborted;
  reg [FT_W-1:0] job_type;
  reg job_addr_valid;
  reg [ASID_W+VMID_W+1:0] job_ids;
  reg [VPN_W-1:0] job_page;
  reg [PAGES_W:0] job_expect;
  reg [PAGES_W:0] job_sent;
  reg [PAGES_W:0] job_flushed;
  reg [PAGES_W:0] job_l1_acked;
  reg l1_credit;
  reg l1_of_job;
  reg [VPN_W-1:0] acked_page;

  wire seq_ack = tlb_fence_ack && tlb_busy && !tlb_core;
  wire l1_new = l1_flush_valid && !l1_offered;
  wire l1_ack_of_job = l1_flush_ack && l1_busy && l1_of_job;
  wire [FIELDS_W-1:0] job_fence = {job_type, job_addr_valid, job_page, job_ids};
  wire [FIELDS_W-1:0] job_flush = {job_type, job_addr_valid, acked_page, job_ids};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_on <= 1'b0;
      job_aborted <= 1'b0;
      job_expect <= 'd0;
      job_sent <= 'd0;
      job_flushed <= 'd0;
      job_l1_acked <= 'd0;
      l1_credit <= 1'b0;
      l1_of_job <= 1'b0;
    end else begin
      if (job_take) begin
        job_on <= 1'b1;
        job_aborted <= 1'b0;
        job_expect <= tgt_job_addr_valid ? {1'b0, tgt_job_count} : 'd1;
        job_sent <= 'd0;
        job_flushed <= 'd0;
        job_l1_acked <= 'd0;
      end else begin
        if (seq_job_done) job_on <= 1'b0;
        if (tgt_job_abort && job_on) job_aborted <= 1'b1;
        if (seq_take) job_sent <= job_sent + 1'b1;
        if (l1_new) job_flushed <= job_flushed + 1'b1;
        if (l1_ack_of_job) job_l1_acked <= job_l1_acked + 1'b1;
      end
      if (l1_new) l1_of_job <= 1'b1;
      else if (seq_job_done) l1_of_job <= 1'b0;
      if (tgt_job_abort) l1_credit <= 1'b0;
      else if (seq_ack) l1_credit <= 1'b1;
      else if (l1_new) l1_credit <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (job_take) begin
      job_type <= tgt_job_type;
      job_addr_valid <= tgt_job_addr_valid;
      job_ids <= {tgt_job_asid_valid, tgt_job_asid, tgt_job_vmid_valid, tgt_job_vmid};
      job_page <= tgt_job_start;
    end else if (seq_ack) begin
      job_page <= job_page + 1'b1;
    end
    if (seq_ack) acked_page <= job_page;
  end

  a_job_one :
  assert property (@(posedge clk) disable iff (!check_on) job_take |-> !job_on);

  a_done_for_job :
  assert property (@(posedge clk) disable iff (!check_on) seq_job_done |-> job_on);

  a_seq_fence_in_job :
  assert property (@(posedge clk) disable iff (!check_on)
      seq_new |-> job_on && !tgt_job_abort && job_sent < job_expect);

  a_seq_fence_page :
  assert property (@(posedge clk) disable iff (!check_on)
      tlb_fence_valid && !seq_offer_core |-> tlb_fields == job_fence);

  // A job ends in the cycle of its last acknowledge.
  wire [PAGES_W:0] job_l1_acked_now = job_l1_acked + {{PAGES_W{1'b0}}, l1_ack_of_job};

  a_done_complete :
  assert property (@(posedge clk) disable iff (!check_on)
      seq_job_done && !job_aborted && !tgt_job_abort |->
      job_sent == job_expect && job_flushed == job_expect && job_l1_acked_now == job_expect);

  // An aborted job ends with the acknowledge of its fence on the port. That
  // fence was presented before the abort, so the wait is one below the TLB's.
  reg [AGE_W-1:0] abort_wait;
  wire abort_open = tgt_job_abort && job_on && !seq_job_done && ready_seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) abort_wait <= {AGE_W{1'b0}};
    else if (!abort_open) abort_wait <= {AGE_W{1'b0}};
    else if (!(&abort_wait)) abort_wait <= abort_wait + 1'b1;
  end

  a_abort_ends :
  assert property (@(posedge clk) disable iff (!check_on) abort_wait <= TLB_LIMIT - 1);

  a_done_no_fence :
  assert property (@(posedge clk) disable iff (!check_on)
      seq_job_done |-> !(seq_on_port && !seq_ack) && !(tlb_fence_valid && !seq_offer_core));

  // one L1 flush outstanding, each after the TLB acknowledge of its page
  a_l1_one :
  assert property (@(posedge clk) disable iff (!check_on) l1_flush_valid |-> !l1_busy);

  a_l1_ack_open :
  assert property (@(posedge clk) disable iff (!check_on) l1_flush_ack |-> l1_busy);

  a_l1_after_ack :
  assert property (@(posedge clk) disable iff (!check_on)
      l1_new |-> l1_credit && !tgt_job_abort && l1_fields == job_flush);

  a_l1_credit_one :
  assert property (@(posedge clk) disable iff (!check_on) seq_ack && !tgt_job_abort |-> !l1_credit);

endmodule

bind vt_sda_seq vt_sda_seq_chk #(
    .NODES(NODES),
    .OPS(OPS),
    .CQ_DEPTH(CQ_DEPTH),
    .TQ_DEPTH(TQ_DEPTH),
    .PAGES_W(PAGES_W),
    .GEN_W(GEN_W),
    .TIMEOUT_W(TIMEOUT_W),
    .RANGE_MAX_RESET(RANGE_MAX_RESET),
    .TIMEOUT_RESET(TIMEOUT_RESET)
) u_vt_sda_seq_chk (.*);
