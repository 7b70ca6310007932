// Bound checker for the G-stage TLB

module vt_gtlb_chk (
    clk,
    rst_n,
    ptw_grl_vmid,
    ptw_grl_gpn,
    gtlb_grl_hit,
    gtlb_grl_ppn,
    gtlb_grl_perm,
    ptw_glk_vmid,
    ptw_glk_gpn,
    gtlb_glk_hit,
    gtlb_glk_ppn,
    gtlb_glk_perm,
    gtlb_glk_size,
    ptw_gfill_vld,
    ptw_gfill_vmid,
    ptw_gfill_gpn,
    ptw_gfill_size,
    ptw_gfill_ppn,
    ptw_gfill_perm,
    fnc_gfl_vld,
    fnc_gfl_all,
    fnc_gfl_vmid
);

  `include "vt_defs.vh"

  // clock and reset
  input clk;
  input rst_n;

  // root lookup in L2
  input [VMID_W-1:0] ptw_grl_vmid;
  input [PAGE_W-1:0] ptw_grl_gpn;
  input gtlb_grl_hit;
  input [PPN_W-1:0] gtlb_grl_ppn;
  input [P2_WIDTH-1:0] gtlb_grl_perm;

  // check-cycle lookup
  input [VMID_W-1:0] ptw_glk_vmid;
  input [PAGE_W-1:0] ptw_glk_gpn;
  input gtlb_glk_hit;
  input [PPN_W-1:0] gtlb_glk_ppn;
  input [P2_WIDTH-1:0] gtlb_glk_perm;
  input [SIZE_W-1:0] gtlb_glk_size;

  // fill
  input ptw_gfill_vld;
  input [VMID_W-1:0] ptw_gfill_vmid;
  input [PAGE_W-1:0] ptw_gfill_gpn;
  input [SIZE_W-1:0] ptw_gfill_size;
  input [PPN_W-1:0] ptw_gfill_ppn;
  input [P2_WIDTH-1:0] ptw_gfill_perm;

  // flush
  input fnc_gfl_vld;
  input fnc_gfl_all;
  input [VMID_W-1:0] fnc_gfl_vmid;

  // Checks start at the first clock edge seen in reset, because before it
  // every flop, the reset synchronizer included, holds a random value.
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end
  wire check_on = rst_n && reset_seen;

  wire grl_flushed = fnc_gfl_vld && (fnc_gfl_all || fnc_gfl_vmid == ptw_grl_vmid);
  wire glk_flushed = fnc_gfl_vld && (fnc_gfl_all || fnc_gfl_vmid == ptw_glk_vmid);

  reg gfl_q;
  reg gfl_all_q;
  reg [VMID_W-1:0] gfl_vmid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gfl_q <= 1'b0;
    end else begin
      gfl_q <= fnc_gfl_vld;
    end
  end

  always @(posedge clk) begin
    gfl_all_q  <= fnc_gfl_all;
    gfl_vmid_q <= fnc_gfl_vmid;
  end

  // a flush hides its VMID from the flush cycle on
  always @(posedge clk) begin
    if (check_on) begin
      a_flush_glk : assert (!(glk_flushed && gtlb_glk_hit));
      a_flush_grl : assert (!(grl_flushed && gtlb_grl_hit));
    end
  end

  p_flush_glk :
  assert property (@(posedge clk) disable iff (!check_on) glk_flushed |-> !gtlb_glk_hit);
  p_flush_grl :
  assert property (@(posedge clk) disable iff (!check_on) grl_flushed |-> !gtlb_grl_hit);
  p_flushed_after :
  assert property (@(posedge clk) disable iff (!check_on)
      gfl_q && (gfl_all_q || gfl_vmid_q == ptw_glk_vmid) |-> !gtlb_glk_hit);

  // The walker fills only after a miss on the same key, so no two entries
  // ever hold one leaf.
  p_fill_after_miss :
  assert property (@(posedge clk) disable iff (!check_on)
      ptw_gfill_vld |-> !gtlb_glk_hit && ptw_glk_vmid == ptw_gfill_vmid &&
      ptw_glk_gpn == ptw_gfill_gpn);

  // sizes and alignment
  p_fill_size :
  assert property (@(posedge clk) disable iff (!check_on)
      ptw_gfill_vld |-> ptw_gfill_size == SIZE_4K || ptw_gfill_size == SIZE_2M ||
      ptw_gfill_size == SIZE_1G);
  p_fill_aligned :
  assert property (@(posedge clk) disable iff (!check_on)
      ptw_gfill_vld && ptw_gfill_size != SIZE_4K |-> ptw_gfill_ppn[8:0] == 9'd0 &&
      (ptw_gfill_size != SIZE_1G || ptw_gfill_ppn[17:9] == 9'd0));
  p_hit_size :
  assert property (@(posedge clk) disable iff (!check_on)
      gtlb_glk_hit |-> gtlb_glk_size == SIZE_4K || gtlb_glk_size == SIZE_2M ||
      gtlb_glk_size == SIZE_1G);
  p_hit_offset_2m :
  assert property (@(posedge clk) disable iff (!check_on)
      gtlb_glk_hit && gtlb_glk_size == SIZE_2M |-> gtlb_glk_ppn[8:0] == ptw_glk_gpn[8:0]);
  p_hit_offset_1g :
  assert property (@(posedge clk) disable iff (!check_on)
      gtlb_glk_hit && gtlb_glk_size == SIZE_1G |-> gtlb_glk_ppn[17:0] == ptw_glk_gpn[17:0]);

  /* verilator lint_off UNUSEDSIGNAL */  // the root answer and the fill permissions are only passed on
  wire unused = (|gtlb_grl_ppn) ^ (|gtlb_grl_perm) ^ (|gtlb_glk_perm) ^ (|ptw_gfill_perm);
  /* verilator lint_on UNUSEDSIGNAL */

endmodule

bind vt_gtlb vt_gtlb_chk #(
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
) u_vt_gtlb_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ptw_grl_vmid(ptw_grl_vmid),
    .ptw_grl_gpn(ptw_grl_gpn),
    .gtlb_grl_hit(gtlb_grl_hit),
    .gtlb_grl_ppn(gtlb_grl_ppn),
    .gtlb_grl_perm(gtlb_grl_perm),
    .ptw_glk_vmid(ptw_glk_vmid),
    .ptw_glk_gpn(ptw_glk_gpn),
    .gtlb_glk_hit(gtlb_glk_hit),
    .gtlb_glk_ppn(gtlb_glk_ppn),
    .gtlb_glk_perm(gtlb_glk_perm),
    .gtlb_glk_size(gtlb_glk_size),
    .ptw_gfill_vld(ptw_gfill_vld),
    .ptw_gfill_vmid(ptw_gfill_vmid),
    .ptw_gfill_gpn(ptw_gfill_gpn),
    .ptw_gfill_size(ptw_gfill_size),
    .ptw_gfill_ppn(ptw_gfill_ppn),
    .ptw_gfill_perm(ptw_gfill_perm),
    .fnc_gfl_vld(fnc_gfl_vld),
    .fnc_gfl_all(fnc_gfl_all),
    .fnc_gfl_vmid(fnc_gfl_vmid)
);
