// Fence and sweep engine. A fence is taken one at a time. A fence without an
// address and every hfence.gvma retire their targets in the cycle after it,
// while an address fence removes its page from one main-array set and from
// the superpage array, has the front end compare its walks against the page,
// and retires only splintered targets. A fence that can cause RETRY has the
// front end mark the requests that turn stale from P+2 to P+5 and is
// acknowledged only after their answers. The sweeper clears the columns of
// retired slots in the background.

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
    fnc_afence_vld,
    fnc_afence_page,
    fnc_afence_mask,
    fnc_stale_mark,
    fe_fence_stale,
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

  // walk compare of an address fence
  output fnc_afence_vld;
  output [PAGE_W-1:0] fnc_afence_page;
  output [SLOTS-1:0] fnc_afence_mask;

  // stale requests of the fence
  output fnc_stale_mark;
  input fe_fence_stale;

  // G-stage TLB flush
  output fnc_gfl_vld;
  output fnc_gfl_all;
  output [VMID_W-1:0] fnc_gfl_vmid;

  // events
  output fnc_ev_fence;
  output fnc_ev_sweep;

  // sweep pass
  localparam SW_W = 3;
  localparam [SW_W-1:0] SW_IDLE = 3'd0;
  localparam [SW_W-1:0] SW_START = 3'd1;
  localparam [SW_W-1:0] SW_CAPTURE = 3'd2;
  localparam [SW_W-1:0] SW_RUN = 3'd3;
  localparam [SW_W-1:0] SW_END = 3'd4;
  localparam [SET_W:0] SETS_ALL = SETS;

  // A slot or superpage change in cycle c is acknowledged no earlier than
  // c+4, after the lookups accepted up to c have left L3. The set write takes
  // the SRAM cycle, so no lookup is accepted with it and c+3 is enough.
  localparam DRAIN_W = 2;
  localparam [DRAIN_W-1:0] DRAIN_SLOT = 2'd3;
  localparam [DRAIN_W-1:0] DRAIN_SET = 2'd2;
  localparam [DRAIN_W-1:0] DRAIN_LAST = 2'd1;
  localparam [DRAIN_W-1:0] DRAIN_DONE = 2'd0;

  // The marking window ends in P+5. It opens in P+2 when the retirement in
  // P+1 or the walk compare has targets, and in P+3 when only the splinter
  // retirement in P+2 has.
  localparam MARK_W = 2;
  localparam [MARK_W-1:0] MARK_FROM_STEP1 = 2'd3;
  localparam [MARK_W-1:0] MARK_FROM_STEP2 = 2'd2;

  // slot states
  reg [SLOTS-1:0] fnc_live;
  reg [SLOTS-1:0] fnc_retired;
  reg [SLOTS-1:0] fnc_sweeping;

  always @* begin : p_state
    integer i;
    for (i = 0; i < SLOTS; i = i + 1) begin
      fnc_live[i] = ctx_state_all[2*i+:2] == SLOT_LIVE;
      fnc_retired[i] = ctx_state_all[2*i+:2] == SLOT_RETIRED;
      fnc_sweeping[i] = ctx_state_all[2*i+:2] == SLOT_SWEEPING;
    end
  end

  // fence state
  reg fnc_busy_q;
  reg fnc_step1_q;
  reg fnc_step2_q;
  reg fnc_exact_q;
  reg fnc_gvma_q;
  reg fnc_fop_pend_q;
  reg fnc_fop_wait_q;
  reg [DRAIN_W-1:0] fnc_drain_q;
  reg fnc_ack_q;
  reg fnc_mark_q;
  reg [MARK_W-1:0] fnc_mark_left_q;
  reg fnc_ev_fence_q;
  reg [FT_W-1:0] fnc_type_q;
  reg fnc_asid_vld_q;
  reg [ASID_W-1:0] fnc_asid_q;
  reg fnc_vmid_vld_q;
  reg [VMID_W-1:0] fnc_vmid_q;
  reg [PAGE_W-1:0] fnc_page_q;
  reg [SLOTS-1:0] fnc_tmask_q;

  wire fnc_accept = fence_valid && fence_ready;
  wire fnc_exact_in = fence_addr_valid &&
      (fence_type == FT_SFENCE || (HYP != 0 && fence_type == FT_HVVMA));
  wire fnc_gvma_in = HYP != 0 && fence_type == FT_HGVMA;

  assign fence_ready = arr_init_done && !fnc_busy_q;

  // acknowledge after the last change
  wire fnc_fop_go = fnc_fop_vld && arr_fop_rdy;
  wire fnc_slot_change = fnc_retire_vld || fnc_spc_vld;
  wire [DRAIN_W-1:0] fnc_drain_left =
      fnc_drain_q - {{(DRAIN_W - 1) {1'b0}}, fnc_drain_q != DRAIN_DONE};
  wire [DRAIN_W-1:0] fnc_drain_load = fnc_slot_change ? DRAIN_SLOT :
      arr_fop_done ? DRAIN_SET : DRAIN_DONE;
  wire fnc_mark_open = (fnc_retire_vld && |fnc_retire_mask) || (fnc_afence_vld && |fnc_afence_mask);

  // The acknowledge waits in DRAIN_DONE while the window is open or marked
  // requests are left, and fnc_ack_q keeps it to one pulse.
  wire fnc_ack_d = fnc_busy_q && !fnc_ack_q && fnc_drain_q <= DRAIN_LAST && !fnc_slot_change &&
      !arr_fop_done && !fnc_fop_pend_q && !fnc_fop_wait_q && !fnc_mark_q && !fe_fence_stale;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fnc_busy_q <= 1'b0;
      fnc_step1_q <= 1'b0;
      fnc_step2_q <= 1'b0;
      fnc_exact_q <= 1'b0;
      fnc_gvma_q <= 1'b0;
      fnc_fop_pend_q <= 1'b0;
      fnc_fop_wait_q <= 1'b0;
      fnc_drain_q <= {DRAIN_W{1'b0}};
      fnc_ack_q <= 1'b0;
      fnc_mark_q <= 1'b0;
      fnc_mark_left_q <= {MARK_W{1'b0}};
      fnc_ev_fence_q <= 1'b0;
    end else begin
      if (fnc_accept) begin
        fnc_busy_q  <= 1'b1;
        fnc_exact_q <= fnc_exact_in;
        fnc_gvma_q  <= fnc_gvma_in;
      end else if (fnc_ack_q) begin
        fnc_busy_q <= 1'b0;
      end
      fnc_step1_q <= fnc_accept;
      fnc_step2_q <= fnc_step1_q && fnc_exact_q;

      fnc_fop_pend_q <= fnc_fop_vld && !arr_fop_rdy;
      fnc_fop_wait_q <= fnc_fop_go || (fnc_fop_wait_q && !arr_fop_done);

      fnc_drain_q <= (fnc_drain_load > fnc_drain_left) ? fnc_drain_load : fnc_drain_left;
      fnc_ack_q <= fnc_ack_d;

      if (fnc_mark_open) begin
        fnc_mark_q <= 1'b1;
        fnc_mark_left_q <= fnc_step1_q ? MARK_FROM_STEP1 : MARK_FROM_STEP2;
      end else if (fnc_mark_q) begin
        fnc_mark_q <= fnc_mark_left_q != {MARK_W{1'b0}};
        fnc_mark_left_q <= fnc_mark_left_q - 1'b1;
      end
      fnc_ev_fence_q <= fnc_accept;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fnc_type_q <= FT_SFENCE;
      fnc_asid_vld_q <= 1'b0;
      fnc_asid_q <= {ASID_W{1'b0}};
      fnc_vmid_vld_q <= 1'b0;
      fnc_vmid_q <= {VMID_W{1'b0}};
      fnc_page_q <= {PAGE_W{1'b0}};
      fnc_tmask_q <= {SLOTS{1'b0}};
    end else if (fnc_accept) begin
      fnc_type_q <= fence_type;
      fnc_asid_vld_q <= fence_asid_valid;
      fnc_asid_q <= fence_asid;
      fnc_vmid_vld_q <= fence_vmid_valid;
      fnc_vmid_q <= fence_vmid;
      fnc_page_q <= fence_addr[PAGE_W-1:0];
      fnc_tmask_q <= ctx_fmatch;
    end
  end

  assign fence_ack = fnc_ack_q;
  assign fnc_stale_mark = fnc_mark_q;
  assign fnc_ev_fence = fnc_ev_fence_q;

  // target query, from the port until the fence is taken
  assign fnc_fq_type = fnc_busy_q ? fnc_type_q : fence_type;
  assign fnc_fq_asid_vld = fnc_busy_q ? fnc_asid_vld_q : fence_asid_valid;
  assign fnc_fq_asid = fnc_busy_q ? fnc_asid_q : fence_asid;
  assign fnc_fq_vmid_vld = fnc_busy_q ? fnc_vmid_vld_q : fence_vmid_valid;
  assign fnc_fq_vmid = fnc_busy_q ? fnc_vmid_q : fence_vmid;

  // Targets of a fence without an address are retired in the cycle after
  // the accept. An exact fence retires only the splintered targets, a cycle
  // later, so that a splinter fill written in the first cycle is seen.
  assign fnc_retire_vld = (fnc_step1_q && !fnc_exact_q) || fnc_step2_q;
  assign fnc_retire_mask = fnc_step1_q ? ctx_fmatch : (ctx_fmatch & ctx_splinter & fnc_live);

  // The set operation is offered in the accept cycle, with a target mask taken
  // from the port fields, because one cycle later its worst case would miss
  // the 16-cycle acknowledge limit.
  assign fnc_fop_vld = fnc_fop_pend_q || (fnc_accept && fnc_exact_in);
  assign fnc_fop_page = fnc_busy_q ? fnc_page_q : fence_addr[PAGE_W-1:0];
  assign fnc_fop_mask = fnc_busy_q ? fnc_tmask_q : ctx_fmatch;

  // superpage clear and G-stage flush, with the epoch advance
  assign fnc_spc_vld = fnc_step1_q && fnc_exact_q;
  assign fnc_spc_page = fnc_page_q;
  assign fnc_spc_mask = fnc_tmask_q;
  assign fnc_afence_vld = fnc_step1_q && fnc_exact_q;
  assign fnc_afence_page = fnc_page_q;
  assign fnc_afence_mask = fnc_tmask_q;
  assign fnc_gfl_vld = fnc_step1_q && fnc_gvma_q;
  assign fnc_gfl_all = !fnc_vmid_vld_q;
  assign fnc_gfl_vmid = fnc_vmid_q;

  wire fnc_unused = &{1'b0, fence_addr[VPN_W-1:PAGE_W]};

  // sweeper
  reg [SW_W-1:0] fnc_sw_q;
  reg [SLOTS-1:0] fnc_sweep_mask_q;
  reg [SET_W:0] fnc_issued_q;
  reg [SET_W:0] fnc_done_q;

  wire fnc_sop_go = fnc_sop_vld && arr_sop_rdy;
  wire fnc_last_done = arr_sop_done && fnc_done_q == SETS_ALL - 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fnc_sw_q <= SW_IDLE;
      fnc_sweep_mask_q <= {SLOTS{1'b0}};
      fnc_issued_q <= {(SET_W + 1) {1'b0}};
      fnc_done_q <= {(SET_W + 1) {1'b0}};
    end else begin
      case (fnc_sw_q)
        SW_IDLE: begin
          if (|fnc_retired) fnc_sw_q <= SW_START;
        end
        SW_START: fnc_sw_q <= SW_CAPTURE;
        SW_CAPTURE: begin
          fnc_sw_q <= SW_RUN;
          fnc_sweep_mask_q <= fnc_sweeping;
          fnc_issued_q <= {(SET_W + 1) {1'b0}};
          fnc_done_q <= {(SET_W + 1) {1'b0}};
        end
        SW_RUN: begin
          if (fnc_sop_go) fnc_issued_q <= fnc_issued_q + 1'b1;
          if (arr_sop_done) fnc_done_q <= fnc_done_q + 1'b1;
          if (fnc_last_done) fnc_sw_q <= SW_END;
        end
        SW_END:   fnc_sw_q <= SW_IDLE;
        default:  fnc_sw_q <= SW_IDLE;
      endcase
    end
  end

  assign fnc_sweep_start = fnc_sw_q == SW_START;
  assign fnc_sweep_end = fnc_sw_q == SW_END;
  assign fnc_ev_sweep = fnc_sw_q == SW_END;
  assign fnc_sop_vld = fnc_sw_q == SW_RUN && fnc_issued_q != SETS_ALL;
  assign fnc_sop_set = fnc_issued_q[SET_W-1:0];
  assign fnc_sop_mask = fnc_sweep_mask_q;

endmodule
