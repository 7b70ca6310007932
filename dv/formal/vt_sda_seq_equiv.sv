// Fence sequencer for the equivalence runs, payloads seen only under their valid

module vt_sda_seq_equiv (
    clk,
    rst_n,
    core_fence_valid,
    core_fence_ready,
    core_fence_type,
    core_fence_addr_valid,
    core_fence_addr,
    core_fence_asid_valid,
    core_fence_asid,
    core_fence_vmid_valid,
    core_fence_vmid,
    core_fence_ack,
    tlb_fence_valid,
    tlb_fence_ready,
    tlb_fence_type,
    tlb_fence_addr_valid,
    tlb_fence_addr,
    tlb_fence_asid_valid,
    tlb_fence_asid,
    tlb_fence_vmid_valid,
    tlb_fence_vmid,
    tlb_fence_ack,
    l1_flush_valid,
    l1_flush_ready,
    l1_flush_type,
    l1_flush_addr_valid,
    l1_flush_addr,
    l1_flush_asid_valid,
    l1_flush_asid,
    l1_flush_vmid_valid,
    l1_flush_vmid,
    l1_flush_ack,
    tgt_job_valid,
    seq_job_ready,
    tgt_job_type,
    tgt_job_asid_valid,
    tgt_job_asid,
    tgt_job_vmid_valid,
    tgt_job_vmid,
    tgt_job_addr_valid,
    tgt_job_start,
    tgt_job_count,
    tgt_job_abort,
    seq_job_done
);

  `include "vt_sda_defs.vh"

  localparam FENCE_W = FT_W + 1 + VPN_W + 1 + ASID_W + 1 + VMID_W;

  input clk;
  input rst_n;
  input core_fence_valid;
  output core_fence_ready;
  input [FT_W-1:0] core_fence_type;
  input core_fence_addr_valid;
  input [VPN_W-1:0] core_fence_addr;
  input core_fence_asid_valid;
  input [ASID_W-1:0] core_fence_asid;
  input core_fence_vmid_valid;
  input [VMID_W-1:0] core_fence_vmid;
  output core_fence_ack;
  output tlb_fence_valid;
  input tlb_fence_ready;
  output [FT_W-1:0] tlb_fence_type;
  output tlb_fence_addr_valid;
  output [VPN_W-1:0] tlb_fence_addr;
  output tlb_fence_asid_valid;
  output [ASID_W-1:0] tlb_fence_asid;
  output tlb_fence_vmid_valid;
  output [VMID_W-1:0] tlb_fence_vmid;
  input tlb_fence_ack;
  output l1_flush_valid;
  input l1_flush_ready;
  output [FT_W-1:0] l1_flush_type;
  output l1_flush_addr_valid;
  output [VPN_W-1:0] l1_flush_addr;
  output l1_flush_asid_valid;
  output [ASID_W-1:0] l1_flush_asid;
  output l1_flush_vmid_valid;
  output [VMID_W-1:0] l1_flush_vmid;
  input l1_flush_ack;
  input tgt_job_valid;
  output seq_job_ready;
  input [FT_W-1:0] tgt_job_type;
  input tgt_job_asid_valid;
  input [ASID_W-1:0] tgt_job_asid;
  input tgt_job_vmid_valid;
  input [VMID_W-1:0] tgt_job_vmid;
  input tgt_job_addr_valid;
  input [VPN_W-1:0] tgt_job_start;
  input [PAGES_W-1:0] tgt_job_count;
  input tgt_job_abort;
  output seq_job_done;

  wire [FENCE_W-1:0] tlb_fence;
  wire [FENCE_W-1:0] l1_flush;

  vt_sda_seq #(
      .NODES(NODES),
      .OPS(OPS),
      .CQ_DEPTH(CQ_DEPTH),
      .TQ_DEPTH(TQ_DEPTH),
      .PAGES_W(PAGES_W),
      .GEN_W(GEN_W),
      .TIMEOUT_W(TIMEOUT_W),
      .RANGE_MAX_RESET(RANGE_MAX_RESET),
      .TIMEOUT_RESET(TIMEOUT_RESET)
  ) u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .core_fence_valid(core_fence_valid),
      .core_fence_ready(core_fence_ready),
      .core_fence_type(core_fence_type),
      .core_fence_addr_valid(core_fence_addr_valid),
      .core_fence_addr(core_fence_addr),
      .core_fence_asid_valid(core_fence_asid_valid),
      .core_fence_asid(core_fence_asid),
      .core_fence_vmid_valid(core_fence_vmid_valid),
      .core_fence_vmid(core_fence_vmid),
      .core_fence_ack(core_fence_ack),
      .tlb_fence_valid(tlb_fence_valid),
      .tlb_fence_ready(tlb_fence_ready),
      .tlb_fence_type(tlb_fence[FENCE_W-1-:FT_W]),
      .tlb_fence_addr_valid(tlb_fence[VMID_W+1+ASID_W+1+VPN_W]),
      .tlb_fence_addr(tlb_fence[VMID_W+1+ASID_W+1+:VPN_W]),
      .tlb_fence_asid_valid(tlb_fence[VMID_W+1+ASID_W]),
      .tlb_fence_asid(tlb_fence[VMID_W+1+:ASID_W]),
      .tlb_fence_vmid_valid(tlb_fence[VMID_W]),
      .tlb_fence_vmid(tlb_fence[VMID_W-1:0]),
      .tlb_fence_ack(tlb_fence_ack),
      .l1_flush_valid(l1_flush_valid),
      .l1_flush_ready(l1_flush_ready),
      .l1_flush_type(l1_flush[FENCE_W-1-:FT_W]),
      .l1_flush_addr_valid(l1_flush[VMID_W+1+ASID_W+1+VPN_W]),
      .l1_flush_addr(l1_flush[VMID_W+1+ASID_W+1+:VPN_W]),
      .l1_flush_asid_valid(l1_flush[VMID_W+1+ASID_W]),
      .l1_flush_asid(l1_flush[VMID_W+1+:ASID_W]),
      .l1_flush_vmid_valid(l1_flush[VMID_W]),
      .l1_flush_vmid(l1_flush[VMID_W-1:0]),
      .l1_flush_ack(l1_flush_ack),
      .tgt_job_valid(tgt_job_valid),
      .seq_job_ready(seq_job_ready),
      .tgt_job_type(tgt_job_type),
      .tgt_job_asid_valid(tgt_job_asid_valid),
      .tgt_job_asid(tgt_job_asid),
      .tgt_job_vmid_valid(tgt_job_vmid_valid),
      .tgt_job_vmid(tgt_job_vmid),
      .tgt_job_addr_valid(tgt_job_addr_valid),
      .tgt_job_start(tgt_job_start),
      .tgt_job_count(tgt_job_count),
      .tgt_job_abort(tgt_job_abort),
      .seq_job_done(seq_job_done)
  );

  // Zero both payloads while their valid is low. The interface defines them
  // only with the valid, and a mutant may change them outside it.
  wire [FENCE_W-1:0] tlb_fence_seen = tlb_fence_valid ? tlb_fence : {FENCE_W{1'b0}};
  wire [FENCE_W-1:0] l1_flush_seen = l1_flush_valid ? l1_flush : {FENCE_W{1'b0}};

  assign {tlb_fence_type, tlb_fence_addr_valid, tlb_fence_addr, tlb_fence_asid_valid,
          tlb_fence_asid, tlb_fence_vmid_valid, tlb_fence_vmid} = tlb_fence_seen;
  assign {l1_flush_type, l1_flush_addr_valid, l1_flush_addr, l1_flush_asid_valid,
          l1_flush_asid, l1_flush_vmid_valid, l1_flush_vmid} = l1_flush_seen;

endmodule
