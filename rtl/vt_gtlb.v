// G-stage TLB
//
// We keep recent G-stage leaves of nested walks in flops, tagged by VMID and
// by the guest page at the leaf's size (a 512 GiB leaf is kept as its 1 GiB
// piece). Two ports compare every entry in the same cycle, one for the vsatp
// root in L2 and one for the walker's check cycle. A fill replaces the entry
// under a rotating pointer, and an hfence.gvma flush clears its VMID, or
// everything, at the end of the cycle it arrives in.

module vt_gtlb (
    clk,
    rst_n,
    ptw_grl_vmid,
    ptw_grl_gpn,
    gtlb_grl_hit,
    gtlb_grl_ppn,
    gtlb_grl_perm,
    ptw_glk_vmid,
    ptw_glk_gpn,
    gtlb_glk_hit,
    gtlb_glk_ppn,
    gtlb_glk_perm,
    gtlb_glk_size,
    ptw_gfill_vld,
    ptw_gfill_vmid,
    ptw_gfill_gpn,
    ptw_gfill_size,
    ptw_gfill_ppn,
    ptw_gfill_perm,
    fnc_gfl_vld,
    fnc_gfl_all,
    fnc_gfl_vmid
);

  `include "vt_defs.vh"

  // clock and reset
  input clk;
  input rst_n;

  // root lookup in L2
  input [VMID_W-1:0] ptw_grl_vmid;
  input [PAGE_W-1:0] ptw_grl_gpn;
  output gtlb_grl_hit;
  output [PPN_W-1:0] gtlb_grl_ppn;
  output [P2_WIDTH-1:0] gtlb_grl_perm;

  // check-cycle lookup
  input [VMID_W-1:0] ptw_glk_vmid;
  input [PAGE_W-1:0] ptw_glk_gpn;
  output gtlb_glk_hit;
  output [PPN_W-1:0] gtlb_glk_ppn;
  output [P2_WIDTH-1:0] gtlb_glk_perm;
  output [SIZE_W-1:0] gtlb_glk_size;

  // fill
  input ptw_gfill_vld;
  input [VMID_W-1:0] ptw_gfill_vmid;
  input [PAGE_W-1:0] ptw_gfill_gpn;
  input [SIZE_W-1:0] ptw_gfill_size;
  input [PPN_W-1:0] ptw_gfill_ppn;
  input [P2_WIDTH-1:0] ptw_gfill_perm;

  // flush
  input fnc_gfl_vld;
  input fnc_gfl_all;
  input [VMID_W-1:0] fnc_gfl_vmid;

  localparam IDX_W = 9;
  localparam [GTLB_W-1:0] LAST_ENTRY = GTLB_ENTRIES[GTLB_W-1:0] - 1'b1;

  function automatic [PAGE_W-1:0] size_mask;
    input [SIZE_W-1:0] size;
    begin
      case (size)
        SIZE_2M: size_mask = {{(PAGE_W - IDX_W) {1'b0}}, {IDX_W{1'b1}}};
        SIZE_1G: size_mask = {{(PAGE_W - 2 * IDX_W) {1'b0}}, {(2 * IDX_W) {1'b1}}};
        default: size_mask = {PAGE_W{1'b0}};
      endcase
    end
  endfunction

  function automatic flushed;
    input [VMID_W-1:0] vmid;
    begin
      flushed = fnc_gfl_vld && (fnc_gfl_all || vmid == fnc_gfl_vmid);
    end
  endfunction

  // entries
  reg [GTLB_ENTRIES-1:0] ent_vld;
  reg [GTLB_ENTRIES*VMID_W-1:0] ent_vmid;
  reg [GTLB_ENTRIES*PAGE_W-1:0] ent_gpn;
  reg [GTLB_ENTRIES*SIZE_W-1:0] ent_size;
  reg [GTLB_ENTRIES*PPN_W-1:0] ent_ppn;
  reg [GTLB_ENTRIES*P2_WIDTH-1:0] ent_perm;
  reg [GTLB_W-1:0] ptr_q;

  // compare both ports
  reg [GTLB_ENTRIES-1:0] grl_match;
  reg [GTLB_ENTRIES-1:0] glk_match;

  always @(*) begin : compare
    integer e;
    for (e = 0; e < GTLB_ENTRIES; e = e + 1) begin
      grl_match[e] = ent_vld[e] && ent_vmid[e*VMID_W+:VMID_W] == ptw_grl_vmid &&
          ((ent_gpn[e*PAGE_W+:PAGE_W] ^ ptw_grl_gpn) & ~size_mask(ent_size[e*SIZE_W+:SIZE_W])) ==
          {PAGE_W{1'b0}};
      glk_match[e] = ent_vld[e] && ent_vmid[e*VMID_W+:VMID_W] == ptw_glk_vmid &&
          ((ent_gpn[e*PAGE_W+:PAGE_W] ^ ptw_glk_gpn) & ~size_mask(ent_size[e*SIZE_W+:SIZE_W])) ==
          {PAGE_W{1'b0}};
    end
  end

  // Two entries can overlap only after a G-stage table changed without a
  // fence. A tree picks the lowest one, so the answer is always one real leaf
  // and never an OR of two, in log depth.
  localparam TREE = 1 << GTLB_W;
  localparam DATA_W = PPN_W + P2_WIDTH + SIZE_W;

  reg [2*TREE-1:0] grl_node_hit;
  reg [2*TREE*DATA_W-1:0] grl_node;
  reg [2*TREE-1:0] glk_node_hit;
  reg [2*TREE*DATA_W-1:0] glk_node;

  always @(*) begin : select
    integer n;
    grl_node_hit = {(2 * TREE) {1'b0}};
    grl_node = {(2 * TREE * DATA_W) {1'b0}};
    glk_node_hit = {(2 * TREE) {1'b0}};
    glk_node = {(2 * TREE * DATA_W) {1'b0}};
    for (n = 0; n < GTLB_ENTRIES; n = n + 1) begin
      grl_node_hit[TREE+n] = grl_match[n];
      glk_node_hit[TREE+n] = glk_match[n];
      grl_node[(TREE+n)*DATA_W+:DATA_W] = {
        ent_ppn[n*PPN_W+:PPN_W], ent_perm[n*P2_WIDTH+:P2_WIDTH], ent_size[n*SIZE_W+:SIZE_W]
      };
      glk_node[(TREE+n)*DATA_W+:DATA_W] = grl_node[(TREE+n)*DATA_W+:DATA_W];
    end
    for (n = TREE - 1; n > 0; n = n - 1) begin
      grl_node_hit[n] = grl_node_hit[2*n] || grl_node_hit[2*n+1];
      grl_node[n*DATA_W+:DATA_W] = grl_node_hit[2*n] ? grl_node[2*n*DATA_W+:DATA_W] :
          grl_node[(2*n+1)*DATA_W+:DATA_W];
      glk_node_hit[n] = glk_node_hit[2*n] || glk_node_hit[2*n+1];
      glk_node[n*DATA_W+:DATA_W] = glk_node_hit[2*n] ? glk_node[2*n*DATA_W+:DATA_W] :
          glk_node[(2*n+1)*DATA_W+:DATA_W];
    end
  end

  wire [PPN_W-1:0] grl_base = grl_node[DATA_W+P2_WIDTH+SIZE_W+:PPN_W];
  wire [P2_WIDTH-1:0] grl_perm = grl_node[DATA_W+SIZE_W+:P2_WIDTH];
  wire [SIZE_W-1:0] grl_size = grl_node[DATA_W+:SIZE_W];
  wire [PPN_W-1:0] glk_base = glk_node[DATA_W+P2_WIDTH+SIZE_W+:PPN_W];
  wire [P2_WIDTH-1:0] glk_perm = glk_node[DATA_W+SIZE_W+:P2_WIDTH];
  wire [SIZE_W-1:0] glk_size = glk_node[DATA_W+:SIZE_W];

  // A lookup in the flush cycle already misses, so nothing that follows the
  // retirement can see an entry of the flushed VMID.
  assign gtlb_grl_hit  = (|grl_match) && !flushed(ptw_grl_vmid);
  assign gtlb_grl_ppn  = grl_base | {{(PPN_W - PAGE_W) {1'b0}}, ptw_grl_gpn & size_mask(grl_size)};
  assign gtlb_grl_perm = grl_perm;

  assign gtlb_glk_hit  = (|glk_match) && !flushed(ptw_glk_vmid);
  assign gtlb_glk_ppn  = glk_base | {{(PPN_W - PAGE_W) {1'b0}}, ptw_glk_gpn & size_mask(glk_size)};
  assign gtlb_glk_perm = glk_perm;
  assign gtlb_glk_size = glk_size;

  // rotating victim
  wire fill_we = ptw_gfill_vld && !flushed(ptw_gfill_vmid);

  // flush, then fill
  always @(posedge clk or negedge rst_n) begin : control
    integer e;
    if (!rst_n) begin
      ent_vld <= {GTLB_ENTRIES{1'b0}};
      ptr_q   <= {GTLB_W{1'b0}};
    end else begin
      for (e = 0; e < GTLB_ENTRIES; e = e + 1) begin
        if (flushed(ent_vmid[e*VMID_W+:VMID_W])) begin
          ent_vld[e] <= 1'b0;
        end
        if (fill_we && ptr_q == e[GTLB_W-1:0]) begin
          ent_vld[e] <= 1'b1;
        end
      end
      if (fill_we) begin
        ptr_q <= (ptr_q == LAST_ENTRY) ? {GTLB_W{1'b0}} : ptr_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin : data
    integer e;
    for (e = 0; e < GTLB_ENTRIES; e = e + 1) begin
      if (fill_we && ptr_q == e[GTLB_W-1:0]) begin
        ent_vmid[e*VMID_W+:VMID_W] <= ptw_gfill_vmid;
        ent_gpn[e*PAGE_W+:PAGE_W] <= ptw_gfill_gpn & ~size_mask(ptw_gfill_size);
        ent_size[e*SIZE_W+:SIZE_W] <= ptw_gfill_size;
        ent_ppn[e*PPN_W+:PPN_W] <= ptw_gfill_ppn;
        ent_perm[e*P2_WIDTH+:P2_WIDTH] <= ptw_gfill_perm;
      end
    end
  end

endmodule
