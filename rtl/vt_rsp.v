// Response and fault unit
//
// In L2 we merge the two array results, check the address range and the
// request's permissions, and register either a hit-lane answer or a miss for
// L3. Walk answers arrive from the front end one per port and cycle; each is
// checked against its own request's attributes and leaves on the walk lane the
// next cycle.

module vt_rsp (
    clk,
    rst_n,
    fe_vld_l2,
    fe_port_l2,
    fe_id_l2,
    fe_vpn_l2,
    fe_attr_l2,
    fe_lst_l2,
    fe_s1mode_l2,
    fe_s2mode_l2,
    arr_hit_l2,
    arr_tr_l2,
    spa_hit_l2,
    spa_size_l2,
    spa_tr_l2,
    rsp_miss_l3,
    fe_ans_vld,
    fe_ans_id,
    fe_ans_attr,
    fe_ans_walk,
    fe_ans_retry,
    fe_ans_fin,
    ptw_fin_vld,
    ptw_fin_walk,
    ptw_fin_res,
    ptw_res_all,
    irsp_hit_valid,
    irsp_hit_id,
    irsp_hit_status,
    irsp_hit_ppn,
    irsp_hit_size,
    irsp_hit_s1_perm,
    irsp_hit_s2_perm,
    irsp_hit_stages,
    irsp_hit_gpa,
    irsp_hit_implicit,
    irsp_walk_valid,
    irsp_walk_id,
    irsp_walk_status,
    irsp_walk_ppn,
    irsp_walk_size,
    irsp_walk_s1_perm,
    irsp_walk_s2_perm,
    irsp_walk_stages,
    irsp_walk_gpa,
    irsp_walk_implicit,
    drsp_hit_valid,
    drsp_hit_id,
    drsp_hit_status,
    drsp_hit_ppn,
    drsp_hit_size,
    drsp_hit_s1_perm,
    drsp_hit_s2_perm,
    drsp_hit_stages,
    drsp_hit_gpa,
    drsp_hit_implicit,
    drsp_walk_valid,
    drsp_walk_id,
    drsp_walk_status,
    drsp_walk_ppn,
    drsp_walk_size,
    drsp_walk_s1_perm,
    drsp_walk_s2_perm,
    drsp_walk_stages,
    drsp_walk_gpa,
    drsp_walk_implicit,
    rsp_ev_hit,
    rsp_ev_miss,
    rsp_ev_retry
);

  `include "vt_defs.vh"

  // clock and reset
  input clk;
  input rst_n;

  // lookup pipeline
  input fe_vld_l2;
  input fe_port_l2;
  input [ID_W-1:0] fe_id_l2;
  input [VPN_W-1:0] fe_vpn_l2;
  input [ATTR_W-1:0] fe_attr_l2;
  input [2-1:0] fe_lst_l2;
  input [MODE_W-1:0] fe_s1mode_l2;
  input [MODE_W-1:0] fe_s2mode_l2;
  input arr_hit_l2;
  input [TR_W-1:0] arr_tr_l2;
  input spa_hit_l2;
  input [SIZE_W-1:0] spa_size_l2;
  input [TR_W-1:0] spa_tr_l2;
  output rsp_miss_l3;

  // walk-lane answers
  input [PORTS-1:0] fe_ans_vld;
  input [PORTS*ID_W-1:0] fe_ans_id;
  input [PORTS*ATTR_W-1:0] fe_ans_attr;
  input [PORTS*WALK_W-1:0] fe_ans_walk;
  input [PORTS-1:0] fe_ans_retry;
  input [PORTS-1:0] fe_ans_fin;
  /* verilator lint_off UNUSEDSIGNAL */  // fe_ans_fin already names the finishing walk
  input ptw_fin_vld;
  input [WALK_W-1:0] ptw_fin_walk;
  /* verilator lint_on UNUSEDSIGNAL */
  input [RS_W-1:0] ptw_fin_res;
  input [RS_W*WALK_ENTRIES-1:0] ptw_res_all;

  // instruction hit lane
  output irsp_hit_valid;
  output [ID_W-1:0] irsp_hit_id;
  output [ST_W-1:0] irsp_hit_status;
  output [PPN_W-1:0] irsp_hit_ppn;
  output [SIZE_W-1:0] irsp_hit_size;
  output [P1_WIDTH-1:0] irsp_hit_s1_perm;
  output [P2_WIDTH-1:0] irsp_hit_s2_perm;
  output [SF_W-1:0] irsp_hit_stages;
  output [GPA_W-1:0] irsp_hit_gpa;
  output irsp_hit_implicit;

  // instruction walk lane
  output irsp_walk_valid;
  output [ID_W-1:0] irsp_walk_id;
  output [ST_W-1:0] irsp_walk_status;
  output [PPN_W-1:0] irsp_walk_ppn;
  output [SIZE_W-1:0] irsp_walk_size;
  output [P1_WIDTH-1:0] irsp_walk_s1_perm;
  output [P2_WIDTH-1:0] irsp_walk_s2_perm;
  output [SF_W-1:0] irsp_walk_stages;
  output [GPA_W-1:0] irsp_walk_gpa;
  output irsp_walk_implicit;

  // data hit lane
  output drsp_hit_valid;
  output [ID_W-1:0] drsp_hit_id;
  output [ST_W-1:0] drsp_hit_status;
  output [PPN_W-1:0] drsp_hit_ppn;
  output [SIZE_W-1:0] drsp_hit_size;
  output [P1_WIDTH-1:0] drsp_hit_s1_perm;
  output [P2_WIDTH-1:0] drsp_hit_s2_perm;
  output [SF_W-1:0] drsp_hit_stages;
  output [GPA_W-1:0] drsp_hit_gpa;
  output drsp_hit_implicit;

  // data walk lane
  output drsp_walk_valid;
  output [ID_W-1:0] drsp_walk_id;
  output [ST_W-1:0] drsp_walk_status;
  output [PPN_W-1:0] drsp_walk_ppn;
  output [SIZE_W-1:0] drsp_walk_size;
  output [P1_WIDTH-1:0] drsp_walk_s1_perm;
  output [P2_WIDTH-1:0] drsp_walk_s2_perm;
  output [SF_W-1:0] drsp_walk_stages;
  output [GPA_W-1:0] drsp_walk_gpa;
  output drsp_walk_implicit;

  // events
  output rsp_ev_hit;
  output rsp_ev_miss;
  output [4-1:0] rsp_ev_retry;

  // VPN bits that hold VA[38] and VA[47], and the guest-physical page
  // number widths of Sv39x4 (41 bits) and Sv48x4 (50 bits)
  localparam SV39_TOP = 26;
  localparam SV48_TOP = 35;
  localparam SV39X4_GPN_W = 29;
  localparam SV48X4_GPN_W = 38;
  localparam LVL_W = 9;

  // lookup decode
  wire virt_l2;
  wire s1_on_l2;
  wire s2_on_l2;
  wire ident_l2;
  wire ident_af_l2;
  wire sv39_canon_l2;
  wire sv48_canon_l2;
  wire va_bad_l2;
  wire gpa_bad_l2;
  wire hit_l2;

  // merged entry
  wire [TR_W-1:0] tr_l2;
  wire [SIZE_W-1:0] size_l2;
  wire [PPN_W-1:0] base_ppn_l2;
  reg [PPN_W-1:0] ppn_l2;
  wire s1_fail_l2;
  wire s2_fail_l2;

  // hit-lane outcome
  reg answer_l2;
  reg miss_l2;
  reg hit_event_l2;
  reg [ST_W-1:0] status_l2;
  reg [RL_W-1:0] lane_l2;

  // L3 registers
  reg [PORTS-1:0] hit_valid_l3;
  reg [ID_W-1:0] hit_id_l3;
  reg [RL_W-1:0] hit_lane_l3;
  reg miss_l3;
  reg hit_event_l3;
  reg [PORTS-1:0] hit_retry_l3;

  // walk lanes
  wire [PORTS-1:0] walk_valid_q;
  wire [PORTS*ID_W-1:0] walk_id_q;
  wire [PORTS*RL_W-1:0] walk_lane_q;
  wire [PORTS-1:0] walk_retry_q;

  // walk stage status to response status
  function [ST_W-1:0] stage_status;
    input [WST_W-1:0] wst;
    begin
      case (wst)
        WST_PF:  stage_status = ST_PF;
        WST_GPF: stage_status = ST_GPF;
        WST_AF:  stage_status = ST_AF;
        default: stage_status = ST_OK;
      endcase
    end
  endfunction

  // context modes
  assign virt_l2 = (HYP != 0) & fe_attr_l2[ATTR_V_BIT];
  assign s1_on_l2 = fe_s1mode_l2 != MODE_BARE;
  assign s2_on_l2 = virt_l2 & (fe_s2mode_l2 != MODE_BARE);
  assign ident_l2 = !s1_on_l2 & !s2_on_l2;
  assign ident_af_l2 = |fe_vpn_l2[VPN_W-1:PPN_W];

  // address range
  assign sv39_canon_l2 = (&fe_vpn_l2[VPN_W-1:SV39_TOP]) | !(|fe_vpn_l2[VPN_W-1:SV39_TOP]);
  assign sv48_canon_l2 = (&fe_vpn_l2[VPN_W-1:SV48_TOP]) | !(|fe_vpn_l2[VPN_W-1:SV48_TOP]);

  assign va_bad_l2 = ((fe_s1mode_l2 == MODE_SV39) & !sv39_canon_l2)
                   | ((fe_s1mode_l2 == MODE_SV48) & !sv48_canon_l2);

  assign gpa_bad_l2 = s2_on_l2 & !s1_on_l2
                    & (((fe_s2mode_l2 == MODE_SV39) & (|fe_vpn_l2[VPN_W-1:SV39X4_GPN_W]))
                     | ((fe_s2mode_l2 == MODE_SV48) & (|fe_vpn_l2[VPN_W-1:SV48X4_GPN_W])));

  // array merge, main array first
  assign hit_l2 = (fe_lst_l2 == LST_HIT) & (arr_hit_l2 | spa_hit_l2);
  assign tr_l2 = arr_hit_l2 ? arr_tr_l2 : spa_tr_l2;
  assign size_l2 = arr_hit_l2 ? SIZE_4K : spa_size_l2;
  assign base_ppn_l2 = tr_l2[TR_PPN_LSB+:PPN_W];

  // 4 KiB page inside a superpage
  always @(*) begin
    case (size_l2)
      SIZE_2M: ppn_l2 = {base_ppn_l2[PPN_W-1:LVL_W], fe_vpn_l2[LVL_W-1:0]};
      SIZE_1G: ppn_l2 = {base_ppn_l2[PPN_W-1:2*LVL_W], fe_vpn_l2[2*LVL_W-1:0]};
      default: ppn_l2 = base_ppn_l2;
    endcase
  end

  vt_perm #(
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
  ) u_perm_hit (
      .attr(fe_attr_l2),
      .s1_perm(tr_l2[TR_P1_LSB+:P1_WIDTH]),
      .s2_perm(tr_l2[TR_P2_LSB+:P2_WIDTH]),
      .stages(tr_l2[TR_SF_LSB+:SF_W]),
      .perm_s1_fail(s1_fail_l2),
      .perm_s2_fail(s2_fail_l2)
  );

  // Range faults and identity answers come before the slot outcome because
  // neither needs a slot. A hit that fails only the G-stage check leaves as
  // a miss, since a shared entry holds no guest-physical address.
  always @(*) begin
    answer_l2 = 1'b1;
    miss_l2 = 1'b0;
    hit_event_l2 = 1'b0;
    status_l2 = ST_OK;
    if (ident_l2) begin
      status_l2 = ident_af_l2 ? ST_AF : ST_OK;
    end else if (va_bad_l2) begin
      status_l2 = ST_PF;
    end else if (gpa_bad_l2) begin
      status_l2 = ST_GPF;
    end else if (fe_lst_l2 == LST_NONE) begin
      status_l2 = ST_RETRY;
    end else if (!hit_l2) begin
      answer_l2 = 1'b0;
      miss_l2   = 1'b1;
    end else if (s1_fail_l2) begin
      status_l2 = ST_PF;
      hit_event_l2 = 1'b1;
    end else if (s2_fail_l2) begin
      answer_l2 = 1'b0;
      miss_l2   = 1'b1;
    end else begin
      hit_event_l2 = 1'b1;
    end
  end

  // Fields that the status does not define are driven as zero.
  always @(*) begin
    lane_l2 = {RL_W{1'b0}};
    lane_l2[RL_ST_LSB+:ST_W] = status_l2;
    if (status_l2 == ST_OK && ident_l2) begin
      lane_l2[RL_PPN_LSB+:PPN_W] = fe_vpn_l2[PPN_W-1:0];
    end else if (status_l2 == ST_OK) begin
      lane_l2[RL_PPN_LSB+:PPN_W] = ppn_l2;
      lane_l2[RL_SIZE_LSB+:SIZE_W] = size_l2;
      lane_l2[RL_P1_LSB+:P1_WIDTH] = tr_l2[TR_P1_LSB+:P1_WIDTH];
      lane_l2[RL_P2_LSB+:P2_WIDTH] = tr_l2[TR_P2_LSB+:P2_WIDTH];
      lane_l2[RL_SF_LSB+:SF_W] = tr_l2[TR_SF_LSB+:SF_W];
    end
    if (status_l2 == ST_GPF) begin
      lane_l2[RL_GPA_LSB+:GPA_W] = {fe_vpn_l2, {(GPA_W - VPN_W) {1'b0}}};
    end
  end

  // hit lane and miss, L3
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_valid_l3 <= {PORTS{1'b0}};
      miss_l3 <= 1'b0;
      hit_event_l3 <= 1'b0;
      hit_retry_l3 <= {PORTS{1'b0}};
    end else begin
      hit_valid_l3[0] <= fe_vld_l2 & answer_l2 & !fe_port_l2;
      hit_valid_l3[1] <= fe_vld_l2 & answer_l2 & fe_port_l2;
      miss_l3 <= fe_vld_l2 & miss_l2;
      hit_event_l3 <= fe_vld_l2 & hit_event_l2;
      hit_retry_l3[0] <= fe_vld_l2 & (status_l2 == ST_RETRY) & answer_l2 & !fe_port_l2;
      hit_retry_l3[1] <= fe_vld_l2 & (status_l2 == ST_RETRY) & answer_l2 & fe_port_l2;
    end
  end

  // Both hit lanes share one data register because at most one lookup
  // reaches L3 per cycle.
  always @(posedge clk) begin
    if (fe_vld_l2) begin
      hit_id_l3   <= fe_id_l2;
      hit_lane_l3 <= lane_l2;
    end
  end

  assign rsp_miss_l3 = miss_l3;

  // walk lanes
  genvar p;
  generate
    for (p = 0; p < PORTS; p = p + 1) begin : g_walk
      integer w;
      reg [RS_W-1:0] held;
      wire [RS_W-1:0] res;
      wire [WST_W-1:0] s1_status;
      wire [WST_W-1:0] s2_status;
      wire [ST_W-1:0] s1_fault;
      wire [ST_W-1:0] s2_fault;
      wire s1_fail;
      wire s2_fail;
      reg [ST_W-1:0] status;
      reg [RL_W-1:0] lane;
      reg valid_q;
      reg retry_q;
      reg [ID_W-1:0] id_q;
      reg [RL_W-1:0] lane_q;

      // result of a finished walk, held until the walk is freed
      always @(*) begin
        held = {RS_W{1'b0}};
        for (w = 0; w < WALK_ENTRIES; w = w + 1) begin
          if (fe_ans_walk[p*WALK_W+:WALK_W] == w[WALK_W-1:0]) begin
            held = ptw_res_all[w*RS_W+:RS_W];
          end
        end
      end

      assign res = fe_ans_fin[p] ? ptw_fin_res : held;
      assign s1_status = res[RS_S1ST_LSB+:WST_W];
      assign s2_status = res[RS_S2ST_LSB+:WST_W];
      assign s1_fault = stage_status(s1_status);
      assign s2_fault = stage_status(s2_status);

      vt_perm #(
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
      ) u_perm_walk (
          .attr(fe_ans_attr[p*ATTR_W+:ATTR_W]),
          .s1_perm(res[RS_TR_LSB+TR_P1_LSB+:P1_WIDTH]),
          .s2_perm(res[RS_TR_LSB+TR_P2_LSB+:P2_WIDTH]),
          .stages(res[RS_TR_LSB+TR_SF_LSB+:SF_W]),
          .perm_s1_fail(s1_fail),
          .perm_s2_fail(s2_fail)
      );

      // walk outcome precedence
      always @(*) begin
        if (fe_ans_retry[p] || res[RS_RETRY_BIT]) begin
          status = ST_RETRY;
        end else if (s1_status != WST_OK) begin
          status = s1_fault;
        end else if (s1_fail) begin
          status = ST_PF;
        end else if (s2_status != WST_OK) begin
          status = s2_fault;
        end else if (s2_fail) begin
          status = ST_GPF;
        end else begin
          status = ST_OK;
        end
      end

      // A G-stage permission fault reports the final guest-physical page,
      // which the walker leaves in the gpa field with implicit clear.
      always @(*) begin
        lane = {RL_W{1'b0}};
        lane[RL_ST_LSB+:ST_W] = status;
        if (status == ST_OK) begin
          lane[RL_PPN_LSB+:PPN_W] = res[RS_TR_LSB+TR_PPN_LSB+:PPN_W];
          lane[RL_SIZE_LSB+:SIZE_W] = res[RS_SIZE_LSB+:SIZE_W];
          lane[RL_P1_LSB+:P1_WIDTH] = res[RS_TR_LSB+TR_P1_LSB+:P1_WIDTH];
          lane[RL_P2_LSB+:P2_WIDTH] = res[RS_TR_LSB+TR_P2_LSB+:P2_WIDTH];
          lane[RL_SF_LSB+:SF_W] = res[RS_TR_LSB+TR_SF_LSB+:SF_W];
        end
        if (status == ST_GPF) begin
          lane[RL_GPA_LSB+:GPA_W] = res[RS_GPA_LSB+:GPA_W];
          lane[RL_IMPL_BIT] = res[RS_IMPL_BIT] & (s1_status == WST_GPF);
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_q <= 1'b0;
          retry_q <= 1'b0;
        end else begin
          valid_q <= fe_ans_vld[p];
          retry_q <= fe_ans_vld[p] & (status == ST_RETRY);
        end
      end

      always @(posedge clk) begin
        if (fe_ans_vld[p]) begin
          id_q   <= fe_ans_id[p*ID_W+:ID_W];
          lane_q <= lane;
        end
      end

      assign walk_valid_q[p] = valid_q;
      assign walk_retry_q[p] = retry_q;
      assign walk_id_q[p*ID_W+:ID_W] = id_q;
      assign walk_lane_q[p*RL_W+:RL_W] = lane_q;
    end
  endgenerate

  // instruction hit lane
  assign irsp_hit_valid = hit_valid_l3[0];
  assign irsp_hit_id = hit_id_l3;
  assign irsp_hit_status = hit_lane_l3[RL_ST_LSB+:ST_W];
  assign irsp_hit_ppn = hit_lane_l3[RL_PPN_LSB+:PPN_W];
  assign irsp_hit_size = hit_lane_l3[RL_SIZE_LSB+:SIZE_W];
  assign irsp_hit_s1_perm = hit_lane_l3[RL_P1_LSB+:P1_WIDTH];
  assign irsp_hit_s2_perm = hit_lane_l3[RL_P2_LSB+:P2_WIDTH];
  assign irsp_hit_stages = hit_lane_l3[RL_SF_LSB+:SF_W];
  assign irsp_hit_gpa = hit_lane_l3[RL_GPA_LSB+:GPA_W];
  assign irsp_hit_implicit = hit_lane_l3[RL_IMPL_BIT];

  // data hit lane
  assign drsp_hit_valid = hit_valid_l3[1];
  assign drsp_hit_id = hit_id_l3;
  assign drsp_hit_status = hit_lane_l3[RL_ST_LSB+:ST_W];
  assign drsp_hit_ppn = hit_lane_l3[RL_PPN_LSB+:PPN_W];
  assign drsp_hit_size = hit_lane_l3[RL_SIZE_LSB+:SIZE_W];
  assign drsp_hit_s1_perm = hit_lane_l3[RL_P1_LSB+:P1_WIDTH];
  assign drsp_hit_s2_perm = hit_lane_l3[RL_P2_LSB+:P2_WIDTH];
  assign drsp_hit_stages = hit_lane_l3[RL_SF_LSB+:SF_W];
  assign drsp_hit_gpa = hit_lane_l3[RL_GPA_LSB+:GPA_W];
  assign drsp_hit_implicit = hit_lane_l3[RL_IMPL_BIT];

  // instruction walk lane
  assign irsp_walk_valid = walk_valid_q[0];
  assign irsp_walk_id = walk_id_q[0+:ID_W];
  assign irsp_walk_status = walk_lane_q[RL_ST_LSB+:ST_W];
  assign irsp_walk_ppn = walk_lane_q[RL_PPN_LSB+:PPN_W];
  assign irsp_walk_size = walk_lane_q[RL_SIZE_LSB+:SIZE_W];
  assign irsp_walk_s1_perm = walk_lane_q[RL_P1_LSB+:P1_WIDTH];
  assign irsp_walk_s2_perm = walk_lane_q[RL_P2_LSB+:P2_WIDTH];
  assign irsp_walk_stages = walk_lane_q[RL_SF_LSB+:SF_W];
  assign irsp_walk_gpa = walk_lane_q[RL_GPA_LSB+:GPA_W];
  assign irsp_walk_implicit = walk_lane_q[RL_IMPL_BIT];

  // data walk lane
  assign drsp_walk_valid = walk_valid_q[1];
  assign drsp_walk_id = walk_id_q[ID_W+:ID_W];
  assign drsp_walk_status = walk_lane_q[RL_W+RL_ST_LSB+:ST_W];
  assign drsp_walk_ppn = walk_lane_q[RL_W+RL_PPN_LSB+:PPN_W];
  assign drsp_walk_size = walk_lane_q[RL_W+RL_SIZE_LSB+:SIZE_W];
  assign drsp_walk_s1_perm = walk_lane_q[RL_W+RL_P1_LSB+:P1_WIDTH];
  assign drsp_walk_s2_perm = walk_lane_q[RL_W+RL_P2_LSB+:P2_WIDTH];
  assign drsp_walk_stages = walk_lane_q[RL_W+RL_SF_LSB+:SF_W];
  assign drsp_walk_gpa = walk_lane_q[RL_W+RL_GPA_LSB+:GPA_W];
  assign drsp_walk_implicit = walk_lane_q[RL_W+RL_IMPL_BIT];

  // events
  assign rsp_ev_hit = hit_event_l3;
  assign rsp_ev_miss = miss_l3;
  assign rsp_ev_retry = {walk_retry_q[1], hit_retry_l3[1], walk_retry_q[0], hit_retry_l3[0]};

endmodule
