// Formal top for the nested walker

module vt_ptw_formal (
    clk,
    rst_n,
    fe_vld_l1,
    fe_page_l1,
    fe_slot_l1,
    ctx_key_all,
    ctx_kill,
    fe_wst_vld,
    fe_wst_walk,
    fe_wst_page,
    fe_wst_slot,
    fe_wst_epoch,
    fe_wst_ws,
    axi_rd_rdy,
    axi_rd_queued,
    axi_rsp_vld,
    axi_rsp_id,
    axi_rsp_data,
    axi_rsp_err,
    fe_wfree_vld,
    fe_wfree_walk,
    fill_rdy,
    arr_fill_done,
    arr_fill_done_walk,
    spa_fill_done,
    spa_fill_done_walk,
    fe_walk_cancel,
    fnc_gfl_vld,
    fnc_gfl_all,
    fnc_gfl_vmid
);

  `include "vt_defs.vh"

  // With LIVENESS set, the AXI master takes every read at once and returns
  // its beat within R_MAX cycles, and every walk must end in time. The
  // default allows 120 cycles from AR to R, since AR follows a cycle later.
  parameter LIVENESS = 0;
  parameter R_MAX = 121;

  input clk;
  input rst_n;
  input fe_vld_l1;
  input [PAGE_W-1:0] fe_page_l1;
  input [SLOT_W-1:0] fe_slot_l1;
  input [KEY_W*SLOTS-1:0] ctx_key_all;
  input [SLOTS-1:0] ctx_kill;
  input fe_wst_vld;
  input [WALK_W-1:0] fe_wst_walk;
  input [PAGE_W-1:0] fe_wst_page;
  input [SLOT_W-1:0] fe_wst_slot;
  input [EPOCH_W-1:0] fe_wst_epoch;
  input [WS_W-1:0] fe_wst_ws;
  input axi_rd_rdy;
  input [WALKS-1:0] axi_rd_queued;
  input axi_rsp_vld;
  input [AXI_ID_W-1:0] axi_rsp_id;
  input [PTE_W-1:0] axi_rsp_data;
  input axi_rsp_err;
  input fe_wfree_vld;
  input [WALK_W-1:0] fe_wfree_walk;
  input fill_rdy;
  input arr_fill_done;
  input [WALK_W-1:0] arr_fill_done_walk;
  input spa_fill_done;
  input [WALK_W-1:0] spa_fill_done_walk;
  input [WALK_ENTRIES-1:0] fe_walk_cancel;
  input fnc_gfl_vld;
  input fnc_gfl_all;
  input [VMID_W-1:0] fnc_gfl_vmid;

  wire [WS_W-1:0] ptw_ws_l3;
  wire ptw_rd_vld;
  wire [AXI_ID_W-1:0] ptw_rd_id;
  wire ptw_start_rdy;
  wire [PA_W-1:0] ptw_rd_addr;
  wire [PA_W*WALKS-1:0] ptw_rd_addr_all;
  wire [SLOT_W*WALKS-1:0] ptw_rd_slot_all;
  wire [WALK_W*WALKS-1:0] ptw_rd_walk_all;
  wire [WALKS-1:0] ptw_rd_stale;
  wire ptw_fin_vld;
  wire [WALK_W-1:0] ptw_fin_walk;
  wire ptw_self_vld;
  wire [WALK_W-1:0] ptw_self_walk;
  wire [WALK_ENTRIES-1:0] ptw_drop;
  wire ptw_next_vld;
  wire [WALK_W-1:0] ptw_next_walk;
  wire [RS_W-1:0] ptw_fin_res;
  wire [RS_W*WALK_ENTRIES-1:0] ptw_res_all;
  wire [WALK_ENTRIES-1:0] ptw_filled;
  wire [WALK_ENTRIES-1:0] ptw_fill_busy;
  wire ptw_fill_vld;
  wire [WALK_W-1:0] ptw_fill_walk;
  wire [PAGE_W-1:0] ptw_fill_page;
  wire [SIZE_W-1:0] ptw_fill_size;
  wire [TR_W-1:0] ptw_fill_tr;
  wire [SLOT_W-1:0] ptw_fill_slot;
  wire [EPOCH_W-1:0] ptw_fill_epoch;
  wire ptw_fill_glob;
  wire ptw_fill_splinter;
  wire [LEVEL_W*WALK_ENTRIES-1:0] ptw_lvl_all;
  wire [WALK_ENTRIES-1:0] ptw_s1_all;

  vt_ptw #(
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
  ) u_ptw (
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
      .ptw_rd_addr_all(ptw_rd_addr_all),
      .ptw_rd_slot_all(ptw_rd_slot_all),
      .ptw_rd_walk_all(ptw_rd_walk_all),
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

  localparam CNT_W = 6;

  // reset in the first cycle
  reg first_q = 1'b1;

  always @(posedge clk) first_q <= 1'b0;

  always @* begin
    if (first_q) assume (!rst_n);
  end

  integer w;
  integer c;
  integer s;

  // handshakes
  wire rd_taken = ptw_rd_vld && axi_rd_rdy;
  wire fill_take = ptw_fill_vld && fill_rdy;
  wire fin_fill = ptw_fin_res[RS_S1ST_LSB+:WST_W] == WST_OK &&
      ptw_fin_res[RS_S2ST_LSB+:WST_W] == WST_OK && !ptw_fin_res[RS_RETRY_BIT];

  // Read bound of a walk from its start: the levels of both stages for a
  // walk from the root, and for a start from the walk caches the levels
  // from the named table down plus a walk from the root after a fault.
  wire [KEY_W-1:0] start_key = ctx_key_all[fe_wst_slot*KEY_W+:KEY_W];
  wire [MODE_W-1:0] start_s1_mode = start_key[KEY_S1MODE_LSB+:MODE_W];
  wire [MODE_W-1:0] start_s2_mode = (HYP != 0) ? start_key[KEY_S2MODE_LSB+:MODE_W] : MODE_BARE;
  wire [CNT_W-1:0] s1_levels = (start_s1_mode == MODE_SV48) ? 6'd4 :
      (start_s1_mode == MODE_SV39) ? 6'd3 : 6'd0;
  wire [CNT_W-1:0] g_levels = (start_s2_mode == MODE_SV48) ? 6'd4 :
      (start_s2_mode == MODE_SV39) ? 6'd3 : 6'd0;
  wire [CNT_W-1:0] root_bound = (s1_levels != 0 && g_levels != 0) ?
      (s1_levels * (g_levels + 6'd1) + g_levels) : (s1_levels + g_levels);
  wire start_cached = fe_wst_ws[WS_HIT_BIT] && s1_levels != 0;
  wire [1:0] start_lvl = fe_wst_ws[WS_LVL_LSB+:2];
  wire [1:0] start_top = (start_s1_mode == MODE_SV48) ? 2'd3 : 2'd2;
  wire [CNT_W-1:0] cached_levels = {4'd0, start_lvl} + 6'd1;
  wire [CNT_W-1:0] cached_bound = (g_levels != 0) ?
      (cached_levels * (g_levels + 6'd1) + g_levels) : cached_levels;
  wire [CNT_W-1:0] start_bound = start_cached ? cached_bound + root_bound : root_bound;

  // A start without a descriptor whose VS root lies beyond the range of its
  // G stage reads nothing. It finishes on ptw_self_* in the next cycle, and
  // its context is free one cycle later. The _late copies follow the finish
  // by a cycle.
  wire [PPN_W-1:0] start_s1_ppn = start_key[KEY_S1PPN_LSB+:PPN_W];
  wire root_wide = (start_s2_mode == MODE_SV48) ? (start_s1_ppn >> 38) != 0 :
      (start_s1_ppn >> 29) != 0;
  wire start_no_read = fe_wst_vld && !start_cached && s1_levels != 0 && g_levels != 0 && root_wide;
  wire [8:0] root_index = (start_s1_mode == MODE_SV48) ? fe_wst_page[27+:9] : fe_wst_page[18+:9];

  reg self_due_q;
  reg self_late_q;
  reg [AXI_ID_W-1:0] self_ctx_q;
  reg [AXI_ID_W-1:0] self_ctx_late_q;
  reg [WALK_W-1:0] self_entry_q;
  reg [WALK_W-1:0] self_entry_late_q;
  reg [PA_W-1:0] self_gpa_q;
  reg self_retry_q;

  // Walker contexts as the specification gives them: a start takes the
  // lowest free one, and a finish frees it for the next cycle.
  reg [WALKS-1:0] ctx_busy_q;
  reg [WALKS*WALK_W-1:0] ctx_walk_q;
  reg [AXI_ID_W-1:0] start_ctx;

  always @* begin
    start_ctx = {AXI_ID_W{1'b0}};
    for (c = WALKS - 1; c >= 0; c = c - 1) begin
      if (!ctx_busy_q[c]) start_ctx = c[AXI_ID_W-1:0];
    end
  end

  wire [WALK_W-1:0] rsp_walk = ctx_walk_q[axi_rsp_id*WALK_W+:WALK_W];
  wire [WALK_W-1:0] chk_entry = ctx_walk_q[u_ptw.chk_id*WALK_W+:WALK_W];

  // walk entries, from start to free
  reg [WALK_ENTRIES-1:0] busy_q;
  reg [WALK_ENTRIES-1:0] running_q;
  reg [WALK_ENTRIES-1:0] wait_filled_q;
  reg [WALK_ENTRIES-1:0] fill_owed_q;
  reg [WALK_ENTRIES-1:0] fill_taken_q;
  reg [WALK_ENTRIES-1:0] filled_once_q;
  reg [WALK_ENTRIES-1:0] killed_q;
  reg [WALK_ENTRIES-1:0] bare_q;
  reg [WALK_ENTRIES-1:0] drop_late_q;
  reg [WALKS-1:0] drop_ctx_q;
  reg [WALK_ENTRIES*SLOT_W-1:0] slot_q;
  reg [WALK_ENTRIES*EPOCH_W-1:0] epoch_q;
  reg [WALK_ENTRIES*CNT_W-1:0] fin_reads_q;

  // per context: the read in flight, whether the AXI master has presented
  // it, its address, the reads issued and the bound
  reg [WALKS-1:0] outstanding_q;
  reg [WALKS-1:0] presented_q;
  reg [WALKS*PA_W-1:0] raddr_q;
  reg [WALKS*CNT_W-1:0] reads_q;
  reg [WALKS*CNT_W-1:0] bound_q;

  // A running walk is stale from the cycle of its kill or cancel. In that
  // cycle a walk whose read waits in the AR queue or in its context register
  // is dropped. It frees its context and finishes on ptw_drop, and from the
  // next cycle its entry holds the retry bit alone until it starts again.
  reg [WALKS-1:0] ctx_stale;
  reg [WALKS-1:0] drop_spec;
  reg [WALK_ENTRIES-1:0] drop_hot;
  reg [WALK_W-1:0] ctx_entry;

  always @* begin
    drop_hot = {WALK_ENTRIES{1'b0}};
    for (c = 0; c < WALKS; c = c + 1) begin
      ctx_entry = ctx_walk_q[c*WALK_W+:WALK_W];
      ctx_stale[c] = ctx_busy_q[c] && (killed_q[ctx_entry] || fe_walk_cancel[ctx_entry] ||
          ctx_kill[slot_q[ctx_entry*SLOT_W+:SLOT_W]]);
      drop_spec[c] = ctx_stale[c] && (axi_rd_queued[c] || u_ptw.wk_rd_pend[c]);
      if (drop_spec[c]) drop_hot = drop_hot | ({{(WALK_ENTRIES - 1) {1'b0}}, 1'b1} << ctx_entry);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= {WALK_ENTRIES{1'b0}};
      running_q <= {WALK_ENTRIES{1'b0}};
      wait_filled_q <= {WALK_ENTRIES{1'b0}};
      fill_owed_q <= {WALK_ENTRIES{1'b0}};
      fill_taken_q <= {WALK_ENTRIES{1'b0}};
      filled_once_q <= {WALK_ENTRIES{1'b0}};
      killed_q <= {WALK_ENTRIES{1'b0}};
      bare_q <= {WALK_ENTRIES{1'b0}};
      drop_late_q <= {WALK_ENTRIES{1'b0}};
      drop_ctx_q <= {WALKS{1'b0}};
    end else begin
      drop_late_q <= drop_hot;
      drop_ctx_q  <= drop_spec;
      for (w = 0; w < WALK_ENTRIES; w = w + 1) begin
        if (ptw_fin_vld && ptw_fin_walk == w) begin
          running_q[w] <= 1'b0;
          wait_filled_q[w] <= 1'b1;
          fill_owed_q[w] <= fin_fill;
        end
        if (drop_hot[w]) begin
          running_q[w] <= 1'b0;
          wait_filled_q[w] <= 1'b1;
          fill_owed_q[w] <= 1'b0;
          bare_q[w] <= 1'b1;
        end
        if (self_due_q && self_entry_q == w) begin
          running_q[w] <= 1'b0;
          wait_filled_q[w] <= 1'b1;
          fill_owed_q[w] <= 1'b0;
        end
        if (fill_take && ptw_fill_walk == w) begin
          fill_owed_q[w]  <= 1'b0;
          fill_taken_q[w] <= 1'b1;
          filled_once_q[w] <= 1'b1;
        end
        if ((arr_fill_done && arr_fill_done_walk == w) ||
            (spa_fill_done && spa_fill_done_walk == w)) begin
          fill_taken_q[w] <= 1'b0;
        end
        if (ptw_filled[w]) begin
          wait_filled_q[w] <= 1'b0;
          fill_owed_q[w]   <= 1'b0;
        end
        if (ctx_kill[slot_q[w*SLOT_W+:SLOT_W]] || fe_walk_cancel[w]) killed_q[w] <= 1'b1;
        if (fe_wfree_vld && fe_wfree_walk == w) begin
          busy_q[w] <= 1'b0;
          wait_filled_q[w] <= 1'b0;
          fill_owed_q[w] <= 1'b0;
        end
        if (fe_wst_vld && fe_wst_walk == w) begin
          busy_q[w] <= 1'b1;
          running_q[w] <= 1'b1;
          bare_q[w] <= 1'b0;
          wait_filled_q[w] <= 1'b0;
          fill_owed_q[w] <= 1'b0;
          filled_once_q[w] <= 1'b0;
          killed_q[w] <= ctx_kill[fe_wst_slot];
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_busy_q <= {WALKS{1'b0}};
      outstanding_q <= {WALKS{1'b0}};
      presented_q <= {WALKS{1'b0}};
      reads_q <= {(WALKS * CNT_W) {1'b0}};
      bound_q <= {(WALKS * CNT_W) {1'b0}};
    end else begin
      for (c = 0; c < WALKS; c = c + 1) begin
        if (outstanding_q[c] && !axi_rd_queued[c]) presented_q[c] <= 1'b1;
        if (axi_rsp_vld && axi_rsp_id == c) begin
          outstanding_q[c] <= 1'b0;
          presented_q[c]   <= 1'b0;
        end
        if (u_ptw.chk_fin && u_ptw.chk_id == c) ctx_busy_q[c] <= 1'b0;
        if (self_due_q && self_ctx_q == c) ctx_busy_q[c] <= 1'b0;
        if (drop_spec[c]) begin
          ctx_busy_q[c] <= 1'b0;
          outstanding_q[c] <= 1'b0;
          presented_q[c] <= 1'b0;
        end
        if (rd_taken && ptw_rd_id == c) begin
          outstanding_q[c] <= 1'b1;
          presented_q[c] <= 1'b0;
          reads_q[c*CNT_W+:CNT_W] <= reads_q[c*CNT_W+:CNT_W] + 1'b1;
        end
        if (fe_wst_vld && start_ctx == c) begin
          ctx_busy_q[c] <= 1'b1;
          reads_q[c*CNT_W+:CNT_W] <= (rd_taken && ptw_rd_id == c) ? 6'd1 : 6'd0;
          bound_q[c*CNT_W+:CNT_W] <= start_bound;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      self_due_q  <= 1'b0;
      self_late_q <= 1'b0;
    end else begin
      self_due_q  <= start_no_read;
      self_late_q <= self_due_q;
    end
  end

  always @(posedge clk) begin
    if (start_no_read) begin
      self_ctx_q   <= start_ctx;
      self_entry_q <= fe_wst_walk;
      self_gpa_q   <= {start_s1_ppn, root_index, 3'b000};
      self_retry_q <= ctx_kill[fe_wst_slot];
    end
    self_ctx_late_q   <= self_ctx_q;
    self_entry_late_q <= self_entry_q;
  end

  always @(posedge clk) begin
    for (c = 0; c < WALKS; c = c + 1) begin
      if (fe_wst_vld && start_ctx == c) ctx_walk_q[c*WALK_W+:WALK_W] <= fe_wst_walk;
      if (rd_taken && ptw_rd_id == c) raddr_q[c*PA_W+:PA_W] <= ptw_rd_addr;
    end
    for (w = 0; w < WALK_ENTRIES; w = w + 1) begin
      if (fe_wst_vld && fe_wst_walk == w) begin
        slot_q[w*SLOT_W+:SLOT_W] <= fe_wst_slot;
        epoch_q[w*EPOCH_W+:EPOCH_W] <= fe_wst_epoch;
      end
      if (ptw_fin_vld && ptw_fin_walk == w) begin
        fin_reads_q[w*CNT_W+:CNT_W] <= reads_q[u_ptw.chk_id*CNT_W+:CNT_W];
      end
    end
  end

  // Front end: a walk starts on a free walker context in a free entry,
  // only for a context with a translation stage, since the response unit
  // answers the others. A start from the walk caches names a table below
  // the root, or the root itself for a nested context. An entry is freed
  // after its end and its filled pulse, or early while its fill is neither
  // in the arrays nor presented.
  always @* begin
    if (fe_wst_vld) begin
      assume (ptw_start_rdy);
      assume (fe_wst_walk < WALK_ENTRIES);
      assume (start_s1_mode != MODE_BARE || start_s2_mode != MODE_BARE);
      assume (!busy_q[fe_wst_walk] || (fe_wfree_vld && fe_wfree_walk == fe_wst_walk));
      if (fe_wst_ws[WS_HIT_BIT] && start_s1_mode != MODE_BARE) begin
        assume (start_lvl < start_top || (start_lvl == start_top && start_s2_mode != MODE_BARE));
      end
    end
    if (fe_wfree_vld) begin
      assume (fe_wfree_walk < WALK_ENTRIES);
      assume (busy_q[fe_wfree_walk] && !running_q[fe_wfree_walk] &&
              (!wait_filled_q[fe_wfree_walk] || !ptw_fill_busy[fe_wfree_walk]));
    end
  end

  // Front end: a walk is cancelled only while busy and not in its start
  // cycle, and the cancel is held until the walk is freed.
  wire [WALK_ENTRIES-1:0] start_hot =
      fe_wst_vld ? ({{(WALK_ENTRIES - 1) {1'b0}}, 1'b1} << fe_wst_walk) : '0;
  reg [WALK_ENTRIES-1:0] cancel_held_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cancel_held_q <= {WALK_ENTRIES{1'b0}};
    else cancel_held_q <= (cancel_held_q | fe_walk_cancel) & ~start_hot;
  end

  always @* begin
    assume ((fe_walk_cancel & (~busy_q | start_hot)) == '0);
    assume ((cancel_held_q & busy_q & ~start_hot & ~fe_walk_cancel) == '0);
  end

  // slot table: translation modes take their defined values
  always @* begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      assume (ctx_key_all[s*KEY_W+KEY_S1MODE_LSB+:MODE_W] != 2'd3);
      assume (ctx_key_all[s*KEY_W+KEY_S2MODE_LSB+:MODE_W] != 2'd3);
    end
  end

  // AXI master: one beat for every read taken, after the read has left
  // the AR queue. A read waits in the queue from the cycle after its take
  // at most until it is presented, and only a read that is not presented is
  // dropped.
  always @* begin
    if (axi_rsp_vld)
      assume (axi_rsp_id < WALKS && outstanding_q[axi_rsp_id] && presented_q[axi_rsp_id]);
    for (c = 0; c < WALKS; c = c + 1) begin
      if (axi_rd_queued[c]) assume (outstanding_q[c] && !presented_q[c]);
    end
  end

  // walk and read ages per context, zero in the cycle after the start or
  // the read
  localparam AGE_W = $clog2((R_MAX + 2) * 64);
  localparam [AGE_W-1:0] STEP = R_MAX + 2;

  reg [WALKS*AGE_W-1:0] walk_age_q;
  reg [WALKS*AGE_W-1:0] read_age_q;
  reg [WALKS*AGE_W-1:0] read_time_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_age_q  <= {(WALKS * AGE_W) {1'b0}};
      read_age_q  <= {(WALKS * AGE_W) {1'b0}};
      read_time_q <= {(WALKS * AGE_W) {1'b0}};
    end else begin
      for (c = 0; c < WALKS; c = c + 1) begin
        if (fe_wst_vld && start_ctx == c) walk_age_q[c*AGE_W+:AGE_W] <= {AGE_W{1'b0}};
        else if (walk_age_q[c*AGE_W+:AGE_W] != {AGE_W{1'b1}})
          walk_age_q[c*AGE_W+:AGE_W] <= walk_age_q[c*AGE_W+:AGE_W] + 1'b1;
        if (rd_taken && ptw_rd_id == c) read_age_q[c*AGE_W+:AGE_W] <= {AGE_W{1'b0}};
        else if (read_age_q[c*AGE_W+:AGE_W] != {AGE_W{1'b1}})
          read_age_q[c*AGE_W+:AGE_W] <= read_age_q[c*AGE_W+:AGE_W] + 1'b1;
        if (fe_wst_vld && start_ctx == c)
          read_time_q[c*AGE_W+:AGE_W] <= (rd_taken && ptw_rd_id == c) ? STEP : {AGE_W{1'b0}};
        else if (rd_taken && ptw_rd_id == c)
          read_time_q[c*AGE_W+:AGE_W] <= read_time_q[c*AGE_W+:AGE_W] + STEP;
      end
    end
  end

  // The AR queue always has room with one read per context, and the slave
  // answers every read within R_MAX cycles of taking it.
  always @* begin
    if (LIVENESS != 0) begin
      assume (axi_rd_rdy);
      for (c = 0; c < WALKS; c = c + 1) begin
        if (outstanding_q[c]) assume (read_age_q[c*AGE_W+:AGE_W] < R_MAX);
      end
    end
  end

  // Arrays: a fill is done once, after it was taken, and the superpage array
  // reports it in the cycle it takes it.
  always @* begin
    if (arr_fill_done) assume (arr_fill_done_walk < WALK_ENTRIES && fill_taken_q[arr_fill_done_walk]);
    if (spa_fill_done) begin
      assume (spa_fill_done_walk < WALK_ENTRIES);
      assume (fill_taken_q[spa_fill_done_walk] ||
              (fill_take && ptw_fill_walk == spa_fill_done_walk));
    end
    if (arr_fill_done && spa_fill_done) assume (arr_fill_done_walk != spa_fill_done_walk);
  end

  // read bound at issue, the walk's first read leaving in its start cycle
  wire rd_starting = fe_wst_vld && start_ctx == ptw_rd_id;
  wire [CNT_W-1:0] rd_count = rd_starting ? 6'd0 : reads_q[ptw_rd_id*CNT_W+:CNT_W];
  wire [CNT_W-1:0] rd_bound = rd_starting ? start_bound : bound_q[ptw_rd_id*CNT_W+:CNT_W];

  // A running walk's context is in exactly one place: its read in flight, a
  // read waiting for issue, the check stage, or the finish of a walk that
  // reads nothing.
  reg [WALKS-1:0] placed_once;
  reg [2:0] places;

  always @* begin
    for (c = 0; c < WALKS; c = c + 1) begin
      places = {2'b00, outstanding_q[c]} + u_ptw.wk_rd_pend[c] + (self_due_q && self_ctx_q == c) +
          (u_ptw.chk_vld && u_ptw.chk_id == c);
      placed_once[c] = places == {2'b00, ctx_busy_q[c]};
    end
  end

  // The context registers that the AXI master reads: a read's address from
  // the cycle after its take until its R beat or its drop, and the entry,
  // slot and stale bit of a running walk's context.
  reg [ WALKS-1:0] addr_held;
  reg [ WALKS-1:0] ctx_ports;
  reg [WALK_W-1:0] port_entry;

  always @* begin
    for (c = 0; c < WALKS; c = c + 1) begin
      port_entry = ctx_walk_q[c*WALK_W+:WALK_W];
      addr_held[c] = !outstanding_q[c] || ptw_rd_addr_all[c*PA_W+:PA_W] == raddr_q[c*PA_W+:PA_W];
      ctx_ports[c] = ctx_busy_q[c] ? (ptw_rd_walk_all[c*WALK_W+:WALK_W] == port_entry &&
          ptw_rd_slot_all[c*SLOT_W+:SLOT_W] == slot_q[port_entry*SLOT_W+:SLOT_W] &&
          ptw_rd_stale[c] == killed_q[port_entry]) : !ptw_rd_stale[c];
    end
  end

  wire [RS_W-1:0] self_res = ptw_res_all[self_entry_q*RS_W+:RS_W];

  // result of a dropped walk: the retry bit alone
  localparam [RS_W-1:0] DROP_RES = {{(RS_W - 1) {1'b0}}, 1'b1} << RS_RETRY_BIT;

  reg [WALK_ENTRIES-1:0] bare_ok;

  always @* begin
    for (w = 0; w < WALK_ENTRIES; w = w + 1) begin
      bare_ok[w] = !bare_q[w] || ptw_res_all[w*RS_W+:RS_W] == DROP_RES;
    end
  end

  // Reads after the first. A check cycle that does not end its walk asks
  // for the next read, and ptw_next_* reports it in the next cycle. The
  // pulses of a running walk that reads, with the one of this cycle, plus
  // its first read equal the reads it has taken plus one held in its
  // register.
  reg ask_q;
  reg [WALK_W-1:0] ask_walk_q;
  reg [WALK_ENTRIES*CNT_W-1:0] asks_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ask_q <= 1'b0;
    else ask_q <= u_ptw.chk_vld && !u_ptw.chk_fin;
  end

  always @(posedge clk) begin
    ask_walk_q <= chk_entry;
    for (w = 0; w < WALK_ENTRIES; w = w + 1) begin
      if (fe_wst_vld && fe_wst_walk == w) asks_q[w*CNT_W+:CNT_W] <= {CNT_W{1'b0}};
      else if (ptw_next_vld && ptw_next_walk == w)
        asks_q[w*CNT_W+:CNT_W] <= asks_q[w*CNT_W+:CNT_W] + 1'b1;
    end
  end

  reg [WALKS-1:0] asks_ok;
  reg [WALK_W-1:0] ask_entry;

  always @* begin
    for (c = 0; c < WALKS; c = c + 1) begin
      ask_entry = ctx_walk_q[c*WALK_W+:WALK_W];
      asks_ok[c] = !ctx_busy_q[c] || (self_due_q && self_ctx_q == c) ||
          {1'b0, asks_q[ask_entry*CNT_W+:CNT_W]} + (ptw_next_vld && ptw_next_walk == ask_entry) +
          1'b1 == {1'b0, reads_q[c*CNT_W+:CNT_W]} + u_ptw.wk_rd_pend[c];
    end
  end

  // properties
  always @(posedge clk) begin
    if (rst_n) begin
      a_end_once :
      assert (ptw_fin_vld == (u_ptw.chk_vld && u_ptw.chk_fin) && (!ptw_fin_vld ||
          (running_q[ptw_fin_walk] && ctx_busy_q[u_ptw.chk_id] && chk_entry == ptw_fin_walk &&
          !outstanding_q[u_ptw.chk_id] && !(self_due_q && ptw_fin_walk == self_entry_q) &&
          !drop_hot[ptw_fin_walk])));
      a_self_end :
      assert (ptw_self_vld == self_due_q && (!self_due_q || (ptw_self_walk == self_entry_q &&
          running_q[self_entry_q] && ctx_busy_q[self_ctx_q] &&
          ctx_walk_q[self_ctx_q*WALK_W+:WALK_W] == self_entry_q)));
      a_self_result :
      assert (!self_due_q || (self_res[RS_RETRY_BIT] == self_retry_q &&
          self_res[RS_S1ST_LSB+:WST_W] == WST_GPF && self_res[RS_S2ST_LSB+:WST_W] == WST_OK &&
          self_res[RS_IMPL_BIT] &&
          self_res[RS_GPA_LSB+:GPA_W] == {{(GPA_W - PA_W) {1'b0}}, self_gpa_q}));
      a_self_no_read : assert (!(start_no_read && ptw_rd_vld && ptw_rd_id == start_ctx));
      a_self_filled :
      assert (!self_late_q || (ptw_filled[self_entry_late_q] && !u_ptw.wk_busy[self_ctx_late_q]));
      a_drop_now : assert (u_ptw.drop == drop_spec);
      a_drop_end :
      assert (ptw_drop == drop_hot && (drop_hot & ~(busy_q & running_q)) == '0 &&
              !(self_due_q && drop_hot[self_entry_q]));
      a_drop_filled : assert ((drop_late_q & ~ptw_filled) == '0);
      a_drop_free : assert ((drop_ctx_q & u_ptw.wk_busy) == '0);
      a_drop_result : assert (&bare_ok);
      a_next : assert (ptw_next_vld == ask_q && (!ask_q || ptw_next_walk == ask_walk_q));
      a_next_running :
      assert (!ptw_next_vld ||
              (running_q[ptw_next_walk] && !(self_due_q && ptw_next_walk == self_entry_q)));
      a_drop_unpresented : assert ((drop_spec & presented_q) == '0);
      a_no_stale_read : assert (!rd_taken || rd_starting || !ctx_stale[ptw_rd_id]);
      a_addr_held : assert (&addr_held);
      a_ctx_ports : assert (&ctx_ports);
      a_placed : assert (&placed_once);
      a_one_read :
      assert (!rd_taken || (!outstanding_q[ptw_rd_id] && (ctx_busy_q[ptw_rd_id] || rd_starting)));
      a_read_bound : assert (!rd_taken || rd_count < rd_bound);
      a_context_free : assert (!fe_wst_vld || (!ctx_busy_q[start_ctx] && u_ptw.start_id == start_ctx));
      a_start_rdy : assert (ptw_start_rdy == (ctx_busy_q != {WALKS{1'b1}}));
      a_fill_owed : assert (!ptw_fill_vld || fill_owed_q[ptw_fill_walk]);
      a_fill_once : assert (!fill_take || !filled_once_q[ptw_fill_walk]);
      a_fill_after_cancel : assert (!ptw_fill_vld || !killed_q[ptw_fill_walk]);
      a_fill_live :
      assert (!ptw_fill_vld || (!killed_q[ptw_fill_walk] &&
                                ptw_fill_slot == slot_q[ptw_fill_walk*SLOT_W+:SLOT_W] &&
                                ptw_fill_epoch == epoch_q[ptw_fill_walk*EPOCH_W+:EPOCH_W]));
      a_filled_once : assert ((ptw_filled & ~wait_filled_q) == '0);
      a_cache_fill_live :
      assert (!(u_ptw.chk_nfill_vld || u_ptw.chk_gfill_vld) || !(killed_q[u_ptw.chk_walk] ||
          fe_walk_cancel[u_ptw.chk_walk] || ctx_kill[slot_q[u_ptw.chk_walk*SLOT_W+:SLOT_W]]));
      a_stale_retry :
      assert (!ptw_fin_vld || ptw_fin_res[RS_RETRY_BIT] || !(killed_q[ptw_fin_walk] ||
          fe_walk_cancel[ptw_fin_walk] || ctx_kill[slot_q[ptw_fin_walk*SLOT_W+:SLOT_W]]));
    end
  end

  // Induction strengthening. The state of a running walk's context is well
  // formed, the bookkeeping here agrees with the walker's own, and the reads
  // a running walk has issued plus the most it can still issue from its
  // state stay within its bound. From a VS-stage read at level L of a walk
  // whose G stage has G levels, at most 1 + L * (G + 1) + G reads remain,
  // and a G-stage read at level K adds K + 1 to what follows it. A start
  // from the walk caches may walk once more from the root.
  function automatic [CNT_W-1:0] stage_levels(input [MODE_W-1:0] mode);
    stage_levels = (mode == MODE_SV48) ? 6'd4 : (mode == MODE_SV39) ? 6'd3 : 6'd0;
  endfunction

  reg [WALKS-1:0] within_budget;
  reg [WALKS-1:0] well_formed;
  reg [WALKS-1:0] same_walk;
  reg [WALK_ENTRIES-1:0] same_entry;
  reg [WALK_W-1:0] entry;
  reg [1:0] g_top;
  reg [CNT_W-1:0] g_count;
  reg [CNT_W-1:0] s1_count;
  reg [CNT_W-1:0] vs_rest;
  reg [CNT_W-1:0] rest;
  reg [CNT_W-1:0] root_rest;
  reg [CNT_W-1:0] spent;

  always @* begin
    for (c = 0; c < WALKS; c = c + 1) begin
      entry = ctx_walk_q[c*WALK_W+:WALK_W];
      g_count  = stage_levels(u_ptw.wk_s2_mode[c]);
      s1_count = u_ptw.wk_has_s1[c] ? {4'd0, u_ptw.wk_s1_top[c]} + 6'd1 : 6'd0;
      vs_rest  = 6'd1 + {4'd0, u_ptw.wk_s1_lvl[c]} * (g_count + 6'd1) + g_count;
      if (!u_ptw.wk_gstep[c]) rest = vs_rest;
      else if (u_ptw.wk_gfinal[c]) rest = {4'd0, u_ptw.wk_g_lvl[c]} + 6'd1;
      else rest = {4'd0, u_ptw.wk_g_lvl[c]} + 6'd1 + vs_rest;
      root_rest = (s1_count != 0 && g_count != 0) ? s1_count * (g_count + 6'd1) + g_count :
          s1_count + g_count;
      if (u_ptw.wk_cached[c]) rest = rest + root_rest;
      spent = reads_q[c*CNT_W+:CNT_W] - ((outstanding_q[c] ||
          (u_ptw.chk_vld && u_ptw.chk_id == c)) ? 6'd1 : 6'd0);
      g_top = (u_ptw.wk_s2_mode[c] == MODE_SV48) ? 2'd3 : 2'd2;
      well_formed[c] = !ctx_busy_q[c] || (u_ptw.wk_s2_mode[c] != 2'd3 &&
          (!u_ptw.wk_gstep[c] || u_ptw.wk_s2_mode[c] != MODE_BARE) &&
          (!u_ptw.wk_gfinal[c] || u_ptw.wk_gstep[c]) && (u_ptw.wk_has_s1[c] || u_ptw.wk_gfinal[c]) &&
          u_ptw.wk_s1_top[c] >= 2'd2 && (!u_ptw.wk_has_s1[c] || u_ptw.wk_s1_lvl[c] <= u_ptw.wk_s1_top[c]) &&
          (!u_ptw.wk_gstep[c] || u_ptw.wk_g_lvl[c] <= g_top));
      same_walk[c] = !ctx_busy_q[c] || (u_ptw.wk_busy[c] && u_ptw.wk_walk[c] == entry &&
          running_q[entry] && killed_q[entry] == u_ptw.wk_stale[c] &&
          slot_q[entry*SLOT_W+:SLOT_W] == u_ptw.wk_slot[c] &&
          u_ptw.ent_s1_lvl[entry] == u_ptw.wk_s1_lvl[c] && u_ptw.ent_has_s1[entry] == u_ptw.wk_has_s1[c]);
      within_budget[c] = !ctx_busy_q[c] ||
          ({1'b0, spent} + {1'b0, rest} <= {1'b0, bound_q[c*CNT_W+:CNT_W]});
    end
    for (w = 0; w < WALK_ENTRIES; w = w + 1) begin
      same_entry[w] = !busy_q[w] || (slot_q[w*SLOT_W+:SLOT_W] == u_ptw.ent_slot[w] &&
          epoch_q[w*EPOCH_W+:EPOCH_W] == u_ptw.ent_epoch[w]);
    end
  end

  // Every running entry has exactly one context, and the check stage holds
  // the entry of its context.
  reg [WALK_ENTRIES-1:0] run_ctx;
  reg [WALK_ENTRIES-1:0] run_twice;

  always @* begin
    run_ctx = {WALK_ENTRIES{1'b0}};
    run_twice = {WALK_ENTRIES{1'b0}};
    for (c = 0; c < WALKS; c = c + 1) begin
      if (ctx_busy_q[c]) begin
        run_twice = run_twice | (run_ctx & ({{(WALK_ENTRIES - 1) {1'b0}}, 1'b1} <<
            ctx_walk_q[c*WALK_W+:WALK_W]));
        run_ctx = run_ctx | ({{(WALK_ENTRIES - 1) {1'b0}}, 1'b1} << ctx_walk_q[c*WALK_W+:WALK_W]);
      end
    end
  end

  wire [11:0] books = {
    (presented_q & ~outstanding_q) == '0 && (bare_q & running_q) == '0,
    &asks_ok,
    (running_q & ~busy_q) == '0 && (wait_filled_q & (running_q | ~busy_q)) == '0,
    (fill_owed_q & ~wait_filled_q) == '0,
    (fill_taken_q & (~wait_filled_q | fill_owed_q)) == '0,
    (u_ptw.ent_fill_pend & ~fill_owed_q) == '0 && (u_ptw.ent_fill_pend & killed_q) == '0,
    u_ptw.ent_fill_out == fill_taken_q,
    run_ctx == running_q && run_twice == '0,
    (filled_once_q & (fill_owed_q | u_ptw.ent_fill_pend)) == '0,
    (filled_once_q & running_q) == '0,
    u_ptw.wk_busy == ctx_busy_q,
    !u_ptw.chk_vld || u_ptw.chk_walk == chk_entry
  };

  always @(posedge clk) begin
    if (rst_n) begin
      a_read_budget : assert (&within_budget);
      a_well_formed : assert (&well_formed);
      a_same_walk : assert (&same_walk);
      a_same_entry : assert (&same_entry);
      a_books : assert (&books);
    end
  end

  // First-stage level of an entry. It is set at the start and then changes
  // only two cycles after an R beat of its walk: down by one for a
  // first-stage non-leaf PTE, or back to the top for a walk from the root
  // after a cached start. A walk without a first stage keeps its level.
  reg [WALK_ENTRIES-1:0] started_q;
  reg [WALK_ENTRIES-1:0] beat_q;
  reg [WALK_ENTRIES-1:0] beat_qq;
  reg [WALK_ENTRIES-1:0] seen_q;
  reg [WALK_ENTRIES-1:0] s1_q;
  reg [WALK_ENTRIES-1:0] cached_q;
  reg [LEVEL_W*WALK_ENTRIES-1:0] lvl_q;
  reg [LEVEL_W*WALK_ENTRIES-1:0] top_q;
  reg [1:0] lvl_first_q;

  wire [WALK_ENTRIES-1:0] beat_hot =
      axi_rsp_vld ? ({{(WALK_ENTRIES - 1) {1'b0}}, 1'b1} << rsp_walk) : '0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= {WALK_ENTRIES{1'b0}};
      beat_q <= {WALK_ENTRIES{1'b0}};
      beat_qq <= {WALK_ENTRIES{1'b0}};
      seen_q <= {WALK_ENTRIES{1'b0}};
    end else begin
      started_q <= start_hot;
      beat_q <= beat_hot;
      beat_qq <= beat_q;
      seen_q <= seen_q | start_hot;
    end
  end

  always @(posedge clk) begin
    lvl_q <= ptw_lvl_all;
    s1_q <= ptw_s1_all;
    lvl_first_q <= start_cached ? start_lvl : start_top;
    for (w = 0; w < WALK_ENTRIES; w = w + 1) begin
      if (start_hot[w]) begin
        top_q[w*LEVEL_W+:LEVEL_W] <= start_top;
        cached_q[w] <= start_cached;
      end
    end
  end

  reg [WALK_ENTRIES-1:0] level_ok;
  reg [1:0] lvl_now;
  reg [1:0] lvl_past;
  reg [1:0] lvl_top;

  always @* begin
    for (w = 0; w < WALK_ENTRIES; w = w + 1) begin
      lvl_now  = ptw_lvl_all[w*LEVEL_W+:LEVEL_W];
      lvl_past = lvl_q[w*LEVEL_W+:LEVEL_W];
      lvl_top  = top_q[w*LEVEL_W+:LEVEL_W];
      if (started_q[w]) level_ok[w] = !ptw_s1_all[w] || lvl_now == lvl_first_q;
      else if (!seen_q[w]) level_ok[w] = 1'b1;
      else if (ptw_s1_all[w] != s1_q[w]) level_ok[w] = 1'b0;
      else if (!s1_q[w]) level_ok[w] = lvl_now == lvl_past;
      else
        level_ok[w] = lvl_now == lvl_past || (beat_qq[w] &&
          ({1'b0, lvl_now} + 3'd1 == {1'b0, lvl_past} ||
          (cached_q[w] && lvl_now == lvl_top && lvl_past != lvl_top)));
    end
  end

  // The walker's view of a running walk agrees with its start, and a check
  // cycle follows an R beat of its walk.
  reg [WALKS-1:0] level_books;

  always @* begin
    for (c = 0; c < WALKS; c = c + 1) begin
      entry = ctx_walk_q[c*WALK_W+:WALK_W];
      level_books[c] = !ctx_busy_q[c] || ((!u_ptw.wk_cached[c] || cached_q[entry]) &&
          (!u_ptw.wk_has_s1[c] || u_ptw.wk_s1_top[c] == top_q[entry*LEVEL_W+:LEVEL_W]));
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      a_level : assert (&level_ok);
      a_level_books : assert (&level_books);
      a_check_beat : assert (!u_ptw.chk_vld || beat_q[u_ptw.chk_walk]);
    end
  end

  // Walk time. Each read is taken at most STEP cycles after the one before,
  // and the first in the start cycle, so a walk of n reads ends within
  // n * STEP - 1 cycles of its start. A walk without a read ends in the
  // cycle after its start.
  reg [WALKS-1:0] time_ok;
  reg [AGE_W-1:0] walk_age;
  reg [AGE_W-1:0] read_base;

  always @* begin
    for (c = 0; c < WALKS; c = c + 1) begin
      walk_age  = walk_age_q[c*AGE_W+:AGE_W];
      read_base = read_time_q[c*AGE_W+:AGE_W] - STEP;
      if (!ctx_busy_q[c]) time_ok[c] = 1'b1;
      else if (outstanding_q[c])
        time_ok[c] = reads_q[c*CNT_W+:CNT_W] != 0 &&
            walk_age <= read_base + read_age_q[c*AGE_W+:AGE_W];
      else if (u_ptw.wk_rd_pend[c])
        time_ok[c] = reads_q[c*CNT_W+:CNT_W] != 0 && walk_age <= read_base + R_MAX + 1;
      else if (self_due_q && self_ctx_q == c)
        time_ok[c] = reads_q[c*CNT_W+:CNT_W] == 0 && walk_age == 0;
      else time_ok[c] = reads_q[c*CNT_W+:CNT_W] != 0 && walk_age <= read_base + R_MAX;
    end
  end

  reg [WALKS-1:0] time_reads;

  always @* begin
    for (c = 0; c < WALKS; c = c + 1) begin
      time_reads[c] = read_time_q[c*AGE_W+:AGE_W] ==
          {{(AGE_W - CNT_W) {1'b0}}, reads_q[c*CNT_W+:CNT_W]} * STEP;
    end
  end

  wire [AGE_W-1:0] fin_age = walk_age_q[u_ptw.chk_id*AGE_W+:AGE_W];
  wire [AGE_W-1:0] fin_bound =
      {{(AGE_W - CNT_W) {1'b0}}, bound_q[u_ptw.chk_id*CNT_W+:CNT_W]} * STEP;

  always @(posedge clk) begin
    if (rst_n && LIVENESS != 0) begin
      a_walk_time : assert (!ptw_fin_vld || fin_age + 2 <= fin_bound);
      a_time_books : assert (&time_ok);
      a_time_reads : assert (&time_reads);
    end
  end

  // A walk of three reads or more can end with a fill that the array takes,
  // a cancelled walk can end after two reads, a walk can start on the
  // context of a walk whose fill is still held, a walk can start on a
  // context in the cycle after its walk was dropped, two walks can be
  // dropped in one cycle and a walk beside a finish on ptw_fin_*, a read
  // held behind a start is reported on ptw_next_*, and a walk that reads
  // nothing can end beside a finish on ptw_fin_*.
  reg [AXI_ID_W-1:0] ask_ctx_q;

  always @(posedge clk) ask_ctx_q <= u_ptw.chk_id;

  always @(posedge clk) begin
    if (rst_n) begin
      c_drop_queued : cover ((drop_spec & axi_rd_queued) != '0);
      c_drop_reuse : cover (fe_wst_vld && drop_ctx_q[start_ctx]);
      c_drop_pair : cover ($countones(drop_hot) >= 2);
      c_drop_beside_fin : cover (drop_hot != '0 && ptw_fin_vld);
      c_next_held : cover (ptw_next_vld && u_ptw.wk_rd_pend[ask_ctx_q]);
      c_fill : cover (fill_take && fin_reads_q[ptw_fill_walk*CNT_W+:CNT_W] >= 6'd3);
      c_cancel :
      cover (ptw_fin_vld && fe_walk_cancel[ptw_fin_walk] &&
             reads_q[u_ptw.chk_id*CNT_W+:CNT_W] >= 6'd2);
      c_reuse : cover (fe_wst_vld && (u_ptw.ent_fill_pend != '0) && ctx_busy_q == '0);
      c_self_beside_fin : cover (ptw_self_vld && ptw_fin_vld);
    end
  end

endmodule
