// Formal top for the fence sequencer

module vt_sda_seq_formal (
    clk,
    rst_n,
    core_fence_valid,
    core_fence_type,
    core_fence_addr_valid,
    core_fence_addr,
    core_fence_asid_valid,
    core_fence_asid,
    core_fence_vmid_valid,
    core_fence_vmid,
    tlb_fence_ready,
    tlb_fence_ack,
    l1_flush_ready,
    l1_flush_ack,
    tgt_job_valid,
    tgt_job_type,
    tgt_job_asid_valid,
    tgt_job_asid,
    tgt_job_vmid_valid,
    tgt_job_vmid,
    tgt_job_addr_valid,
    tgt_job_start,
    tgt_job_count,
    tgt_job_abort
);

  `include "vt_sda_defs.vh"

  // The TLB acknowledges at most 16 cycles after it takes a fence, and takes
  // one whenever it is idle, so a hart fence is acknowledged within 33.
  localparam TLB_LIMIT = 16;
  localparam CORE_LIMIT = 2 * TLB_LIMIT + 1;
  localparam FIELDS_W = FT_W + 1 + VPN_W + 1 + ASID_W + 1 + VMID_W;

  input clk;
  input rst_n;
  input core_fence_valid;
  input [FT_W-1:0] core_fence_type;
  input core_fence_addr_valid;
  input [VPN_W-1:0] core_fence_addr;
  input core_fence_asid_valid;
  input [ASID_W-1:0] core_fence_asid;
  input core_fence_vmid_valid;
  input [VMID_W-1:0] core_fence_vmid;
  input tlb_fence_ready;
  input tlb_fence_ack;
  input l1_flush_ready;
  input l1_flush_ack;
  input tgt_job_valid;
  input [FT_W-1:0] tgt_job_type;
  input tgt_job_asid_valid;
  input [ASID_W-1:0] tgt_job_asid;
  input tgt_job_vmid_valid;
  input [VMID_W-1:0] tgt_job_vmid;
  input tgt_job_addr_valid;
  input [VPN_W-1:0] tgt_job_start;
  input [PAGES_W-1:0] tgt_job_count;
  input tgt_job_abort;

  wire core_fence_ready;
  wire core_fence_ack;
  wire tlb_fence_valid;
  wire [FT_W-1:0] tlb_fence_type;
  wire tlb_fence_addr_valid;
  wire [VPN_W-1:0] tlb_fence_addr;
  wire tlb_fence_asid_valid;
  wire [ASID_W-1:0] tlb_fence_asid;
  wire tlb_fence_vmid_valid;
  wire [VMID_W-1:0] tlb_fence_vmid;
  wire l1_flush_valid;
  wire [FT_W-1:0] l1_flush_type;
  wire l1_flush_addr_valid;
  wire [VPN_W-1:0] l1_flush_addr;
  wire l1_flush_asid_valid;
  wire [ASID_W-1:0] l1_flush_asid;
  wire l1_flush_vmid_valid;
  wire [VMID_W-1:0] l1_flush_vmid;
  wire seq_job_ready;
  wire seq_job_done;

  vt_sda_seq #(
      .NODES(NODES),
      .OPS(OPS),
      .CQ_DEPTH(CQ_DEPTH),
      .TQ_DEPTH(TQ_DEPTH),
      .PAGES_W(PAGES_W),
      .GEN_W(GEN_W),
      .TIMEOUT_W(TIMEOUT_W),
      .RANGE_MAX_RESET(RANGE_MAX_RESET),
      .TIMEOUT_RESET(TIMEOUT_RESET)
  ) u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .core_fence_valid(core_fence_valid),
      .core_fence_ready(core_fence_ready),
      .core_fence_type(core_fence_type),
      .core_fence_addr_valid(core_fence_addr_valid),
      .core_fence_addr(core_fence_addr),
      .core_fence_asid_valid(core_fence_asid_valid),
      .core_fence_asid(core_fence_asid),
      .core_fence_vmid_valid(core_fence_vmid_valid),
      .core_fence_vmid(core_fence_vmid),
      .core_fence_ack(core_fence_ack),
      .tlb_fence_valid(tlb_fence_valid),
      .tlb_fence_ready(tlb_fence_ready),
      .tlb_fence_type(tlb_fence_type),
      .tlb_fence_addr_valid(tlb_fence_addr_valid),
      .tlb_fence_addr(tlb_fence_addr),
      .tlb_fence_asid_valid(tlb_fence_asid_valid),
      .tlb_fence_asid(tlb_fence_asid),
      .tlb_fence_vmid_valid(tlb_fence_vmid_valid),
      .tlb_fence_vmid(tlb_fence_vmid),
      .tlb_fence_ack(tlb_fence_ack),
      .l1_flush_valid(l1_flush_valid),
      .l1_flush_ready(l1_flush_ready),
      .l1_flush_type(l1_flush_type),
      .l1_flush_addr_valid(l1_flush_addr_valid),
      .l1_flush_addr(l1_flush_addr),
      .l1_flush_asid_valid(l1_flush_asid_valid),
      .l1_flush_asid(l1_flush_asid),
      .l1_flush_vmid_valid(l1_flush_vmid_valid),
      .l1_flush_vmid(l1_flush_vmid),
      .l1_flush_ack(l1_flush_ack),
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
      .seq_job_done(seq_job_done)
  );

  // reset in the first cycle
  reg first_q = 1'b1;

  always @(posedge clk) first_q <= 1'b0;

  always @* begin
    if (first_q) assume (!rst_n);
  end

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

  wire tlb_take = tlb_fence_valid && tlb_fence_ready;
  wire core_take = core_fence_valid && core_fence_ready;
  wire l1_take = l1_flush_valid && l1_flush_ready;
  wire job_take = tgt_job_valid && seq_job_ready;

  // port bookkeeping from the handshakes
  reg tlb_busy_q;
  reg tlb_core_q;
  reg [5:0] tlb_age_q;
  reg core_busy_q;
  reg core_stalled_q;
  reg [FIELDS_W-1:0] core_stalled_fields_q;
  reg tlb_stalled_q;
  reg [FIELDS_W-1:0] tlb_stalled_fields_q;
  reg l1_busy_q;
  reg l1_stalled_q;
  reg [FIELDS_W-1:0] l1_stalled_fields_q;
  reg job_on_q;
  reg job_stalled_q;
  reg abort_q;
  reg [5:0] core_age_q;
  reg core_waiting_q;
  reg [1:0] core_waits_for_q;
  reg seq_waiting_q;
  reg [1:0] seq_waits_for_q;
  reg [1:0] l1_credit_q;
  reg [5:0] abort_wait_q;

  wire seq_ack = tlb_fence_ack && tlb_busy_q && !tlb_core_q;
  wire l1_new = l1_flush_valid && !l1_stalled_q;

  // The sequencer's own wish for the port is not seen at the ports.
  wire seq_want = u_seq.seq_want;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tlb_busy_q <= 1'b0;
      tlb_core_q <= 1'b0;
      tlb_age_q <= 6'd0;
      core_busy_q <= 1'b0;
      core_stalled_q <= 1'b0;
      tlb_stalled_q <= 1'b0;
      l1_busy_q <= 1'b0;
      l1_stalled_q <= 1'b0;
      job_on_q <= 1'b0;
      job_stalled_q <= 1'b0;
      abort_q <= 1'b0;
      core_age_q <= 6'd0;
      core_waiting_q <= 1'b0;
      core_waits_for_q <= 2'd0;
      seq_waiting_q <= 1'b0;
      seq_waits_for_q <= 2'd0;
      l1_credit_q <= 2'd0;
      abort_wait_q <= 6'd0;
    end else begin
      if (tlb_take) begin
        tlb_busy_q <= 1'b1;
        tlb_core_q <= core_take;
        tlb_age_q  <= 6'd1;
      end else if (tlb_fence_ack) begin
        tlb_busy_q <= 1'b0;
      end else if (tlb_busy_q && tlb_age_q != 6'd63) begin
        tlb_age_q <= tlb_age_q + 6'd1;
      end
      if (core_take) core_busy_q <= 1'b1;
      else if (core_fence_ack) core_busy_q <= 1'b0;
      core_stalled_q <= core_fence_valid && !core_fence_ready;
      tlb_stalled_q  <= tlb_fence_valid && !tlb_fence_ready;
      if (l1_take) l1_busy_q <= 1'b1;
      else if (l1_flush_ack) l1_busy_q <= 1'b0;
      l1_stalled_q <= l1_flush_valid && !l1_flush_ready;
      if (job_take) job_on_q <= 1'b1;
      else if (seq_job_done) job_on_q <= 1'b0;
      job_stalled_q <= tgt_job_valid && !seq_job_ready;
      abort_q <= tgt_job_abort && !seq_job_done;
      if (tgt_job_abort && !seq_job_done && abort_wait_q != 6'd63)
        abort_wait_q <= abort_wait_q + 6'd1;
      else if (!tgt_job_abort || seq_job_done) abort_wait_q <= 6'd0;

      // hart fence age from presentation to acknowledge
      if (core_fence_ack) core_age_q <= 6'd0;
      else if ((core_fence_valid || core_busy_q) && core_age_q != 6'd63)
        core_age_q <= core_age_q + 6'd1;

      // sequencer fences taken while the hart waits
      core_waiting_q <= core_fence_valid && !core_take;
      if (!(core_fence_valid && !core_take)) core_waits_for_q <= 2'd0;
      else if (!core_waiting_q)
        core_waits_for_q <= {1'b0, tlb_busy_q && !tlb_core_q} + {1'b0, tlb_take};
      else if (tlb_take && core_waits_for_q != 2'd3) core_waits_for_q <= core_waits_for_q + 2'd1;

      // pages acknowledged by the TLB and not yet offered to the L1 side
      if (tgt_job_abort) l1_credit_q <= 2'd0;
      else if (seq_ack && !l1_new && l1_credit_q != 2'd3) l1_credit_q <= l1_credit_q + 2'd1;
      else if (l1_new && !seq_ack && l1_credit_q != 2'd0) l1_credit_q <= l1_credit_q - 2'd1;

      // hart fences taken while the sequencer waits
      seq_waiting_q <= seq_want && !(tlb_take && !core_take);
      if (!(seq_want && !(tlb_take && !core_take))) seq_waits_for_q <= 2'd0;
      else if (!seq_waiting_q)
        seq_waits_for_q <= {1'b0, tlb_busy_q && tlb_core_q} + {1'b0, core_take};
      else if (core_take && seq_waits_for_q != 2'd3) seq_waits_for_q <= seq_waits_for_q + 2'd1;
    end
  end

  always @(posedge clk) begin
    core_stalled_fields_q <= core_fields;
    tlb_stalled_fields_q  <= tlb_fields;
    l1_stalled_fields_q   <= l1_fields;
  end

  // environment
  always @* begin
    if (rst_n) begin
      // the hart holds its fence and sends one at a time
      if (core_stalled_q) assume (core_fence_valid && core_fields == core_stalled_fields_q);
      if (core_busy_q) assume (!core_fence_valid);
      // the TLB takes a fence whenever idle and acknowledges within its limit
      assume (tlb_fence_ready == !tlb_busy_q);
      if (tlb_fence_ack) assume (tlb_busy_q);
      if (tlb_busy_q && tlb_age_q == TLB_LIMIT) assume (tlb_fence_ack);
      // the L1 side acknowledges only a flush it took
      if (l1_flush_ack) assume (l1_busy_q);
      // the target holds its job, and an abort lasts until the job ends
      if (job_stalled_q) assume (tgt_job_valid);
      if (tgt_job_abort) assume (job_on_q);
      if (abort_q) assume (tgt_job_abort);
    end
  end

  always @(posedge clk) begin
    if (rst_n && !first_q) begin
      // one fence on the TLB port, held until taken
      a_tlb_one : assert (!(tlb_fence_valid && tlb_busy_q));
      a_tlb_hold :
      assert (!tlb_stalled_q || (tlb_fence_valid && tlb_fields == tlb_stalled_fields_q));
      // the hart's fence goes through unchanged, and its acknowledge comes back
      a_core_through : assert (!core_take || (tlb_take && tlb_fields == core_fields));
      a_ack_route : assert (core_fence_ack == (tlb_fence_ack && tlb_busy_q && tlb_core_q));
      // the hart waits for at most one sequencer fence, and so for 33 cycles
      a_core_waits_one : assert (core_waits_for_q <= 2'd1);
      a_core_in_time : assert (!core_fence_ack || core_age_q <= CORE_LIMIT);
      a_core_bounded : assert (core_age_q <= CORE_LIMIT);
      // the sequencer waits for at most one hart fence
      a_seq_waits_one : assert (seq_waits_for_q <= 2'd1);
      // one L1 flush outstanding, held until taken
      a_one_flush : assert (!(l1_flush_valid && l1_busy_q));
      // each flush follows a TLB acknowledge, and at most one page waits
      a_flush_after_ack : assert (!l1_new || l1_credit_q != 2'd0);
      a_one_page_waits : assert (l1_credit_q <= 2'd1);
      a_l1_hold : assert (!l1_stalled_q || (l1_flush_valid && l1_fields == l1_stalled_fields_q));
      // jobs
      a_done_in_job : assert (!seq_job_done || job_on_q);
      a_ready_idle : assert (seq_job_ready == !job_on_q);
      // An aborted job ends with the acknowledge of its fence on the port. That
      // fence was presented before the abort, so the wait is one below the TLB's.
      a_abort_ends : assert (abort_wait_q <= TLB_LIMIT - 1);
    end
  end

endmodule
