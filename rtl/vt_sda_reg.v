// Shootdown agent register interface. An APB4 slave with no wait states holds
// the command staging registers, configuration, events and error records. A
// write to PUSH checks the staged command and either hands it to the
// initiator, completes it on the spot when it has nothing to fence, or
// refuses it with PSLVERR.

module vt_sda_reg (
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

  // clock, reset and strap
  input clk;
  input rst_n;
  input [NODE_W-1:0] node_id;

  // APB slave
  input apb_psel;
  input apb_penable;
  input apb_pwrite;
  input [APB_ADDR_W-1:0] apb_paddr;
  input [APB_DATA_W-1:0] apb_pwdata;
  input [APB_DATA_W/8-1:0] apb_pstrb;
  output [APB_DATA_W-1:0] apb_prdata;
  output apb_pready;
  output apb_pslverr;

  // command push
  output reg_push_valid;
  output [FT_W-1:0] reg_push_type;
  output reg_push_asid_valid;
  output [ASID_W-1:0] reg_push_asid;
  output reg_push_vmid_valid;
  output [VMID_W-1:0] reg_push_vmid;
  output reg_push_addr_valid;
  output [VPN_W-1:0] reg_push_start;
  output [COUNT_W-1:0] reg_push_count;
  output [NODES-1:0] reg_push_mask;
  input ini_cq_room;

  // configuration
  output [GEN_W-1:0] reg_gen;
  output reg_gen_write;
  output [TIMEOUT_W-1:0] reg_timeout;
  output [PAGES_W-1:0] reg_range_max;

  // initiator and target status
  input [PEND_W-1:0] ini_pending;
  input ini_hold;
  input ini_done;
  input ini_err_timeout;
  input [NODE_W-1:0] ini_timeout_node;
  input ini_err_answer;
  input [NODE_W-1:0] ini_answer_node;
  input ini_err_stray;
  input tgt_err_limit;

  // interrupt
  output irq;

  localparam STRB_W = APB_DATA_W / 8;
  localparam WORD_W = APB_ADDR_W - 2;
  localparam START_HI_W = VPN_W - APB_DATA_W;
  localparam STATUS_PENDING_W = 8;
  localparam [PAGES_W-1:0] RANGE_MAX_INIT =
      RANGE_MAX_RESET > RANGE_MAX_LIMIT ? RANGE_MAX_LIMIT : RANGE_MAX_RESET[PAGES_W-1:0];
  localparam [TIMEOUT_W-1:0] TIMEOUT_INIT = TIMEOUT_RESET[TIMEOUT_W-1:0];
  localparam [WORD_W-1:0] MASK_WORD0 = REG_CMD_MASK[APB_ADDR_W-1:2];

  // The slave is ready in every cycle out of reset, the first one included,
  // so the released reset itself is PREADY.
  wire reg_access = apb_psel && apb_penable && rst_n;
  wire reg_write = reg_access && apb_pwrite;
  wire [WORD_W-1:0] reg_word = apb_paddr[APB_ADDR_W-1:2];

  wire reg_wr_type = reg_write && reg_word == REG_CMD_TYPE[APB_ADDR_W-1:2];
  wire reg_wr_asid = reg_write && reg_word == REG_CMD_ASID[APB_ADDR_W-1:2];
  wire reg_wr_vmid = reg_write && reg_word == REG_CMD_VMID[APB_ADDR_W-1:2];
  wire reg_wr_start_lo = reg_write && reg_word == REG_CMD_START_LO[APB_ADDR_W-1:2];
  wire reg_wr_start_hi = reg_write && reg_word == REG_CMD_START_HI[APB_ADDR_W-1:2];
  wire reg_wr_count = reg_write && reg_word == REG_CMD_COUNT[APB_ADDR_W-1:2];
  wire reg_wr_push = reg_write && reg_word == REG_PUSH[APB_ADDR_W-1:2];
  wire reg_wr_event = reg_write && reg_word == REG_EVENT[APB_ADDR_W-1:2];
  wire reg_wr_irq_enable = reg_write && reg_word == REG_IRQ_ENABLE[APB_ADDR_W-1:2];
  wire reg_wr_gen = reg_write && reg_word == REG_GEN[APB_ADDR_W-1:2];
  wire reg_wr_timeout = reg_write && reg_word == REG_TIMEOUT[APB_ADDR_W-1:2];
  wire reg_wr_range_max = reg_write && reg_word == REG_RANGE_MAX[APB_ADDR_W-1:2];

  // byte lanes of a write
  reg [APB_DATA_W-1:0] reg_lanes;

  always @* begin : p_lanes
    integer b;
    for (b = 0; b < STRB_W; b = b + 1) reg_lanes[8*b+:8] = {8{apb_pstrb[b]}};
  end

  // staging registers
  reg [FT_W-1:0] reg_type_q;
  reg reg_asid_valid_q;
  reg reg_vmid_valid_q;
  reg reg_addr_valid_q;
  reg [ASID_W-1:0] reg_asid_q;
  reg [VMID_W-1:0] reg_vmid_q;
  reg [VPN_W-1:0] reg_start_q;
  reg [COUNT_W-1:0] reg_count_q;
  reg [NODES-1:0] reg_mask_q;

  wire [APB_DATA_W-1:0] reg_type_word = {
    {(APB_DATA_W - CMD_ADDR_VALID_BIT - 1) {1'b0}},
    reg_addr_valid_q,
    {(CMD_ADDR_VALID_BIT - CMD_VMID_VALID_BIT - 1) {1'b0}},
    reg_vmid_valid_q,
    reg_asid_valid_q,
    {(CMD_ASID_VALID_BIT - FT_W) {1'b0}},
    reg_type_q
  };
  wire [APB_DATA_W-1:0] reg_asid_word = {{(APB_DATA_W - ASID_W) {1'b0}}, reg_asid_q};
  wire [APB_DATA_W-1:0] reg_vmid_word = {{(APB_DATA_W - VMID_W) {1'b0}}, reg_vmid_q};
  wire [APB_DATA_W-1:0] reg_start_hi_word = {
    {(APB_DATA_W - START_HI_W) {1'b0}}, reg_start_q[VPN_W-1:APB_DATA_W]
  };

  localparam TYPE_FIELD_W = CMD_ADDR_VALID_BIT + 1;

  wire [TYPE_FIELD_W-1:0] reg_type_new = (reg_type_word[TYPE_FIELD_W-1:0] &
      ~reg_lanes[TYPE_FIELD_W-1:0]) | (apb_pwdata[TYPE_FIELD_W-1:0] & reg_lanes[TYPE_FIELD_W-1:0]);
  wire [ASID_W-1:0] reg_asid_new =
      (reg_asid_q & ~reg_lanes[ASID_W-1:0]) | (apb_pwdata[ASID_W-1:0] & reg_lanes[ASID_W-1:0]);
  wire [VMID_W-1:0] reg_vmid_new =
      (reg_vmid_q & ~reg_lanes[VMID_W-1:0]) | (apb_pwdata[VMID_W-1:0] & reg_lanes[VMID_W-1:0]);
  wire [APB_DATA_W-1:0] reg_start_lo_new =
      (reg_start_q[APB_DATA_W-1:0] & ~reg_lanes) | (apb_pwdata & reg_lanes);
  wire [START_HI_W-1:0] reg_start_hi_new = (reg_start_q[VPN_W-1:APB_DATA_W] &
      ~reg_lanes[START_HI_W-1:0]) | (apb_pwdata[START_HI_W-1:0] & reg_lanes[START_HI_W-1:0]);
  wire [COUNT_W-1:0] reg_count_new = (reg_count_q & ~reg_lanes) | (apb_pwdata & reg_lanes);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_type_q <= FT_SFENCE;
      reg_asid_valid_q <= 1'b0;
      reg_vmid_valid_q <= 1'b0;
      reg_addr_valid_q <= 1'b0;
      reg_asid_q <= {ASID_W{1'b0}};
      reg_vmid_q <= {VMID_W{1'b0}};
      reg_start_q <= {VPN_W{1'b0}};
      reg_count_q <= {COUNT_W{1'b0}};
    end else begin
      if (reg_wr_type) begin
        reg_type_q <= reg_type_new[CMD_TYPE_LSB+:FT_W];
        reg_asid_valid_q <= reg_type_new[CMD_ASID_VALID_BIT];
        reg_vmid_valid_q <= reg_type_new[CMD_VMID_VALID_BIT];
        reg_addr_valid_q <= reg_type_new[CMD_ADDR_VALID_BIT];
      end
      if (reg_wr_asid) reg_asid_q <= reg_asid_new;
      if (reg_wr_vmid) reg_vmid_q <= reg_vmid_new;
      if (reg_wr_start_lo) reg_start_q[APB_DATA_W-1:0] <= reg_start_lo_new;
      if (reg_wr_start_hi) reg_start_q[VPN_W-1:APB_DATA_W] <= reg_start_hi_new;
      if (reg_wr_count) reg_count_q <= reg_count_new;
    end
  end

  // target mask, 32 nodes a word
  wire [MASK_WORDS-1:0] reg_mask_sel;
  reg [NODES-1:0] reg_mask_new;
  reg [NODES-1:0] reg_mask_wr;

  genvar k;
  generate
    for (k = 0; k < MASK_WORDS; k = k + 1) begin : g_mask_word
      localparam [WORD_W-1:0] WORD = MASK_WORD0 + k;
      assign reg_mask_sel[k] = reg_word == WORD;
    end
  endgenerate

  always @* begin : p_mask_write
    integer n;
    for (n = 0; n < NODES; n = n + 1) begin
      reg_mask_wr[n]  = reg_write && reg_mask_sel[n/APB_DATA_W] && apb_pstrb[(n%APB_DATA_W)/8];
      reg_mask_new[n] = apb_pwdata[n%APB_DATA_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin : p_mask
    integer n;
    if (!rst_n) begin
      reg_mask_q <= {NODES{1'b0}};
    end else begin
      for (n = 0; n < NODES; n = n + 1) begin
        if (reg_mask_wr[n]) reg_mask_q[n] <= reg_mask_new[n];
      end
    end
  end

  // Push checks are taken from the staging registers a cycle early, so the
  // PUSH access only combines flops. Two APB access phases are never in
  // adjacent cycles, so a staging write is always seen by the next push.
  reg reg_malformed_q;
  reg reg_empty_q;

  wire reg_malformed_d = reg_type_q == FT_RESERVED || (reg_type_q == FT_HVVMA && !reg_vmid_valid_q);
  wire [NODES-1:0] reg_own_node = {{(NODES - 1) {1'b0}}, 1'b1} << node_id;
  wire reg_no_target = (reg_mask_q & ~reg_own_node) == {NODES{1'b0}};
  wire reg_empty_d = (reg_addr_valid_q && reg_count_q == {COUNT_W{1'b0}}) || reg_no_target;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_malformed_q <= 1'b0;
      reg_empty_q <= 1'b1;
    end else begin
      reg_malformed_q <= reg_malformed_d;
      reg_empty_q <= reg_empty_d;
    end
  end

  // push outcome, first check that applies
  reg reg_gen_seen_q;

  wire reg_push_no_gen = reg_wr_push && !reg_gen_seen_q;
  wire reg_push_malformed = reg_wr_push && reg_gen_seen_q && reg_malformed_q;
  wire reg_push_empty = reg_wr_push && reg_gen_seen_q && !reg_malformed_q && reg_empty_q;
  wire reg_push_full = reg_wr_push && reg_gen_seen_q && !reg_malformed_q && !reg_empty_q &&
      !ini_cq_room;

  assign reg_push_valid = reg_wr_push && reg_gen_seen_q && !reg_malformed_q && !reg_empty_q &&
      ini_cq_room;
  assign reg_push_type = reg_type_q;
  assign reg_push_asid_valid = reg_asid_valid_q;
  assign reg_push_asid = reg_asid_q;
  assign reg_push_vmid_valid = reg_vmid_valid_q;
  assign reg_push_vmid = reg_vmid_q;
  assign reg_push_addr_valid = reg_addr_valid_q;
  assign reg_push_start = reg_start_q;
  assign reg_push_count = reg_count_q;
  assign reg_push_mask = reg_mask_q;

  // configuration
  reg [GEN_W-1:0] reg_gen_q;
  reg [TIMEOUT_W-1:0] reg_timeout_q;
  reg [PAGES_W-1:0] reg_range_max_q;
  reg [EV_W-1:0] reg_irq_enable_q;

  wire [APB_DATA_W-1:0] reg_gen_word = {{(APB_DATA_W - GEN_W) {1'b0}}, reg_gen_q};
  wire [APB_DATA_W-1:0] reg_timeout_word = {{(APB_DATA_W - TIMEOUT_W) {1'b0}}, reg_timeout_q};
  wire [APB_DATA_W-1:0] reg_range_max_word = {{(APB_DATA_W - PAGES_W) {1'b0}}, reg_range_max_q};
  wire [APB_DATA_W-1:0] reg_irq_enable_word = {{(APB_DATA_W - EV_W) {1'b0}}, reg_irq_enable_q};

  wire [GEN_W-1:0] reg_gen_new =
      (reg_gen_q & ~reg_lanes[GEN_W-1:0]) | (apb_pwdata[GEN_W-1:0] & reg_lanes[GEN_W-1:0]);
  wire [TIMEOUT_W-1:0] reg_timeout_new = (reg_timeout_q & ~reg_lanes[TIMEOUT_W-1:0]) |
      (apb_pwdata[TIMEOUT_W-1:0] & reg_lanes[TIMEOUT_W-1:0]);
  wire [APB_DATA_W-1:0] reg_range_max_new =
      (reg_range_max_word & ~reg_lanes) | (apb_pwdata & reg_lanes);
  wire [EV_W-1:0] reg_irq_enable_new = (reg_irq_enable_q & ~reg_lanes[EV_W-1:0]) |
      (apb_pwdata[EV_W-1:0] & reg_lanes[EV_W-1:0]);

  // A RANGE_MAX above the largest page count of a message is stored as that
  // count, because a larger one would be truncated in the request.
  wire reg_range_max_over = reg_range_max_new > {{(APB_DATA_W - PAGES_W) {1'b0}}, RANGE_MAX_LIMIT};
  wire [PAGES_W-1:0] reg_range_max_clamped =
      reg_range_max_over ? RANGE_MAX_LIMIT : reg_range_max_new[PAGES_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_gen_q <= {GEN_W{1'b0}};
      reg_gen_seen_q <= 1'b0;
      reg_timeout_q <= TIMEOUT_INIT;
      reg_range_max_q <= RANGE_MAX_INIT;
      reg_irq_enable_q <= {EV_W{1'b0}};
    end else begin
      if (reg_wr_gen) begin
        reg_gen_q <= reg_gen_new;
        reg_gen_seen_q <= 1'b1;
      end
      if (reg_wr_timeout) reg_timeout_q <= reg_timeout_new;
      if (reg_wr_range_max) reg_range_max_q <= reg_range_max_clamped;
      if (reg_wr_irq_enable) reg_irq_enable_q <= reg_irq_enable_new;
    end
  end

  assign reg_gen = reg_gen_q;
  assign reg_gen_write = reg_wr_gen;
  assign reg_timeout = reg_timeout_q;
  assign reg_range_max = reg_range_max_q;

  // done counter
  reg [APB_DATA_W-1:0] reg_done_q;

  wire [1:0] reg_done_inc = {1'b0, ini_done} + {1'b0, reg_push_empty};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_done_q <= {APB_DATA_W{1'b0}};
    end else if (reg_done_inc != 2'd0) begin
      reg_done_q <= reg_done_q + {{(APB_DATA_W - 2) {1'b0}}, reg_done_inc};
    end
  end

  // Sticky events. A cause in the cycle of a write-one-to-clear wins, so no
  // event is lost.
  reg [EV_W-1:0] reg_event_q;
  reg [EV_W-1:0] reg_event_set;
  reg reg_irq_q;

  always @* begin
    reg_event_set = {EV_W{1'b0}};
    reg_event_set[EV_COMPLETE] = ini_done || reg_push_empty;
    reg_event_set[EV_CQ_FULL] = reg_push_full;
    reg_event_set[EV_NO_GEN] = reg_push_no_gen;
    reg_event_set[EV_MALFORMED] = reg_push_malformed;
    reg_event_set[EV_TIMEOUT] = ini_err_timeout;
    reg_event_set[EV_ERR_ANSWER] = ini_err_answer;
    reg_event_set[EV_TGT_LIMIT] = tgt_err_limit;
    reg_event_set[EV_STRAY] = ini_err_stray;
  end

  wire [EV_W-1:0] reg_event_clear = reg_wr_event ? apb_pwdata[EV_W-1:0] & reg_lanes[EV_W-1:0] :
      {EV_W{1'b0}};
  wire [EV_W-1:0] reg_event_d = (reg_event_q & ~reg_event_clear) | reg_event_set;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_event_q <= {EV_W{1'b0}};
      reg_irq_q   <= 1'b0;
    end else begin
      reg_event_q <= reg_event_d;
      reg_irq_q   <= |(reg_event_q & reg_irq_enable_q);
    end
  end

  assign irq = reg_irq_q;

  // error records, the latest error wins
  reg [NODE_W-1:0] reg_timeout_node_q;
  reg [NODE_W-1:0] reg_error_node_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_timeout_node_q <= {NODE_W{1'b0}};
      reg_error_node_q   <= {NODE_W{1'b0}};
    end else begin
      if (ini_err_timeout) reg_timeout_node_q <= ini_timeout_node;
      if (ini_err_answer) reg_error_node_q <= ini_answer_node;
    end
  end

  // APB response
  assign apb_pready  = rst_n;
  assign apb_pslverr = reg_push_no_gen || reg_push_malformed || reg_push_full;

  // read data
  wire [APB_DATA_W-1:0] reg_status_word = {
    {(APB_DATA_W - STATUS_CQ_FULL_BIT - 1) {1'b0}},
    !ini_cq_room,
    ini_hold,
    !reg_gen_seen_q,
    {(STATUS_PENDING_W - PEND_W) {1'b0}},
    ini_pending
  };
  wire [APB_DATA_W-1:0] reg_config_word = {PAGES_W[7:0], TQ_DEPTH[7:0], CQ_DEPTH[7:0], OPS[7:0]};
  wire [APB_DATA_W-1:0] reg_nodes_word = NODES;

  reg [APB_DATA_W-1:0] reg_mask_rdata;
  reg [APB_DATA_W-1:0] reg_rdata;

  always @* begin : p_mask_read
    integer n;
    reg_mask_rdata = {APB_DATA_W{1'b0}};
    for (n = 0; n < NODES; n = n + 1) begin
      if (reg_mask_sel[n/APB_DATA_W]) reg_mask_rdata[n%APB_DATA_W] = reg_mask_q[n];
    end
  end

  always @* begin
    reg_rdata = {APB_DATA_W{1'b0}};
    case (apb_paddr & ~12'h003)
      REG_CMD_TYPE: reg_rdata = reg_type_word;
      REG_CMD_ASID: reg_rdata = reg_asid_word;
      REG_CMD_VMID: reg_rdata = reg_vmid_word;
      REG_CMD_START_LO: reg_rdata = reg_start_q[APB_DATA_W-1:0];
      REG_CMD_START_HI: reg_rdata = reg_start_hi_word;
      REG_CMD_COUNT: reg_rdata = reg_count_q;
      REG_STATUS: reg_rdata = reg_status_word;
      REG_DONE: reg_rdata = reg_done_q;
      REG_EVENT: reg_rdata = {{(APB_DATA_W - EV_W) {1'b0}}, reg_event_q};
      REG_IRQ_ENABLE: reg_rdata = reg_irq_enable_word;
      REG_GEN: reg_rdata = reg_gen_word;
      REG_TIMEOUT: reg_rdata = reg_timeout_word;
      REG_RANGE_MAX: reg_rdata = reg_range_max_word;
      REG_TIMEOUT_NODE: reg_rdata = {{(APB_DATA_W - NODE_W) {1'b0}}, reg_timeout_node_q};
      REG_ERROR_NODE: reg_rdata = {{(APB_DATA_W - NODE_W) {1'b0}}, reg_error_node_q};
      REG_NODE_ID: reg_rdata = {{(APB_DATA_W - NODE_W) {1'b0}}, node_id};
      REG_CONFIG: reg_rdata = reg_config_word;
      REG_NODES: reg_rdata = reg_nodes_word;
      default: reg_rdata = reg_mask_rdata;
    endcase
  end

  assign apb_prdata = apb_psel && !apb_pwrite ? reg_rdata : {APB_DATA_W{1'b0}};

endmodule
