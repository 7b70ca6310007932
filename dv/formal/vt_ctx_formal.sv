// Formal top for the context slot table

module vt_ctx_formal (
    clk,
    rst_n,
    fe_vld_l0,
    fe_key_l0,
    fnc_fq_type,
    fnc_fq_asid_vld,
    fnc_fq_asid,
    fnc_fq_vmid_vld,
    fnc_fq_vmid,
    fnc_retire_vld,
    fnc_retire_mask,
    fnc_sweep_start,
    fnc_sweep_end,
    fill_splinter_set
);

  `include "vt_defs.vh"

  input clk;
  input rst_n;
  input fe_vld_l0;
  input [KEY_W-1:0] fe_key_l0;
  input [FT_W-1:0] fnc_fq_type;
  input fnc_fq_asid_vld;
  input [ASID_W-1:0] fnc_fq_asid;
  input fnc_fq_vmid_vld;
  input [VMID_W-1:0] fnc_fq_vmid;
  input fnc_retire_vld;
  input [SLOTS-1:0] fnc_retire_mask;
  input fnc_sweep_start;
  input fnc_sweep_end;
  input [SLOTS-1:0] fill_splinter_set;

  wire [1:0] ctx_lst_l0;
  wire [SLOT_W-1:0] ctx_slot_l0;
  wire [EPOCH_W-1:0] ctx_epoch_l0;
  wire [SLOTS-1:0] ctx_fmatch;
  wire [2*SLOTS-1:0] ctx_state_all;
  wire [EPOCH_W*SLOTS-1:0] ctx_epoch_all;
  wire [KEY_W*SLOTS-1:0] ctx_key_all;
  wire [SLOTS*SLOTS-1:0] ctx_gmask_all;
  wire [SLOTS-1:0] ctx_rsv;
  wire [SLOTS-1:0] ctx_splinter;
  wire [SLOTS-1:0] ctx_kill;

  vt_ctx #(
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
  ) u_ctx (
      .clk(clk),
      .rst_n(rst_n),
      .fe_vld_l0(fe_vld_l0),
      .fe_key_l0(fe_key_l0),
      .ctx_lst_l0(ctx_lst_l0),
      .ctx_slot_l0(ctx_slot_l0),
      .ctx_epoch_l0(ctx_epoch_l0),
      .fnc_fq_type(fnc_fq_type),
      .fnc_fq_asid_vld(fnc_fq_asid_vld),
      .fnc_fq_asid(fnc_fq_asid),
      .fnc_fq_vmid_vld(fnc_fq_vmid_vld),
      .fnc_fq_vmid(fnc_fq_vmid),
      .ctx_fmatch(ctx_fmatch),
      .fnc_retire_vld(fnc_retire_vld),
      .fnc_retire_mask(fnc_retire_mask),
      .fnc_sweep_start(fnc_sweep_start),
      .fnc_sweep_end(fnc_sweep_end),
      .fill_splinter_set(fill_splinter_set),
      .ctx_state_all(ctx_state_all),
      .ctx_epoch_all(ctx_epoch_all),
      .ctx_key_all(ctx_key_all),
      .ctx_gmask_all(ctx_gmask_all),
      .ctx_rsv(ctx_rsv),
      .ctx_splinter(ctx_splinter),
      .ctx_kill(ctx_kill)
  );

  // reset in the first cycle
  reg first_q = 1'b1;

  always @(posedge clk) first_q <= 1'b0;

  always @* begin
    if (first_q) assume (!rst_n);
  end

  // sweep passes as the fence engine runs them
  reg in_pass_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) in_pass_q <= 1'b0;
    else if (fnc_sweep_start) in_pass_q <= 1'b1;
    else if (fnc_sweep_end) in_pass_q <= 1'b0;
  end

  always @* begin
    if (fnc_sweep_start) assume (!in_pass_q);
    if (fnc_sweep_end) assume (in_pass_q && !fnc_sweep_start);
  end

  // previous cycle
  reg prev_vld_q;
  reg [2*SLOTS-1:0] prev_state_q;
  reg [EPOCH_W*SLOTS-1:0] prev_epoch_q;
  reg prev_start_q;
  reg prev_end_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) prev_vld_q <= 1'b0;
    else prev_vld_q <= 1'b1;
  end

  always @(posedge clk) begin
    prev_state_q <= ctx_state_all;
    prev_epoch_q <= ctx_epoch_all;
    prev_start_q <= fnc_sweep_start;
    prev_end_q   <= fnc_sweep_end;
  end

  genvar s;
  genvar t;

  generate
    for (s = 0; s < SLOTS; s = s + 1) begin : g_slot
      wire [1:0] state = ctx_state_all[2*s+:2];
      wire [1:0] state_before = prev_state_q[2*s+:2];
      wire [EPOCH_W-1:0] epoch = ctx_epoch_all[EPOCH_W*s+:EPOCH_W];
      wire [EPOCH_W-1:0] epoch_before = prev_epoch_q[EPOCH_W*s+:EPOCH_W];
      wire live = state == SLOT_LIVE;
      wire held = live || ctx_rsv[s];

      // no slot reused before its sweep ends
      always @(posedge clk) begin
        if (rst_n && prev_vld_q) begin
          a_no_reuse :
          assert (!(state_before == SLOT_RETIRED || state_before == SLOT_SWEEPING) ||
                  state == state_before ||
                  (state_before == SLOT_RETIRED && state == SLOT_SWEEPING && prev_start_q) ||
                  (state_before == SLOT_SWEEPING && state != SLOT_RETIRED && prev_end_q));
        end
      end

      // kill pulses match epoch advances
      always @(posedge clk) begin
        if (rst_n && prev_vld_q) begin
          a_kill_epoch :
          assert (ctx_kill[s] == (epoch != epoch_before) &&
                  (epoch == epoch_before || epoch == epoch_before + 1'b1));
        end
      end

      // reservations sit on retired slots only
      always @(posedge clk) begin
        if (rst_n) begin
          a_rsv_retired : assert (!ctx_rsv[s] || state == SLOT_RETIRED || state == SLOT_SWEEPING);
        end
      end

      for (t = s + 1; t < SLOTS; t = t + 1) begin : g_pair
        wire [1:0] other_state = ctx_state_all[2*t+:2];
        wire other_live = other_state == SLOT_LIVE;
        wire other_held = other_live || ctx_rsv[t];
        wire same_key = ctx_key_all[KEY_W*s+:KEY_W] == ctx_key_all[KEY_W*t+:KEY_W];

        // at most one LIVE slot per key
        always @(posedge clk) begin
          if (rst_n) begin
            a_one_live_per_key : assert (!(live && other_live && same_key));
          end
        end

        // A reservation must not share its key with a LIVE slot or another
        // reservation, or the sweep end would make a second LIVE copy.
        always @(posedge clk) begin
          if (rst_n) begin
            a_one_held_per_key : assert (!(held && other_held && same_key));
          end
        end
      end
    end
  endgenerate

endmodule
