// Bound checker for the nested walker

module vt_ptw_chk (
    clk,
    rst_n,
    fe_vld_l1,
    fe_page_l1,
    fe_slot_l1,
    ptw_ws_l3,
    ctx_key_all,
    ctx_kill,
    ptw_start_rdy,
    fe_wst_vld,
    fe_wst_walk,
    fe_wst_page,
    fe_wst_slot,
    fe_wst_epoch,
    fe_wst_ws,
    ptw_rd_vld,
    ptw_rd_id,
    ptw_rd_addr,
    ptw_rd_stale,
    axi_rd_rdy,
    axi_rd_queued,
    axi_rsp_vld,
    axi_rsp_id,
    axi_rsp_data,
    axi_rsp_err,
    ptw_fin_vld,
    ptw_fin_walk,
    ptw_self_vld,
    ptw_self_walk,
    ptw_drop,
    ptw_next_vld,
    ptw_next_walk,
    ptw_fin_res,
    ptw_res_all,
    ptw_filled,
    fe_wfree_vld,
    fe_wfree_walk,
    ptw_lvl_all,
    ptw_s1_all,
    fe_walk_cancel,
    chk_vld,
    chk_fin,
    chk_id,
    chk_walk,
    start_id,
    drop,
    chk_nfill_vld,
    chk_gfill_vld,
    ptw_fill_vld,
    fill_rdy,
    ptw_fill_walk,
    ptw_fill_page,
    ptw_fill_size,
    ptw_fill_tr,
    ptw_fill_slot,
    ptw_fill_epoch,
    ptw_fill_glob,
    ptw_fill_splinter,
    ptw_fill_busy,
    arr_fill_done,
    arr_fill_done_walk,
    spa_fill_done,
    spa_fill_done_walk,
    fnc_gfl_vld,
    fnc_gfl_all,
    fnc_gfl_vmid
);

  `include "vt_defs.vh"

  // clock and reset
  input clk;
  input rst_n;

  // walk-cache lookup
  input fe_vld_l1;
  input [PAGE_W-1:0] fe_page_l1;
  input [SLOT_W-1:0] fe_slot_l1;
  input [WS_W-1:0] ptw_ws_l3;

  // slot state
  input [KEY_W*SLOTS-1:0] ctx_key_all;
  input [SLOTS-1:0] ctx_kill;

  // walk start
  input ptw_start_rdy;
  input fe_wst_vld;
  input [WALK_W-1:0] fe_wst_walk;
  input [PAGE_W-1:0] fe_wst_page;
  input [SLOT_W-1:0] fe_wst_slot;
  input [EPOCH_W-1:0] fe_wst_epoch;
  input [WS_W-1:0] fe_wst_ws;

  // memory reads
  input ptw_rd_vld;
  input [AXI_ID_W-1:0] ptw_rd_id;
  input [PA_W-1:0] ptw_rd_addr;
  input [WALKS-1:0] ptw_rd_stale;
  input axi_rd_rdy;
  input [WALKS-1:0] axi_rd_queued;
  input axi_rsp_vld;
  input [AXI_ID_W-1:0] axi_rsp_id;
  input [PTE_W-1:0] axi_rsp_data;
  input axi_rsp_err;

  // walk end
  input ptw_fin_vld;
  input [WALK_W-1:0] ptw_fin_walk;
  input ptw_self_vld;
  input [WALK_W-1:0] ptw_self_walk;
  input [WALK_ENTRIES-1:0] ptw_drop;
  input ptw_next_vld;
  input [WALK_W-1:0] ptw_next_walk;
  input [RS_W-1:0] ptw_fin_res;
  input [RS_W*WALK_ENTRIES-1:0] ptw_res_all;
  input [WALK_ENTRIES-1:0] ptw_filled;
  input fe_wfree_vld;
  input [WALK_W-1:0] fe_wfree_walk;

  // address-fence walk compare and cancel
  input [LEVEL_W*WALK_ENTRIES-1:0] ptw_lvl_all;
  input [WALK_ENTRIES-1:0] ptw_s1_all;
  input [WALK_ENTRIES-1:0] fe_walk_cancel;

  // check cycle and walk-cache fills
  input chk_vld;
  input chk_fin;
  input [AXI_ID_W-1:0] chk_id;
  input [WALK_W-1:0] chk_walk;
  input [AXI_ID_W-1:0] start_id;
  input [WALKS-1:0] drop;
  input chk_nfill_vld;
  input chk_gfill_vld;

  // fill
  input ptw_fill_vld;
  input fill_rdy;
  input [WALK_W-1:0] ptw_fill_walk;
  input [PAGE_W-1:0] ptw_fill_page;
  input [SIZE_W-1:0] ptw_fill_size;
  input [TR_W-1:0] ptw_fill_tr;
  input [SLOT_W-1:0] ptw_fill_slot;
  input [EPOCH_W-1:0] ptw_fill_epoch;
  input ptw_fill_glob;
  input ptw_fill_splinter;
  input [WALK_ENTRIES-1:0] ptw_fill_busy;
  input arr_fill_done;
  input [WALK_W-1:0] arr_fill_done_walk;
  input spa_fill_done;
  input [WALK_W-1:0] spa_fill_done_walk;

  // G-stage TLB flush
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

  localparam MAX_READS = 48;
  localparam CNT_W = 6;

  // walk entries: busy from start to free, running from start to finish
  reg [WALK_ENTRIES-1:0] busy;
  reg [WALK_ENTRIES-1:0] running;
  reg [WALK_ENTRIES-1:0] wait_filled;
  reg [WALK_ENTRIES-1:0] fill_owed;
  reg [WALK_ENTRIES-1:0] fill_taken;
  reg [WALK_ENTRIES-1:0] fill_out;

  // walker contexts: each runs at most one walk, with at most one read
  reg [WALKS-1:0] id_busy;
  reg [WALK_W-1:0] id_walk[0:WALKS-1];
  reg [WALKS-1:0] outstanding;
  reg [CNT_W-1:0] reads[0:WALKS-1];
  reg [CNT_W-1:0] bound[0:WALKS-1];

  wire rd_taken = ptw_rd_vld && axi_rd_rdy;
  wire fill_take = ptw_fill_vld && fill_rdy;

  wire [KEY_W-1:0] start_key = ctx_key_all[fe_wst_slot*KEY_W+:KEY_W];
  wire [MODE_W-1:0] start_s1_mode = start_key[KEY_S1MODE_LSB+:MODE_W];
  wire [MODE_W-1:0] start_s2_mode = (HYP != 0) ? start_key[KEY_S2MODE_LSB+:MODE_W] : MODE_BARE;
  wire [CNT_W-1:0] s1_levels = (start_s1_mode == MODE_SV48) ? 6'd4 :
      (start_s1_mode == MODE_SV39) ? 6'd3 : 6'd0;
  wire [CNT_W-1:0] g_levels = (start_s2_mode == MODE_SV48) ? 6'd4 :
      (start_s2_mode == MODE_SV39) ? 6'd3 : 6'd0;
  wire [CNT_W-1:0] root_bound = (s1_levels != 0 && g_levels != 0) ?
      (s1_levels * (g_levels + 6'd1) + g_levels) : (s1_levels + g_levels);

  // A start from the walk caches reads at most the levels from the named
  // table down, and once more everything from the root after a fault.
  wire start_cached = fe_wst_ws[WS_HIT_BIT] && s1_levels != 0;
  wire [CNT_W-1:0] cached_levels = {4'd0, fe_wst_ws[WS_LVL_LSB+:2]} + 6'd1;
  wire [CNT_W-1:0] cached_bound = (g_levels != 0) ?
      (cached_levels * (g_levels + 6'd1) + g_levels) : cached_levels;
  wire [CNT_W-1:0] start_bound = start_cached ? cached_bound + root_bound : root_bound;

  // A walk reads nothing when it starts without a descriptor and its VS root
  // lies beyond the guest-physical range of its G stage. It finishes on
  // ptw_self_* one cycle after its start, and its context is free one cycle
  // later. The _late copies follow the finish by a cycle.
  wire [PPN_W-1:0] start_s1_ppn = start_key[KEY_S1PPN_LSB+:PPN_W];
  wire root_wide = (start_s2_mode == MODE_SV48) ? (start_s1_ppn >> 38) != 0 :
      (start_s1_ppn >> 29) != 0;
  wire start_no_read = fe_wst_vld && !start_cached && s1_levels != 0 && g_levels != 0 && root_wide;
  wire [8:0] root_index = (start_s1_mode == MODE_SV48) ? fe_wst_page[27+:9] : fe_wst_page[18+:9];

  reg self_due;
  reg self_late;
  reg [AXI_ID_W-1:0] self_ctx;
  reg [AXI_ID_W-1:0] self_ctx_late;
  reg [WALK_W-1:0] self_entry;
  reg [WALK_W-1:0] self_entry_late;
  reg [PA_W-1:0] self_gpa;
  reg self_retry;
  reg [WALK_ENTRIES-1:0] no_read;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      self_due  <= 1'b0;
      self_late <= 1'b0;
      no_read   <= '0;
    end else begin
      self_due  <= start_no_read;
      self_late <= self_due;
      if (fe_wst_vld) no_read[fe_wst_walk] <= start_no_read;
    end
  end

  always @(posedge clk) begin
    if (start_no_read) begin
      self_ctx   <= start_id;
      self_entry <= fe_wst_walk;
      self_gpa   <= {start_s1_ppn, root_index, 3'b000};
      self_retry <= ctx_kill[fe_wst_slot];
    end
    self_ctx_late   <= self_ctx;
    self_entry_late <= self_entry;
  end

  // a walk's first read leaves in its start cycle, on the context it takes
  wire rd_starting = fe_wst_vld && start_id == ptw_rd_id;
  wire [CNT_W-1:0] rd_count = rd_starting ? 6'd0 : reads[ptw_rd_id];
  wire [CNT_W-1:0] rd_bound = rd_starting ? start_bound : bound[ptw_rd_id];

  integer walk;
  integer id;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= '0;
      running <= '0;
      wait_filled <= '0;
      fill_owed <= '0;
      fill_taken <= '0;
      fill_out <= '0;
    end else begin
      for (walk = 0; walk < WALK_ENTRIES; walk = walk + 1) begin
        if (ptw_fin_vld && ptw_fin_walk == walk) begin
          running[walk] <= 1'b0;
          wait_filled[walk] <= 1'b1;
          fill_owed[walk] <= ptw_fin_res[RS_S1ST_LSB+:WST_W] == WST_OK &&
              ptw_fin_res[RS_S2ST_LSB+:WST_W] == WST_OK && !ptw_fin_res[RS_RETRY_BIT];
        end
        if (self_due && self_entry == walk) begin
          running[walk] <= 1'b0;
          wait_filled[walk] <= 1'b1;
          fill_owed[walk] <= 1'b0;
        end
        if (ptw_drop[walk]) begin
          running[walk] <= 1'b0;
          wait_filled[walk] <= 1'b1;
          fill_owed[walk] <= 1'b0;
        end
        if (fill_take && ptw_fill_walk == walk) begin
          fill_owed[walk] <= 1'b0;
          fill_taken[walk] <= 1'b1;
          fill_out[walk] <= 1'b1;
        end
        if ((arr_fill_done && arr_fill_done_walk == walk) ||
            (spa_fill_done && spa_fill_done_walk == walk)) begin
          fill_out[walk] <= 1'b0;
        end
        if (ptw_filled[walk]) begin
          wait_filled[walk] <= 1'b0;
          fill_owed[walk]   <= 1'b0;
        end
        if (fe_wfree_vld && fe_wfree_walk == walk) begin
          busy[walk] <= 1'b0;
          fill_owed[walk] <= 1'b0;
        end
        if (fe_wst_vld && fe_wst_walk == walk) begin
          busy[walk] <= 1'b1;
          running[walk] <= 1'b1;
          wait_filled[walk] <= 1'b0;
          fill_owed[walk] <= 1'b0;
          fill_taken[walk] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_busy <= '0;
      outstanding <= '0;
      for (id = 0; id < WALKS; id = id + 1) begin
        reads[id] <= '0;
        bound[id] <= '0;
      end
    end else begin
      for (id = 0; id < WALKS; id = id + 1) begin
        if (rd_taken && ptw_rd_id == id) begin
          outstanding[id] <= 1'b1;
          reads[id] <= reads[id] + 1'b1;
        end
        if (axi_rsp_vld && axi_rsp_id == id) begin
          outstanding[id] <= 1'b0;
        end
        if ((chk_fin && chk_id == id) || (self_due && self_ctx == id) || drop[id]) begin
          id_busy[id] <= 1'b0;
          outstanding[id] <= 1'b0;
        end
        if (fe_wst_vld && start_id == id) begin
          id_busy[id] <= 1'b1;
          reads[id] <= (rd_taken && ptw_rd_id == id) ? 6'd1 : 6'd0;
          bound[id] <= start_bound;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (id = 0; id < WALKS; id = id + 1) begin
      if (fe_wst_vld && start_id == id) id_walk[id] <= fe_wst_walk;
    end
  end

  // read bound, also as one expression for the formal flow
  always @(posedge clk) begin
    if (check_on) begin
      for (id = 0; id < WALKS; id = id + 1) begin
        a_read_bound : assert (reads[id] <= bound[id] && bound[id] <= MAX_READS);
      end
    end
  end

  // every walk finishes or faults within its bound
  p_walk_bound :
  assert property (@(posedge clk) disable iff (!check_on) rd_taken |-> rd_count < rd_bound);

  // one read in flight per walk, only for a running walk
  p_one_read :
  assert property (@(posedge clk) disable iff (!check_on)
      rd_taken |-> !outstanding[ptw_rd_id] && (id_busy[ptw_rd_id] || rd_starting));
  p_rsp_owed :
  assert property (@(posedge clk) disable iff (!check_on)
      axi_rsp_vld |-> outstanding[axi_rsp_id] && id_busy[axi_rsp_id]);

  // start, finish and free
  p_start_free :
  assert property (@(posedge clk) disable iff (!check_on)
      fe_wst_vld |-> !busy[fe_wst_walk] || (fe_wfree_vld && fe_wfree_walk == fe_wst_walk));
  p_fin_check :
  assert property (@(posedge clk) disable iff (!check_on) ptw_fin_vld == chk_fin);
  p_fin_running :
  assert property (@(posedge clk) disable iff (!check_on)
      ptw_fin_vld |-> running[ptw_fin_walk] && id_busy[chk_id] &&
      id_walk[chk_id] == ptw_fin_walk && !outstanding[chk_id]);
  p_free_filled :
  assert property (@(posedge clk) disable iff (!check_on)
      fe_wfree_vld |-> busy[fe_wfree_walk] && !running[fe_wfree_walk] && !fill_out[fe_wfree_walk]
      && !(fill_take && ptw_fill_walk == fe_wfree_walk));

  // A free walker context is never given two walks, and a context is free
  // from the cycle after its walk finishes.
  p_context_free :
  assert property (@(posedge clk) disable iff (!check_on) fe_wst_vld |-> !id_busy[start_id]);
  p_start_rdy :
  assert property (@(posedge clk) disable iff (!check_on) ptw_start_rdy == (id_busy != '1));

  // walks that read nothing
  wire [RS_W-1:0] self_res = ptw_res_all[self_entry*RS_W+:RS_W];

  p_self_finish :
  assert property (@(posedge clk) disable iff (!check_on)
      ptw_self_vld == self_due && (!self_due || ptw_self_walk == self_entry));
  p_self_result :
  assert property (@(posedge clk) disable iff (!check_on)
      self_due |-> self_res[RS_RETRY_BIT] == self_retry &&
      self_res[RS_S1ST_LSB+:WST_W] == WST_GPF && self_res[RS_S2ST_LSB+:WST_W] == WST_OK &&
      self_res[RS_IMPL_BIT] && self_res[RS_GPA_LSB+:GPA_W] == GPA_W'(self_gpa));
  p_self_no_read :
  assert property (@(posedge clk) disable iff (!check_on)
      start_no_read |-> !(ptw_rd_vld && ptw_rd_id == start_id));
  p_self_context :
  assert property (@(posedge clk) disable iff (!check_on)
      self_due |-> vt_ptw.wk_busy[self_ctx] && id_walk[self_ctx] == self_entry &&
      !outstanding[self_ctx] && !axi_rd_queued[self_ctx] && !(ptw_rd_vld && ptw_rd_id == self_ctx));
  p_self_free :
  assert property (@(posedge clk) disable iff (!check_on)
      self_late |-> !vt_ptw.wk_busy[self_ctx_late] && ptw_filled[self_entry_late]);
  p_fin_not_self :
  assert property (@(posedge clk) disable iff (!check_on) ptw_fin_vld |-> !no_read[ptw_fin_walk]);
  c_self_beside_fin :
  cover property (@(posedge clk) disable iff (!check_on) ptw_self_vld && ptw_fin_vld);

  // A finished walk fills at most once, and the walker knows which fills are
  // in the arrays.
  p_fill_once :
  assert property (@(posedge clk) disable iff (!check_on) fill_take |-> !fill_taken[ptw_fill_walk]);
  p_fill_busy :
  assert property (@(posedge clk) disable iff (!check_on)
      (fill_out & ~ptw_fill_busy) == '0 && (!ptw_fill_vld || ptw_fill_busy[ptw_fill_walk]));

  // one filled pulse per finished walk
  p_filled_once :
  assert property (@(posedge clk) disable iff (!check_on) (ptw_filled & ~wait_filled) == '0);

  // A running walk's context is in exactly one place: its read in flight, a
  // read waiting for issue, the check stage, or the finish of a walk that
  // reads nothing.
  logic [WALKS-1:0] placed_once;
  always_comb begin
    for (int w = 0; w < WALKS; w++) begin
      placed_once[w] = 3'(outstanding[w]) + 3'(vt_ptw.wk_rd_pend[w]) +
          3'(self_due && self_ctx == w) + 3'(vt_ptw.chk_vld && vt_ptw.chk_id == w) ==
          3'(id_busy[w]);
    end
  end

  p_placed :
  assert property (@(posedge clk) disable iff (!check_on) &placed_once);

  // A walk whose slot was killed after its start, or in its start cycle,
  // presents no fill. A fill carries the slot and epoch of its start, so
  // the arrays drop a fill presented in the kill cycle itself.
  logic [  WALK_ENTRIES-1:0] killed;
  logic [ SLOT_W-1:0] start_slot [WALK_ENTRIES];
  logic [EPOCH_W-1:0] start_epoch[WALK_ENTRIES];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      killed <= '0;
    end else begin
      for (int w = 0; w < WALK_ENTRIES; w++) begin
        if (ctx_kill[start_slot[w]]) killed[w] <= 1'b1;
        if (fe_wst_vld && fe_wst_walk == w) killed[w] <= ctx_kill[fe_wst_slot];
      end
    end
  end

  always @(posedge clk) begin
    for (int w = 0; w < WALK_ENTRIES; w++) begin
      if (fe_wst_vld && fe_wst_walk == w) begin
        start_slot[w]  <= fe_wst_slot;
        start_epoch[w] <= fe_wst_epoch;
      end
    end
  end

  p_fill_live :
  assert property (@(posedge clk) disable iff (!check_on)
      ptw_fill_vld |-> !killed[ptw_fill_walk] && ptw_fill_slot == start_slot[ptw_fill_walk] &&
      ptw_fill_epoch == start_epoch[ptw_fill_walk]);

  // fill handshake
  p_fill_owed :
  assert property (@(posedge clk) disable iff (!check_on) ptw_fill_vld |-> fill_owed[ptw_fill_walk]);
  p_fill_stable :
  assert property (@(posedge clk) disable iff (!check_on)
      ptw_fill_vld && !fill_rdy && !ctx_kill[ptw_fill_slot] && !fe_walk_cancel[ptw_fill_walk] |=>
      ptw_fill_vld &&
      $stable(
      ptw_fill_walk
  ) && $stable(
      ptw_fill_page
  ) && $stable(
      ptw_fill_size
  ) && $stable(
      ptw_fill_tr
  ) && $stable(
      ptw_fill_slot
  ) && $stable(
      ptw_fill_epoch
  ) && $stable(
      ptw_fill_glob
  ) && $stable(
      ptw_fill_splinter
  ));
  p_fill_size :
  assert property (@(posedge clk) disable iff (!check_on)
      ptw_fill_vld |-> ptw_fill_size == SIZE_4K || ptw_fill_size == SIZE_2M ||
      ptw_fill_size == SIZE_1G);

  // walk-start descriptors
  // A slot can change its key while a lookup is in the pipeline, so the
  // modes are taken where the caches read them: the non-leaf cache in L1
  // and the G-stage TLB in L2.
  reg [1:0] lkp_vld_q;
  reg [SLOT_W-1:0] lkp_slot_q;
  reg [MODE_W-1:0] l1_s1_mode_q[0:1];
  reg [MODE_W-1:0] l2_s1_mode_q;
  reg [MODE_W-1:0] l2_s2_mode_q;

  wire [KEY_W-1:0] l1_key = ctx_key_all[fe_slot_l1*KEY_W+:KEY_W];
  wire [KEY_W-1:0] l2_key = ctx_key_all[lkp_slot_q*KEY_W+:KEY_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lkp_vld_q <= '0;
    end else begin
      lkp_vld_q <= {lkp_vld_q[0], fe_vld_l1};
    end
  end

  always @(posedge clk) begin
    lkp_slot_q <= fe_slot_l1;
    l1_s1_mode_q[0] <= l1_key[KEY_S1MODE_LSB+:MODE_W];
    l1_s1_mode_q[1] <= l1_s1_mode_q[0];
    l2_s1_mode_q <= l2_key[KEY_S1MODE_LSB+:MODE_W];
    l2_s2_mode_q <= (HYP != 0) ? l2_key[KEY_S2MODE_LSB+:MODE_W] : MODE_BARE;
  end

  wire l3_nlc_ok = l1_s1_mode_q[1] != MODE_BARE;
  wire l3_root_ok = l2_s1_mode_q != MODE_BARE && l2_s2_mode_q != MODE_BARE;
  wire [1:0] l3_nlc_top = (l1_s1_mode_q[1] == MODE_SV48) ? 2'd3 : 2'd2;
  wire [1:0] l3_root_top = (l2_s1_mode_q == MODE_SV48) ? 2'd3 : 2'd2;
  wire [1:0] ws_lvl = ptw_ws_l3[WS_LVL_LSB+:2];
  wire [1:0] start_top = (start_s1_mode == MODE_SV48) ? 2'd3 : 2'd2;
  wire [1:0] start_lvl = fe_wst_ws[WS_LVL_LSB+:2];
  wire [PPN_W-1:0] start_page = {{(PPN_W - PAGE_W) {1'b0}}, fe_wst_page};
  wire [8:0] start_index = start_page[9*start_lvl+:9];

  // A hit names a first-stage table of the lookup's own context: a table
  // below the root from the non-leaf cache, or the root itself when the
  // G-stage TLB translated the vsatp root of a nested context.
  p_ws_lookup :
  assert property (@(posedge clk) disable iff (!check_on)
      ptw_ws_l3[WS_HIT_BIT] |-> lkp_vld_q[1] && (l3_nlc_ok || l3_root_ok));
  p_ws_level :
  assert property (@(posedge clk) disable iff (!check_on)
      ptw_ws_l3[WS_HIT_BIT] |-> (l3_nlc_ok && ws_lvl < l3_nlc_top) ||
      (l3_root_ok && ws_lvl == l3_root_top));
  p_ws_start_level :
  assert property (@(posedge clk) disable iff (!check_on)
      fe_wst_vld && fe_wst_ws[WS_HIT_BIT] && start_s1_mode != MODE_BARE |->
      start_lvl < start_top || (start_lvl == start_top && start_s2_mode != MODE_BARE));

  // the first read of a cached start is in the table the descriptor names
  p_ws_first_read :
  assert property (@(posedge clk) disable iff (!check_on)
      fe_wst_vld && fe_wst_ws[WS_HIT_BIT] && start_s1_mode != MODE_BARE |->
      ptw_rd_vld && ptw_rd_id == start_id &&
      ptw_rd_addr == {fe_wst_ws[WS_PPN_LSB+:PPN_W], start_index, 3'b000});

  always @(posedge clk) begin
    if (check_on && ptw_ws_l3[WS_HIT_BIT]) begin
      a_ws_lookup : assert (lkp_vld_q[1] && (l3_nlc_ok || l3_root_ok));
    end
  end

  // walk cancel
  // A cancel in the start cycle of its walk loses to the start. From the
  // cycle after a cancel the walk presents no fill. From the cycle of a
  // cancel or a kill on, its check cycles write neither walk cache and a
  // finish carries the retry bit.
  wire [WALK_ENTRIES-1:0] start_hot = fe_wst_vld ? (WALK_ENTRIES'(1) << fe_wst_walk) : '0;
  reg  [WALK_ENTRIES-1:0] cancelled;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cancelled <= '0;
    end else begin
      cancelled <= (cancelled | fe_walk_cancel) & ~start_hot;
    end
  end

  wire  [WALK_ENTRIES-1:0] cancel_now = cancelled | (fe_walk_cancel & ~start_hot);
  logic [WALK_ENTRIES-1:0] stale_now;

  always_comb begin
    for (int w = 0; w < WALK_ENTRIES; w++) begin
      stale_now[w] = cancel_now[w] || killed[w] || ctx_kill[start_slot[w]];
    end
  end

  p_cancel_no_fill :
  assert property (@(posedge clk) disable iff (!check_on) ptw_fill_vld |-> !cancelled[ptw_fill_walk]);
  p_cancel_no_cache_fill :
  assert property (@(posedge clk) disable iff (!check_on)
      chk_vld && (chk_nfill_vld || chk_gfill_vld) |-> !stale_now[chk_walk]);
  p_cancel_fin_retry :
  assert property (@(posedge clk) disable iff (!check_on)
      ptw_fin_vld && stale_now[ptw_fin_walk] |-> ptw_fin_res[RS_RETRY_BIT]);

  // read drop
  // In the cycle of its kill or cancel, every walk whose read is held here
  // or queued in vt_axi gives up its context, and no read is taken for a
  // stale walk. A dropped walk has no read outstanding.
  // From the next cycle the walk's stale bit goes to vt_axi, until the
  // context is free.
  logic [WALKS-1:0] stale_mask;
  logic [WALKS-1:0] drop_due;
  always_comb begin
    for (int c = 0; c < WALKS; c++) begin
      stale_mask[c] = id_busy[c] && (cancelled[id_walk[c]] || killed[id_walk[c]]);
      drop_due[c] = id_busy[c] && stale_now[id_walk[c]] &&
          (axi_rd_queued[c] || vt_ptw.wk_rd_pend[c]);
    end
  end

  p_stale_mask :
  assert property (@(posedge clk) disable iff (!check_on) ptw_rd_stale == stale_mask);
  p_drop_due :
  assert property (@(posedge clk) disable iff (!check_on) drop == drop_due);
  p_drop_unpresented :
  assert property (@(posedge clk) disable iff (!check_on)
      (drop & outstanding & ~axi_rd_queued) == '0 && (axi_rd_queued & ~outstanding) == '0);
  p_no_stale_read :
  assert property (@(posedge clk) disable iff (!check_on)
      rd_taken && !rd_starting |-> !stale_now[id_walk[ptw_rd_id]]);

  // dropped walks
  // A dropped walk finishes in its drop cycle on ptw_drop, the bit of its
  // entry, and never on ptw_fin_* or ptw_self_*. From the next cycle its
  // context is free, ptw_filled pulses once, and its result holds the retry
  // bit alone until the entry starts again.
  localparam [RS_W-1:0] DROP_RES = RS_W'(1) << RS_RETRY_BIT;

  logic [WALK_ENTRIES-1:0] drop_walks;
  always_comb begin
    drop_walks = '0;
    for (int c = 0; c < WALKS; c++) begin
      if (drop_due[c]) drop_walks[id_walk[c]] = 1'b1;
    end
  end

  reg [WALK_ENTRIES-1:0] drop_q;
  reg [WALKS-1:0] drop_ctx_q;
  reg [WALK_ENTRIES-1:0] bare;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_q <= '0;
      drop_ctx_q <= '0;
      bare <= '0;
    end else begin
      drop_q <= ptw_drop;
      drop_ctx_q <= drop;
      bare <= (bare | ptw_drop) & ~start_hot;
    end
  end

  logic [WALK_ENTRIES-1:0] bare_ok;
  always_comb begin
    for (int w = 0; w < WALK_ENTRIES; w++) begin
      bare_ok[w] = !bare[w] || ptw_res_all[w*RS_W+:RS_W] == DROP_RES;
    end
  end

  p_drop_walks :
  assert property (@(posedge clk) disable iff (!check_on) ptw_drop == drop_walks);
  p_drop_running :
  assert property (@(posedge clk) disable iff (!check_on) (ptw_drop & ~(busy & running)) == '0);
  p_drop_not_fin :
  assert property (@(posedge clk) disable iff (!check_on)
      !(ptw_fin_vld && ptw_drop[ptw_fin_walk]) && !(ptw_self_vld && ptw_drop[ptw_self_walk]));
  p_drop_filled :
  assert property (@(posedge clk) disable iff (!check_on) (drop_q & ~ptw_filled) == '0);
  p_drop_result :
  assert property (@(posedge clk) disable iff (!check_on) &bare_ok);
  p_drop_free :
  assert property (@(posedge clk) disable iff (!check_on)
      (drop_ctx_q & (vt_ptw.wk_busy | axi_rd_queued)) == '0);
  c_drop_pair :
  cover property (@(posedge clk) disable iff (!check_on) $countones(ptw_drop) >= 2);
  c_drop_beside_fin :
  cover property (@(posedge clk) disable iff (!check_on) ptw_drop != '0 && ptw_fin_vld);

  // reads after the first
  // A check cycle either finishes its walk or asks for the walk's next read,
  // and ptw_next_* reports every ask in the next cycle. So for a running walk
  // that reads, the pulses so far, with the one of this cycle, plus its first
  // read equal the reads it has taken plus a read held in its register.
  reg ask_q;
  reg [WALK_W-1:0] ask_walk_q;
  reg [CNT_W-1:0] asks[0:WALK_ENTRIES-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ask_q <= 1'b0;
    end else begin
      ask_q <= chk_vld && !chk_fin;
    end
  end

  always @(posedge clk) begin
    ask_walk_q <= id_walk[chk_id];
    for (int w = 0; w < WALK_ENTRIES; w++) begin
      if (fe_wst_vld && fe_wst_walk == w) asks[w] <= '0;
      else if (ptw_next_vld && ptw_next_walk == w) asks[w] <= asks[w] + 1'b1;
    end
  end

  logic [WALKS-1:0] asks_ok;
  always_comb begin
    for (int c = 0; c < WALKS; c++) begin
      asks_ok[c] = !id_busy[c] || (self_due && self_ctx == c) ||
          7'(asks[id_walk[c]]) + 7'(ptw_next_vld && ptw_next_walk == id_walk[c]) + 7'd1 ==
          7'(reads[c]) + 7'(vt_ptw.wk_rd_pend[c]);
    end
  end

  p_next_ask :
  assert property (@(posedge clk) disable iff (!check_on)
      ptw_next_vld == ask_q && (!ask_q || ptw_next_walk == ask_walk_q));
  p_next_running :
  assert property (@(posedge clk) disable iff (!check_on)
      ptw_next_vld |-> running[ptw_next_walk] && !no_read[ptw_next_walk]);
  p_next_count :
  assert property (@(posedge clk) disable iff (!check_on) &asks_ok);

  // first-stage level
  // The level is set at a start. After that it changes only in the cycle
  // after a check cycle of its walk, which follows the walk's R beat: down by
  // one for a first-stage non-leaf PTE, or up to the top level for a walk
  // from the root after a fault on a cached start. A walk without a first
  // stage keeps its level.
  reg [WALK_ENTRIES-1:0] started_q;
  reg [WALK_ENTRIES-1:0] beat_q;
  reg [WALK_ENTRIES-1:0] beat_qq;
  reg [WALK_ENTRIES-1:0] seen;
  reg [LEVEL_W*WALK_ENTRIES-1:0] lvl_q;
  reg [WALK_ENTRIES-1:0] s1_q;
  reg [1:0] top_q[0:WALK_ENTRIES-1];
  reg [1:0] first_q;
  reg cached_q[0:WALK_ENTRIES-1];

  wire [WALK_ENTRIES-1:0] beat_hot = axi_rsp_vld ? (WALK_ENTRIES'(1) << id_walk[axi_rsp_id]) : '0;
  wire [1:0] start_first = start_cached ? start_lvl : start_top;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= '0;
      beat_q <= '0;
      beat_qq <= '0;
      seen <= '0;
    end else begin
      started_q <= start_hot;
      beat_q <= beat_hot;
      beat_qq <= beat_q;
      seen <= seen | start_hot;
    end
  end

  always @(posedge clk) begin : level_data
    integer index;
    lvl_q <= ptw_lvl_all;
    s1_q <= ptw_s1_all;
    first_q <= start_first;
    for (index = 0; index < WALK_ENTRIES; index = index + 1) begin
      if (start_hot[index]) begin
        top_q[index] <= start_top;
        cached_q[index] <= start_cached;
      end
    end
  end

  genvar slice;
  generate
    for (slice = 0; slice < WALK_ENTRIES; slice = slice + 1) begin : g_level
      wire [1:0] lvl = ptw_lvl_all[slice*LEVEL_W+:LEVEL_W];
      wire [1:0] lvl_past = lvl_q[slice*LEVEL_W+:LEVEL_W];
      wire kept = seen[slice] && !started_q[slice];

      p_level_start :
      assert property (@(posedge clk) disable iff (!check_on)
          started_q[slice] && ptw_s1_all[slice] |-> lvl == first_q);
      p_level_moves :
      assert property (@(posedge clk) disable iff (!check_on)
          kept && s1_q[slice] && lvl != lvl_past |-> beat_qq[slice] &&
          ({1'b0, lvl} + 3'd1 == {1'b0, lvl_past} ||
          (cached_q[slice] && lvl == top_q[slice] && lvl_past != top_q[slice])));
      p_level_no_s1 :
      assert property (@(posedge clk) disable iff (!check_on)
          kept |-> ptw_s1_all[slice] == s1_q[slice] && (s1_q[slice] || lvl == lvl_past));
    end
  endgenerate

endmodule

bind vt_ptw vt_ptw_chk #(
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
) u_vt_ptw_chk (
    .clk(clk),
    .rst_n(rst_n),
    .fe_vld_l1(fe_vld_l1),
    .fe_page_l1(fe_page_l1),
    .fe_slot_l1(fe_slot_l1),
    .ptw_ws_l3(ptw_ws_l3),
    .ctx_key_all(ctx_key_all),
    .ctx_kill(ctx_kill),
    .ptw_start_rdy(ptw_start_rdy),
    .fe_wst_vld(fe_wst_vld),
    .fe_wst_walk(fe_wst_walk),
    .fe_wst_page(fe_wst_page),
    .fe_wst_slot(fe_wst_slot),
    .fe_wst_epoch(fe_wst_epoch),
    .fe_wst_ws(fe_wst_ws),
    .ptw_rd_vld(ptw_rd_vld),
    .ptw_rd_id(ptw_rd_id),
    .ptw_rd_addr(ptw_rd_addr),
    .ptw_rd_stale(ptw_rd_stale),
    .axi_rd_rdy(axi_rd_rdy),
    .axi_rd_queued(axi_rd_queued),
    .axi_rsp_vld(axi_rsp_vld),
    .axi_rsp_id(axi_rsp_id),
    .axi_rsp_data(axi_rsp_data),
    .axi_rsp_err(axi_rsp_err),
    .ptw_fin_vld(ptw_fin_vld),
    .ptw_fin_walk(ptw_fin_walk),
    .ptw_self_vld(ptw_self_vld),
    .ptw_self_walk(ptw_self_walk),
    .ptw_drop(ptw_drop),
    .ptw_next_vld(ptw_next_vld),
    .ptw_next_walk(ptw_next_walk),
    .ptw_fin_res(ptw_fin_res),
    .ptw_res_all(ptw_res_all),
    .ptw_filled(ptw_filled),
    .fe_wfree_vld(fe_wfree_vld),
    .fe_wfree_walk(fe_wfree_walk),
    .ptw_lvl_all(ptw_lvl_all),
    .ptw_s1_all(ptw_s1_all),
    .fe_walk_cancel(fe_walk_cancel),
    .chk_vld(chk_vld),
    .chk_fin(chk_fin),
    .chk_id(chk_id),
    .chk_walk(chk_walk),
    .start_id(start_id),
    .drop(drop),
    .chk_nfill_vld(chk_nfill_vld),
    .chk_gfill_vld(chk_gfill_vld),
    .ptw_fill_vld(ptw_fill_vld),
    .fill_rdy(fill_rdy),
    .ptw_fill_walk(ptw_fill_walk),
    .ptw_fill_page(ptw_fill_page),
    .ptw_fill_size(ptw_fill_size),
    .ptw_fill_tr(ptw_fill_tr),
    .ptw_fill_slot(ptw_fill_slot),
    .ptw_fill_epoch(ptw_fill_epoch),
    .ptw_fill_glob(ptw_fill_glob),
    .ptw_fill_splinter(ptw_fill_splinter),
    .ptw_fill_busy(ptw_fill_busy),
    .arr_fill_done(arr_fill_done),
    .arr_fill_done_walk(arr_fill_done_walk),
    .spa_fill_done(spa_fill_done),
    .spa_fill_done_walk(spa_fill_done_walk),
    .fnc_gfl_vld(fnc_gfl_vld),
    .fnc_gfl_all(fnc_gfl_all),
    .fnc_gfl_vmid(fnc_gfl_vmid)
);
