// Fence and sweep engine assertions

module vt_fnc_chk (
    clk,
    rst_n,
    fence_valid,
    fence_ready,
    fence_type,
    fence_addr_valid,
    fence_addr,
    fence_asid_valid,
    fence_asid,
    fence_vmid_valid,
    fence_vmid,
    fence_ack,
    arr_init_done,
    fnc_fq_type,
    fnc_fq_asid_vld,
    fnc_fq_asid,
    fnc_fq_vmid_vld,
    fnc_fq_vmid,
    ctx_fmatch,
    fnc_retire_vld,
    fnc_retire_mask,
    ctx_state_all,
    ctx_splinter,
    fnc_sweep_start,
    fnc_sweep_end,
    fnc_fop_vld,
    fnc_fop_page,
    fnc_fop_mask,
    arr_fop_rdy,
    arr_fop_done,
    fnc_sop_vld,
    fnc_sop_set,
    fnc_sop_mask,
    arr_sop_rdy,
    arr_sop_done,
    fnc_spc_vld,
    fnc_spc_page,
    fnc_spc_mask,
    fnc_afence_vld,
    fnc_afence_page,
    fnc_afence_mask,
    fnc_stale_mark,
    fe_fence_stale,
    fnc_gfl_vld,
    fnc_gfl_all,
    fnc_gfl_vmid,
    fnc_ev_fence,
    fnc_ev_sweep
);

  `include "vt_defs.vh"

  localparam ACK_LIMIT = 16;

  input clk;
  input rst_n;
  input fence_valid;
  input fence_ready;
  input [FT_W-1:0] fence_type;
  input fence_addr_valid;
  input [VPN_W-1:0] fence_addr;
  input fence_asid_valid;
  input [ASID_W-1:0] fence_asid;
  input fence_vmid_valid;
  input [VMID_W-1:0] fence_vmid;
  input fence_ack;
  input arr_init_done;
  input [FT_W-1:0] fnc_fq_type;
  input fnc_fq_asid_vld;
  input [ASID_W-1:0] fnc_fq_asid;
  input fnc_fq_vmid_vld;
  input [VMID_W-1:0] fnc_fq_vmid;
  input [SLOTS-1:0] ctx_fmatch;
  input fnc_retire_vld;
  input [SLOTS-1:0] fnc_retire_mask;
  input [2*SLOTS-1:0] ctx_state_all;
  input [SLOTS-1:0] ctx_splinter;
  input fnc_sweep_start;
  input fnc_sweep_end;
  input fnc_fop_vld;
  input [PAGE_W-1:0] fnc_fop_page;
  input [SLOTS-1:0] fnc_fop_mask;
  input arr_fop_rdy;
  input arr_fop_done;
  input fnc_sop_vld;
  input [SET_W-1:0] fnc_sop_set;
  input [SLOTS-1:0] fnc_sop_mask;
  input arr_sop_rdy;
  input arr_sop_done;
  input fnc_spc_vld;
  input [PAGE_W-1:0] fnc_spc_page;
  input [SLOTS-1:0] fnc_spc_mask;
  input fnc_afence_vld;
  input [PAGE_W-1:0] fnc_afence_page;
  input [SLOTS-1:0] fnc_afence_mask;
  input fnc_stale_mark;
  input fe_fence_stale;
  input fnc_gfl_vld;
  input fnc_gfl_all;
  input [VMID_W-1:0] fnc_gfl_vmid;
  input fnc_ev_fence;
  input fnc_ev_sweep;

  // Checks start at the first clock edge seen in reset, because before it
  // every flop, the reset synchronizer included, holds a random value.
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end
  wire check_on = rst_n && reset_seen;

  wire accept = fence_valid && fence_ready;
  wire sop_go = fnc_sop_vld && arr_sop_rdy;
  wire fop_go = fnc_fop_vld && arr_fop_rdy;
  wire exact_in = fence_addr_valid &&
      (fence_type == FT_SFENCE || (HYP != 0 && fence_type == FT_HVVMA));
  wire gvma_in = HYP != 0 && fence_type == FT_HGVMA;
  wire slot_change = fnc_retire_vld || fnc_spc_vld;
  wire [FT_W+1+VPN_W+1+ASID_W+1+VMID_W-1:0] fence_fields = {
    fence_type,
    fence_addr_valid,
    fence_addr,
    fence_asid_valid,
    fence_asid,
    fence_vmid_valid,
    fence_vmid
  };

  reg [SLOTS-1:0] live;

  always @* begin
    for (int i = 0; i < SLOTS; i++) live[i] = ctx_state_all[2*i+:2] == SLOT_LIVE;
  end

  // fence bookkeeping
  reg busy;
  reg presented;
  reg [5:0] wait_age;
  reg [5:0] busy_age;
  reg exact;
  reg gvma;
  reg step1;
  reg step2;
  reg [1:0] fop_takes;
  reg [1:0] fop_writes;
  reg fop_open;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
      presented <= 1'b0;
      wait_age <= 6'd0;
      busy_age <= 6'd0;
      exact <= 1'b0;
      gvma <= 1'b0;
      step1 <= 1'b0;
      step2 <= 1'b0;
      fop_takes <= 2'd0;
      fop_writes <= 2'd0;
      fop_open <= 1'b0;
    end else begin
      if (accept) begin
        busy <= 1'b1;
        busy_age <= wait_age + 6'd1;
        exact <= exact_in;
        gvma <= gvma_in;
      end else if (fence_ack) begin
        busy <= 1'b0;
      end else if (busy && busy_age != 6'd63) begin
        busy_age <= busy_age + 6'd1;
      end
      step1 <= accept;
      step2 <= step1;

      // The count starts with the first presented cycle after the init pass.
      if (accept) begin
        presented <= 1'b0;
        wait_age  <= 6'd0;
      end else if (fence_valid && arr_init_done) begin
        presented <= 1'b1;
        wait_age  <= presented ? wait_age + 6'd1 : 6'd1;
      end

      // set operations of the fence in progress
      if (accept) begin
        fop_takes  <= {1'b0, fop_go};
        fop_writes <= 2'd0;
      end else begin
        if (fop_go && fop_takes != 2'd3) fop_takes <= fop_takes + 2'd1;
        if (arr_fop_done && fop_writes != 2'd3) fop_writes <= fop_writes + 2'd1;
      end
      if (fop_go) fop_open <= 1'b1;
      else if (arr_fop_done) fop_open <= 1'b0;
    end
  end

  // changes of the last cycles, and stalled handshakes
  reg [2:0] change_history;
  reg [1:0] fop_history;
  reg fence_stalled;
  reg [$bits(fence_fields)-1:0] stalled_fields;
  reg fop_stalled;
  reg [PAGE_W+SLOTS-1:0] stalled_fop;
  reg sop_stalled;
  reg [SET_W+SLOTS-1:0] stalled_sop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      change_history <= 3'b000;
      fop_history <= 2'b00;
      fence_stalled <= 1'b0;
      fop_stalled <= 1'b0;
      sop_stalled <= 1'b0;
    end else begin
      change_history <= {change_history[1:0], slot_change};
      fop_history <= {fop_history[0], arr_fop_done};
      fence_stalled <= fence_valid && !fence_ready;
      fop_stalled <= fnc_fop_vld && !arr_fop_rdy;
      sop_stalled <= fnc_sop_vld && !arr_sop_rdy;
    end
  end

  reg [ SLOTS-1:0] accept_mask;
  reg [PAGE_W-1:0] accept_page;

  always @(posedge clk) begin
    if (accept) accept_mask <= ctx_fmatch;
    if (accept) accept_page <= fence_addr[PAGE_W-1:0];
    stalled_fields <= fence_fields;
    stalled_fop <= {fnc_fop_page, fnc_fop_mask};
    stalled_sop <= {fnc_sop_set, fnc_sop_mask};
  end

  // fence handshake
  a_fence_hold :
  assert property (@(posedge clk) disable iff (!check_on)
      fence_stalled |-> fence_valid && fence_fields == stalled_fields);

  a_ready_after_init :
  assert property (@(posedge clk) disable iff (!check_on) fence_ready |-> arr_init_done);

  a_one_fence :
  assert property (@(posedge clk) disable iff (!check_on) accept |-> !busy);

  a_ack_for_fence :
  assert property (@(posedge clk) disable iff (!check_on) fence_ack |-> busy);

  a_fence_event :
  assert property (@(posedge clk) disable iff (!check_on) fnc_ev_fence == $past(accept));

  // A fence without an address retires its targets in the cycle after the
  // accept. An address fence advances no epoch there and has its walks
  // compared instead.
  a_retire_after_accept :
  assert property (@(posedge clk) disable iff (!check_on)
      step1 && !exact |-> fnc_retire_vld && fnc_retire_mask == ctx_fmatch);

  a_retire_steps :
  assert property (@(posedge clk) disable iff (!check_on)
      fnc_retire_vld |-> (step1 && !exact) || (step2 && exact));

  a_afence_step :
  assert property (@(posedge clk) disable iff (!check_on) fnc_afence_vld == (step1 && exact));

  a_afence_fields :
  assert property (@(posedge clk) disable iff (!check_on)
      fnc_afence_vld |-> fnc_afence_page == accept_page && fnc_afence_mask == accept_mask);

  // an address fence retires splintered targets only
  a_exact_retires_splinters :
  assert property (@(posedge clk) disable iff (!check_on)
      fnc_retire_vld && step2 && exact |->
      (fnc_retire_mask & ~(ctx_splinter & live)) == {SLOTS{1'b0}});

  a_exact_splinters_all :
  assert property (@(posedge clk) disable iff (!check_on)
      step2 && exact |-> fnc_retire_mask == (ctx_fmatch & ctx_splinter & live));

  // exactly one set operation per address fence, none for other fences
  a_fop_in_fence :
  assert property (@(posedge clk) disable iff (!check_on)
      fnc_fop_vld |-> (accept && exact_in) || (busy && exact));

  a_fop_hold :
  assert property (@(posedge clk) disable iff (!check_on)
      fop_stalled |-> fnc_fop_vld && {fnc_fop_page, fnc_fop_mask} == stalled_fop);

  a_fop_page :
  assert property (@(posedge clk) disable iff (!check_on)
      accept && fnc_fop_vld |-> fnc_fop_page == fence_addr[PAGE_W-1:0] &&
      fnc_fop_mask == ctx_fmatch);

  a_fop_one :
  assert property (@(posedge clk) disable iff (!check_on)
      fence_ack |-> fop_takes == {1'b0, exact} && fop_writes == {1'b0, exact});

  a_fop_done_once :
  assert property (@(posedge clk) disable iff (!check_on) arr_fop_done |-> fop_open);

  // superpage clear and G-stage flush with the epoch advance
  a_spc_exact :
  assert property (@(posedge clk) disable iff (!check_on)
      fnc_spc_vld |-> step1 && exact && fnc_spc_mask == accept_mask);

  a_spc_for_exact :
  assert property (@(posedge clk) disable iff (!check_on) step1 && exact |-> fnc_spc_vld);

  a_gfl_with_retire :
  assert property (@(posedge clk) disable iff (!check_on)
      fnc_gfl_vld |-> fnc_retire_vld && step1 && gvma);

  a_gfl_for_gvma :
  assert property (@(posedge clk) disable iff (!check_on) step1 && gvma |-> fnc_gfl_vld);

  // Acknowledge once lookups from before the last change have left L3. No
  // lookup is accepted in the cycle of the set write, so two cycles after it
  // are enough there.
  a_ack_after_pipeline :
  assert property (@(posedge clk) disable iff (!check_on)
      fence_ack |-> change_history == 3'b000 && fop_history == 2'b00 && !slot_change &&
      !arr_fop_done && !fop_open && !step1 && !step2);

  a_ack_in_time :
  assert property (@(posedge clk) disable iff (!check_on) busy |-> busy_age <= ACK_LIMIT);

  // The marking window runs from P+2, or P+3 after a splinter retirement
  // alone, to P+5, and only for a fence with targets.
  wire mark_cause = (fnc_retire_vld && fnc_retire_mask != '0) ||
      (fnc_afence_vld && fnc_afence_mask != '0);
  reg [2:0] step_age;
  reg mark_seen;
  reg mark_before;
  reg cause_before;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_age <= 3'd0;
      mark_seen <= 1'b0;
      mark_before <= 1'b0;
      cause_before <= 1'b0;
    end else begin
      if (accept) step_age <= 3'd1;
      else if (step_age != 3'd0 && step_age != 3'd7) step_age <= step_age + 3'd1;
      if (accept) mark_seen <= 1'b0;
      else if (fnc_stale_mark) mark_seen <= 1'b1;
      mark_before  <= fnc_stale_mark;
      cause_before <= mark_cause;
    end
  end

  a_mark_window :
  assert property (@(posedge clk) disable iff (!check_on)
      fnc_stale_mark |-> busy && step_age >= 3'd2 && step_age <= 3'd5);

  a_mark_to_end :
  assert property (@(posedge clk) disable iff (!check_on)
      busy && mark_seen && step_age >= 3'd3 && step_age <= 3'd5 |-> fnc_stale_mark);

  a_mark_opens :
  assert property (@(posedge clk) disable iff (!check_on) mark_cause |=> fnc_stale_mark);

  a_mark_cause :
  assert property (@(posedge clk) disable iff (!check_on)
      fnc_stale_mark && !mark_before |-> cause_before);

  // No marked request is left when the acknowledge rises: the front end
  // keeps fe_fence_stale equal to "some request is marked", and the
  // acknowledge comes after the window and with none left.
  a_ack_no_stale :
  assert property (@(posedge clk) disable iff (!check_on)
      fence_ack |-> !fe_fence_stale && !fnc_stale_mark && !mark_before);

  a_wait_in_time :
  assert property (@(posedge clk) disable iff (!check_on) presented |-> wait_age < ACK_LIMIT);

  always @(posedge clk) begin
    if (check_on) begin
      a_one_fence_imm : assert (!(accept && busy));
      a_ack_in_time_imm : assert (!busy || busy_age <= ACK_LIMIT);
      a_ack_no_stale_imm : assert (!fence_ack || (!fe_fence_stale && !fnc_stale_mark));
      a_fop_one_imm : assert (!fence_ack || fop_takes == {1'b0, exact});
      a_exact_keeps_imm :
      assert (!(fnc_retire_vld && step2 && exact) ||
              (fnc_retire_mask & ~(ctx_splinter & live)) == {SLOTS{1'b0}});
    end
  end

  // sweep passes
  reg in_pass;
  reg [SETS-1:0] issued;
  reg [SET_W+1:0] issue_count;
  reg [SET_W+1:0] done_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_pass <= 1'b0;
      issued <= {SETS{1'b0}};
      issue_count <= 'd0;
      done_count <= 'd0;
    end else begin
      if (fnc_sweep_start) begin
        in_pass <= 1'b1;
        issued <= {SETS{1'b0}};
        issue_count <= 'd0;
        done_count <= 'd0;
      end else begin
        if (fnc_sweep_end) in_pass <= 1'b0;
        if (sop_go) begin
          issued[fnc_sop_set] <= 1'b1;
          issue_count <= issue_count + 1'b1;
        end
        if (arr_sop_done) done_count <= done_count + 1'b1;
      end
    end
  end

  a_start_idle :
  assert property (@(posedge clk) disable iff (!check_on) fnc_sweep_start |-> !in_pass);

  a_sop_in_pass :
  assert property (@(posedge clk) disable iff (!check_on) fnc_sop_vld |-> in_pass && !fnc_sweep_end);

  a_sop_hold :
  assert property (@(posedge clk) disable iff (!check_on)
      sop_stalled |-> fnc_sop_vld && {fnc_sop_set, fnc_sop_mask} == stalled_sop);

  a_sop_set_once :
  assert property (@(posedge clk) disable iff (!check_on) sop_go |-> !issued[fnc_sop_set]);

  a_sop_mask_nonzero :
  assert property (@(posedge clk) disable iff (!check_on)
      fnc_sop_vld |-> fnc_sop_mask != {SLOTS{1'b0}});

  a_done_after_issue :
  assert property (@(posedge clk) disable iff (!check_on) arr_sop_done |-> done_count < issue_count);

  a_end_all_sets :
  assert property (@(posedge clk) disable iff (!check_on)
      fnc_sweep_end |-> in_pass && issued == {SETS{1'b1}} && done_count == SETS);

  a_sweep_event :
  assert property (@(posedge clk) disable iff (!check_on) fnc_ev_sweep == fnc_sweep_end);

  always @(posedge clk) begin
    if (check_on) begin
      a_end_all_sets_imm : assert (!fnc_sweep_end || (in_pass && done_count == SETS));
    end
  end

endmodule

bind vt_fnc vt_fnc_chk #(
    .DEDUP(DEDUP),
    .HYP(HYP),
    .SETS(SETS),
    .WAYS(WAYS),
    .SP_ENTRIES(SP_ENTRIES),
    .SLOTS(SLOTS),
    .WALKS(WALKS),
    .GTLB_ENTRIES(GTLB_ENTRIES),
    .NLC_ENTRIES(NLC_ENTRIES),
    .ID_W(ID_W)
) u_vt_fnc_chk (.*);
