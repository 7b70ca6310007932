// Bound checker for the VS-stage non-leaf cache

module vt_nlc_chk (
    clk,
    rst_n,
    fe_vld_l1,
    fe_page_l1,
    fe_slot_l1,
    nlc_hit_l2,
    nlc_lvl_l2,
    nlc_ppn_l2,
    ctx_kill,
    ptw_nfill_vld,
    ptw_nfill_slot,
    ptw_nfill_lvl,
    ptw_nfill_page,
    ptw_nfill_ppn
);

  `include "vt_defs.vh"

  // clock and reset
  input clk;
  input rst_n;

  // lookup
  input fe_vld_l1;
  input [PAGE_W-1:0] fe_page_l1;
  input [SLOT_W-1:0] fe_slot_l1;
  input nlc_hit_l2;
  input [1:0] nlc_lvl_l2;
  input [PPN_W-1:0] nlc_ppn_l2;

  // slot kill
  input [SLOTS-1:0] ctx_kill;

  // fill
  input ptw_nfill_vld;
  input [SLOT_W-1:0] ptw_nfill_slot;
  input [1:0] ptw_nfill_lvl;
  input [PAGE_W-1:0] ptw_nfill_page;
  input [PPN_W-1:0] ptw_nfill_ppn;

  // Checks start at the first clock edge seen in reset, because before it
  // every flop, the reset synchronizer included, holds a random value.
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end
  wire check_on = rst_n && reset_seen;

  reg [SLOTS-1:0] kill_q;
  reg lkp_vld_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kill_q <= '0;
      lkp_vld_q <= 1'b0;
    end else begin
      kill_q <= ctx_kill;
      lkp_vld_q <= fe_vld_l1;
    end
  end

  // A kill hides every entry of its slot from lookups in the kill cycle and
  // after it, and a fill of the slot in the kill cycle is lost.
  wire lkp_killed = fe_vld_l1 && (ctx_kill[fe_slot_l1] || kill_q[fe_slot_l1]);

  p_kill_miss :
  assert property (@(posedge clk) disable iff (!check_on) lkp_killed |=> !nlc_hit_l2);

  // hits and fills name a table below any root
  p_hit_lookup :
  assert property (@(posedge clk) disable iff (!check_on) nlc_hit_l2 |-> lkp_vld_q);
  p_hit_level :
  assert property (@(posedge clk) disable iff (!check_on) nlc_hit_l2 |-> nlc_lvl_l2 != 2'd3);
  p_fill_level :
  assert property (@(posedge clk) disable iff (!check_on) ptw_nfill_vld |-> ptw_nfill_lvl != 2'd3);

  always @(posedge clk) begin
    if (check_on) begin
      a_fill_level : assert (!(ptw_nfill_vld && ptw_nfill_lvl == 2'd3));
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */  // tags and data are only passed on
  wire unused = (|fe_page_l1) ^ (|nlc_ppn_l2) ^ (|ptw_nfill_page) ^ (|ptw_nfill_ppn) ^
      (|ptw_nfill_slot);
  /* verilator lint_on UNUSEDSIGNAL */

endmodule

bind vt_nlc vt_nlc_chk #(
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
) u_vt_nlc_chk (
    .clk(clk),
    .rst_n(rst_n),
    .fe_vld_l1(fe_vld_l1),
    .fe_page_l1(fe_page_l1),
    .fe_slot_l1(fe_slot_l1),
    .nlc_hit_l2(nlc_hit_l2),
    .nlc_lvl_l2(nlc_lvl_l2),
    .nlc_ppn_l2(nlc_ppn_l2),
    .ctx_kill(ctx_kill),
    .ptw_nfill_vld(ptw_nfill_vld),
    .ptw_nfill_slot(ptw_nfill_slot),
    .ptw_nfill_lvl(ptw_nfill_lvl),
    .ptw_nfill_page(ptw_nfill_page),
    .ptw_nfill_ppn(ptw_nfill_ppn)
);
