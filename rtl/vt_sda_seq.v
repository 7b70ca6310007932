// Fence sequencer. A job from the target becomes one TLB fence per page of
// its range, or one fence without an address, and every page the TLB
// acknowledges is then flushed from the L1 TLBs while the next page is fenced
// in the TLB. The TLB fence port is shared with the hart, whose fence is
// passed through and wins a tie unless the previous fence was its own.

module vt_sda_seq (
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

  // clock and reset
  input clk;
  input rst_n;

  // fence port from the hart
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

  // fence port to the TLB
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

  // L1 TLB flush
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

  // jobs from the target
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

  // fence port states
  localparam ARB_W = 2;
  localparam [ARB_W-1:0] ARB_FREE = 2'd0;
  localparam [ARB_W-1:0] ARB_OFFER = 2'd1;
  localparam [ARB_W-1:0] ARB_WAIT = 2'd2;

  localparam OWN_SEQ = 1'b0;
  localparam OWN_CORE = 1'b1;

  // job
  reg seq_job_q;
  reg [FT_W-1:0] seq_type_q;
  reg seq_asid_valid_q;
  reg [ASID_W-1:0] seq_asid_q;
  reg seq_vmid_valid_q;
  reg [VMID_W-1:0] seq_vmid_q;
  reg seq_addr_valid_q;
  reg [VPN_W-1:0] seq_page_q;
  reg [PAGES_W-1:0] seq_left_q;

  // fence port arbiter
  reg [ARB_W-1:0] seq_arb_q;
  reg seq_owner_q;
  reg seq_last_core_q;

  // L1 flush stage
  reg seq_pend_q;
  reg [VPN_W-1:0] seq_pend_page_q;
  reg seq_l1_valid_q;
  reg seq_l1_new_q;
  reg seq_l1_wait_q;
  reg seq_l1_cur_q;

  wire seq_job_take = tgt_job_valid && seq_job_ready;
  wire seq_port_free = seq_arb_q == ARB_FREE;
  wire seq_open = !seq_port_free && seq_owner_q == OWN_SEQ;

  // requests for the port
  wire seq_want = seq_job_q && !tgt_job_abort && seq_left_q != {PAGES_W{1'b0}} &&
      !seq_pend_q && !seq_open;
  wire seq_core_want = core_fence_valid;

  // The hart wins a tie unless the last fence was its own. Once offered, a
  // fence keeps the port until the TLB takes it.
  wire seq_offer_core = seq_core_want && (seq_port_free ?
      (!seq_want || !seq_last_core_q) : (seq_arb_q == ARB_OFFER && seq_owner_q == OWN_CORE));
  wire seq_offer_seq = seq_port_free ? (seq_want && (!seq_core_want || seq_last_core_q)) :
      (seq_arb_q == ARB_OFFER && seq_owner_q == OWN_SEQ);
  wire seq_tlb_take = (seq_offer_core || seq_offer_seq) && tlb_fence_ready;
  wire seq_tlb_ack = tlb_fence_ack && seq_arb_q == ARB_WAIT;
  wire seq_own_ack = seq_tlb_ack && seq_owner_q == OWN_SEQ;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_arb_q <= ARB_FREE;
      seq_owner_q <= OWN_SEQ;
      seq_last_core_q <= 1'b0;
    end else begin
      case (seq_arb_q)
        ARB_FREE: begin
          if (seq_offer_core || seq_offer_seq) begin
            seq_arb_q   <= seq_tlb_take ? ARB_WAIT : ARB_OFFER;
            seq_owner_q <= seq_offer_core ? OWN_CORE : OWN_SEQ;
          end
        end
        ARB_OFFER: begin
          if (seq_tlb_take) seq_arb_q <= ARB_WAIT;
        end
        ARB_WAIT: begin
          if (seq_tlb_ack) seq_arb_q <= ARB_FREE;
        end
        default: seq_arb_q <= ARB_FREE;
      endcase
      if (seq_tlb_take) seq_last_core_q <= seq_offer_core;
    end
  end

  // The hart's fence passes through, so the port is gated in reset, when
  // the arbiter state alone would not hold it off.
  assign tlb_fence_valid = rst_n && (seq_offer_core || seq_offer_seq);
  assign tlb_fence_type = seq_offer_core ? core_fence_type : seq_type_q;
  assign tlb_fence_addr_valid = seq_offer_core ? core_fence_addr_valid : seq_addr_valid_q;
  assign tlb_fence_addr = seq_offer_core ? core_fence_addr : seq_page_q;
  assign tlb_fence_asid_valid = seq_offer_core ? core_fence_asid_valid : seq_asid_valid_q;
  assign tlb_fence_asid = seq_offer_core ? core_fence_asid : seq_asid_q;
  assign tlb_fence_vmid_valid = seq_offer_core ? core_fence_vmid_valid : seq_vmid_valid_q;
  assign tlb_fence_vmid = seq_offer_core ? core_fence_vmid : seq_vmid_q;

  assign core_fence_ready = rst_n && seq_offer_core && tlb_fence_ready;
  assign core_fence_ack = seq_tlb_ack && seq_owner_q == OWN_CORE;

  // L1 flush of each acknowledged page, one outstanding. A flush about to
  // be offered in the cycle its job is aborted is dropped instead.
  wire seq_l1_drop = seq_l1_new_q && tgt_job_abort;
  wire seq_l1_take = seq_l1_valid_q && !seq_l1_drop && l1_flush_ready;
  wire seq_l1_ack = seq_l1_wait_q && l1_flush_ack;
  wire seq_l1_free = (!seq_l1_valid_q || seq_l1_drop) && (!seq_l1_wait_q || l1_flush_ack);
  wire seq_page_done = seq_own_ack && !tgt_job_abort;
  wire seq_pend_go = seq_pend_q && !tgt_job_abort;
  wire seq_l1_load = (seq_page_done || seq_pend_go) && seq_l1_free;

  // An aborted job drops the page waiting for the L1 port, but a flush
  // already offered stays on the port until its acknowledge.
  wire seq_pend_next = (seq_pend_go && !seq_l1_load) || (seq_page_done && !seq_l1_free);
  wire seq_l1_next = seq_l1_load ||
      (seq_l1_cur_q && ((seq_l1_valid_q && !seq_l1_drop) || (seq_l1_wait_q && !l1_flush_ack)));

  // end of the job
  wire seq_fence_left = seq_open && !seq_own_ack;
  wire seq_finish = seq_job_q && !seq_fence_left &&
      (tgt_job_abort || (seq_left_q == {PAGES_W{1'b0}} && !seq_pend_next && !seq_l1_next));

  assign seq_job_ready = !seq_job_q;
  assign seq_job_done  = seq_finish;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_job_q <= 1'b0;
      seq_left_q <= {PAGES_W{1'b0}};
      seq_pend_q <= 1'b0;
      seq_l1_valid_q <= 1'b0;
      seq_l1_new_q <= 1'b0;
      seq_l1_wait_q <= 1'b0;
      seq_l1_cur_q <= 1'b0;
    end else begin
      if (seq_job_take) begin
        seq_job_q  <= 1'b1;
        seq_left_q <= tgt_job_addr_valid ? tgt_job_count : {{(PAGES_W - 1) {1'b0}}, 1'b1};
      end else begin
        if (seq_finish) seq_job_q <= 1'b0;
        if (seq_offer_seq && tlb_fence_ready) seq_left_q <= seq_left_q - 1'b1;
      end

      seq_pend_q <= seq_pend_next;

      if (seq_l1_load) seq_l1_valid_q <= 1'b1;
      else if (seq_l1_take || seq_l1_drop) seq_l1_valid_q <= 1'b0;
      seq_l1_new_q <= seq_l1_load;
      if (seq_l1_take) seq_l1_wait_q <= 1'b1;
      else if (seq_l1_ack) seq_l1_wait_q <= 1'b0;
      if (seq_l1_load) seq_l1_cur_q <= 1'b1;
      else if (seq_finish) seq_l1_cur_q <= 1'b0;
    end
  end

  // job fields and page counter
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_type_q <= FT_SFENCE;
      seq_asid_valid_q <= 1'b0;
      seq_asid_q <= {ASID_W{1'b0}};
      seq_vmid_valid_q <= 1'b0;
      seq_vmid_q <= {VMID_W{1'b0}};
      seq_addr_valid_q <= 1'b0;
      seq_page_q <= {VPN_W{1'b0}};
      seq_pend_page_q <= {VPN_W{1'b0}};
    end else begin
      if (seq_job_take) begin
        seq_type_q <= tgt_job_type;
        seq_asid_valid_q <= tgt_job_asid_valid;
        seq_asid_q <= tgt_job_asid;
        seq_vmid_valid_q <= tgt_job_vmid_valid;
        seq_vmid_q <= tgt_job_vmid;
        seq_addr_valid_q <= tgt_job_addr_valid;
        seq_page_q <= tgt_job_start;
      end else if (seq_own_ack) begin
        seq_page_q <= seq_page_q + 1'b1;
      end
      if (seq_page_done && !seq_l1_free) seq_pend_page_q <= seq_page_q;
    end
  end

  // L1 flush fields, held from the offer to the acknowledge
  reg [FT_W-1:0] seq_l1_type_q;
  reg seq_l1_addr_valid_q;
  reg [VPN_W-1:0] seq_l1_addr_q;
  reg seq_l1_asid_valid_q;
  reg [ASID_W-1:0] seq_l1_asid_q;
  reg seq_l1_vmid_valid_q;
  reg [VMID_W-1:0] seq_l1_vmid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_l1_type_q <= FT_SFENCE;
      seq_l1_addr_valid_q <= 1'b0;
      seq_l1_addr_q <= {VPN_W{1'b0}};
      seq_l1_asid_valid_q <= 1'b0;
      seq_l1_asid_q <= {ASID_W{1'b0}};
      seq_l1_vmid_valid_q <= 1'b0;
      seq_l1_vmid_q <= {VMID_W{1'b0}};
    end else if (seq_l1_load) begin
      seq_l1_type_q <= seq_type_q;
      seq_l1_addr_valid_q <= seq_addr_valid_q;
      seq_l1_addr_q <= seq_pend_q ? seq_pend_page_q : seq_page_q;
      seq_l1_asid_valid_q <= seq_asid_valid_q;
      seq_l1_asid_q <= seq_asid_q;
      seq_l1_vmid_valid_q <= seq_vmid_valid_q;
      seq_l1_vmid_q <= seq_vmid_q;
    end
  end

  assign l1_flush_valid = seq_l1_valid_q && !seq_l1_drop;
  assign l1_flush_type = seq_l1_type_q;
  assign l1_flush_addr_valid = seq_l1_addr_valid_q;
  assign l1_flush_addr = seq_l1_addr_q;
  assign l1_flush_asid_valid = seq_l1_asid_valid_q;
  assign l1_flush_asid = seq_l1_asid_q;
  assign l1_flush_vmid_valid = seq_l1_vmid_valid_q;
  assign l1_flush_vmid = seq_l1_vmid_q;

endmodule
