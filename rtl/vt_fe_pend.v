// Front-end pending table and answers
//
// Every request that misses has a pending entry, indexed by its port and ID,
// until it is answered. A miss in L3 merges onto a walk, follows a queued
// leader with its page, starts a walk or queues as a leader, and the oldest
// leader that can start takes a free walk ahead of the miss. Each port gives
// one walk-lane answer a cycle: of its ready waiters and stale entries the
// one with the smallest count (the cycles it can still wait), the oldest
// first among equal counts, where the first waiter of the walk that finishes
// now takes part with the count that the finish gives it. Entries that turn
// stale in a fence's marking window are marked and hold the fence's
// acknowledge, and after the window each ID of a port may go ahead of the
// marks once.

module vt_fe_pend (
    clk,
    rst_n,
    fe_vld_l3,
    fe_port_l3,
    fe_id_l3,
    fe_page_l3,
    fe_attr_l3,
    fe_lst_l3,
    fe_slot_l3,
    fe_epoch_l3,
    rsp_miss_l3,
    ctx_state_all,
    ctx_epoch_all,
    ctx_kill,
    ptw_ws_l3,
    ptw_start_rdy,
    fe_walk_busy,
    fe_walk_hit_l3,
    fe_start_walk,
    fe_wst_vld,
    fe_wst_page,
    fe_wst_slot,
    fe_wst_epoch,
    fe_wst_ws,
    ptw_fin_walk,
    fe_fin_walk,
    fe_self_walk,
    ptw_next_vld,
    ptw_next_walk,
    fe_walk_done,
    fe_walk_kill,
    fe_walk_cancel,
    fe_walk_waited,
    fnc_stale_mark,
    fe_fence_stale,
    fe_ans_vld,
    fe_ans_id,
    fe_ans_attr,
    fe_ans_walk,
    fe_ans_retry,
    fe_ans_fin
);

  /* verilator lint_off UNUSEDPARAM */  // shared definitions, of which this unit uses a part
  `include "vt_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // clock and reset
  input clk;
  input rst_n;

  // miss in L3
  input fe_vld_l3;
  input fe_port_l3;
  input [ID_W-1:0] fe_id_l3;
  input [PAGE_W-1:0] fe_page_l3;
  input [ATTR_W-1:0] fe_attr_l3;
  input [1:0] fe_lst_l3;
  input [SLOT_W-1:0] fe_slot_l3;
  input [EPOCH_W-1:0] fe_epoch_l3;
  input rsp_miss_l3;

  // slot state
  input [2*SLOTS-1:0] ctx_state_all;
  input [EPOCH_W*SLOTS-1:0] ctx_epoch_all;
  input [SLOTS-1:0] ctx_kill;

  // walk start
  input [WS_W-1:0] ptw_ws_l3;
  input ptw_start_rdy;
  input [WALK_ENTRIES-1:0] fe_walk_busy;
  input [WALK_ENTRIES-1:0] fe_walk_hit_l3;
  input [WALK_ENTRIES-1:0] fe_start_walk;
  output fe_wst_vld;
  output [PAGE_W-1:0] fe_wst_page;
  output [SLOT_W-1:0] fe_wst_slot;
  output [EPOCH_W-1:0] fe_wst_epoch;
  output [WS_W-1:0] fe_wst_ws;

  // walk end
  input [WALK_W-1:0] ptw_fin_walk;
  input [WALK_ENTRIES-1:0] fe_fin_walk;
  input [WALK_ENTRIES-1:0] fe_self_walk;
  input ptw_next_vld;
  input [WALK_W-1:0] ptw_next_walk;
  input [WALK_ENTRIES-1:0] fe_walk_done;
  input [WALK_ENTRIES-1:0] fe_walk_kill;
  input [WALK_ENTRIES-1:0] fe_walk_cancel;
  output [WALK_ENTRIES-1:0] fe_walk_waited;

  // stale requests of a fence
  input fnc_stale_mark;
  output fe_fence_stale;

  // walk-lane answers
  output [PORTS-1:0] fe_ans_vld;
  output [PORTS*ID_W-1:0] fe_ans_id;
  output [PORTS*ATTR_W-1:0] fe_ans_attr;
  output [PORTS*WALK_W-1:0] fe_ans_walk;
  output [PORTS-1:0] fe_ans_retry;
  output [PORTS-1:0] fe_ans_fin;

  // table shapes
  localparam IDS = 1 << ID_W;
  localparam AGE_PAIRS = (PEND * (PEND - 1)) >> 1;
  localparam ID_PAIRS = (IDS * (IDS - 1)) >> 1;
  localparam COUNT_W = 4;
  localparam [COUNT_W-1:0] COUNT_MAX = {COUNT_W{1'b1}};
  localparam [COUNT_W-1:0] STALE_COUNT = 4'd7;
  localparam [COUNT_W-1:0] COUNT_ONE = 4'd1;

  genvar gi;
  genvar gj;
  genvar gp;
  genvar gw;

  // lowest set bit of a port's ID mask
  function [ID_W-1:0] lowest_id;
    input [IDS-1:0] mask;
    integer i;
    begin
      lowest_id = {ID_W{1'b0}};
      for (i = IDS - 1; i >= 0; i = i - 1) begin
        if (mask[i]) begin
          lowest_id = i[ID_W-1:0];
        end
      end
    end
  endfunction

  // lowest set bit of a walk mask
  function [WALK_W-1:0] lowest_walk;
    input [WALK_ENTRIES-1:0] mask;
    integer i;
    begin
      lowest_walk = {WALK_W{1'b0}};
      for (i = WALK_ENTRIES - 1; i >= 0; i = i - 1) begin
        if (mask[i]) begin
          lowest_walk = i[WALK_W-1:0];
        end
      end
    end
  endfunction

  // lowest set bit of a pending-entry mask
  function [PEND_W-1:0] lowest_entry;
    input [PEND-1:0] mask;
    integer i;
    begin
      lowest_entry = {PEND_W{1'b0}};
      for (i = PEND - 1; i >= 0; i = i - 1) begin
        if (mask[i]) begin
          lowest_entry = i[PEND_W-1:0];
        end
      end
    end
  endfunction

  // sum of two counts, at most COUNT_MAX
  function automatic [COUNT_W-1:0] add_sat;
    input [COUNT_W-1:0] a;
    input [COUNT_W-1:0] b;
    reg [COUNT_W:0] sum;
    begin
      sum = {1'b0, a} + {1'b0, b};
      add_sat = sum[COUNT_W] ? COUNT_MAX : sum[COUNT_W-1:0];
    end
  endfunction

  // difference of two counts, at least zero
  function automatic [COUNT_W-1:0] sub_floor;
    input [COUNT_W-1:0] a;
    input [COUNT_W-1:0] b;
    begin
      sub_floor = (a > b) ? a - b : {COUNT_W{1'b0}};
    end
  endfunction

  // one cycle down, at least zero
  function automatic [COUNT_W-1:0] step_down;
    input [COUNT_W-1:0] a;
    begin
      step_down = (a != {COUNT_W{1'b0}}) ? a - 1'b1 : {COUNT_W{1'b0}};
    end
  endfunction

  // An entry is idle, a queued leader, a follower of a queued leader, a
  // waiter on one walk (one-hot in fe_pend_wait) or stale. Followers have the
  // page, slot and epoch of their leader and start with it.
  //
  // A leader keeps its L3 descriptor untouched until it starts. Every event
  // that invalidates walk-cache contents retires the slot, and the kill that
  // follows turns the entry stale before it can start.
  reg [PEND-1:0] fe_pend_lead;
  reg [PEND-1:0] fe_pend_follow;
  reg [PEND-1:0] fe_pend_stale;
  reg [PEND-1:0] fe_pend_mark;
  reg [PEND-1:0] fe_pend_spent;
  reg [PEND*WALK_ENTRIES-1:0] fe_pend_wait;
  reg [PEND*PAGE_W-1:0] fe_pend_page;
  reg [PEND*SLOT_W-1:0] fe_pend_slot;
  reg [PEND*EPOCH_W-1:0] fe_pend_epoch;
  reg [PEND*ATTR_W-1:0] fe_pend_attr;
  reg [PEND*WS_W-1:0] fe_pend_ws;
  reg [PEND*PEND_W-1:0] fe_pend_leader;

  // Bit (i, j) with i < j is set when leader i was queued before leader j
  reg [AGE_PAIRS-1:0] fe_queue_age;

  // Bit (i, j) of a port with i < j is set when ID i was written before ID j
  reg [PORTS*ID_PAIRS-1:0] fe_id_age;

  // Cycles since each busy walk's start, up to 15 and stopped at its finish,
  // and the walk's reads after the first (its spare), up to 15. Each pending
  // entry has a count, which is a debt of lost start cycles while the flag
  // is set.
  reg [WALK_ENTRIES*COUNT_W-1:0] fe_walk_age;
  reg [WALK_ENTRIES*COUNT_W-1:0] fe_walk_spare;
  reg [PEND*COUNT_W-1:0] fe_pend_slack;
  reg [PEND-1:0] fe_pend_debt;

  // per-entry slot view
  wire [PEND-1:0] fe_pend_queued;
  wire [PEND-1:0] fe_pend_waiting;
  wire [PEND-1:0] fe_pend_kill;
  wire [PEND-1:0] fe_pend_live;
  wire [PEND-1:0] fe_pend_epoch_ok;
  wire [PEND-1:0] fe_pend_to_stale;
  wire [PEND-1:0] fe_queue_ready;

  generate
    for (gi = 0; gi < PEND; gi = gi + 1) begin : g_pend
      wire [ SLOT_W-1:0] slot = fe_pend_slot[gi*SLOT_W+:SLOT_W];
      wire [EPOCH_W-1:0] epoch = fe_pend_epoch[gi*EPOCH_W+:EPOCH_W];

      assign fe_pend_queued[gi] = fe_pend_lead[gi] | fe_pend_follow[gi];
      assign fe_pend_waiting[gi] = |fe_pend_wait[gi*WALK_ENTRIES+:WALK_ENTRIES];
      assign fe_pend_kill[gi] = ctx_kill[slot];
      assign fe_pend_live[gi] = (ctx_state_all[2*slot+:2] == SLOT_LIVE);
      assign fe_pend_epoch_ok[gi] = (ctx_epoch_all[EPOCH_W*slot+:EPOCH_W] == epoch);

      // Compare a queued miss with its slot's epoch in every cycle. This
      // covers the compare at walk start too, since a leader that fails it
      // never starts.
      assign fe_pend_to_stale[gi] = ((fe_pend_queued[gi] | fe_pend_waiting[gi]) & fe_pend_kill[gi])
          | (fe_pend_queued[gi] & ~fe_pend_epoch_ok[gi])
          | (|(fe_pend_wait[gi*WALK_ENTRIES+:WALK_ENTRIES] & fe_walk_cancel));
      assign fe_queue_ready[gi] = fe_pend_lead[gi] & fe_pend_live[gi] & fe_pend_epoch_ok[gi]
          & ~fe_pend_kill[gi];
    end
  endgenerate

  // miss queue order, where older[j*PEND+i] is set when leader j was
  // queued before leader i
  wire [PEND*PEND-1:0] fe_queue_older;
  wire [PEND-1:0] fe_queue_pick;
  wire fe_queue_any;
  wire [PEND_W-1:0] fe_queue_index;

  generate
    for (gi = 0; gi < PEND; gi = gi + 1) begin : g_older_row
      for (gj = 0; gj < PEND; gj = gj + 1) begin : g_older_col
        if (gj < gi) begin : g_below
          localparam integer PAIR = ((gj * (2 * PEND - gj - 1)) >> 1) + gi - gj - 1;
          assign fe_queue_older[gj*PEND+gi] = fe_queue_age[PAIR];
        end else if (gj > gi) begin : g_above
          localparam integer PAIR = ((gi * (2 * PEND - gi - 1)) >> 1) + gj - gi - 1;
          assign fe_queue_older[gj*PEND+gi] = ~fe_queue_age[PAIR];
        end else begin : g_self
          assign fe_queue_older[gj*PEND+gi] = 1'b0;
        end
      end
    end

    for (gi = 0; gi < PEND; gi = gi + 1) begin : g_pick
      wire [PEND-1:0] ahead;

      for (gj = 0; gj < PEND; gj = gj + 1) begin : g_ahead
        assign ahead[gj] = fe_queue_ready[gj] & fe_queue_older[gj*PEND+gi];
      end

      assign fe_queue_pick[gi] = fe_queue_ready[gi] & ~|ahead;
    end
  endgenerate

  assign fe_queue_any   = |fe_queue_ready;
  assign fe_queue_index = lowest_entry(fe_queue_pick);

  // ID order of each port, where older[(p*IDS+j)*IDS+i] is set when ID j of
  // port p was written before ID i
  wire [PORTS*IDS*IDS-1:0] fe_id_older;

  generate
    for (gp = 0; gp < PORTS; gp = gp + 1) begin : g_id_older_port
      for (gi = 0; gi < IDS; gi = gi + 1) begin : g_id_older_row
        for (gj = 0; gj < IDS; gj = gj + 1) begin : g_id_older_col
          if (gj < gi) begin : g_below
            localparam integer PAIR = gp * ID_PAIRS + ((gj * (2 * IDS - gj - 1)) >> 1) + gi - gj - 1;
            assign fe_id_older[(gp*IDS+gj)*IDS+gi] = fe_id_age[PAIR];
          end else if (gj > gi) begin : g_above
            localparam integer PAIR = gp * ID_PAIRS + ((gi * (2 * IDS - gi - 1)) >> 1) + gj - gi - 1;
            assign fe_id_older[(gp*IDS+gj)*IDS+gi] = ~fe_id_age[PAIR];
          end else begin : g_self
            assign fe_id_older[(gp*IDS+gj)*IDS+gi] = 1'b0;
          end
        end
      end
    end
  endgenerate

  // L3 merge, start or queue

  wire fe_miss_l3;
  wire [PEND_W-1:0] fe_entry_l3;
  wire fe_stale_l3;
  wire fe_live_l3;
  wire [PEND-1:0] fe_lead_hit_l3;
  wire fe_join_start_l3;
  wire fe_start_l3;
  wire fe_queue_start;

  assign fe_miss_l3 = fe_vld_l3 & rsp_miss_l3 & (fe_lst_l3 != LST_NONE);
  assign fe_entry_l3 = {fe_port_l3, fe_id_l3};
  assign fe_stale_l3 = (ctx_epoch_all[EPOCH_W*fe_slot_l3+:EPOCH_W] != fe_epoch_l3)
      | ctx_kill[fe_slot_l3];
  assign fe_live_l3 = (ctx_state_all[2*fe_slot_l3+:2] == SLOT_LIVE);

  generate
    for (gi = 0; gi < PEND; gi = gi + 1) begin : g_lead_hit
      assign fe_lead_hit_l3[gi] = fe_pend_lead[gi]
          & (fe_pend_page[gi*PAGE_W+:PAGE_W] == fe_page_l3)
          & (fe_pend_slot[gi*SLOT_W+:SLOT_W] == fe_slot_l3)
          & (fe_pend_epoch[gi*EPOCH_W+:EPOCH_W] == fe_epoch_l3);
    end
  endgenerate

  // a start needs a free walk entry and a free walker context
  wire fe_walk_idle;

  assign fe_walk_idle = ~&fe_walk_busy & ptw_start_rdy;

  // A queued leader that can start is older than the miss in L3. It takes
  // the one start of the cycle and the miss queues behind it.
  assign fe_queue_start = fe_queue_any & fe_walk_idle;
  assign fe_start_l3 = fe_miss_l3 & ~fe_stale_l3 & ~|fe_walk_hit_l3 & ~|fe_lead_hit_l3
      & fe_live_l3 & fe_walk_idle & ~fe_queue_any;

  // The leader that starts now stops being a leader, so a miss that matches
  // it joins the new walk directly.
  assign fe_join_start_l3 = fe_queue_start & |(fe_lead_hit_l3 & fe_queue_pick);

  assign fe_wst_vld = fe_queue_start | fe_start_l3;

  reg [ PAGE_W-1:0] fe_queue_page;
  reg [ SLOT_W-1:0] fe_queue_slot;
  reg [EPOCH_W-1:0] fe_queue_epoch;
  reg [   WS_W-1:0] fe_queue_ws;

  always @(*) begin : p_queue_mux
    integer e;
    fe_queue_page  = {PAGE_W{1'b0}};
    fe_queue_slot  = {SLOT_W{1'b0}};
    fe_queue_epoch = {EPOCH_W{1'b0}};
    fe_queue_ws    = {WS_W{1'b0}};
    for (e = 0; e < PEND; e = e + 1) begin
      fe_queue_page = fe_queue_page | ({PAGE_W{fe_queue_pick[e]}} & fe_pend_page[e*PAGE_W+:PAGE_W]);
      fe_queue_slot = fe_queue_slot | ({SLOT_W{fe_queue_pick[e]}} & fe_pend_slot[e*SLOT_W+:SLOT_W]);
      fe_queue_epoch = fe_queue_epoch
          | ({EPOCH_W{fe_queue_pick[e]}} & fe_pend_epoch[e*EPOCH_W+:EPOCH_W]);
      fe_queue_ws = fe_queue_ws | ({WS_W{fe_queue_pick[e]}} & fe_pend_ws[e*WS_W+:WS_W]);
    end
  end

  assign fe_wst_page = fe_queue_start ? fe_queue_page : fe_page_l3;
  assign fe_wst_slot = fe_queue_start ? fe_queue_slot : fe_slot_l3;
  assign fe_wst_epoch = fe_queue_start ? fe_queue_epoch : fe_epoch_l3;
  assign fe_wst_ws = fe_queue_start ? fe_queue_ws : ptw_ws_l3;

  // new entry state for the miss in L3
  wire fe_new_stale;
  wire fe_new_follow;
  wire fe_new_lead;
  wire [WALK_ENTRIES-1:0] fe_new_wait;
  wire [PEND-1:0] fe_pend_write;
  wire [PEND-1:0] fe_queue_push;

  assign fe_new_stale = fe_stale_l3;
  assign fe_new_wait = fe_stale_l3 ? {WALK_ENTRIES{1'b0}}
      : (|fe_walk_hit_l3) ? fe_walk_hit_l3
      : (fe_join_start_l3 | fe_start_l3) ? fe_start_walk
      : {WALK_ENTRIES{1'b0}};
  assign fe_new_follow = ~fe_stale_l3 & ~|fe_walk_hit_l3 & (|fe_lead_hit_l3) & ~fe_join_start_l3;
  assign fe_new_lead = ~fe_stale_l3 & ~|fe_walk_hit_l3 & ~|fe_lead_hit_l3 & ~fe_start_l3;

  generate
    for (gi = 0; gi < PEND; gi = gi + 1) begin : g_write
      assign fe_pend_write[gi] = fe_miss_l3 & (fe_entry_l3 == gi);
      assign fe_queue_push[gi] = fe_pend_write[gi] & fe_new_lead;
    end
  endgenerate

  // queued entries that join the walk started from the queue
  wire [PEND-1:0] fe_pend_start;

  generate
    for (gi = 0; gi < PEND; gi = gi + 1) begin : g_start
      assign fe_pend_start[gi] = fe_queue_start & (fe_queue_pick[gi]
          | (fe_pend_follow[gi] & (fe_pend_leader[gi*PEND_W+:PEND_W] == fe_queue_index)));
    end
  endgenerate

  // Walk ages and spares, and the counts of pending entries. A count is the
  // slack that the walker figure leaves a request. A start from L3, or a join
  // of the walk that its leader starts now, counts 0. A merge counts the
  // walk's age, and in or after the walk's finish cycle the age plus the
  // spare, at most 15, less one. A queued request instead holds a debt, the
  // start cycles that it lost to other leaders, and its walk's finish turns
  // that into the spare less the debt. A stale entry counts 7.
  //
  // The late fe_fin_walk only selects. Each entry's count for the finish of
  // its walk, and the count of a merge in or after a finish, are worked out
  // from flops beforehand.
  reg [COUNT_W-1:0] fe_hit_age;
  reg [COUNT_W-1:0] fe_hit_after;
  wire fe_hit_done;
  wire fe_hit_fin;
  wire fe_new_debt;
  wire fe_could_l3;
  wire [COUNT_W-1:0] fe_new_slack;
  wire [WALK_ENTRIES*COUNT_W-1:0] fe_walk_after;
  wire [PEND*COUNT_W-1:0] fe_pend_conv;

  generate
    for (gw = 0; gw < WALK_ENTRIES; gw = gw + 1) begin : g_walk_after
      assign fe_walk_after[gw*COUNT_W+:COUNT_W] = step_down(
          add_sat(fe_walk_age[gw*COUNT_W+:COUNT_W], fe_walk_spare[gw*COUNT_W+:COUNT_W])
      );
    end
  endgenerate

  always @(*) begin : p_hit_age
    integer w;
    fe_hit_age   = {COUNT_W{1'b0}};
    fe_hit_after = {COUNT_W{1'b0}};
    for (w = 0; w < WALK_ENTRIES; w = w + 1) begin
      fe_hit_age = fe_hit_age | ({COUNT_W{fe_walk_hit_l3[w]}} & fe_walk_age[w*COUNT_W+:COUNT_W]);
      fe_hit_after = fe_hit_after
          | ({COUNT_W{fe_walk_hit_l3[w]}} & fe_walk_after[w*COUNT_W+:COUNT_W]);
    end
  end

  assign fe_hit_done = |(fe_walk_hit_l3 & fe_walk_done);
  assign fe_hit_fin = |(fe_walk_hit_l3 & fe_fin_walk);

  // A miss that queues although it could have started lost the start to an
  // older leader, which is the first cycle of its debt.
  assign fe_new_debt = fe_new_lead | fe_new_follow;
  assign fe_could_l3 = fe_live_l3 & ~fe_stale_l3 & fe_walk_idle;
  assign fe_new_slack = fe_new_stale ? STALE_COUNT
      : fe_new_debt ? {{(COUNT_W - 1) {1'b0}}, fe_could_l3}
      : (fe_hit_fin | fe_hit_done) ? fe_hit_after : fe_hit_age;

  generate
    for (gw = 0; gw < WALK_ENTRIES; gw = gw + 1) begin : g_walk_age
      wire [COUNT_W-1:0] age = fe_walk_age[gw*COUNT_W+:COUNT_W];
      wire [COUNT_W-1:0] spare = fe_walk_spare[gw*COUNT_W+:COUNT_W];
      wire running = fe_walk_busy[gw] & ~fe_walk_done[gw] & (age != COUNT_MAX);
      wire next_read = ptw_next_vld & (ptw_next_walk == gw);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fe_walk_age[gw*COUNT_W+:COUNT_W] <= {COUNT_W{1'b0}};
        end else if (fe_start_walk[gw]) begin
          fe_walk_age[gw*COUNT_W+:COUNT_W] <= {{(COUNT_W - 1) {1'b0}}, 1'b1};
        end else if (running & ~fe_fin_walk[gw]) begin
          fe_walk_age[gw*COUNT_W+:COUNT_W] <= age + 1'b1;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fe_walk_spare[gw*COUNT_W+:COUNT_W] <= {COUNT_W{1'b0}};
        end else if (fe_start_walk[gw]) begin
          fe_walk_spare[gw*COUNT_W+:COUNT_W] <= {COUNT_W{1'b0}};
        end else if (next_read & (spare != COUNT_MAX)) begin
          fe_walk_spare[gw*COUNT_W+:COUNT_W] <= spare + 1'b1;
        end
      end
    end

    for (gi = 0; gi < PEND; gi = gi + 1) begin : g_slack
      wire [WALK_ENTRIES-1:0] wait_on = fe_pend_wait[gi*WALK_ENTRIES+:WALK_ENTRIES];
      wire [COUNT_W-1:0] slack = fe_pend_slack[gi*COUNT_W+:COUNT_W];
      wire debt = fe_pend_debt[gi];
      wire fin = |(wait_on & fe_fin_walk);
      wire self = |(wait_on & fe_self_walk);
      wire down = fe_pend_stale[gi] | |(wait_on & fe_walk_done);
      reg [COUNT_W-1:0] spare;
      wire [COUNT_W-1:0] gain;
      wire [COUNT_W-1:0] owed;
      reg [COUNT_W-1:0] rest;

      // A queued entry loses a cycle whenever its slot could start a walk and
      // another leader takes the start.
      wire lost = fe_pend_queued[gi] & fe_pend_live[gi] & fe_pend_epoch_ok[gi] & ~fe_pend_kill[gi]
          & fe_walk_idle & ~fe_pend_start[gi];

      // spare of the walk waited on, and the count that its finish gives
      always @(*) begin : p_spare
        integer w;
        spare = {COUNT_W{1'b0}};
        for (w = 0; w < WALK_ENTRIES; w = w + 1) begin
          spare = spare | ({COUNT_W{wait_on[w]}} & fe_walk_spare[w*COUNT_W+:COUNT_W]);
        end
      end

      assign gain = add_sat(slack, spare);
      assign owed = sub_floor(spare, slack);
      assign fe_pend_conv[gi*COUNT_W+:COUNT_W] = debt ? owed : gain;

      // count without a finish on ptw_fin_*
      always @(*) begin
        if (lost) begin
          rest = add_sat(slack, COUNT_ONE);
        end else if (self & debt) begin
          rest = {COUNT_W{1'b0}};
        end else if (down) begin
          rest = step_down(slack);
        end else begin
          rest = slack;
        end
      end

      // An answered entry keeps its count, which the next write replaces,
      // so that the late answer select stays off these flops.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fe_pend_slack[gi*COUNT_W+:COUNT_W] <= {COUNT_W{1'b0}};
          fe_pend_debt[gi] <= 1'b0;
        end else if (fe_pend_write[gi]) begin
          fe_pend_slack[gi*COUNT_W+:COUNT_W] <= fe_new_slack;
          fe_pend_debt[gi] <= fe_new_debt;
        end else if (fe_pend_to_stale[gi]) begin
          fe_pend_slack[gi*COUNT_W+:COUNT_W] <= STALE_COUNT;
          fe_pend_debt[gi] <= 1'b0;
        end else if (fin) begin
          fe_pend_slack[gi*COUNT_W+:COUNT_W] <= step_down(fe_pend_conv[gi*COUNT_W+:COUNT_W]);
          fe_pend_debt[gi] <= 1'b0;
        end else begin
          fe_pend_slack[gi*COUNT_W+:COUNT_W] <= rest;
          fe_pend_debt[gi] <= debt & ~self;
        end
      end
    end
  endgenerate

  // Walk-lane answers. A port answers, of its ready waiters and stale
  // entries, the one with the smallest count, the oldest first among equal
  // counts. The first waiter of the walk that finishes now takes part with
  // its count for the finish. Everything but the finishing walk comes from
  // flops: for every walk and port we know beforehand whether its first
  // waiter goes ahead of the pick, so the late ptw_fin_walk just selects
  // among the walks and then between the finishing walk and the pick. The
  // first waiter is the oldest, taken among the IDs with a clear spent flag
  // when there are any.
  wire [WALK_ENTRIES*PORTS-1:0] fe_first_any;
  wire [WALK_ENTRIES*PORTS-1:0] fe_first_fresh;
  wire [WALK_ENTRIES*PORTS*IDS-1:0] fe_first_older;
  wire [WALK_ENTRIES*PORTS*COUNT_W-1:0] fe_first_count;
  wire [WALK_ENTRIES*PORTS*ID_W-1:0] fe_first_id;
  wire [WALK_ENTRIES*PORTS*ATTR_W-1:0] fe_first_attr;
  wire [PEND-1:0] fe_answer_clear;
  wire [PORTS-1:0] fe_mark_late;

  // each waiter's walk, and whether its answer is RETRY because that walk
  // is killed or cancelled
  wire [PEND*WALK_W-1:0] fe_wait_walk;
  wire [PEND-1:0] fe_wait_retry;

  generate
    for (gi = 0; gi < PEND; gi = gi + 1) begin : g_wait_walk
      wire [WALK_ENTRIES-1:0] wait_on = fe_pend_wait[gi*WALK_ENTRIES+:WALK_ENTRIES];

      assign fe_wait_walk[gi*WALK_W+:WALK_W] = lowest_walk(wait_on);
      assign fe_wait_retry[gi] = |(wait_on & (fe_walk_kill | fe_walk_cancel));
    end
  endgenerate

  generate
    for (gw = 0; gw < WALK_ENTRIES; gw = gw + 1) begin : g_first_walk
      for (gp = 0; gp < PORTS; gp = gp + 1) begin : g_first_port
        wire [IDS-1:0] mask;
        wire [IDS-1:0] fresh;
        wire [IDS-1:0] choice;
        wire [IDS-1:0] oldest;
        wire [ID_W-1:0] first;
        reg [IDS-1:0] older;
        reg [COUNT_W-1:0] count;

        for (gi = 0; gi < IDS; gi = gi + 1) begin : g_mask
          assign mask[gi] = fe_pend_wait[(gp*IDS+gi)*WALK_ENTRIES+gw];
        end

        assign fresh  = mask & ~fe_pend_spent[gp*IDS+:IDS];
        assign choice = |fresh ? fresh : mask;

        for (gi = 0; gi < IDS; gi = gi + 1) begin : g_oldest
          wire [IDS-1:0] ahead;

          for (gj = 0; gj < IDS; gj = gj + 1) begin : g_ahead
            assign ahead[gj] = choice[gj] & fe_id_older[(gp*IDS+gj)*IDS+gi];
          end

          assign oldest[gi] = choice[gi] & ~|ahead;
        end

        // its count for the finish, and the IDs it is older than
        always @(*) begin : p_first
          integer i;
          integer j;
          count = {COUNT_W{1'b0}};
          older = {IDS{1'b0}};
          for (i = 0; i < IDS; i = i + 1) begin
            count = count | ({COUNT_W{oldest[i]}} & fe_pend_conv[(gp*IDS+i)*COUNT_W+:COUNT_W]);
            for (j = 0; j < IDS; j = j + 1) begin
              older[j] = older[j] | (oldest[i] & fe_id_older[(gp*IDS+i)*IDS+j]);
            end
          end
        end

        // the order is total, so oldest is one-hot
        assign first = lowest_id(oldest);
        assign fe_first_any[gw*PORTS+gp] = |mask;
        assign fe_first_fresh[gw*PORTS+gp] = |fresh;
        assign fe_first_older[(gw*PORTS+gp)*IDS+:IDS] = older;
        assign fe_first_count[(gw*PORTS+gp)*COUNT_W+:COUNT_W] = count;
        assign fe_first_id[(gw*PORTS+gp)*ID_W+:ID_W] = first;
        assign fe_first_attr[(gw*PORTS+gp)*ATTR_W+:ATTR_W] =
            fe_pend_attr[(gp*IDS+first)*ATTR_W+:ATTR_W];
      end

      assign fe_walk_waited[gw] = |fe_first_any[gw*PORTS+:PORTS];
    end

    for (gp = 0; gp < PORTS; gp = gp + 1) begin : g_answer
      wire [WALK_ENTRIES-1:0] fin_open;
      wire [IDS-1:0] ready;
      wire [IDS-1:0] fresh;
      wire [IDS-1:0] choice;
      wire [IDS-1:0] best;
      wire [IDS-1:0] stale;
      wire [IDS-1:0] mark;
      wire [ID_W-1:0] pick_id;
      reg [ATTR_W-1:0] pick_attr;
      reg [WALK_W-1:0] pick_walk;
      reg [COUNT_W-1:0] pick_count;
      reg pick_retry;
      wire [ID_W-1:0] stale_id;
      wire [ID_W-1:0] mark_id;
      wire mark_late;
      wire pick_go;
      wire fin_go;
      reg [ID_W-1:0] fin_id;
      reg [ATTR_W-1:0] fin_attr;
      reg fin_kill;
      reg [ID_W-1:0] id;
      reg [ATTR_W-1:0] attr;
      reg [WALK_W-1:0] walk;
      reg retry;
      reg fin;
      reg valid;

      assign stale = fe_pend_stale[gp*IDS+:IDS];
      assign mark = fe_pend_mark[gp*IDS+:IDS];
      assign mark_id = lowest_id(mark);
      assign mark_late = |mark & ~fnc_stale_mark;

      // Marked entries go first among stale ones, so an entry answered from
      // the stale branch is the marked one whenever there is one.
      assign stale_id = |mark ? mark_id : lowest_id(stale);

      // Ready waiters (their walk has finished) and stale entries take part.
      // While the port has a mark after the window, the pick takes only
      // waiters with a clear spent flag, and the stale branch then takes the
      // lowest mark.
      for (gi = 0; gi < IDS; gi = gi + 1) begin : g_ready
        assign ready[gi] = |(fe_pend_wait[(gp*IDS+gi)*WALK_ENTRIES+:WALK_ENTRIES] & fe_walk_done);
      end

      assign fresh   = ~fe_pend_spent[gp*IDS+:IDS];
      assign choice  = mark_late ? ready & fresh : ready | stale;
      assign pick_go = |choice;

      // smallest count, oldest first among equal counts
      for (gi = 0; gi < IDS; gi = gi + 1) begin : g_best
        wire [COUNT_W-1:0] count = fe_pend_slack[(gp*IDS+gi)*COUNT_W+:COUNT_W];
        wire [IDS-1:0] ahead;

        for (gj = 0; gj < IDS; gj = gj + 1) begin : g_ahead
          wire [COUNT_W-1:0] other = fe_pend_slack[(gp*IDS+gj)*COUNT_W+:COUNT_W];

          assign ahead[gj] = choice[gj] & ((other < count)
              | ((other == count) & fe_id_older[(gp*IDS+gj)*IDS+gi]));
        end

        assign best[gi] = choice[gi] & ~|ahead;
      end

      // The order is total, so best is one-hot and selects the picked
      // entry's fields directly.
      assign pick_id = lowest_id(best);

      always @(*) begin : p_pick
        integer i;
        pick_attr  = {ATTR_W{1'b0}};
        pick_walk  = {WALK_W{1'b0}};
        pick_count = {COUNT_W{1'b0}};
        pick_retry = 1'b0;
        for (i = 0; i < IDS; i = i + 1) begin
          pick_attr = pick_attr | ({ATTR_W{best[i]}} & fe_pend_attr[(gp*IDS+i)*ATTR_W+:ATTR_W]);
          pick_walk = pick_walk | ({WALK_W{best[i]}} & fe_wait_walk[(gp*IDS+i)*WALK_W+:WALK_W]);
          pick_count = pick_count
              | ({COUNT_W{best[i]}} & fe_pend_slack[(gp*IDS+i)*COUNT_W+:COUNT_W]);
          pick_retry = pick_retry | (best[i] & (fe_wait_retry[gp*IDS+i] | stale[i]));
        end
      end

      // Walks whose first waiter takes the answer if they finish now: its
      // count for the finish is below the pick's, or equal and it is older,
      // and after the window its flag is clear. From flops, so the late
      // fe_fin_walk only selects.
      for (gw = 0; gw < WALK_ENTRIES; gw = gw + 1) begin : g_open
        wire [COUNT_W-1:0] count = fe_first_count[(gw*PORTS+gp)*COUNT_W+:COUNT_W];
        wire goes = ~pick_go | (count < pick_count)
            | ((count == pick_count) & |(fe_first_older[(gw*PORTS+gp)*IDS+:IDS] & best));

        assign fin_open[gw] = goes
            & (mark_late ? fe_first_fresh[gw*PORTS+gp] : fe_first_any[gw*PORTS+gp]);
      end

      assign fin_go = |(fe_fin_walk & fin_open);

      always @(*) begin : p_fin
        integer w;
        fin_id   = {ID_W{1'b0}};
        fin_attr = {ATTR_W{1'b0}};
        fin_kill = 1'b0;
        for (w = 0; w < WALK_ENTRIES; w = w + 1) begin
          fin_id = fin_id | ({ID_W{fe_fin_walk[w]}} & fe_first_id[(w*PORTS+gp)*ID_W+:ID_W]);
          fin_attr = fin_attr | ({ATTR_W{fe_fin_walk[w]}} & fe_first_attr[(w*PORTS+gp)*ATTR_W+:ATTR_W]);
          fin_kill = fin_kill | (fe_fin_walk[w] & (fe_walk_kill[w] | fe_walk_cancel[w]));
        end
      end

      // the finishing walk's waiter, the pick, the lowest mark
      always @(*) begin
        valid = 1'b1;
        id = {ID_W{1'b0}};
        attr = {ATTR_W{1'b0}};
        walk = {WALK_W{1'b0}};
        retry = 1'b0;
        fin = 1'b0;
        if (fin_go) begin
          id = fin_id;
          attr = fin_attr;
          walk = ptw_fin_walk;
          retry = fin_kill;
          fin = 1'b1;
        end else if (pick_go) begin
          id = pick_id;
          attr = pick_attr;
          walk = pick_walk;
          retry = pick_retry;
        end else if (|stale) begin
          id = stale_id;
          attr = fe_pend_attr[(gp*IDS+stale_id)*ATTR_W+:ATTR_W];
          retry = 1'b1;
        end else begin
          valid = 1'b0;
        end
      end

      assign fe_ans_vld[gp] = valid;
      assign fe_ans_id[gp*ID_W+:ID_W] = id;
      assign fe_ans_attr[gp*ATTR_W+:ATTR_W] = attr;
      assign fe_ans_walk[gp*WALK_W+:WALK_W] = walk;
      assign fe_ans_retry[gp] = retry;
      assign fe_ans_fin[gp] = fin;
      assign fe_mark_late[gp] = mark_late;

      for (gi = 0; gi < IDS; gi = gi + 1) begin : g_clear
        assign fe_answer_clear[gp*IDS+gi] = valid & (id == gi);
      end
    end
  endgenerate

  // Fence marks. An entry that turns stale while fnc_stale_mark is high is
  // marked until it is answered, and fe_fence_stale tells the fence engine
  // from a flop whether any mark is left.
  wire [PEND-1:0] fe_mark_next;
  reg fe_fence_stale_q;

  generate
    for (gi = 0; gi < PEND; gi = gi + 1) begin : g_mark
      assign fe_mark_next[gi] = fe_pend_write[gi] ? fe_new_stale & fnc_stale_mark
          : fe_answer_clear[gi] ? 1'b0
          : fe_pend_to_stale[gi] ? fnc_stale_mark
          : fe_pend_mark[gi];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_pend_mark <= {PEND{1'b0}};
      fe_fence_stale_q <= 1'b0;
    end else begin
      fe_pend_mark <= fe_mark_next;
      fe_fence_stale_q <= |fe_mark_next;
    end
  end

  assign fe_fence_stale = fe_fence_stale_q;

  // Spent flags. Every answer of a port with a mark after the window spends
  // its ID until the port's last mark is answered, which bounds the answers
  // ahead of the marks.
  wire [PEND-1:0] fe_spent_next;

  generate
    for (gp = 0; gp < PORTS; gp = gp + 1) begin : g_spent_port
      for (gi = 0; gi < IDS; gi = gi + 1) begin : g_spent
        localparam integer ENTRY = gp * IDS + gi;

        assign fe_spent_next[ENTRY] = |fe_mark_next[gp*IDS+:IDS]
            & (fe_pend_spent[ENTRY] | (fe_answer_clear[ENTRY] & fe_mark_late[gp]));
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_pend_spent <= {PEND{1'b0}};
    end else begin
      fe_pend_spent <= fe_spent_next;
    end
  end

  // pending-table state
  generate
    for (gi = 0; gi < PEND; gi = gi + 1) begin : g_pend_state
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fe_pend_lead[gi] <= 1'b0;
          fe_pend_follow[gi] <= 1'b0;
          fe_pend_stale[gi] <= 1'b0;
          fe_pend_wait[gi*WALK_ENTRIES+:WALK_ENTRIES] <= {WALK_ENTRIES{1'b0}};
        end else if (fe_pend_write[gi]) begin
          fe_pend_lead[gi] <= fe_new_lead;
          fe_pend_follow[gi] <= fe_new_follow;
          fe_pend_stale[gi] <= fe_new_stale;
          fe_pend_wait[gi*WALK_ENTRIES+:WALK_ENTRIES] <= fe_new_wait;
        end else if (fe_answer_clear[gi]) begin
          fe_pend_stale[gi] <= 1'b0;
          fe_pend_wait[gi*WALK_ENTRIES+:WALK_ENTRIES] <= {WALK_ENTRIES{1'b0}};
        end else if (fe_pend_to_stale[gi]) begin
          fe_pend_lead[gi] <= 1'b0;
          fe_pend_follow[gi] <= 1'b0;
          fe_pend_stale[gi] <= 1'b1;
          fe_pend_wait[gi*WALK_ENTRIES+:WALK_ENTRIES] <= {WALK_ENTRIES{1'b0}};
        end else if (fe_pend_start[gi]) begin
          fe_pend_lead[gi] <= 1'b0;
          fe_pend_follow[gi] <= 1'b0;
          fe_pend_wait[gi*WALK_ENTRIES+:WALK_ENTRIES] <= fe_start_walk;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin : p_pend_data
    integer e;
    for (e = 0; e < PEND; e = e + 1) begin
      if (fe_pend_write[e]) begin
        fe_pend_page[e*PAGE_W+:PAGE_W] <= fe_page_l3;
        fe_pend_slot[e*SLOT_W+:SLOT_W] <= fe_slot_l3;
        fe_pend_epoch[e*EPOCH_W+:EPOCH_W] <= fe_epoch_l3;
        fe_pend_attr[e*ATTR_W+:ATTR_W] <= fe_attr_l3;
        fe_pend_ws[e*WS_W+:WS_W] <= ptw_ws_l3;
        fe_pend_leader[e*PEND_W+:PEND_W] <= lowest_entry(fe_lead_hit_l3);
      end
    end
  end

  // ID age of each port, written for every pair of a new entry
  generate
    for (gp = 0; gp < PORTS; gp = gp + 1) begin : g_id_age_port
      for (gi = 0; gi < IDS; gi = gi + 1) begin : g_id_age_row
        for (gj = gi + 1; gj < IDS; gj = gj + 1) begin : g_id_age_col
          localparam integer PAIR = gp * ID_PAIRS + ((gi * (2 * IDS - gi - 1)) >> 1) + gj - gi - 1;

          always @(posedge clk or negedge rst_n) begin
            if (!rst_n) begin
              fe_id_age[PAIR] <= 1'b0;
            end else if (fe_pend_write[gp*IDS+gj]) begin
              fe_id_age[PAIR] <= 1'b1;
            end else if (fe_pend_write[gp*IDS+gi]) begin
              fe_id_age[PAIR] <= 1'b0;
            end
          end
        end
      end
    end
  endgenerate

  // queue age, written for every pair of a new leader
  generate
    for (gi = 0; gi < PEND; gi = gi + 1) begin : g_age_row
      for (gj = gi + 1; gj < PEND; gj = gj + 1) begin : g_age_col
        localparam integer PAIR = ((gi * (2 * PEND - gi - 1)) >> 1) + gj - gi - 1;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            fe_queue_age[PAIR] <= 1'b0;
          end else if (fe_queue_push[gj]) begin
            fe_queue_age[PAIR] <= 1'b1;
          end else if (fe_queue_push[gi]) begin
            fe_queue_age[PAIR] <= 1'b0;
          end
        end
      end
    end
  endgenerate

endmodule
