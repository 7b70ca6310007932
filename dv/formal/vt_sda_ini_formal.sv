// Formal top for the shootdown agent initiator

module vt_sda_ini_formal (
    clk,
    rst_n,
    reg_push_valid,
    reg_push_type,
    reg_push_asid_valid,
    reg_push_asid,
    reg_push_vmid_valid,
    reg_push_vmid,
    reg_push_addr_valid,
    reg_push_start,
    reg_push_count,
    reg_push_mask,
    reg_gen,
    reg_gen_write,
    reg_timeout,
    reg_range_max,
    fab_req_tx_ready,
    fab_rsp_rx_valid,
    fab_rsp_rx_msg
);

  `include "vt_sda_defs.vh"

  localparam [NODE_W-1:0] OWN_NODE = 1;

  input clk;
  input rst_n;
  input reg_push_valid;
  input [FT_W-1:0] reg_push_type;
  input reg_push_asid_valid;
  input [ASID_W-1:0] reg_push_asid;
  input reg_push_vmid_valid;
  input [VMID_W-1:0] reg_push_vmid;
  input reg_push_addr_valid;
  input [VPN_W-1:0] reg_push_start;
  input [COUNT_W-1:0] reg_push_count;
  input [NODES-1:0] reg_push_mask;
  input [GEN_W-1:0] reg_gen;
  input reg_gen_write;
  input [TIMEOUT_W-1:0] reg_timeout;
  input [PAGES_W-1:0] reg_range_max;
  input fab_req_tx_ready;
  input fab_rsp_rx_valid;
  input [RSP_W-1:0] fab_rsp_rx_msg;

  wire ini_cq_room;
  wire [PEND_W-1:0] ini_pending;
  wire ini_hold;
  wire ini_done;
  wire ini_err_timeout;
  wire [NODE_W-1:0] ini_timeout_node;
  wire ini_err_answer;
  wire [NODE_W-1:0] ini_answer_node;
  wire ini_err_stray;
  wire fab_req_tx_valid;
  wire [REQ_W-1:0] fab_req_tx_msg;
  wire fab_rsp_rx_ready;

  vt_sda_ini #(
      .NODES(NODES),
      .OPS(OPS),
      .CQ_DEPTH(CQ_DEPTH),
      .TQ_DEPTH(TQ_DEPTH),
      .PAGES_W(PAGES_W),
      .GEN_W(GEN_W),
      .TIMEOUT_W(TIMEOUT_W),
      .RANGE_MAX_RESET(RANGE_MAX_RESET),
      .TIMEOUT_RESET(TIMEOUT_RESET)
  ) u_ini (
      .clk(clk),
      .rst_n(rst_n),
      .node_id(OWN_NODE),
      .reg_push_valid(reg_push_valid),
      .reg_push_type(reg_push_type),
      .reg_push_asid_valid(reg_push_asid_valid),
      .reg_push_asid(reg_push_asid),
      .reg_push_vmid_valid(reg_push_vmid_valid),
      .reg_push_vmid(reg_push_vmid),
      .reg_push_addr_valid(reg_push_addr_valid),
      .reg_push_start(reg_push_start),
      .reg_push_count(reg_push_count),
      .reg_push_mask(reg_push_mask),
      .ini_cq_room(ini_cq_room),
      .reg_gen(reg_gen),
      .reg_gen_write(reg_gen_write),
      .reg_timeout(reg_timeout),
      .reg_range_max(reg_range_max),
      .ini_pending(ini_pending),
      .ini_hold(ini_hold),
      .ini_done(ini_done),
      .ini_err_timeout(ini_err_timeout),
      .ini_timeout_node(ini_timeout_node),
      .ini_err_answer(ini_err_answer),
      .ini_answer_node(ini_answer_node),
      .ini_err_stray(ini_err_stray),
      .fab_req_tx_valid(fab_req_tx_valid),
      .fab_req_tx_ready(fab_req_tx_ready),
      .fab_req_tx_msg(fab_req_tx_msg),
      .fab_rsp_rx_valid(fab_rsp_rx_valid),
      .fab_rsp_rx_ready(fab_rsp_rx_ready),
      .fab_rsp_rx_msg(fab_rsp_rx_msg)
  );

  reg first_q = 1'b1;

  always @(posedge clk) first_q <= 1'b0;

  // The register interface pushes only into room, and only a command with a
  // target other than the own node. Responses are free, forged ones included.
  always @* begin
    if (first_q) assume (!rst_n);
    if (reg_push_valid) assume (ini_cq_room && (reg_push_mask & ~(NODES'(1) << OWN_NODE)) != '0);
  end

  wire req_go = fab_req_tx_valid && fab_req_tx_ready;
  wire [NODE_W-1:0] req_dst = fab_req_tx_msg[REQ_DST_LSB+:NODE_W];
  wire [GEN_W-1:0] req_gen = fab_req_tx_msg[REQ_GEN_LSB+:GEN_W];
  wire [OP_W-1:0] req_op = fab_req_tx_msg[REQ_OP_LSB+:OP_W];
  wire [OPS-1:0] alloc = u_ini.ini_alloc;
  wire [OPS-1:0] live = u_ini.ini_live_q;
  wire [OPS*NODES-1:0] sent = u_ini.ini_sent_q;
  wire [OPS*NODES-1:0] answered = u_ini.ini_answered_q;
  wire [OPS*NODES-1:0] mask = u_ini.ini_mask_q;

  // requests as seen at the port, and the last two responses taken
  reg [OPS*NODES-1:0] seen_q;
  reg [OPS*NODES-1:0] seen_1_q;
  reg [OPS*GEN_W-1:0] gen_q;
  reg rsp_1_q;
  reg rsp_2_q;
  reg [RSP_W-1:0] rsp_msg_1_q;
  reg [RSP_W-1:0] rsp_msg_2_q;
  reg [OPS*NODES-1:0] answered_1_q;
  reg [OPS-1:0] live_1_q;
  reg [OPS-1:0] alloc_1_q;
  reg complete_1_q;
  reg [OPS-1:0] end_1_q;
  reg timeout_1_q;
  reg stray_1_q;
  reg error_1_q;
  reg stalled_q;
  reg [REQ_W-1:0] stalled_msg_q;

  always @(posedge clk or negedge rst_n) begin : p_shadow
    integer o;
    if (!rst_n) begin
      seen_q <= '0;
      seen_1_q <= '0;
      gen_q <= '0;
      rsp_1_q <= 1'b0;
      rsp_2_q <= 1'b0;
      answered_1_q <= '0;
      live_1_q <= '0;
      alloc_1_q <= '0;
      end_1_q <= '0;
      timeout_1_q <= 1'b0;
      stray_1_q <= 1'b0;
      error_1_q <= 1'b0;
      stalled_q <= 1'b0;
    end else begin
      for (o = 0; o < OPS; o = o + 1) begin
        if (alloc[o]) begin
          seen_q[o*NODES+:NODES] <= '0;
          gen_q[o*GEN_W+:GEN_W]  <= reg_gen;
        end else if (req_go && req_op == o[OP_W-1:0]) begin
          seen_q[o*NODES+req_dst] <= 1'b1;
        end
      end
      seen_1_q <= seen_q;
      rsp_1_q <= fab_rsp_rx_valid && fab_rsp_rx_ready;
      rsp_2_q <= rsp_1_q;
      answered_1_q <= answered;
      live_1_q <= live;
      alloc_1_q <= alloc;
      end_1_q <= u_ini.ini_end;
      timeout_1_q <= ini_err_timeout;
      stray_1_q <= ini_err_stray;
      error_1_q <= ini_err_answer;
      stalled_q <= fab_req_tx_valid && !fab_req_tx_ready;
    end
  end

  always @(posedge clk) begin
    rsp_msg_1_q <= fab_rsp_rx_msg;
    rsp_msg_2_q <= rsp_msg_1_q;
    stalled_msg_q <= fab_req_tx_msg;
  end

  wire [NODE_W-1:0] rsp_src = rsp_msg_2_q[RSP_SRC_LSB+:NODE_W];
  wire [GEN_W-1:0] rsp_gen = rsp_msg_2_q[RSP_GEN_LSB+:GEN_W];
  wire [OP_W-1:0] rsp_op = rsp_msg_2_q[RSP_OP_LSB+:OP_W];

  // answers counted in this cycle's table
  reg [OPS*NODES-1:0] newly;
  reg [OPS-1:0] newly_any;
  reg [OPS-1:0] newly_ok;
  reg [OPS-1:0] ended_ok;
  reg [OPS-1:0] table_ok;

  always @* begin : p_check
    integer o;
    for (o = 0; o < OPS; o = o + 1) begin
      newly[o*NODES+:NODES] = alloc_1_q[o] ? '0 :
          answered[o*NODES+:NODES] & ~answered_1_q[o*NODES+:NODES];
      newly_any[o] = newly[o*NODES+:NODES] != '0;

      // a counted answer is the response taken two cycles before, for a
      // request of this operation and generation accepted before it
      newly_ok[o] = !newly_any[o] || (rsp_2_q && rsp_op == o[OP_W-1:0] && live_1_q[o] &&
          newly[o*NODES+:NODES] == NODES'(1) << rsp_src && rsp_gen == gen_q[o*GEN_W+:GEN_W] &&
          seen_1_q[o*NODES+rsp_src] && !answered_1_q[o*NODES+rsp_src]);

      // an operation ends with every node answered, or at its time-out
      ended_ok[o] = !(live_1_q[o] && !live[o]) || (end_1_q[o] && (timeout_1_q ||
          (answered_1_q[o*NODES+:NODES] == seen_1_q[o*NODES+:NODES] &&
          seen_1_q[o*NODES+:NODES] == mask[o*NODES+:NODES])));

      table_ok[o] = (answered[o*NODES+:NODES] & ~sent[o*NODES+:NODES]) == '0 &&
          (sent[o*NODES+:NODES] & ~mask[o*NODES+:NODES]) == '0 &&
          (!live[o] || sent[o*NODES+:NODES] == seen_q[o*NODES+:NODES]) &&
          !mask[o*NODES+OWN_NODE];
    end
  end

  always @(posedge clk) begin
    if (rst_n && !first_q) begin
      a_answer_for_request : assert (newly_ok == {OPS{1'b1}});
      a_answer_once :
      assert ((newly & (newly - 1'b1)) == '0 && (newly != '0) == (rsp_2_q && !stray_1_q));
      a_counted_or_stray :
      assert (rsp_2_q ? (newly != '0) != stray_1_q : newly == '0 && !stray_1_q);
      a_error_answer :
      assert (!error_1_q || (newly != '0 && rsp_msg_2_q[RSP_ERR_BIT]));
      a_end_reason : assert (ended_ok == {OPS{1'b1}});
      a_table : assert (table_ok == {OPS{1'b1}});
      a_req_held : assert (!stalled_q || (fab_req_tx_valid && fab_req_tx_msg == stalled_msg_q));
      a_req_generation : assert (!req_go || req_gen == gen_q[req_op*GEN_W+:GEN_W]);
      a_req_once : assert (!req_go || (!seen_q[req_op*NODES+req_dst] && req_dst != OWN_NODE));
      a_no_start_held : assert (!(u_ini.ini_start && ini_hold));
      a_one_end :
      assert ((u_ini.ini_end & (u_ini.ini_end - 1'b1)) == '0 && ini_done == (u_ini.ini_end != '0));
      a_rsp_ready : assert (fab_rsp_rx_ready);
    end
  end

endmodule
