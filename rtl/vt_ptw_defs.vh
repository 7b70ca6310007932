// Walker page-table definitions, included by the vt_ptw modules

/* verilator lint_off UNUSEDPARAM */  // each walker module uses a part of the set

localparam IDX_W = 9;
localparam ROOT_IDX_W = IDX_W + 2;
localparam [1:0] LVL_TOP39 = 2'd2;
localparam [1:0] LVL_TOP48 = 2'd3;

// PTE fields
localparam PTE_VALID = 0;
localparam PTE_READ = 1;
localparam PTE_WRITE = 2;
localparam PTE_EXEC = 3;
localparam PTE_USER = 4;
localparam PTE_GLOBAL = 5;
localparam PTE_ACCESSED = 6;
localparam PTE_DIRTY = 7;
localparam PTE_PPN_LSB = 10;
localparam PTE_RSVD_LSB = PTE_PPN_LSB + PPN_W;

/* verilator lint_on UNUSEDPARAM */

// page-table helpers
/* verilator lint_off UNUSEDSIGNAL */  // each helper takes whole page numbers and uses the bits of its level
function automatic [PPN_W-1:0] level_mask;
  input [1:0] level;
  begin
    case (level)
      2'd0: level_mask = {PPN_W{1'b0}};
      2'd1: level_mask = {{(PPN_W - IDX_W) {1'b0}}, {IDX_W{1'b1}}};
      2'd2: level_mask = {{(PPN_W - 2 * IDX_W) {1'b0}}, {(2 * IDX_W) {1'b1}}};
      default: level_mask = {{(PPN_W - 3 * IDX_W) {1'b0}}, {(3 * IDX_W) {1'b1}}};
    endcase
  end
endfunction

function automatic [PPN_W-1:0] join_ppn;
  input [PPN_W-1:0] leaf;
  input [PPN_W-1:0] low;
  input [1:0] level;
  begin
    join_ppn = (leaf & ~level_mask(level)) | (low & level_mask(level));
  end
endfunction

function automatic [IDX_W-1:0] page_index;
  input [PPN_W-1:0] page;
  input [1:0] level;
  begin
    case (level)
      2'd0: page_index = page[0+:IDX_W];
      2'd1: page_index = page[IDX_W+:IDX_W];
      2'd2: page_index = page[2*IDX_W+:IDX_W];
      default: page_index = page[3*IDX_W+:IDX_W];
    endcase
  end
endfunction

function automatic [PA_W-1:0] table_addr;
  input [PPN_W-1:0] table_ppn;
  input [PPN_W-1:0] page;
  input [1:0] level;
  begin
    table_addr = {table_ppn, page_index(page, level), 3'b000};
  end
endfunction

// The G-stage root is 16 KiB, so its index takes two more address bits
// and hgatp.PPN[1:0] (zero by the specification) is not used.
function automatic [PA_W-1:0] groot_addr;
  input [PPN_W-1:0] root_ppn;
  input [MODE_W-1:0] mode;
  input [PA_W-1:0] gpa;
  begin
    if (mode == MODE_SV48) begin
      groot_addr = {root_ppn[PPN_W-1:2], gpa[12+3*IDX_W+:ROOT_IDX_W], 3'b000};
    end else begin
      groot_addr = {root_ppn[PPN_W-1:2], gpa[12+2*IDX_W+:ROOT_IDX_W], 3'b000};
    end
  end
endfunction

function automatic gpa_wide;
  input [MODE_W-1:0] mode;
  input [PA_W-1:0] gpa;
  begin
    if (mode == MODE_SV48) begin
      gpa_wide = |gpa[PA_W-1:50];
    end else begin
      gpa_wide = |gpa[PA_W-1:41];
    end
  end
endfunction

/* verilator lint_on UNUSEDSIGNAL */

function automatic [1:0] top_level;
  input [MODE_W-1:0] mode;
  begin
    top_level = (mode == MODE_SV48) ? LVL_TOP48 : LVL_TOP39;
  end
endfunction

function automatic [SIZE_W-1:0] level_size;
  input [1:0] level;
  begin
    level_size = (level == 2'd3) ? SIZE_1G : level;
  end
endfunction
