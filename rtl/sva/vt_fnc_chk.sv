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
  input fnc_gfl_vld;
  input fnc_gfl_all;
  input [VMID_W-1:0] fnc_gfl_vmid;
  input fnc_ev_fence;
  input fnc_ev_sweep;

  wire accept = fence_valid && fence_ready;
  wire sop_go = fnc_sop_vld && arr_sop_rdy;
  wire [FT_W+1+VPN_W+1+ASID_W+1+VMID_W-1:0] fence_fields = {
    fence_type,
    fence_addr_valid,
    fence_addr,
    fence_asid_valid,
    fence_asid,
    fence_vmid_valid,
    fence_vmid
  };

  // fence bookkeeping
  reg busy;
  reg presented;
  reg [5:0] wait_age;
  reg [5:0] busy_age;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
      presented <= 1'b0;
      wait_age <= 6'd0;
      busy_age <= 6'd0;
    end else begin
      if (accept) begin
        busy <= 1'b1;
        busy_age <= wait_age + 6'd1;
      end else if (fence_ack) begin
        busy <= 1'b0;
      end else if (busy && busy_age != 6'd63) begin
        busy_age <= busy_age + 6'd1;
      end

      // The count starts with the first presented cycle after the init pass.
      if (accept) begin
        presented <= 1'b0;
        wait_age  <= 6'd0;
      end else if (fence_valid && arr_init_done) begin
        presented <= 1'b1;
        wait_age  <= presented ? wait_age + 6'd1 : 6'd1;
      end
    end
  end

  // retirements of the last three cycles, and stalled handshakes
  reg [2:0] retire_history;
  reg fence_stalled;
  reg [$bits(fence_fields)-1:0] stalled_fields;
  reg sop_stalled;
  reg [SET_W+SLOTS-1:0] stalled_sop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_history <= 3'b000;
      fence_stalled <= 1'b0;
      sop_stalled <= 1'b0;
    end else begin
      retire_history <= {retire_history[1:0], fnc_retire_vld};
      fence_stalled <= fence_valid && !fence_ready;
      sop_stalled <= fnc_sop_vld && !arr_sop_rdy;
    end
  end

  always @(posedge clk) begin
    stalled_fields <= fence_fields;
    stalled_sop <= {fnc_sop_set, fnc_sop_mask};
  end

  // fence handshake
  a_fence_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      fence_stalled |-> fence_valid && fence_fields == stalled_fields);

  a_ready_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) fence_ready |-> arr_init_done);

  a_one_fence :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> !busy);

  a_ack_for_fence :
  assert property (@(posedge clk) disable iff (!rst_n) fence_ack |-> busy);

  a_retire_after_accept :
  assert property (@(posedge clk) disable iff (!rst_n) accept |=> fnc_retire_vld);

  a_retire_once :
  assert property (@(posedge clk) disable iff (!rst_n) fnc_retire_vld |-> $past(accept));

  a_ack_after_pipeline :
  assert property (@(posedge clk) disable iff (!rst_n) fence_ack |-> retire_history == 3'b000);

  a_ack_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) busy |-> busy_age <= ACK_LIMIT);

  a_wait_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) presented |-> wait_age < ACK_LIMIT);

  a_fence_event :
  assert property (@(posedge clk) disable iff (!rst_n) fnc_ev_fence == $past(accept));

  always @(posedge clk) begin
    if (rst_n) begin
      a_one_fence_imm : assert (!(accept && busy));
      a_ack_in_time_imm : assert (!busy || busy_age <= ACK_LIMIT);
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
  assert property (@(posedge clk) disable iff (!rst_n) fnc_sweep_start |-> !in_pass);

  a_sop_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n) fnc_sop_vld |-> in_pass && !fnc_sweep_end);

  a_sop_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      sop_stalled |-> fnc_sop_vld && {fnc_sop_set, fnc_sop_mask} == stalled_sop);

  a_sop_set_once :
  assert property (@(posedge clk) disable iff (!rst_n) sop_go |-> !issued[fnc_sop_set]);

  a_sop_mask_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n)
      fnc_sop_vld |-> fnc_sop_mask != {SLOTS{1'b0}});

  a_done_after_issue :
  assert property (@(posedge clk) disable iff (!rst_n) arr_sop_done |-> done_count < issue_count);

  a_end_all_sets :
  assert property (@(posedge clk) disable iff (!rst_n)
      fnc_sweep_end |-> in_pass && issued == {SETS{1'b1}} && done_count == SETS);

  a_sweep_event :
  assert property (@(posedge clk) disable iff (!rst_n) fnc_ev_sweep == fnc_sweep_end);

  always @(posedge clk) begin
    if (rst_n) begin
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
