// Context slot table assertions

module vt_ctx_chk (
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
    ctx_kill,
    ctx_ahead_slot,
    ctx_evict_slot
);

  `include "vt_defs.vh"

  input clk;
  input rst_n;
  input fe_vld_l0;
  input [KEY_W-1:0] fe_key_l0;
  input [2-1:0] ctx_lst_l0;
  input [SLOT_W-1:0] ctx_slot_l0;
  input [EPOCH_W-1:0] ctx_epoch_l0;
  input [FT_W-1:0] fnc_fq_type;
  input fnc_fq_asid_vld;
  input [ASID_W-1:0] fnc_fq_asid;
  input fnc_fq_vmid_vld;
  input [VMID_W-1:0] fnc_fq_vmid;
  input [SLOTS-1:0] ctx_fmatch;
  input fnc_retire_vld;
  input [SLOTS-1:0] fnc_retire_mask;
  input fnc_sweep_start;
  input fnc_sweep_end;
  input [SLOTS-1:0] fill_splinter_set;
  input [2*SLOTS-1:0] ctx_state_all;
  input [EPOCH_W*SLOTS-1:0] ctx_epoch_all;
  input [KEY_W*SLOTS-1:0] ctx_key_all;
  input [SLOTS*SLOTS-1:0] ctx_gmask_all;
  input [SLOTS-1:0] ctx_rsv;
  input [SLOTS-1:0] ctx_splinter;
  input [SLOTS-1:0] ctx_kill;
  input [SLOTS-1:0] ctx_ahead_slot;
  input [SLOTS-1:0] ctx_evict_slot;

  // Checks start at the first clock edge seen in reset, because before it
  // every flop, the reset synchronizer included, holds a random value.
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end
  wire check_on = rst_n && reset_seen;

  wire [1:0] lkp_state = ctx_state_all[2*ctx_slot_l0+:2];
  wire [KEY_W-1:0] lkp_key = ctx_key_all[KEY_W*ctx_slot_l0+:KEY_W];
  wire [EPOCH_W-1:0] lkp_epoch = ctx_epoch_all[EPOCH_W*ctx_slot_l0+:EPOCH_W];

  reg [SLOTS-1:0] live;
  reg [SLOTS-1:0] free;
  reg [SLOTS-1:0] retired;
  reg [SLOTS-1:0] sweeping;
  reg [1:0] slot_state[SLOTS];
  reg [EPOCH_W-1:0] slot_epoch[SLOTS];
  reg [KEY_W-1:0] slot_key[SLOTS];

  always @* begin
    for (int i = 0; i < SLOTS; i++) begin
      slot_state[i] = ctx_state_all[2*i+:2];
      slot_epoch[i] = ctx_epoch_all[EPOCH_W*i+:EPOCH_W];
      slot_key[i] = ctx_key_all[KEY_W*i+:KEY_W];
      live[i] = slot_state[i] == SLOT_LIVE;
      free[i] = slot_state[i] == SLOT_FREE;
      retired[i] = slot_state[i] == SLOT_RETIRED;
      sweeping[i] = slot_state[i] == SLOT_SWEEPING;
    end
  end

  // previous cycle, for the immediate forms
  reg prev_vld;
  reg [2*SLOTS-1:0] prev_state;
  reg [EPOCH_W*SLOTS-1:0] prev_epoch;
  reg prev_start;
  reg prev_end;
  reg prev_lkp;
  reg [1:0] prev_lst;
  reg [SLOT_W-1:0] prev_slot;
  reg [KEY_W-1:0] prev_key;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_vld <= 1'b0;
      prev_lkp <= 1'b0;
    end else begin
      prev_vld <= 1'b1;
      prev_lkp <= fe_vld_l0;
    end
  end

  reg [SLOTS-1:0] prev_target;

  always @(posedge clk) begin
    prev_target <= {SLOTS{fnc_retire_vld}} & fnc_retire_mask & (live | ctx_rsv);
    prev_state <= ctx_state_all;
    prev_epoch <= ctx_epoch_all;
    prev_start <= fnc_sweep_start;
    prev_end <= fnc_sweep_end;
    prev_lst <= ctx_lst_l0;
    prev_slot <= ctx_slot_l0;
    prev_key <= fe_key_l0;
  end

  reg [SLOTS-1:0] epoch_moved;
  reg [SLOTS-1:0] epoch_stepped;

  always @* begin
    for (int i = 0; i < SLOTS; i++) begin
      epoch_moved[i]   = slot_epoch[i] != prev_epoch[EPOCH_W*i+:EPOCH_W];
      epoch_stepped[i] = slot_epoch[i] == prev_epoch[EPOCH_W*i+:EPOCH_W] + 1'b1;
    end
  end

  wire [1:0] prev_slot_state = ctx_state_all[2*prev_slot+:2];
  wire [KEY_W-1:0] prev_slot_key = ctx_key_all[KEY_W*prev_slot+:KEY_W];

  // lookup answers
  a_hit_live :
  assert property (@(posedge clk) disable iff (!check_on)
      fe_vld_l0 && ctx_lst_l0 == LST_HIT |-> lkp_state == SLOT_LIVE && lkp_key == fe_key_l0 &&
      ctx_epoch_l0 == lkp_epoch);

  a_new_from_free :
  assert property (@(posedge clk) disable iff (!check_on)
      fe_vld_l0 && ctx_lst_l0 == LST_NEW |-> lkp_state == SLOT_FREE);

  a_new_goes_live :
  assert property (@(posedge clk) disable iff (!check_on)
      prev_lkp && prev_lst == LST_NEW |->
      prev_slot_state == SLOT_LIVE && prev_slot_key == prev_key);

  wire lkp_identity = fe_key_l0[KEY_S1MODE_LSB+:MODE_W] == MODE_BARE &&
      fe_key_l0[KEY_S2MODE_LSB+:MODE_W] == MODE_BARE;

  a_identity_no_slot :
  assert property (@(posedge clk) disable iff (!check_on)
      fe_vld_l0 && lkp_identity |-> ctx_lst_l0 == LST_NONE);

  a_none_only_when_full :
  assert property (@(posedge clk) disable iff (!check_on)
      fe_vld_l0 && !lkp_identity && ctx_lst_l0 == LST_NONE |->
      ctx_rsv == ~live && live == {SLOTS{1'b0}});

  a_wait_reserved :
  assert property (@(posedge clk) disable iff (!check_on)
      prev_lkp && prev_lst == LST_WAIT |->
      (ctx_rsv[prev_slot] || prev_slot_state == SLOT_LIVE) && prev_slot_key == prev_key);

  // reservations sit only on retired slots
  a_rsv_retired :
  assert property (@(posedge clk) disable iff (!check_on) (ctx_rsv & (live | free)) == {SLOTS{1'b0}});

  a_fmatch_targets :
  assert property (@(posedge clk) disable iff (!check_on)
      (ctx_fmatch & ~(live | ctx_rsv)) == {SLOTS{1'b0}});

  // kill pulses follow epoch changes, one step at a time
  a_kill_epoch :
  assert property (@(posedge clk) disable iff (!check_on) prev_vld |-> ctx_kill == epoch_moved);

  a_epoch_step :
  assert property (@(posedge clk) disable iff (!check_on)
      prev_vld |-> (epoch_moved & ~epoch_stepped) == {SLOTS{1'b0}});

  a_sweep_pulses :
  assert property (@(posedge clk) disable iff (!check_on) !(fnc_sweep_start && fnc_sweep_end));

  genvar s;
  genvar t;

  generate
    for (s = 0; s < SLOTS; s = s + 1) begin : g_slot
      wire [1:0] state = ctx_state_all[2*s+:2];
      wire [1:0] state_before = prev_state[2*s+:2];
      wire [EPOCH_W-1:0] epoch = ctx_epoch_all[EPOCH_W*s+:EPOCH_W];
      wire [EPOCH_W-1:0] epoch_before = prev_epoch[EPOCH_W*s+:EPOCH_W];

      // no slot is reused before its sweep ends
      a_retired_hold :
      assert property (@(posedge clk) disable iff (!check_on)
          retired[s] && !fnc_sweep_start |=> retired[s]);

      a_retired_start :
      assert property (@(posedge clk) disable iff (!check_on)
          retired[s] && fnc_sweep_start |=> sweeping[s]);

      a_sweeping_hold :
      assert property (@(posedge clk) disable iff (!check_on)
          sweeping[s] && !fnc_sweep_end |=> sweeping[s]);

      a_sweeping_end :
      assert property (@(posedge clk) disable iff (!check_on)
          sweeping[s] && fnc_sweep_end |=> free[s] || live[s]);

      a_free_exit :
      assert property (@(posedge clk) disable iff (!check_on) free[s] |=> free[s] || live[s]);

      a_live_exit :
      assert property (@(posedge clk) disable iff (!check_on) live[s] |=> live[s] || retired[s]);

      always @(posedge clk) begin
        if (check_on && prev_vld) begin
          a_no_reuse_imm :
          assert (!(state_before == SLOT_RETIRED || state_before == SLOT_SWEEPING) ||
                  state == state_before ||
                  (state_before == SLOT_RETIRED && state == SLOT_SWEEPING && prev_start) ||
                  (state_before == SLOT_SWEEPING && state != SLOT_RETIRED && prev_end));
          a_target_advance_imm : assert (!prev_target[s] || ctx_kill[s]);
          a_kill_epoch_imm :
          assert (ctx_kill[s] == (epoch != epoch_before) &&
                  (epoch == epoch_before || epoch == epoch_before + 1'b1));
        end
      end

      // every fence target advances its epoch
      a_target_advance :
      assert property (@(posedge clk) disable iff (!check_on)
          fnc_retire_vld && fnc_retire_mask[s] && (live[s] || ctx_rsv[s]) |=> ctx_kill[s]);

      a_retire_live :
      assert property (@(posedge clk) disable iff (!check_on)
          fnc_retire_vld && fnc_retire_mask[s] && live[s] |=> retired[s]);

      a_advance_cause :
      assert property (@(posedge clk) disable iff (!check_on) prev_vld && ctx_kill[s] |-> $past(
          (fnc_retire_vld && fnc_retire_mask[s] && (live[s] || ctx_rsv[s])) ||
              ctx_evict_slot[s] || ctx_ahead_slot[s]
      ));

      // a slot goes LIVE with a clear splinter flag, which only LIVE slots set
      a_splinter_clear :
      assert property (@(posedge clk) disable iff (!check_on)
          free[s] || sweeping[s] |=> !live[s] || !ctx_splinter[s]);

      a_splinter_live :
      assert property (@(posedge clk) disable iff (!check_on) fill_splinter_set[s] |-> live[s]);

      a_gmask_live :
      assert property (@(posedge clk) disable iff (!check_on)
          (ctx_gmask_all[s*SLOTS+:SLOTS] & ~live) == {SLOTS{1'b0}});

      // at most one LIVE slot per key
      for (t = s + 1; t < SLOTS; t = t + 1) begin : g_pair
        a_one_live_per_key :
        assert property (@(posedge clk) disable iff (!check_on)
            !(live[s] && live[t] && slot_key[s] == slot_key[t]));

        always @(posedge clk) begin
          if (check_on) begin
            a_one_live_per_key_imm : assert (!(live[s] && live[t] && slot_key[s] == slot_key[t]));
          end
        end
      end
    end
  endgenerate

  // at most one slot retired ahead while a sweep pass runs
  reg in_pass;
  reg [1:0] ahead_in_pass;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_pass <= 1'b0;
      ahead_in_pass <= 2'd0;
    end else begin
      if (fnc_sweep_start) begin
        in_pass <= 1'b1;
        ahead_in_pass <= 2'd0;
      end else if (fnc_sweep_end) begin
        in_pass <= 1'b0;
      end else if (in_pass && |ctx_ahead_slot && ahead_in_pass != 2'd3) begin
        ahead_in_pass <= ahead_in_pass + 2'd1;
      end
    end
  end

  a_ahead_one_hot :
  assert property (@(posedge clk) disable iff (!check_on) $onehot0(ctx_ahead_slot));

  a_ahead_in_pass :
  assert property (@(posedge clk) disable iff (!check_on) ahead_in_pass <= 2'd1);

endmodule

bind vt_ctx vt_ctx_chk #(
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
) u_vt_ctx_chk (.*);
