module vt_fnc (
    clk,
    rst_n,
    fence_valid,
    fence_ready,
    fence_type,
    fence_addr_valid,
    fence_addr,
    fence_asid_valid,
    fence_asid,
    fence_vmid_valid,
    fence_vmid,
    fence_ack,
    arr_init_done,
    fnc_fq_type,
    fnc_fq_asid_vld,
    fnc_fq_asid,
    fnc_fq_vmid_vld,
    fnc_fq_vmid,
    ctx_fmatch,
    fnc_retire_vld,
    fnc_retire_mask,
    ctx_state_all,
    ctx_splinter,
    fnc_sweep_start,
    fnc_sweep_end,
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
    fnc_spc_vld,
    fnc_spc_page,
    fnc_spc_mask,
    fnc_gfl_vld,
    fnc_gfl_all,
    fnc_gfl_vmid,
    fnc_ev_fence,
    fnc_ev_sweep
);

`include "vt_defs.vh"

  // clock and reset
  input clk;
  input rst_n;

  // fence port
  input fence_valid;
  output fence_ready;
  input [FT_W-1:0] fence_type;
  input fence_addr_valid;
  input [VPN_W-1:0] fence_addr;
  input fence_asid_valid;
  input [ASID_W-1:0] fence_asid;
  input fence_vmid_valid;
  input [VMID_W-1:0] fence_vmid;
  output fence_ack;
  input arr_init_done;

  // slot targets
  output [FT_W-1:0] fnc_fq_type;
  output fnc_fq_asid_vld;
  output [ASID_W-1:0] fnc_fq_asid;
  output fnc_fq_vmid_vld;
  output [VMID_W-1:0] fnc_fq_vmid;
  input [SLOTS-1:0] ctx_fmatch;
  output fnc_retire_vld;
  output [SLOTS-1:0] fnc_retire_mask;
  input [2*SLOTS-1:0] ctx_state_all;
  input [SLOTS-1:0] ctx_splinter;
  output fnc_sweep_start;
  output fnc_sweep_end;

  // array operations
  output fnc_fop_vld;
  output [PAGE_W-1:0] fnc_fop_page;
  output [SLOTS-1:0] fnc_fop_mask;
  input arr_fop_rdy;
  input arr_fop_done;
  output fnc_sop_vld;
  output [SET_W-1:0] fnc_sop_set;
  output [SLOTS-1:0] fnc_sop_mask;
  input arr_sop_rdy;
  input arr_sop_done;
  output fnc_spc_vld;
  output [PAGE_W-1:0] fnc_spc_page;
  output [SLOTS-1:0] fnc_spc_mask;

  // G-stage TLB flush
  output fnc_gfl_vld;
  output fnc_gfl_all;
  output [VMID_W-1:0] fnc_gfl_vmid;

  // events
  output fnc_ev_fence;
  output fnc_ev_sweep;

  // BODY

endmodule
