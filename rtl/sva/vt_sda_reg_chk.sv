// Shootdown agent register interface assertions

module vt_sda_reg_chk (
    clk,
    rst_n,
    node_id,
    apb_psel,
    apb_penable,
    apb_pwrite,
    apb_paddr,
    apb_pwdata,
    apb_pstrb,
    apb_prdata,
    apb_pready,
    apb_pslverr,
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
    ini_cq_room,
    reg_gen,
    reg_gen_write,
    reg_timeout,
    reg_range_max,
    ini_pending,
    ini_hold,
    ini_done,
    ini_err_timeout,
    ini_timeout_node,
    ini_err_answer,
    ini_answer_node,
    ini_err_stray,
    tgt_err_limit,
    irq
);

  `include "vt_sda_defs.vh"

  input clk;
  input rst_n;
  input [NODE_W-1:0] node_id;
  input apb_psel;
  input apb_penable;
  input apb_pwrite;
  input [APB_ADDR_W-1:0] apb_paddr;
  input [APB_DATA_W-1:0] apb_pwdata;
  input [APB_DATA_W/8-1:0] apb_pstrb;
  input [APB_DATA_W-1:0] apb_prdata;
  input apb_pready;
  input apb_pslverr;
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
  input ini_cq_room;
  input [GEN_W-1:0] reg_gen;
  input reg_gen_write;
  input [TIMEOUT_W-1:0] reg_timeout;
  input [PAGES_W-1:0] reg_range_max;
  input [PEND_W-1:0] ini_pending;
  input ini_hold;
  input ini_done;
  input ini_err_timeout;
  input [NODE_W-1:0] ini_timeout_node;
  input ini_err_answer;
  input [NODE_W-1:0] ini_answer_node;
  input ini_err_stray;
  input tgt_err_limit;
  input irq;

  // Checks start at the first clock edge seen in reset, because before it
  // every flop, the reset synchronizer included, holds a random value.
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end
  wire check_on = rst_n && reset_seen;

  // access decode
  wire access = apb_psel && apb_penable && apb_pready;
  wire [APB_ADDR_W-3:0] word = apb_paddr[APB_ADDR_W-1:2];
  wire write = access && apb_pwrite;
  wire read = access && !apb_pwrite;
  wire push_write = write && word == REG_PUSH[APB_ADDR_W-1:2];
  wire gen_write = write && word == REG_GEN[APB_ADDR_W-1:2];
  wire event_write = write && word == REG_EVENT[APB_ADDR_W-1:2];
  wire enable_write = write && word == REG_IRQ_ENABLE[APB_ADDR_W-1:2];
  wire [EV_W-1:0] lanes = {8{apb_pstrb[0]}};
  wire mask_word = word >= REG_CMD_MASK[APB_ADDR_W-1:2] &&
      word < REG_CMD_MASK[APB_ADDR_W-1:2] + MASK_WORDS;
  wire mapped = word <= REG_NODES[APB_ADDR_W-1:2] || mask_word;

  // push outcome from the staged fields, first check that applies
  wire [NODES-1:0] others = reg_push_mask & ~(NODES'(1) << node_id);
  wire malformed = reg_push_type == FT_RESERVED || (reg_push_type == FT_HVVMA && !reg_push_vmid_valid);
  wire empty = (reg_push_addr_valid && reg_push_count == '0) || others == '0;

  reg gen_seen;
  reg irq_next;

  wire push_no_gen = push_write && !gen_seen;
  wire push_malformed = push_write && gen_seen && malformed;
  wire push_empty = push_write && gen_seen && !malformed && empty;
  wire push_full = push_write && gen_seen && !malformed && !empty && !ini_cq_room;
  wire push_queued = push_write && gen_seen && !malformed && !empty && ini_cq_room;

  // register model
  reg [APB_DATA_W-1:0] done;
  reg [EV_W-1:0] events;
  reg [EV_W-1:0] enable;
  reg [EV_W-1:0] event_set;
  reg [NODE_W-1:0] timeout_node;
  reg [PAGES_W-1:0] range_max;
  reg [NODE_W-1:0] error_node;

  always @* begin
    event_set = '0;
    event_set[EV_COMPLETE] = ini_done || push_empty;
    event_set[EV_CQ_FULL] = push_full;
    event_set[EV_NO_GEN] = push_no_gen;
    event_set[EV_MALFORMED] = push_malformed;
    event_set[EV_TIMEOUT] = ini_err_timeout;
    event_set[EV_ERR_ANSWER] = ini_err_answer;
    event_set[EV_TGT_LIMIT] = tgt_err_limit;
    event_set[EV_STRAY] = ini_err_stray;
  end

  wire range_write = write && word == REG_RANGE_MAX[APB_ADDR_W-1:2];
  wire [APB_DATA_W-1:0] range_old = APB_DATA_W'(range_max);
  wire [APB_DATA_W-1:0] range_new = {
    apb_pstrb[3] ? apb_pwdata[31:24] : range_old[31:24],
    apb_pstrb[2] ? apb_pwdata[23:16] : range_old[23:16],
    apb_pstrb[1] ? apb_pwdata[15:8] : range_old[15:8],
    apb_pstrb[0] ? apb_pwdata[7:0] : range_old[7:0]
  };
  wire [EV_W-1:0] event_clear = event_write ? apb_pwdata[EV_W-1:0] & lanes[EV_W-1:0] : '0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_seen <= 1'b0;
      irq_next <= 1'b0;
      done <= '0;
      events <= '0;
      enable <= '0;
      timeout_node <= '0;
      error_node <= '0;
      range_max <= RANGE_MAX_RESET > RANGE_MAX_LIMIT ? RANGE_MAX_LIMIT : PAGES_W'(RANGE_MAX_RESET);
    end else begin
      if (ini_err_timeout) timeout_node <= ini_timeout_node;
      if (ini_err_answer) error_node <= ini_answer_node;
      if (range_write)
        range_max <= range_new > RANGE_MAX_LIMIT ? RANGE_MAX_LIMIT : range_new[PAGES_W-1:0];
      if (gen_write) gen_seen <= 1'b1;
      irq_next <= |(events & enable);
      done <= done + APB_DATA_W'(ini_done) + APB_DATA_W'(push_empty);
      events <= (events & ~event_clear) | event_set;
      if (enable_write)
        enable <= (enable & ~lanes[EV_W-1:0]) | (apb_pwdata[EV_W-1:0] & lanes[EV_W-1:0]);
    end
  end

  // APB setup phase of the current access. The flops have no reset, because
  // an access can wait through a reset and complete in the first cycle after.
  reg setup_last;
  reg [APB_ADDR_W:0] setup_control;
  reg [APB_DATA_W+APB_DATA_W/8-1:0] setup_data;

  always @(posedge clk) begin
    setup_last <= apb_psel && (!apb_penable || !apb_pready);
    setup_control <= {apb_paddr, apb_pwrite};
    setup_data <= {apb_pwdata, apb_pstrb};
  end

  // nothing leaves in reset
  always @(posedge clk) begin
    if (reset_seen && !rst_n) begin
      a_quiet_in_reset :
      assert (!apb_pready && !apb_pslverr && !reg_push_valid && !reg_gen_write && !irq);
    end
  end

  a_ready_out_of_reset :
  assert property (@(posedge clk) disable iff (!check_on) apb_pready);

  // The master opens every access with a setup phase and holds its fields.
  a_apb_setup_first :
  assume property (@(posedge clk) disable iff (!check_on) apb_psel && apb_penable |-> setup_last);

  a_apb_fields_held :
  assume property (@(posedge clk) disable iff (!check_on)
      apb_psel && apb_penable |-> {apb_paddr, apb_pwrite} == setup_control &&
      (!apb_pwrite || {apb_pwdata, apb_pstrb} == setup_data));

  // push
  a_slverr_on_push_only :
  assert property (@(posedge clk) disable iff (!check_on) apb_pslverr |-> push_write);

  a_push_needs_room :
  assert property (@(posedge clk) disable iff (!check_on) reg_push_valid |-> ini_cq_room);

  a_push_outcome :
  assert property (@(posedge clk) disable iff (!check_on)
      reg_push_valid == push_queued && apb_pslverr == (push_no_gen || push_malformed || push_full));

  // configuration
  a_gen_write_pulse :
  assert property (@(posedge clk) disable iff (!check_on) reg_gen_write == gen_write);

  a_range_max_clamp :
  assert property (@(posedge clk) disable iff (!check_on) reg_range_max == range_max);

  // read data
  a_read_done :
  assert property (@(posedge clk) disable iff (!check_on)
      read && word == REG_DONE[APB_ADDR_W-1:2] |-> apb_prdata == done);

  a_read_event :
  assert property (@(posedge clk) disable iff (!check_on)
      read && word == REG_EVENT[APB_ADDR_W-1:2] |-> apb_prdata == APB_DATA_W'(events));

  a_read_status :
  assert property (@(posedge clk) disable iff (!check_on)
      read && word == REG_STATUS[APB_ADDR_W-1:2] |-> apb_prdata[STATUS_PENDING_LSB+:8] ==
      8'(ini_pending) && apb_prdata[STATUS_GEN_NEEDED_BIT] == !gen_seen &&
      apb_prdata[STATUS_GEN_HOLD_BIT] == ini_hold && apb_prdata[STATUS_CQ_FULL_BIT] == !ini_cq_room);

  a_read_staging :
  assert property (@(posedge clk) disable iff (!check_on)
      read |-> (word != REG_CMD_TYPE[APB_ADDR_W-1:2] || apb_prdata == APB_DATA_W'({
      reg_push_addr_valid, 2'b00, reg_push_vmid_valid, reg_push_asid_valid, 2'b00, reg_push_type
  })) && (word != REG_CMD_ASID[APB_ADDR_W-1:2] || apb_prdata == APB_DATA_W'(reg_push_asid)) &&
      (word != REG_CMD_VMID[APB_ADDR_W-1:2] || apb_prdata == APB_DATA_W'(reg_push_vmid)) &&
      (word != REG_CMD_START_LO[APB_ADDR_W-1:2] || apb_prdata == reg_push_start[31:0]) &&
      (word != REG_CMD_START_HI[APB_ADDR_W-1:2] ||
       apb_prdata == APB_DATA_W'(reg_push_start[VPN_W-1:32])) &&
      (word != REG_CMD_COUNT[APB_ADDR_W-1:2] || apb_prdata == reg_push_count));

  a_read_mask :
  assert property (@(posedge clk) disable iff (!check_on)
      read && mask_word |-> apb_prdata == APB_DATA_W'(reg_push_mask >> (32 * (word -
      REG_CMD_MASK[APB_ADDR_W-1:2]))));

  a_read_timeout :
  assert property (@(posedge clk) disable iff (!check_on)
      read && word == REG_TIMEOUT[APB_ADDR_W-1:2] |-> apb_prdata == APB_DATA_W'(reg_timeout));

  a_read_nodes :
  assert property (@(posedge clk) disable iff (!check_on)
      read |-> (word != REG_TIMEOUT_NODE[APB_ADDR_W-1:2] ||
      apb_prdata == APB_DATA_W'(timeout_node)) && (word != REG_ERROR_NODE[APB_ADDR_W-1:2] ||
      apb_prdata == APB_DATA_W'(error_node)) && (word != REG_NODE_ID[APB_ADDR_W-1:2] ||
      apb_prdata == APB_DATA_W'(node_id)));

  a_read_gen :
  assert property (@(posedge clk) disable iff (!check_on)
      read && word == REG_GEN[APB_ADDR_W-1:2] |-> apb_prdata == APB_DATA_W'(reg_gen));

  a_read_unmapped :
  assert property (@(posedge clk) disable iff (!check_on)
      read && (!mapped || word == REG_PUSH[APB_ADDR_W-1:2]) |-> apb_prdata == '0);

  // events and interrupt
  a_irq_level :
  assert property (@(posedge clk) disable iff (!check_on) irq == irq_next);

endmodule

bind vt_sda_reg vt_sda_reg_chk #(
    .NODES(NODES),
    .OPS(OPS),
    .CQ_DEPTH(CQ_DEPTH),
    .TQ_DEPTH(TQ_DEPTH),
    .PAGES_W(PAGES_W),
    .GEN_W(GEN_W),
    .TIMEOUT_W(TIMEOUT_W),
    .RANGE_MAX_RESET(RANGE_MAX_RESET),
    .TIMEOUT_RESET(TIMEOUT_RESET)
) u_vt_sda_reg_chk (.*);
