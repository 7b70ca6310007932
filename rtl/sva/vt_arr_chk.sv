// Main array checker

module vt_arr_chk (
    clk,
    rst_n,
    fe_req_present,
    fe_vld_l0,
    fe_vpn_l0,
    arr_lkp_rdy,
    arr_init_done,
    fe_vld_l1,
    fe_page_l1,
    fe_slot_l1,
    fe_live_l1,
    fe_tc_l1,
    arr_hit_l2,
    arr_tr_l2,
    ctx_state_all,
    ctx_epoch_all,
    ctx_key_all,
    ctx_gmask_all,
    ptw_fill_vld,
    ptw_fill_walk,
    ptw_fill_page,
    ptw_fill_size,
    ptw_fill_tr,
    ptw_fill_slot,
    ptw_fill_epoch,
    ptw_fill_glob,
    ptw_fill_splinter,
    fe_walk_cancel,
    arr_fill_rdy,
    arr_fill_done,
    arr_fill_done_walk,
    arr_ev_merge,
    arr_ev_alloc,
    arr_splinter_set,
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
    ram_ce,
    ram_we,
    ram_addr,
    ram_wdata,
    rd_go,
    wr_go,
    rd_set,
    op_busy_q,
    op_set_q,
    way_hit_l1
);

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, of which this checker uses a part
  `include "vt_defs.vh"
  /* verilator lint_on UNUSEDPARAM */
  // clock and reset
  input clk;
  input rst_n;

  // lookup
  input fe_req_present;
  input fe_vld_l0;
  input [VPN_W-1:0] fe_vpn_l0;
  input arr_lkp_rdy;
  input arr_init_done;
  input fe_vld_l1;
  input [PAGE_W-1:0] fe_page_l1;
  input [SLOT_W-1:0] fe_slot_l1;
  input fe_live_l1;
  input [TC_W-1:0] fe_tc_l1;
  input arr_hit_l2;
  input [TR_W-1:0] arr_tr_l2;

  // slot state
  input [2*SLOTS-1:0] ctx_state_all;
  input [EPOCH_W*SLOTS-1:0] ctx_epoch_all;
  input [KEY_W*SLOTS-1:0] ctx_key_all;
  input [SLOTS*SLOTS-1:0] ctx_gmask_all;

  // fill
  input ptw_fill_vld;
  input [WALK_W-1:0] ptw_fill_walk;
  input [PAGE_W-1:0] ptw_fill_page;
  input [SIZE_W-1:0] ptw_fill_size;
  input [TR_W-1:0] ptw_fill_tr;
  input [SLOT_W-1:0] ptw_fill_slot;
  input [EPOCH_W-1:0] ptw_fill_epoch;
  input ptw_fill_glob;
  input ptw_fill_splinter;
  input [WALK_ENTRIES-1:0] fe_walk_cancel;
  input arr_fill_rdy;
  input arr_fill_done;
  input [WALK_W-1:0] arr_fill_done_walk;
  input arr_ev_merge;
  input arr_ev_alloc;
  input [SLOTS-1:0] arr_splinter_set;

  // address fence operation
  input fnc_fop_vld;
  input [PAGE_W-1:0] fnc_fop_page;
  input [SLOTS-1:0] fnc_fop_mask;
  input arr_fop_rdy;
  input arr_fop_done;

  // sweep operation
  input fnc_sop_vld;
  input [SET_W-1:0] fnc_sop_set;
  input [SLOTS-1:0] fnc_sop_mask;
  input arr_sop_rdy;
  input arr_sop_done;

  // internal
  localparam OPS = 2;
  localparam EN_S1_BIT = EN_SF_LSB + ((HYP != 0) ? SF_S1 : 0);
  localparam EN_G_BIT = EN_P1_LSB + P1_G;
  localparam BUSY_MAX = 9;
  // Cycles from a fence operation first offered to its write. At most two
  // operations in flight write first, then the fence reads and writes, each
  // step three cycles apart under the one-in-three rule.
  localparam FOP_MAX = 11;

  input ram_ce;
  input ram_we;
  input [SET_W-1:0] ram_addr;
  input [WAYS*RAM_W-1:0] ram_wdata;
  input rd_go;
  input wr_go;
  input [SET_W-1:0] rd_set;
  input [OPS-1:0] op_busy_q;
  input [OPS*SET_W-1:0] op_set_q;
  input [WAYS-1:0] way_hit_l1;

  // Checks start at the first clock edge seen in reset, because before it
  // every flop, the reset synchronizer included, holds a random value.
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end
  wire check_on = rst_n && reset_seen;

  // One entry at most may match any (page, slot). For sharer entries two
  // valid ways with one tag must not share a sharer bit, for tag entries they
  // must not both match one slot's context.
  function automatic logic row_ok(input logic [WAYS*RAM_W-1:0] row);
    logic [EN_W-1:0] a;
    logic [EN_W-1:0] b;
    logic ok;
    ok = 1'b1;
    for (int i = 0; i < WAYS; i++) begin
      for (int j = i + 1; j < WAYS; j++) begin
        a = row[i*RAM_W+:EN_W];
        b = row[j*RAM_W+:EN_W];
        if (a[EN_TAG_LSB+:TAG_W] == b[EN_TAG_LSB+:TAG_W]) begin
          if (DEDUP != 0) begin
            if ((a[EN_SHR_LSB+:SLOTS] & b[EN_SHR_LSB+:SLOTS]) != '0) ok = 1'b0;
          end else if (a[EN_VALID_LSB] && b[EN_VALID_LSB] && ctx_overlap(a, b)) begin
            ok = 1'b0;
          end
        end
      end
    end
    return ok;
  endfunction

  function automatic logic ctx_overlap(input logic [EN_W-1:0] a, input logic [EN_W-1:0] b);
    logic vm_eq;
    vm_eq = 1'b1;
    if (HYP != 0 && DEDUP == 0) begin
      vm_eq = a[EN_V_LSB] == b[EN_V_LSB] &&
          (!a[EN_V_LSB] || a[EN_VMID_LSB+:VMID_W] == b[EN_VMID_LSB+:VMID_W]);
    end
    return vm_eq && a[EN_S1_BIT] == b[EN_S1_BIT] &&
        ((a[EN_OWNER_LSB+:SLOT_W] == b[EN_OWNER_LSB+:SLOT_W] &&
          a[EN_ASID_LSB+:ASID_W] == b[EN_ASID_LSB+:ASID_W]) || a[EN_G_BIT] || b[EN_G_BIT]);
  endfunction

  // set lock
  logic [OPS-1:0] rd_locked;
  always_comb begin
    for (int i = 0; i < OPS; i++) begin
      rd_locked[i] = op_busy_q[i] && op_set_q[i*SET_W+:SET_W] == rd_set;
    end
  end

  // lookup availability history
  logic lkp_rdy_d1;
  logic lkp_rdy_d2;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lkp_rdy_d1 <= 1'b0;
      lkp_rdy_d2 <= 1'b0;
    end else begin
      lkp_rdy_d1 <= arr_lkp_rdy;
      lkp_rdy_d2 <= lkp_rdy_d1;
    end
  end

  wire op_cycle = arr_init_done && !arr_lkp_rdy;
  wire op_write = arr_init_done && ram_ce && ram_we;

  // operations in flight per kind
  logic [2:0] fills_open;
  logic [2:0] fops_open;
  logic [2:0] sops_open;
  logic [3:0] busy_age[OPS];
  logic [4:0] fop_age;

  // fence operation offered or in flight
  wire fop_pending = fnc_fop_vld || fops_open != 0;
  wire fill_or_sop = arr_fill_rdy || arr_sop_rdy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fills_open <= '0;
      fops_open  <= '0;
      sops_open  <= '0;
      for (int i = 0; i < OPS; i++) busy_age[i] <= '0;
      fop_age <= '0;
    end else begin
      fills_open <= fills_open + 3'(arr_fill_rdy) - 3'(arr_fill_done);
      fops_open  <= fops_open + 3'(arr_fop_rdy) - 3'(arr_fop_done);
      sops_open  <= sops_open + 3'(arr_sop_rdy) - 3'(arr_sop_done);
      for (int i = 0; i < OPS; i++) begin
        busy_age[i] <= op_busy_q[i] ? busy_age[i] + 4'd1 : 4'd0;
      end
      if (arr_fop_done) fop_age <= '0;
      else if (arr_init_done && fop_pending && !(&fop_age)) fop_age <= fop_age + 5'd1;
    end
  end

  // one-expression forms
  always @(posedge clk) begin
    if (check_on) begin
      a_one_in_three_imm : assert (!(fe_req_present && op_cycle) || (lkp_rdy_d1 && lkp_rdy_d2));
      a_set_lock_imm : assert (!rd_go || rd_locked == '0);
      a_one_match_imm : assert (!op_write || row_ok(ram_wdata));
      a_one_hit_imm : assert (!(fe_vld_l1 && fe_live_l1) || $onehot0(way_hit_l1));
      a_no_lookup_in_init_imm : assert (arr_init_done || !(arr_lkp_rdy || fe_vld_l0));
      a_fop_first_imm : assert (!fill_or_sop || !fop_pending);
      a_fop_bound_imm : assert (!arr_fop_done || fop_age <= FOP_MAX);
    end
  end

  // SRAM sharing
  a_lookup_needs_rdy :
  assert property (@(posedge clk) disable iff (!check_on) fe_vld_l0 |-> arr_lkp_rdy);
  a_one_in_three :
  assert property (@(posedge clk) disable iff (!check_on) fe_req_present && op_cycle |-> $past(
      arr_lkp_rdy
  ) && $past(
      arr_lkp_rdy, 2
  ));
  a_no_lookup_in_init :
  assert property (@(posedge clk) disable iff (!check_on) !arr_init_done |-> !arr_lkp_rdy);
  a_init_done_stays :
  assert property (@(posedge clk) disable iff (!check_on) arr_init_done |=> arr_init_done);
  a_set_lock :
  assert property (@(posedge clk) disable iff (!check_on) rd_go |-> rd_locked == '0);
  a_one_access :
  assert property (@(posedge clk) disable iff (!check_on) !(rd_go && wr_go));

  // fill handshake
  a_fill_rdy_size :
  assert property (@(posedge clk) disable iff (!check_on)
      arr_fill_rdy |-> ptw_fill_vld && ptw_fill_size == SIZE_4K);
  // A waiting fill may only change after its slot was killed, which the
  // array sees as a new epoch or a slot that is no longer LIVE, or after an
  // address fence cancelled its walk.
  logic [ SLOT_W-1:0] fill_slot_d1;
  logic [EPOCH_W-1:0] fill_epoch_d1;
  logic               fill_cancel_d1;
  always_ff @(posedge clk) begin
    fill_slot_d1   <= ptw_fill_slot;
    fill_epoch_d1  <= ptw_fill_epoch;
    fill_cancel_d1 <= fe_walk_cancel[ptw_fill_walk];
  end
  wire fill_dead_d1 = ctx_epoch_all[fill_slot_d1*EPOCH_W+:EPOCH_W] != fill_epoch_d1 ||
      ctx_state_all[2*fill_slot_d1+:2] != SLOT_LIVE || fill_cancel_d1;

  a_fill_stable :
  assert property (@(posedge clk) disable iff (!check_on)
      ptw_fill_vld && ptw_fill_size == SIZE_4K && !arr_fill_rdy |=>
      !ptw_fill_vld || fill_dead_d1 || $stable(
      {ptw_fill_walk, ptw_fill_page, ptw_fill_size, ptw_fill_tr,
      ptw_fill_slot, ptw_fill_epoch, ptw_fill_glob, ptw_fill_splinter}
  ));
  a_fill_glob_bit :
  assert property (@(posedge clk) disable iff (!check_on)
      arr_fill_rdy |-> ptw_fill_glob == ptw_fill_tr[TR_P1_LSB+P1_G]);
  a_fill_done_open :
  assert property (@(posedge clk) disable iff (!check_on) arr_fill_done |-> fills_open != 0);
  a_fill_events :
  assert property (@(posedge clk) disable iff (!check_on)
      arr_ev_merge || arr_ev_alloc || arr_splinter_set != '0 |-> arr_fill_done);
  a_merge_or_alloc :
  assert property (@(posedge clk) disable iff (!check_on) !(arr_ev_merge && arr_ev_alloc));

  // fence and sweep operations
  a_fop_rdy :
  assert property (@(posedge clk) disable iff (!check_on) arr_fop_rdy |-> fnc_fop_vld);
  a_sop_rdy :
  assert property (@(posedge clk) disable iff (!check_on) arr_sop_rdy |-> fnc_sop_vld);
  a_fop_done_open :
  assert property (@(posedge clk) disable iff (!check_on) arr_fop_done |-> fops_open != 0);
  a_sop_done_open :
  assert property (@(posedge clk) disable iff (!check_on) arr_sop_done |-> sops_open != 0);
  a_fop_first :
  assert property (@(posedge clk) disable iff (!check_on) fill_or_sop |-> !fop_pending);
  a_fop_bound :
  assert property (@(posedge clk) disable iff (!check_on) arr_fop_done |-> fop_age <= FOP_MAX);

  // every operation writes within a bound
  for (genvar i = 0; i < OPS; i++) begin : g_age
    a_op_bound :
    assert property (@(posedge clk) disable iff (!check_on) busy_age[i] <= BUSY_MAX);
  end

  /* verilator lint_off UNUSEDSIGNAL */  // the remaining inputs are checked by other units
  wire unused = ^{fe_vpn_l0, fe_page_l1, fe_slot_l1, fe_tc_l1, arr_hit_l2, arr_tr_l2,
      ctx_key_all, ctx_gmask_all, arr_fill_done_walk,
      fnc_fop_page, fnc_fop_mask, fnc_sop_set, fnc_sop_mask, ram_addr};
  /* verilator lint_on UNUSEDSIGNAL */


  // a fill of a cancelled walk is dropped at its write
  assert property (@(posedge clk) disable iff (!check_on)
      arr_fill_done && fe_walk_cancel[arr_fill_done_walk] |->
      !ram_ce && !arr_ev_alloc && !arr_ev_merge && arr_splinter_set == '0);

endmodule

bind vt_arr vt_arr_chk #(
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
) u_arr_chk (.*);
