// Veldt-TLB shared definitions
//
// Included inside every vt_ module body that needs them. The build and size
// parameters are overridable with #() from the top; everything below them is
// derived, so no width is written twice.

/* verilator lint_off UNUSEDPARAM */  // every unit includes the whole set and uses a part

// build options
parameter DEDUP = 1;
parameter HYP = 1;

// sizes
parameter SETS = 256;
parameter WAYS = 8;
parameter SP_ENTRIES = 32;
parameter SLOTS = 16;
parameter WALKS = 6;
parameter GTLB_ENTRIES = 64;
parameter NLC_ENTRIES = 32;
parameter ID_W = 3;

// index widths
localparam SET_W = $clog2(SETS);
localparam WAY_W = $clog2(WAYS);
localparam SP_W = $clog2(SP_ENTRIES);
localparam SLOT_W = $clog2(SLOTS);
// a walk entry for each running walk and for as many finished ones
localparam WALK_ENTRIES = 2 * WALKS;
localparam WALK_W = $clog2(WALK_ENTRIES);
localparam GTLB_W = $clog2(GTLB_ENTRIES);
localparam NLC_W = $clog2(NLC_ENTRIES);
localparam PLRU_W = WAYS - 1;
localparam PORTS = 2;
localparam PEND = PORTS << ID_W;
localparam PEND_W = ID_W + 1;

// address widths
localparam VA_W = 64;
localparam VPN_W = 52;
localparam PAGE_W = 38;
localparam PPN_W = 44;
localparam PA_W = 56;
localparam GPA_W = 64;
localparam TAG_W = PAGE_W - SET_W;

// context fields
localparam ASID_W = 16;
localparam VMID_W = 14;
localparam MODE_W = 2;
localparam EPOCH_W = 4;

// page-table levels, each indexed by LEVEL_INDEX_W page-number bits
localparam LEVEL_W = 2;
localparam LEVEL_INDEX_W = 9;

// translation modes, compressed from the 4-bit MODE fields of satp,
// vsatp and hgatp (0 Bare, 8 Sv39 or Sv39x4, 9 Sv48 or Sv48x4)
localparam [MODE_W-1:0] MODE_BARE = 2'd0;
localparam [MODE_W-1:0] MODE_SV39 = 2'd1;
localparam [MODE_W-1:0] MODE_SV48 = 2'd2;

// slot key {v, vmid, asid, s1 mode, s1 root ppn, s2 mode, s2 root ppn}
localparam KEY_S2PPN_LSB = 0;
localparam KEY_S2MODE_LSB = KEY_S2PPN_LSB + PPN_W;
localparam KEY_S1PPN_LSB = KEY_S2MODE_LSB + MODE_W;
localparam KEY_S1MODE_LSB = KEY_S1PPN_LSB + PPN_W;
localparam KEY_ASID_LSB = KEY_S1MODE_LSB + MODE_W;
localparam KEY_VMID_LSB = KEY_ASID_LSB + ASID_W;
localparam KEY_V_BIT = KEY_VMID_LSB + VMID_W;
localparam KEY_W = KEY_V_BIT + 1;

// slot states
localparam [1:0] SLOT_FREE = 2'd0;
localparam [1:0] SLOT_LIVE = 2'd1;
localparam [1:0] SLOT_RETIRED = 2'd2;
localparam [1:0] SLOT_SWEEPING = 2'd3;

// slot lookup outcome in L0
localparam [1:0] LST_HIT = 2'd0;
localparam [1:0] LST_NEW = 2'd1;
localparam [1:0] LST_WAIT = 2'd2;
localparam [1:0] LST_NONE = 2'd3;

// access types
localparam [1:0] ACC_FETCH = 2'd0;
localparam [1:0] ACC_LOAD = 2'd1;
localparam [1:0] ACC_STORE = 2'd2;

// request attributes {v, vmxr, mxr, sum, priv, hlvx, acc}
localparam ATTR_ACC_LSB = 0;
localparam ATTR_HLVX_BIT = 2;
localparam ATTR_PRIV_BIT = 3;
localparam ATTR_SUM_BIT = 4;
localparam ATTR_MXR_BIT = 5;
localparam ATTR_VMXR_BIT = 6;
localparam ATTR_V_BIT = 7;
localparam ATTR_W = 8;

// response status
localparam ST_W = 3;
localparam [ST_W-1:0] ST_OK = 3'd0;
localparam [ST_W-1:0] ST_PF = 3'd1;
localparam [ST_W-1:0] ST_GPF = 3'd2;
localparam [ST_W-1:0] ST_AF = 3'd3;
localparam [ST_W-1:0] ST_RETRY = 3'd4;

// page sizes
localparam SIZE_W = 2;
localparam [SIZE_W-1:0] SIZE_4K = 2'd0;
localparam [SIZE_W-1:0] SIZE_2M = 2'd1;
localparam [SIZE_W-1:0] SIZE_1G = 2'd2;

// first-stage permissions {D, G, U, X, W, R}
localparam P1_R = 0;
localparam P1_W = 1;
localparam P1_X = 2;
localparam P1_U = 3;
localparam P1_G = 4;
localparam P1_D = 5;
localparam P1_WIDTH = 6;

// G-stage permissions {D, X, W, R}
localparam P2_R = 0;
localparam P2_W = 1;
localparam P2_X = 2;
localparam P2_D = 3;
localparam P2_WIDTH = 4;

// stage flags {s1 present, s2 present}
localparam SF_S2 = 0;
localparam SF_S1 = 1;
localparam SF_W = 2;

// translation {ppn, s1 perm, s2 perm, stage flags}, shared by both arrays,
// the fill path and the walk result
localparam TR_SF_LSB = 0;
localparam TR_P2_LSB = TR_SF_LSB + SF_W;
localparam TR_P1_LSB = TR_P2_LSB + P2_WIDTH;
localparam TR_PPN_LSB = TR_P1_LSB + P1_WIDTH;
localparam TR_W = TR_PPN_LSB + PPN_W;

// tag-build context of a lookup {v, vmid, asid, s1 present}
localparam TC_S1_BIT = 0;
localparam TC_ASID_LSB = 1;
localparam TC_VMID_LSB = TC_ASID_LSB + ASID_W;
localparam TC_V_BIT = TC_VMID_LSB + VMID_W;
localparam TC_W = TC_V_BIT + 1;

// stored entry widths; a field of width 0 is absent in that build and is
// only touched under a generate if
localparam EN_VMID_W = (HYP != 0 && DEDUP == 0) ? VMID_W : 0;
localparam EN_V_W = (HYP != 0 && DEDUP == 0) ? 1 : 0;
localparam EN_ASID_W = (DEDUP == 0) ? ASID_W : 0;
localparam EN_OWNER_W = (DEDUP == 0) ? SLOT_W : 0;
localparam EN_VALID_W = (DEDUP == 0) ? 1 : 0;
localparam EN_SHR_W = (DEDUP != 0) ? SLOTS : 0;
localparam EN_P2_W = (HYP != 0) ? P2_WIDTH : 0;
localparam EN_SF_W = (HYP != 0) ? SF_W : 1;

// main-array entry, low to high:
// {tag, ppn, s1 perm, s2 perm, stage flags, sharers | valid, owner, asid, vmid, v}
localparam EN_V_LSB = 0;
localparam EN_VMID_LSB = EN_V_LSB + EN_V_W;
localparam EN_ASID_LSB = EN_VMID_LSB + EN_VMID_W;
localparam EN_OWNER_LSB = EN_ASID_LSB + EN_ASID_W;
localparam EN_VALID_LSB = EN_OWNER_LSB + EN_OWNER_W;
localparam EN_SHR_LSB = EN_VALID_LSB + EN_VALID_W;
localparam EN_SF_LSB = EN_SHR_LSB + EN_SHR_W;
localparam EN_P2_LSB = EN_SF_LSB + EN_SF_W;
localparam EN_P1_LSB = EN_P2_LSB + EN_P2_W;
localparam EN_PPN_LSB = EN_P1_LSB + P1_WIDTH;
localparam EN_TAG_LSB = EN_PPN_LSB + PPN_W;
localparam EN_W = EN_TAG_LSB + TAG_W;
localparam RAM_W = 128;

// walk start descriptor {hit, level, host ppn of the table to read}
localparam WS_PPN_LSB = 0;
localparam WS_LVL_LSB = WS_PPN_LSB + PPN_W;
localparam WS_HIT_BIT = WS_LVL_LSB + 2;
localparam WS_W = WS_HIT_BIT + 1;

// walk outcome of one stage
localparam WST_W = 2;
localparam [WST_W-1:0] WST_OK = 2'd0;
localparam [WST_W-1:0] WST_PF = 2'd1;
localparam [WST_W-1:0] WST_GPF = 2'd2;
localparam [WST_W-1:0] WST_AF = 2'd3;

// walk result {retry, s1 status, s2 status, implicit, gpa, size, translation}
localparam RS_TR_LSB = 0;
localparam RS_SIZE_LSB = RS_TR_LSB + TR_W;
localparam RS_GPA_LSB = RS_SIZE_LSB + SIZE_W;
localparam RS_IMPL_BIT = RS_GPA_LSB + GPA_W;
localparam RS_S2ST_LSB = RS_IMPL_BIT + 1;
localparam RS_S1ST_LSB = RS_S2ST_LSB + WST_W;
localparam RS_RETRY_BIT = RS_S1ST_LSB + WST_W;
localparam RS_W = RS_RETRY_BIT + 1;

// response lane {status, ppn, size, s1 perm, s2 perm, stage flags, gpa, implicit}
localparam RL_IMPL_BIT = 0;
localparam RL_GPA_LSB = 1;
localparam RL_SF_LSB = RL_GPA_LSB + GPA_W;
localparam RL_P2_LSB = RL_SF_LSB + SF_W;
localparam RL_P1_LSB = RL_P2_LSB + P2_WIDTH;
localparam RL_SIZE_LSB = RL_P1_LSB + P1_WIDTH;
localparam RL_PPN_LSB = RL_SIZE_LSB + SIZE_W;
localparam RL_ST_LSB = RL_PPN_LSB + PPN_W;
localparam RL_W = RL_ST_LSB + ST_W;

// array operations
localparam OP_W = 2;
localparam [OP_W-1:0] OP_SWEEP = 2'd0;
localparam [OP_W-1:0] OP_AFENCE = 2'd1;

// fence types
localparam FT_W = 2;
localparam [FT_W-1:0] FT_SFENCE = 2'd0;
localparam [FT_W-1:0] FT_HVVMA = 2'd1;
localparam [FT_W-1:0] FT_HGVMA = 2'd2;

// performance events
localparam EV_HIT = 0;
localparam EV_MISS = 1;
localparam EV_WALK = 2;
localparam EV_PTE_READ = 3;
localparam EV_MERGE = 4;
localparam EV_ALLOC = 5;
localparam EV_FENCE = 6;
localparam EV_SWEEP = 7;
localparam EV_RETRY_IHIT = 8;
localparam EV_RETRY_IWALK = 9;
localparam EV_RETRY_DHIT = 10;
localparam EV_RETRY_DWALK = 11;
localparam EV_N = 12;

// AXI
localparam AXI_DATA_W = 128;
localparam AXI_ID_W = (WALKS > 1) ? $clog2(WALKS) : 1;
localparam PTE_W = 64;

/* verilator lint_on UNUSEDPARAM */
