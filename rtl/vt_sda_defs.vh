// Shootdown agent shared definitions
//
// Included inside every vt_sda module body. The size parameters are
// overridable with #() from the top, and everything below them is derived.

/* verilator lint_off UNUSEDPARAM */  // every unit includes the whole set and uses a part

// sizes
parameter NODES = 64;
parameter OPS = 4;
parameter CQ_DEPTH = 4;
parameter TQ_DEPTH = 8;
parameter PAGES_W = 16;
parameter GEN_W = 8;
parameter TIMEOUT_W = 24;

// register reset values
parameter RANGE_MAX_RESET = 64;
parameter TIMEOUT_RESET = 65536;

// index widths
localparam NODE_W = $clog2(NODES);
localparam OP_W = $clog2(OPS);
localparam CQ_W = $clog2(CQ_DEPTH);
localparam TQ_W = $clog2(TQ_DEPTH);
localparam PEND_W = $clog2(CQ_DEPTH + OPS + 1);

// fence fields, as at the Veldt-TLB fence port
localparam FT_W = 2;
localparam [FT_W-1:0] FT_SFENCE = 2'd0;
localparam [FT_W-1:0] FT_HVVMA = 2'd1;
localparam [FT_W-1:0] FT_HGVMA = 2'd2;
localparam [FT_W-1:0] FT_RESERVED = 2'd3;
localparam ASID_W = 16;
localparam VMID_W = 14;
localparam VPN_W = 52;

// page count as firmware writes it
localparam COUNT_W = 32;
localparam [PAGES_W-1:0] RANGE_MAX_LIMIT = {PAGES_W{1'b1}};

// request message, from the lowest bit up
localparam REQ_DST_LSB = 0;
localparam REQ_SRC_LSB = REQ_DST_LSB + NODE_W;
localparam REQ_GEN_LSB = REQ_SRC_LSB + NODE_W;
localparam REQ_OP_LSB = REQ_GEN_LSB + GEN_W;
localparam REQ_TYPE_LSB = REQ_OP_LSB + OP_W;
localparam REQ_ASID_VALID_BIT = REQ_TYPE_LSB + FT_W;
localparam REQ_ASID_LSB = REQ_ASID_VALID_BIT + 1;
localparam REQ_VMID_VALID_BIT = REQ_ASID_LSB + ASID_W;
localparam REQ_VMID_LSB = REQ_VMID_VALID_BIT + 1;
localparam REQ_ADDR_VALID_BIT = REQ_VMID_LSB + VMID_W;
localparam REQ_START_LSB = REQ_ADDR_VALID_BIT + 1;
localparam REQ_COUNT_LSB = REQ_START_LSB + VPN_W;
localparam REQ_W = REQ_COUNT_LSB + PAGES_W;

// response message, from the lowest bit up
localparam RSP_DST_LSB = 0;
localparam RSP_SRC_LSB = RSP_DST_LSB + NODE_W;
localparam RSP_GEN_LSB = RSP_SRC_LSB + NODE_W;
localparam RSP_OP_LSB = RSP_GEN_LSB + GEN_W;
localparam RSP_ERR_BIT = RSP_OP_LSB + OP_W;
localparam RSP_W = RSP_ERR_BIT + 1;

// APB register region
localparam APB_ADDR_W = 12;
localparam APB_DATA_W = 32;
localparam MASK_WORDS = (NODES + APB_DATA_W - 1) / APB_DATA_W;

// register offsets, as in include/vt_sda_regs.h
localparam [APB_ADDR_W-1:0] REG_CMD_TYPE = 12'h000;
localparam [APB_ADDR_W-1:0] REG_CMD_ASID = 12'h004;
localparam [APB_ADDR_W-1:0] REG_CMD_VMID = 12'h008;
localparam [APB_ADDR_W-1:0] REG_CMD_START_LO = 12'h00C;
localparam [APB_ADDR_W-1:0] REG_CMD_START_HI = 12'h010;
localparam [APB_ADDR_W-1:0] REG_CMD_COUNT = 12'h014;
localparam [APB_ADDR_W-1:0] REG_PUSH = 12'h018;
localparam [APB_ADDR_W-1:0] REG_STATUS = 12'h01C;
localparam [APB_ADDR_W-1:0] REG_DONE = 12'h020;
localparam [APB_ADDR_W-1:0] REG_EVENT = 12'h024;
localparam [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h028;
localparam [APB_ADDR_W-1:0] REG_GEN = 12'h02C;
localparam [APB_ADDR_W-1:0] REG_TIMEOUT = 12'h030;
localparam [APB_ADDR_W-1:0] REG_RANGE_MAX = 12'h034;
localparam [APB_ADDR_W-1:0] REG_TIMEOUT_NODE = 12'h038;
localparam [APB_ADDR_W-1:0] REG_ERROR_NODE = 12'h03C;
localparam [APB_ADDR_W-1:0] REG_NODE_ID = 12'h040;
localparam [APB_ADDR_W-1:0] REG_CONFIG = 12'h044;
localparam [APB_ADDR_W-1:0] REG_NODES = 12'h048;
localparam [APB_ADDR_W-1:0] REG_CMD_MASK = 12'h100;

// CMD_TYPE fields
localparam CMD_TYPE_LSB = 0;
localparam CMD_ASID_VALID_BIT = 4;
localparam CMD_VMID_VALID_BIT = 5;
localparam CMD_ADDR_VALID_BIT = 8;

// STATUS fields
localparam STATUS_PENDING_LSB = 0;
localparam STATUS_GEN_NEEDED_BIT = 8;
localparam STATUS_GEN_HOLD_BIT = 9;
localparam STATUS_CQ_FULL_BIT = 10;

// EVENT and IRQ_ENABLE bits
localparam EV_W = 8;
localparam EV_COMPLETE = 0;
localparam EV_CQ_FULL = 1;
localparam EV_NO_GEN = 2;
localparam EV_MALFORMED = 3;
localparam EV_TIMEOUT = 4;
localparam EV_ERR_ANSWER = 5;
localparam EV_TGT_LIMIT = 6;
localparam EV_STRAY = 7;

/* verilator lint_on UNUSEDPARAM */
