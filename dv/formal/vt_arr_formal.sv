// Formal top for the main array

module vt_arr_formal (
    clk,
    rst_n,
    fe_req_present,
    fe_vpn_l0,
    fe_slot_l1,
    fe_live_l1,
    fe_tc_l1,
    ctx_state_all,
    ctx_epoch_all,
    ctx_key_all,
    ctx_gmask_all,
    ptw_fill_vld,
    ptw_fill_walk,
    fe_walk_cancel,
    ptw_fill_page,
    ptw_fill_size,
    ptw_fill_tr,
    ptw_fill_slot,
    ptw_fill_epoch,
    ptw_fill_glob,
    ptw_fill_splinter,
    fnc_fop_vld,
    fnc_fop_page,
    fnc_fop_mask,
    fnc_sop_vld,
    fnc_sop_set,
    fnc_sop_mask
);

  `include "vt_defs.vh"

  localparam OPS = 2;
  localparam EN_S1_BIT = EN_SF_LSB + ((HYP != 0) ? SF_S1 : 0);
  localparam EN_G_BIT = EN_P1_LSB + P1_G;

  input clk;
  input rst_n;
  input fe_req_present;
  input [VPN_W-1:0] fe_vpn_l0;
  input [SLOT_W-1:0] fe_slot_l1;
  input fe_live_l1;
  input [TC_W-1:0] fe_tc_l1;
  input [2*SLOTS-1:0] ctx_state_all;
  input [EPOCH_W*SLOTS-1:0] ctx_epoch_all;
  input [KEY_W*SLOTS-1:0] ctx_key_all;
  input [SLOTS*SLOTS-1:0] ctx_gmask_all;
  input ptw_fill_vld;
  input [WALK_W-1:0] ptw_fill_walk;
  input [WALK_ENTRIES-1:0] fe_walk_cancel;
  input [PAGE_W-1:0] ptw_fill_page;
  input [SIZE_W-1:0] ptw_fill_size;
  input [TR_W-1:0] ptw_fill_tr;
  input [SLOT_W-1:0] ptw_fill_slot;
  input [EPOCH_W-1:0] ptw_fill_epoch;
  input ptw_fill_glob;
  input ptw_fill_splinter;
  input fnc_fop_vld;
  input [PAGE_W-1:0] fnc_fop_page;
  input [SLOTS-1:0] fnc_fop_mask;
  input fnc_sop_vld;
  input [SET_W-1:0] fnc_sop_set;
  input [SLOTS-1:0] fnc_sop_mask;

  wire fe_vld_l0;
  wire arr_lkp_rdy;
  wire arr_init_done;
  wire arr_hit_l2;
  wire [TR_W-1:0] arr_tr_l2;
  wire arr_fill_rdy;
  wire arr_fill_done;
  wire [WALK_W-1:0] arr_fill_done_walk;
  wire arr_ev_merge;
  wire arr_ev_alloc;
  wire [SLOTS-1:0] arr_splinter_set;
  wire arr_fop_rdy;
  wire arr_fop_done;
  wire arr_sop_rdy;
  wire arr_sop_done;

  // lookup pipeline as the front end drives it
  reg fe_vld_l1;
  reg [PAGE_W-1:0] fe_page_l1;

  assign fe_vld_l0 = fe_req_present && arr_lkp_rdy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) fe_vld_l1 <= 1'b0;
    else fe_vld_l1 <= fe_vld_l0;
  end

  always @(posedge clk) begin
    if (fe_vld_l0) fe_page_l1 <= fe_vpn_l0[PAGE_W-1:0];
  end

  vt_arr #(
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
  ) u_arr (
      .clk(clk),
      .rst_n(rst_n),
      .fe_req_present(fe_req_present),
      .fe_vld_l0(fe_vld_l0),
      .fe_vpn_l0(fe_vpn_l0),
      .arr_lkp_rdy(arr_lkp_rdy),
      .arr_init_done(arr_init_done),
      .fe_vld_l1(fe_vld_l1),
      .fe_page_l1(fe_page_l1),
      .fe_slot_l1(fe_slot_l1),
      .fe_live_l1(fe_live_l1),
      .fe_tc_l1(fe_tc_l1),
      .arr_hit_l2(arr_hit_l2),
      .arr_tr_l2(arr_tr_l2),
      .ctx_state_all(ctx_state_all),
      .ctx_epoch_all(ctx_epoch_all),
      .ctx_key_all(ctx_key_all),
      .ctx_gmask_all(ctx_gmask_all),
      .ptw_fill_vld(ptw_fill_vld),
      .ptw_fill_walk(ptw_fill_walk),
      .ptw_fill_page(ptw_fill_page),
      .ptw_fill_size(ptw_fill_size),
      .ptw_fill_tr(ptw_fill_tr),
      .ptw_fill_slot(ptw_fill_slot),
      .ptw_fill_epoch(ptw_fill_epoch),
      .ptw_fill_glob(ptw_fill_glob),
      .ptw_fill_splinter(ptw_fill_splinter),
      .fe_walk_cancel(fe_walk_cancel),
      .arr_fill_rdy(arr_fill_rdy),
      .arr_fill_done(arr_fill_done),
      .arr_fill_done_walk(arr_fill_done_walk),
      .arr_ev_merge(arr_ev_merge),
      .arr_ev_alloc(arr_ev_alloc),
      .arr_splinter_set(arr_splinter_set),
      .fnc_fop_vld(fnc_fop_vld),
      .fnc_fop_page(fnc_fop_page),
      .fnc_fop_mask(fnc_fop_mask),
      .arr_fop_rdy(arr_fop_rdy),
      .arr_fop_done(arr_fop_done),
      .fnc_sop_vld(fnc_sop_vld),
      .fnc_sop_set(fnc_sop_set),
      .fnc_sop_mask(fnc_sop_mask),
      .arr_sop_rdy(arr_sop_rdy),
      .arr_sop_done(arr_sop_done)
  );

  // reset in the first cycle
  reg first_q = 1'b1;

  always @(posedge clk) first_q <= 1'b0;

  always @* begin
    if (first_q) assume (!rst_n);
  end

  // the walker marks a global fill with the leaf's G bit
  always @* begin
    if (ptw_fill_vld) assume (ptw_fill_glob == ptw_fill_tr[TR_P1_LSB+P1_G]);
  end

  // One entry at most may match any (page, slot). Sharer entries must not
  // share a bit with a valid way of the same tag, and tag entries must not
  // both match one slot's context.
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

  // A row waiting for its write, with every sharer bit the write may add.
  function automatic logic [WAYS*RAM_W-1:0] pending_row(
      input logic [WAYS*EN_W-1:0] row, input logic [WAYS-1:0] add, input logic [SLOTS-1:0] mask);
    logic [WAYS*RAM_W-1:0] full;
    full = '0;
    for (int i = 0; i < WAYS; i++) begin
      full[i*RAM_W+:EN_W] = row[i*EN_W+:EN_W];
      if (DEDUP != 0 && add[i]) full[i*RAM_W+EN_SHR_LSB+:SLOTS] |= mask;
    end
    return full;
  endfunction

  // SRAM sharing history
  reg lkp_rdy_d1_q;
  reg lkp_rdy_d2_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lkp_rdy_d1_q <= 1'b0;
      lkp_rdy_d2_q <= 1'b0;
    end else begin
      lkp_rdy_d1_q <= arr_lkp_rdy;
      lkp_rdy_d2_q <= lkp_rdy_d1_q;
    end
  end

  wire op_cycle = arr_init_done && !arr_lkp_rdy;
  wire op_write = arr_init_done && u_arr.ram_ce && u_arr.ram_we;

  // set lock
  reg [OPS-1:0] rd_locked;

  always @* begin
    for (int i = 0; i < OPS; i++) begin
      rd_locked[i] = u_arr.op_busy_q[i] && u_arr.op_set_q[i*SET_W+:SET_W] == u_arr.rd_set;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      a_one_match : assert (!op_write || row_ok(u_arr.ram_wdata));
      a_one_hit :
      assert (!(fe_vld_l1 && fe_live_l1) || (u_arr.way_hit_l1 & (u_arr.way_hit_l1 - 1'b1)) == '0);
      a_set_lock : assert (!u_arr.rd_go || rd_locked == '0);
      a_one_in_three : assert (!(fe_req_present && op_cycle) || (lkp_rdy_d1_q && lkp_rdy_d2_q));
      a_cancel_drop :
      assert (!(arr_fill_done && fe_walk_cancel[arr_fill_done_walk]) || (!u_arr.ram_ce &&
          !arr_ev_alloc && !arr_ev_merge && arr_splinter_set == '0));
    end
  end

  // Induction strengthening: every row in the RAM after the init pass, and
  // every computed row waiting for its write.
  wire [OPS-1:0] cmp_slot = {{(OPS - 1) {1'b0}}, u_arr.cmp_vld_q} << u_arr.cmp_idx_q;

  always @(posedge clk) begin
    if (rst_n) begin
      a_wrdy_busy : assert ((u_arr.op_wrdy_q & ~u_arr.op_busy_q) == '0);
      a_cmp_busy : assert ((cmp_slot & ~(u_arr.op_busy_q & ~u_arr.op_wrdy_q)) == '0);
      a_init_idle : assert (arr_init_done || (u_arr.op_busy_q == '0 && !u_arr.cmp_vld_q));
    end
  end

  genvar s;
  genvar w;

  generate
    for (s = 0; s < SETS; s = s + 1) begin : g_set
      wire [WAYS*RAM_W-1:0] row;

      for (w = 0; w < WAYS; w = w + 1) begin : g_way
        assign row[w*RAM_W+:RAM_W] = u_arr.g_ram[w].u_ram.mem[s];
      end

      always @(posedge clk) begin
        if (rst_n && (arr_init_done || s < u_arr.init_set_q)) begin
          a_ram_row : assert (row_ok(row));
        end
      end
    end

    for (s = 0; s < OPS; s = s + 1) begin : g_op
      wire waiting = u_arr.op_wrdy_q[s];
      wire [WAYS*RAM_W-1:0] row = pending_row(
          u_arr.op_row_q[s*WAYS*EN_W+:WAYS*EN_W],
          u_arr.op_add_q[s*WAYS+:WAYS],
          u_arr.op_mask_q[s*SLOTS+:SLOTS]
      );

      always @(posedge clk) begin
        if (rst_n) begin
          a_op_row : assert (!waiting || row_ok(row));
        end
      end
    end
  endgenerate

endmodule
