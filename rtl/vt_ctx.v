// Context slot table. A lookup in L0 hits a LIVE slot, joins a slot already
// reserved for its key, takes the lowest FREE slot, or reserves a retired one,
// retiring the least recently used LIVE slot when nothing else is left.
// Retired slots wait for a sweep pass, which frees them or makes them LIVE for
// the key they were reserved for.

module vt_ctx (
    clk,
    rst_n,
    fe_vld_l0,
    fe_key_l0,
    ctx_lst_l0,
    ctx_slot_l0,
    ctx_epoch_l0,
    fnc_fq_type,
    fnc_fq_asid_vld,
    fnc_fq_asid,
    fnc_fq_vmid_vld,
    fnc_fq_vmid,
    ctx_fmatch,
    fnc_retire_vld,
    fnc_retire_mask,
    fnc_sweep_start,
    fnc_sweep_end,
    fill_splinter_set,
    ctx_state_all,
    ctx_epoch_all,
    ctx_key_all,
    ctx_gmask_all,
    ctx_rsv,
    ctx_splinter,
    ctx_kill
);

  `include "vt_defs.vh"

  // clock and reset
  input clk;
  input rst_n;

  // lookup
  input fe_vld_l0;
  input [KEY_W-1:0] fe_key_l0;
  output [2-1:0] ctx_lst_l0;
  output [SLOT_W-1:0] ctx_slot_l0;
  output [EPOCH_W-1:0] ctx_epoch_l0;

  // fence targets
  input [FT_W-1:0] fnc_fq_type;
  input fnc_fq_asid_vld;
  input [ASID_W-1:0] fnc_fq_asid;
  input fnc_fq_vmid_vld;
  input [VMID_W-1:0] fnc_fq_vmid;
  output [SLOTS-1:0] ctx_fmatch;
  input fnc_retire_vld;
  input [SLOTS-1:0] fnc_retire_mask;

  // sweep passes
  input fnc_sweep_start;
  input fnc_sweep_end;

  // splinter flags
  input [SLOTS-1:0] fill_splinter_set;

  // slot state
  output [2*SLOTS-1:0] ctx_state_all;
  output [EPOCH_W*SLOTS-1:0] ctx_epoch_all;
  output [KEY_W*SLOTS-1:0] ctx_key_all;
  output [SLOTS*SLOTS-1:0] ctx_gmask_all;
  output [SLOTS-1:0] ctx_rsv;
  output [SLOTS-1:0] ctx_splinter;
  output [SLOTS-1:0] ctx_kill;

  localparam PAIRS = SLOTS * (SLOTS - 1) / 2;

  function [SLOTS-1:0] lowest_one;
    input [SLOTS-1:0] mask;
    begin
      lowest_one = mask & (~mask + 1'b1);
    end
  endfunction

  function at_most_one;
    input [SLOTS-1:0] mask;
    begin
      at_most_one = ~|(mask & (mask - 1'b1));
    end
  endfunction

  // registered slot state
  reg [2*SLOTS-1:0] ctx_state_q;
  reg [EPOCH_W*SLOTS-1:0] ctx_epoch_q;
  reg [KEY_W*SLOTS-1:0] ctx_key_q;
  reg [SLOTS-1:0] ctx_rsv_q;
  reg [SLOTS-1:0] ctx_splinter_q;
  reg [SLOTS-1:0] ctx_kill_q;
  reg [PAIRS-1:0] ctx_older_q;

  wire [SLOTS-1:0] ctx_free;
  wire [SLOTS-1:0] ctx_live;
  wire [SLOTS-1:0] ctx_retired;
  wire [SLOTS-1:0] ctx_sweeping;
  wire [SLOTS-1:0] ctx_match;
  wire [SLOTS*SLOTS-1:0] ctx_older_all;

  genvar s;
  genvar t;

  // state decode and key CAM
  generate
    for (s = 0; s < SLOTS; s = s + 1) begin : g_decode
      wire [1:0] state = ctx_state_q[2*s+:2];

      assign ctx_free[s] = state == SLOT_FREE;
      assign ctx_live[s] = state == SLOT_LIVE;
      assign ctx_retired[s] = state == SLOT_RETIRED;
      assign ctx_sweeping[s] = state == SLOT_SWEEPING;
      assign ctx_match[s] = ctx_key_q[KEY_W*s+:KEY_W] == fe_key_l0;
    end
  endgenerate

  // LRU order as one bit per slot pair, set when the lower slot is older
  generate
    for (s = 0; s < SLOTS; s = s + 1) begin : g_age_row
      for (t = 0; t < SLOTS; t = t + 1) begin : g_age_col
        if (s < t) begin : g_upper
          assign ctx_older_all[s*SLOTS+t] = ctx_older_q[s*SLOTS-s*(s+1)/2+t-s-1];
        end else if (s > t) begin : g_lower
          assign ctx_older_all[s*SLOTS+t] = ~ctx_older_q[t*SLOTS-t*(t+1)/2+s-t-1];
        end else begin : g_diag
          assign ctx_older_all[s*SLOTS+t] = 1'b1;
        end
      end
    end
  endgenerate

  // fence targets
  wire [SLOTS-1:0] ctx_fence_live = {SLOTS{fnc_retire_vld}} & fnc_retire_mask & ctx_live;
  wire [SLOTS-1:0] ctx_fence_rsv = {SLOTS{fnc_retire_vld}} & fnc_retire_mask & ctx_rsv_q;

  // candidates from registered state
  wire [SLOTS-1:0] ctx_free_pick = lowest_one(ctx_free);

  // Unreserved SWEEPING slots go first when a key reserves one, because
  // they become LIVE at the end of the running pass.
  wire [SLOTS-1:0] ctx_open_sweeping = ctx_sweeping & ~ctx_rsv_q;
  wire [SLOTS-1:0] ctx_open_retired = ctx_retired & ~ctx_rsv_q;
  wire [SLOTS-1:0] ctx_open_first_sweeping = lowest_one(ctx_open_sweeping);
  wire [SLOTS-1:0] ctx_open_first_retired = lowest_one(ctx_open_retired);
  wire [SLOTS-1:0] ctx_open_pick =
      |ctx_open_sweeping ? ctx_open_first_sweeping : ctx_open_first_retired;

  // LRU victims for eviction and for retiring ahead
  wire [SLOTS-1:0] ctx_ahead_pool = ctx_live & ~ctx_fence_live;
  wire [SLOTS-1:0] ctx_evict_pick;
  wire [SLOTS-1:0] ctx_ahead_first;
  wire [SLOTS-1:0] ctx_ahead_second;

  generate
    for (s = 0; s < SLOTS; s = s + 1) begin : g_victim
      wire [SLOTS-1:0] older = ctx_older_all[s*SLOTS+:SLOTS];

      assign ctx_evict_pick[s] = ctx_live[s] & (&(~ctx_live | older));
      assign ctx_ahead_first[s] = ctx_ahead_pool[s] & (&(~ctx_ahead_pool | older));
      assign ctx_ahead_second[s] = ctx_ahead_pool[s] & ~ctx_ahead_first[s] &
          (&(~ctx_ahead_pool | ctx_ahead_first | older));
    end
  endgenerate

  wire ctx_free_any = |ctx_free;
  wire ctx_open_any = |ctx_open_pick;
  wire ctx_live_any = |ctx_live;

  // A context with neither stage is answered by identity and never needs a
  // slot, so it must not take or evict one.
  wire ctx_identity = (fe_key_l0[KEY_S1MODE_LSB+:MODE_W] == MODE_BARE) &&
      (fe_key_l0[KEY_S2MODE_LSB+:MODE_W] == MODE_BARE);
  wire ctx_lookup = fe_vld_l0 & ~ctx_identity;

  // lookup outcome
  wire [SLOTS-1:0] ctx_hit = ctx_match & ctx_live;
  wire [SLOTS-1:0] ctx_found = ctx_match & (ctx_live | ctx_rsv_q);
  wire ctx_found_any = |ctx_found;
  wire ctx_miss = ctx_lookup & ~ctx_found_any;
  wire ctx_alloc = ctx_miss & ctx_free_any;
  wire ctx_reserve = ctx_miss & ~ctx_free_any & ctx_open_any;
  wire ctx_evict = ctx_miss & ~ctx_free_any & ~ctx_open_any & ctx_live_any;

  reg [EPOCH_W-1:0] ctx_free_epoch;
  reg [EPOCH_W-1:0] ctx_open_epoch;
  reg [EPOCH_W-1:0] ctx_evict_epoch;
  reg [EPOCH_W-1:0] ctx_match_epoch;

  always @* begin : p_epoch_mux
    integer i;
    reg [EPOCH_W-1:0] epoch;
    ctx_free_epoch  = {EPOCH_W{1'b0}};
    ctx_open_epoch  = {EPOCH_W{1'b0}};
    ctx_evict_epoch = {EPOCH_W{1'b0}};
    ctx_match_epoch = {EPOCH_W{1'b0}};
    for (i = 0; i < SLOTS; i = i + 1) begin
      epoch = ctx_epoch_q[EPOCH_W*i+:EPOCH_W];
      ctx_free_epoch = ctx_free_epoch | ({EPOCH_W{ctx_free_pick[i]}} & epoch);
      ctx_open_epoch = ctx_open_epoch | ({EPOCH_W{ctx_open_pick[i]}} & epoch);
      ctx_evict_epoch = ctx_evict_epoch | ({EPOCH_W{ctx_evict_pick[i]}} & epoch);
      ctx_match_epoch = ctx_match_epoch | ({EPOCH_W{ctx_found[i]}} & epoch);
    end
  end

  wire [ SLOTS-1:0] ctx_alloc_slot = {SLOTS{ctx_alloc}} & ctx_free_pick;
  wire [ SLOTS-1:0] ctx_reserve_slot = {SLOTS{ctx_reserve}} & ctx_open_pick;
  wire [ SLOTS-1:0] ctx_evict_slot = {SLOTS{ctx_evict}} & ctx_evict_pick;

  // Encode in one loop outside the branches below, because Yosys turns the
  // locals of a function called on some paths only into latches.
  reg  [SLOT_W-1:0] ctx_found_index;
  reg  [SLOT_W-1:0] ctx_free_index;
  reg  [SLOT_W-1:0] ctx_open_index;
  reg  [SLOT_W-1:0] ctx_evict_index;

  always @* begin : p_encode
    integer i;
    ctx_found_index = {SLOT_W{1'b0}};
    ctx_free_index  = {SLOT_W{1'b0}};
    ctx_open_index  = {SLOT_W{1'b0}};
    ctx_evict_index = {SLOT_W{1'b0}};
    for (i = 0; i < SLOTS; i = i + 1) begin
      if (ctx_found[i]) ctx_found_index = ctx_found_index | i[SLOT_W-1:0];
      if (ctx_free_pick[i]) ctx_free_index = ctx_free_index | i[SLOT_W-1:0];
      if (ctx_open_pick[i]) ctx_open_index = ctx_open_index | i[SLOT_W-1:0];
      if (ctx_evict_pick[i]) ctx_evict_index = ctx_evict_index | i[SLOT_W-1:0];
    end
  end

  reg [1:0] ctx_lst;
  reg [SLOT_W-1:0] ctx_slot;
  reg [EPOCH_W-1:0] ctx_epoch;

  always @* begin
    if (ctx_identity) begin
      ctx_lst   = LST_NONE;
      ctx_slot  = {SLOT_W{1'b0}};
      ctx_epoch = {EPOCH_W{1'b0}};
    end else if (ctx_found_any) begin
      ctx_lst   = |ctx_hit ? LST_HIT : LST_WAIT;
      ctx_slot  = ctx_found_index;
      ctx_epoch = ctx_match_epoch;
    end else if (ctx_free_any) begin
      ctx_lst   = LST_NEW;
      ctx_slot  = ctx_free_index;
      ctx_epoch = ctx_free_epoch;
    end else if (ctx_open_any) begin
      ctx_lst   = LST_WAIT;
      ctx_slot  = ctx_open_index;
      ctx_epoch = ctx_open_epoch;
    end else begin
      ctx_lst   = ctx_live_any ? LST_WAIT : LST_NONE;
      ctx_slot  = ctx_evict_index;
      ctx_epoch = ctx_evict_epoch + 1'b1;
    end
  end

  assign ctx_lst_l0   = ctx_lst;
  assign ctx_slot_l0  = ctx_slot;
  assign ctx_epoch_l0 = ctx_epoch;

  // Count FREE, RETIRED and SWEEPING slots as they will be after this cycle,
  // once for each lookup outcome, and pick the outcome late. The CAM result
  // arrives last in the cycle, so everything else is settled by then.
  wire [SLOTS-1:0] ctx_sweep_live = {SLOTS{fnc_sweep_end}} & ctx_sweeping & ctx_rsv_q;
  wire [SLOTS-1:0] ctx_spare = (~ctx_live & ~ctx_sweep_live) | ctx_fence_live;
  wire ctx_short_base = at_most_one(ctx_spare);
  wire ctx_short_alloc = at_most_one(ctx_spare & ~ctx_free_pick);
  wire ctx_short_reserve = at_most_one(
      ctx_spare & ~({SLOTS{fnc_sweep_end}} & ctx_open_sweeping & ctx_open_pick)
  );
  wire ctx_short_evict = at_most_one(ctx_spare | ctx_evict_pick);

  reg ctx_short;

  always @* begin
    if (ctx_alloc) ctx_short = ctx_short_alloc;
    else if (ctx_reserve) ctx_short = ctx_short_reserve;
    else if (ctx_evict) ctx_short = ctx_short_evict;
    else ctx_short = ctx_short_base;
  end

  // retire ahead, skipping the slot this lookup uses
  wire ctx_first_used = |(ctx_ahead_first & (({SLOTS{ctx_lookup}} & ctx_hit) | ctx_evict_slot));
  wire [SLOTS-1:0] ctx_ahead_slot = {SLOTS{ctx_short}} &
      (ctx_first_used ? ctx_ahead_second : ctx_ahead_first);

  // slot changes
  wire [SLOTS-1:0] ctx_retire = ctx_fence_live | ctx_evict_slot | ctx_ahead_slot;
  wire [SLOTS-1:0] ctx_advance = ctx_retire | ctx_fence_rsv;
  wire [SLOTS-1:0] ctx_take_key = ctx_alloc_slot | ctx_reserve_slot | ctx_evict_slot;
  wire [SLOTS-1:0] ctx_rsv_set = ctx_reserve_slot | ctx_evict_slot;
  wire [SLOTS-1:0] ctx_sweep_exit = {SLOTS{fnc_sweep_end}} & ctx_sweeping;
  wire [SLOTS-1:0] ctx_wake = ctx_sweep_exit & (ctx_rsv_q | ctx_reserve_slot);

  // A request counts as a use of its slot even while the slot is reserved,
  // so that slots waking together keep the order of their last requests. A
  // waking slot is touched as well, because the wake can start a retirement
  // ahead and the slot must not be taken before its waiters are walked.
  wire [SLOTS-1:0] ctx_touch = ({SLOTS{ctx_lookup}} & ctx_found) | ctx_take_key | ctx_wake;

  reg [2*SLOTS-1:0] ctx_state_d;

  always @* begin : p_state_next
    integer i;
    ctx_state_d = ctx_state_q;
    for (i = 0; i < SLOTS; i = i + 1) begin
      if (ctx_alloc_slot[i] || ctx_wake[i]) begin
        ctx_state_d[2*i+:2] = SLOT_LIVE;
      end else if (ctx_retire[i]) begin
        ctx_state_d[2*i+:2] = SLOT_RETIRED;
      end else if (ctx_retired[i] && fnc_sweep_start) begin
        ctx_state_d[2*i+:2] = SLOT_SWEEPING;
      end else if (ctx_sweep_exit[i]) begin
        ctx_state_d[2*i+:2] = SLOT_FREE;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_state_q <= {SLOTS{SLOT_FREE}};
      ctx_rsv_q <= {SLOTS{1'b0}};
      ctx_splinter_q <= {SLOTS{1'b0}};
      ctx_kill_q <= {SLOTS{1'b0}};
    end else begin
      ctx_state_q <= ctx_state_d;
      ctx_rsv_q <= (ctx_rsv_q | ctx_rsv_set) & ~ctx_sweep_exit;
      ctx_splinter_q <= (ctx_splinter_q | fill_splinter_set) & ~ctx_alloc_slot & ~ctx_sweep_exit;
      ctx_kill_q <= ctx_advance;
    end
  end

  generate
    for (s = 0; s < SLOTS; s = s + 1) begin : g_slot
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ctx_epoch_q[EPOCH_W*s+:EPOCH_W] <= {EPOCH_W{1'b0}};
        end else if (ctx_advance[s]) begin
          ctx_epoch_q[EPOCH_W*s+:EPOCH_W] <= ctx_epoch_q[EPOCH_W*s+:EPOCH_W] + 1'b1;
        end
      end

      // Keys are data and stay unreset, because every use is qualified by
      // the slot state or the reservation flag.
      always @(posedge clk) begin
        if (ctx_take_key[s]) begin
          ctx_key_q[KEY_W*s+:KEY_W] <= fe_key_l0;
        end
      end
    end
  endgenerate

  // LRU update, touched slots become the newest
  generate
    for (s = 0; s < SLOTS; s = s + 1) begin : g_age_upd
      for (t = s + 1; t < SLOTS; t = t + 1) begin : g_pair
        localparam PAIR = s * SLOTS - s * (s + 1) / 2 + t - s - 1;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            ctx_older_q[PAIR] <= 1'b1;
          end else if (ctx_touch[s] != ctx_touch[t]) begin
            ctx_older_q[PAIR] <= ctx_touch[t];
          end
        end
      end
    end
  endgenerate

  // fence targets
  reg [SLOTS-1:0] ctx_fmatch_r;

  always @* begin : p_fmatch
    integer i;
    reg key_v;
    reg asid_ok;
    reg vmid_eq;
    for (i = 0; i < SLOTS; i = i + 1) begin
      key_v   = ctx_key_q[KEY_W*i+KEY_V_BIT];
      asid_ok = !fnc_fq_asid_vld || ctx_key_q[KEY_W*i+KEY_ASID_LSB+:ASID_W] == fnc_fq_asid;
      vmid_eq = ctx_key_q[KEY_W*i+KEY_VMID_LSB+:VMID_W] == fnc_fq_vmid;
      case (fnc_fq_type)
        FT_SFENCE: ctx_fmatch_r[i] = !key_v && asid_ok;
        FT_HVVMA:  ctx_fmatch_r[i] = HYP != 0 && key_v && vmid_eq && asid_ok;
        FT_HGVMA:  ctx_fmatch_r[i] = HYP != 0 && key_v && (!fnc_fq_vmid_vld || vmid_eq);
        default:   ctx_fmatch_r[i] = 1'b0;
      endcase
    end
  end

  assign ctx_fmatch = ctx_fmatch_r & (ctx_live | ctx_rsv_q);

  // global fill masks, from one V and VMID compare per slot pair
  wire [SLOTS*SLOTS-1:0] ctx_same_vm;

  generate
    for (s = 0; s < SLOTS; s = s + 1) begin : g_gmask_row
      for (t = 0; t < SLOTS; t = t + 1) begin : g_gmask_col
        if (s < t) begin : g_cmp
          wire [KEY_W-1:0] key_s = ctx_key_q[KEY_W*s+:KEY_W];
          wire [KEY_W-1:0] key_t = ctx_key_q[KEY_W*t+:KEY_W];

          assign ctx_same_vm[s*SLOTS+t] = key_s[KEY_V_BIT] == key_t[KEY_V_BIT] &&
              key_s[KEY_VMID_LSB+:VMID_W] == key_t[KEY_VMID_LSB+:VMID_W];
        end else if (s > t) begin : g_mirror
          assign ctx_same_vm[s*SLOTS+t] = ctx_same_vm[t*SLOTS+s];
        end else begin : g_self
          assign ctx_same_vm[s*SLOTS+t] = 1'b1;
        end

        assign ctx_gmask_all[s*SLOTS+t] = ctx_live[t] && ctx_same_vm[s*SLOTS+t] &&
            ctx_key_q[KEY_W*t+KEY_S1MODE_LSB+:MODE_W] != MODE_BARE;
      end
    end
  endgenerate

  assign ctx_state_all = ctx_state_q;
  assign ctx_epoch_all = ctx_epoch_q;
  assign ctx_key_all = ctx_key_q;
  assign ctx_rsv = ctx_rsv_q;
  assign ctx_splinter = ctx_splinter_q;
  assign ctx_kill = ctx_kill_q;

endmodule
