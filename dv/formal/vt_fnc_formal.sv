// Formal top for the fence and sweep engine

module vt_fnc_formal (
    clk,
    rst_n,
    fence_valid,
    fence_type,
    fence_addr_valid,
    fence_addr,
    fence_asid_valid,
    fence_asid,
    fence_vmid_valid,
    fence_vmid,
    ctx_fmatch,
    ctx_state_all,
    ctx_splinter,
    fe_fence_stale,
    fe_req_present,
    fe_vpn_l0,
    fe_vld_l1,
    fe_page_l1,
    fe_slot_l1,
    fe_live_l1,
    fe_tc_l1,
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
    ptw_fill_splinter
);

  `include "vt_defs.vh"

  localparam ACK_LIMIT = 16;

  input clk;
  input rst_n;
  input fence_valid;
  input [FT_W-1:0] fence_type;
  input fence_addr_valid;
  input [VPN_W-1:0] fence_addr;
  input fence_asid_valid;
  input [ASID_W-1:0] fence_asid;
  input fence_vmid_valid;
  input [VMID_W-1:0] fence_vmid;
  input [SLOTS-1:0] ctx_fmatch;
  input [2*SLOTS-1:0] ctx_state_all;
  input [SLOTS-1:0] ctx_splinter;
  input fe_fence_stale;
  input fe_req_present;
  input [VPN_W-1:0] fe_vpn_l0;
  input fe_vld_l1;
  input [PAGE_W-1:0] fe_page_l1;
  input [SLOT_W-1:0] fe_slot_l1;
  input fe_live_l1;
  input [TC_W-1:0] fe_tc_l1;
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

  wire fence_ready;
  wire fence_ack;
  wire [FT_W-1:0] fnc_fq_type;
  wire fnc_fq_asid_vld;
  wire [ASID_W-1:0] fnc_fq_asid;
  wire fnc_fq_vmid_vld;
  wire [VMID_W-1:0] fnc_fq_vmid;
  wire fnc_retire_vld;
  wire [SLOTS-1:0] fnc_retire_mask;
  wire fnc_sweep_start;
  wire fnc_sweep_end;
  wire fnc_fop_vld;
  wire [PAGE_W-1:0] fnc_fop_page;
  wire [SLOTS-1:0] fnc_fop_mask;
  wire fnc_sop_vld;
  wire [SET_W-1:0] fnc_sop_set;
  wire [SLOTS-1:0] fnc_sop_mask;
  wire fnc_spc_vld;
  wire [PAGE_W-1:0] fnc_spc_page;
  wire [SLOTS-1:0] fnc_spc_mask;
  wire fnc_afence_vld;
  wire [PAGE_W-1:0] fnc_afence_page;
  wire [SLOTS-1:0] fnc_afence_mask;
  wire fnc_stale_mark;
  wire fnc_gfl_vld;
  wire fnc_gfl_all;
  wire [VMID_W-1:0] fnc_gfl_vmid;
  wire fnc_ev_fence;
  wire fnc_ev_sweep;
  wire arr_init_done;
  wire arr_fop_rdy;
  wire arr_fop_done;
  wire arr_sop_rdy;
  wire arr_sop_done;
  wire arr_lkp_rdy;
  wire arr_hit_l2;
  wire [TR_W-1:0] arr_tr_l2;
  wire arr_fill_rdy;
  wire arr_fill_done;
  wire [WALK_W-1:0] arr_fill_done_walk;
  wire arr_ev_merge;
  wire arr_ev_alloc;
  wire [SLOTS-1:0] arr_splinter_set;

  // The main array answers the set operations with its own timing.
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
      .fe_vld_l0(fe_req_present && arr_lkp_rdy),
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
      .fe_walk_cancel(fe_walk_cancel),
      .ptw_fill_page(ptw_fill_page),
      .ptw_fill_size(ptw_fill_size),
      .ptw_fill_tr(ptw_fill_tr),
      .ptw_fill_slot(ptw_fill_slot),
      .ptw_fill_epoch(ptw_fill_epoch),
      .ptw_fill_glob(ptw_fill_glob),
      .ptw_fill_splinter(ptw_fill_splinter),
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

  vt_fnc #(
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
  ) u_fnc (
      .clk(clk),
      .rst_n(rst_n),
      .fence_valid(fence_valid),
      .fence_ready(fence_ready),
      .fence_type(fence_type),
      .fence_addr_valid(fence_addr_valid),
      .fence_addr(fence_addr),
      .fence_asid_valid(fence_asid_valid),
      .fence_asid(fence_asid),
      .fence_vmid_valid(fence_vmid_valid),
      .fence_vmid(fence_vmid),
      .fence_ack(fence_ack),
      .arr_init_done(arr_init_done),
      .fnc_fq_type(fnc_fq_type),
      .fnc_fq_asid_vld(fnc_fq_asid_vld),
      .fnc_fq_asid(fnc_fq_asid),
      .fnc_fq_vmid_vld(fnc_fq_vmid_vld),
      .fnc_fq_vmid(fnc_fq_vmid),
      .ctx_fmatch(ctx_fmatch),
      .fnc_retire_vld(fnc_retire_vld),
      .fnc_retire_mask(fnc_retire_mask),
      .ctx_state_all(ctx_state_all),
      .ctx_splinter(ctx_splinter),
      .fnc_sweep_start(fnc_sweep_start),
      .fnc_sweep_end(fnc_sweep_end),
      .fnc_fop_vld(fnc_fop_vld),
      .fnc_fop_page(fnc_fop_page),
      .fnc_fop_mask(fnc_fop_mask),
      .arr_fop_rdy(arr_fop_rdy),
      .arr_fop_done(arr_fop_done),
      .fnc_sop_vld(fnc_sop_vld),
      .fnc_sop_set(fnc_sop_set),
      .fnc_sop_mask(fnc_sop_mask),
      .arr_sop_rdy(arr_sop_rdy),
      .arr_sop_done(arr_sop_done),
      .fnc_spc_vld(fnc_spc_vld),
      .fnc_spc_page(fnc_spc_page),
      .fnc_spc_mask(fnc_spc_mask),
      .fnc_afence_vld(fnc_afence_vld),
      .fnc_afence_page(fnc_afence_page),
      .fnc_afence_mask(fnc_afence_mask),
      .fnc_stale_mark(fnc_stale_mark),
      .fe_fence_stale(fe_fence_stale),
      .fnc_gfl_vld(fnc_gfl_vld),
      .fnc_gfl_all(fnc_gfl_all),
      .fnc_gfl_vmid(fnc_gfl_vmid),
      .fnc_ev_fence(fnc_ev_fence),
      .fnc_ev_sweep(fnc_ev_sweep)
  );

  // reset in the first cycle
  reg first_q = 1'b1;

  always @(posedge clk) first_q <= 1'b0;

  always @* begin
    if (first_q) assume (!rst_n);
  end

  wire accept = fence_valid && fence_ready;
  wire [FT_W+1+VPN_W+1+ASID_W+1+VMID_W-1:0] fence_fields = {
    fence_type,
    fence_addr_valid,
    fence_addr,
    fence_asid_valid,
    fence_asid,
    fence_vmid_valid,
    fence_vmid
  };

  // The core holds a fence until it is taken, and presents the next one
  // only after the acknowledge of the last.
  reg stalled_q;
  reg [$bits(fence_fields)-1:0] stalled_fields_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stalled_q <= 1'b0;
    end else begin
      stalled_q <= fence_valid && !fence_ready;
    end
  end

  always @(posedge clk) stalled_fields_q <= fence_fields;

  always @* begin
    if (stalled_q) assume (fence_valid && fence_fields == stalled_fields_q);
  end

  // fence bookkeeping, counted from the first presented cycle after init
  reg busy_q;
  reg presented_q;
  reg [5:0] wait_age_q;
  reg [5:0] busy_age_q;
  reg accept_q;
  reg accept_2_q;
  reg exact_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      presented_q <= 1'b0;
      wait_age_q <= 6'd0;
      busy_age_q <= 6'd0;
      accept_q <= 1'b0;
      accept_2_q <= 1'b0;
      exact_q <= 1'b0;
    end else begin
      accept_q   <= accept;
      accept_2_q <= accept_q;
      if (accept) begin
        exact_q <= fence_addr_valid &&
            (fence_type == FT_SFENCE || (HYP != 0 && fence_type == FT_HVVMA));
      end

      if (accept) begin
        busy_q <= 1'b1;
        busy_age_q <= wait_age_q + 6'd1;
      end else if (fence_ack) begin
        busy_q <= 1'b0;
      end else if (busy_q && busy_age_q != 6'd63) begin
        busy_age_q <= busy_age_q + 6'd1;
      end

      if (accept) begin
        presented_q <= 1'b0;
        wait_age_q  <= 6'd0;
      end else if (fence_valid && arr_init_done) begin
        presented_q <= 1'b1;
        wait_age_q  <= presented_q ? wait_age_q + 6'd1 : 6'd1;
      end
    end
  end

  always @* begin
    if (busy_q) assume (!fence_valid);
  end

  // The front end marks requests only while fnc_stale_mark is high and
  // answers them first after it, one a cycle on each port, so none is left
  // once the window has been closed for IDS cycles (proved in the fe top).
  localparam IDS = 1 << ID_W;

  reg [ID_W+1:0] window_closed_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) window_closed_q <= {(ID_W + 2) {1'b0}};
    else if (fnc_stale_mark) window_closed_q <= {(ID_W + 2) {1'b0}};
    else if (window_closed_q != {(ID_W + 2) {1'b1}}) window_closed_q <= window_closed_q + 1'b1;
  end

  always @* begin
    if (window_closed_q >= IDS) assume (!fe_fence_stale);
  end

  // the window shape that the fe top assumes: three or four cycles, at
  // least four cycles apart
  reg [2:0] window_run_q;
  reg window_seen_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_run_q  <= 3'd0;
      window_seen_q <= 1'b0;
    end else begin
      window_run_q  <= fnc_stale_mark ? window_run_q + 3'd1 : 3'd0;
      window_seen_q <= window_seen_q || fnc_stale_mark;
    end
  end

  wire window_shape_ok = !(window_run_q == 3'd4 && fnc_stale_mark) &&
      !(window_run_q != 3'd0 && window_run_q < 3'd3 && !fnc_stale_mark) &&
      !(window_run_q == 3'd0 && window_seen_q && window_closed_q < 4 && fnc_stale_mark);

  // The window runs from P+2, or P+3 after a splinter retirement alone, to
  // P+5, and only after a retirement or walk compare with targets.
  reg [2:0] step_age_q;
  reg mark_seen_q;
  reg mark_cause_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_age_q   <= 3'd0;
      mark_seen_q  <= 1'b0;
      mark_cause_q <= 1'b0;
    end else begin
      if (accept) step_age_q <= 3'd1;
      else if (step_age_q != 3'd0 && step_age_q != 3'd7) step_age_q <= step_age_q + 3'd1;
      mark_seen_q <= !accept && (mark_seen_q || fnc_stale_mark);
      mark_cause_q <= (fnc_retire_vld && fnc_retire_mask != {SLOTS{1'b0}}) ||
          (fnc_afence_vld && fnc_afence_mask != {SLOTS{1'b0}});
    end
  end

  // the acknowledge is decided after the window, with no marked request
  reg stale_before_q;
  reg mark_before_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale_before_q <= 1'b0;
      mark_before_q  <= 1'b0;
    end else begin
      stale_before_q <= fe_fence_stale;
      mark_before_q  <= fnc_stale_mark;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      a_one_fence : assert (!(fence_ready && busy_q));
      a_ack_for_fence : assert (!fence_ack || busy_q);
      a_ack_in_time : assert (!busy_q || busy_age_q <= ACK_LIMIT);
      a_wait_in_time : assert (!presented_q || wait_age_q < ACK_LIMIT);
      a_retire_after_accept : assert (!(accept_q && !exact_q) || fnc_retire_vld);
      a_retire_for_fence :
      assert (!fnc_retire_vld || (accept_q && !exact_q) || (accept_2_q && exact_q));
      a_afence_after_accept : assert (fnc_afence_vld == (accept_q && exact_q));
      a_ack_after_window :
      assert (!fence_ack || (!stale_before_q && !mark_before_q && !fnc_stale_mark));
      a_mark_window :
      assert (!fnc_stale_mark || (busy_q && step_age_q >= 3'd2 && step_age_q <= 3'd5));
      a_mark_to_end :
      assert (!(mark_seen_q && step_age_q >= 3'd3 && step_age_q <= 3'd5) || fnc_stale_mark);
      a_mark_opens : assert (!mark_cause_q || fnc_stale_mark);
      a_mark_cause : assert (!fnc_stale_mark || mark_before_q || mark_cause_q);
      a_window_shape : assert (window_shape_ok);
    end
  end

endmodule
