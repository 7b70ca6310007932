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

  // BODY

endmodule
