// Page-table memory and reference walk for the walker testbench

package ptw_ref_pkg;

  // compressed MODE encodings, as in the slot key
  localparam int MODE_BARE = 0;
  localparam int MODE_SV39 = 1;
  localparam int MODE_SV48 = 2;

  localparam int ST_OK = 0;
  localparam int ST_PF = 1;
  localparam int ST_GPF = 2;
  localparam int ST_AF = 3;

  typedef bit [55:0] addr_t;
  typedef bit [43:0] ppn_t;

  // One G-stage translation or one VS-stage read of a walk. The walk caches
  // can remove a whole G-stage segment, or every segment before a VS read.
  typedef struct {
    bit g;
    int first;
    int count;
    bit [63:0] gpa;
    bit leaf_ok;
    int leaf_size;
    int vs_level;
    bit gpath;
  } segment_t;

  typedef struct {
    bit retry;
    int s1_status;
    int s2_status;
    bit implicit;
    bit [63:0] gpa;
    int size;
    ppn_t ppn;
    bit [5:0] s1_perm;
    bit [3:0] s2_perm;
    bit [1:0] stages;
    int s1_level;
    int g_level;
    addr_t reads[$];
    int read_seg[$];
    segment_t segs[$];
  } walk_result_t;

  // Sparse memory that makes up page-table entries the first time the
  // reference walk reads them. The walk says which stage and level it expects,
  // so that the tables come out mostly well formed. The rates are in units of
  // 1/1000 and can be changed between phases.
  class pt_memory;
    bit [63:0] words[addr_t];
    bit [1:0] resp[addr_t];
    ppn_t next_guest_table;
    ppn_t next_host_table;
    int fault_rate = 16;
    int error_rate = 10;
    int wide_rate = 8;
    int leaf_rate = 30;

    function new();
      next_guest_table = 44'h100;
      next_host_table  = 44'h8_0000;
    endfunction

    // guest tables are spread over the Sv39x4 range so that their G-stage
    // walks take different paths
    function ppn_t alloc_guest();
      next_guest_table = next_guest_table + 1;
      return {next_guest_table[7:0], 21'($urandom_range(32'h1F_FFFF))};
    endfunction

    function ppn_t alloc_host();
      alloc_host = next_host_table;
      next_host_table = next_host_table + 1;
    endfunction

    // 16 KiB G-stage root
    function ppn_t alloc_groot();
      next_host_table = (next_host_table + 4) & ~44'h3;
      alloc_groot = next_host_table;
      next_host_table = next_host_table + 4;
    endfunction

    function bit chance(int per_mille);
      return $urandom_range(999) < per_mille;
    endfunction

    function ppn_t level_mask(int level);
      return (ppn_t'(1) << (9 * level)) - 1;
    endfunction

    // a wide guest PPN lands mostly just past the Sv39x4 or Sv48x4 limit
    function int wide_bit();
      case ($urandom_range(
          3
      ))
        0: return 29;
        1: return 38;
        default: return 29 + $urandom_range(14);
      endcase
    endfunction

    function ppn_t guest_ppn();
      ppn_t ppn = ppn_t'($urandom_range(32'h1FFF_FFFF));
      if (chance(wide_rate)) ppn[wide_bit()] = 1'b1;
      return ppn;
    endfunction

    function ppn_t host_ppn();
      return {$urandom_range(32'hFFF), $urandom()};
    endfunction

    function bit [63:0] make_pte(ppn_t ppn, bit [7:0] flags);
      return {10'b0, ppn, $urandom_range(3) == 0 ? 2'b11 : 2'b00, flags};
    endfunction

    // leaf flags {D, A, G, U, X, W, R, V}
    function bit [7:0] leaf_flags(bit gstage);
      bit [2:0] xwr;
      case ($urandom_range(
          gstage ? 15 : 4
      ))
        0: xwr = 3'b100;
        1: xwr = 3'b011;
        2: xwr = 3'b001;
        3: xwr = 3'b101;
        default: xwr = 3'b111;
      endcase
      return {
        1'($urandom_range(1)),
        1'b1,
        1'($urandom_range(1)),
        gstage ? 1'b1 : 1'($urandom_range(1)),
        xwr,
        1'b1
      };
    endfunction

    function bit [63:0] make_entry(bit gstage, int level);
      bit [63:0] pte;
      ppn_t ppn;
      bit leaf;
      int kind;

      leaf = (level == 0) || chance(leaf_rate * (level == 1 ? 8 : level == 2 ? 4 : 3));
      if (leaf) begin
        ppn = gstage ? host_ppn() : guest_ppn();
        ppn = ppn & ~level_mask(level);
        pte = make_pte(ppn, leaf_flags(gstage));
      end else begin
        ppn = gstage ? alloc_host() : alloc_guest();
        if (!gstage && chance(wide_rate)) ppn[wide_bit()] = 1'b1;
        pte = make_pte(ppn, {2'b00, chance(100), 4'b0000, 1'b1});
      end

      // malformed entries
      if (chance(fault_rate)) begin
        kind = $urandom_range(7);
        case (kind)
          0: pte[0] = 1'b0;
          1: pte[3:1] = 3'b010;
          2: pte[chance(300)?63 : 54+$urandom_range(9)] = 1'b1;
          3: begin
            if (leaf) pte[6] = 1'b0;
            else pte[$urandom_range(2)==0?4 : 5+$urandom_range(1, 2)] = 1'b1;
          end
          4: begin
            if (leaf && level > 0) pte[10+$urandom_range(9*level-1)] = 1'b1;
            else pte[6] = 1'b1;
          end
          5: begin
            if (leaf && gstage) pte[4] = 1'b0;
            else pte[0] = 1'b0;
          end
          6: begin
            if (level == 0) pte[3:1] = 3'b000;
            else pte[7] = !leaf;
          end
          default: begin
            if (leaf && gstage) pte[1] = 1'b0;
            else pte[5] = 1'b1;
          end
        endcase
      end
      return pte;
    endfunction

    function bit [63:0] read(addr_t addr, bit gstage, int level, output bit error);
      if (!words.exists(addr)) begin
        words[addr] = make_entry(gstage, level);
        if (chance(error_rate)) resp[addr] = 2'b10 + 2'($urandom_range(1));
      end
      error = resp.exists(addr);
      return words[addr];
    endfunction
  endclass

  function automatic int size_of(int level);
    return level > 2 ? 2 : level;
  endfunction

  // G-stage translation of one guest-physical address. Every access counts as
  // a U-mode access, and an implicit access for a VS table needs R.
  function automatic int gstage(pt_memory mem, int mode, ppn_t root, bit [63:0] gpa, bit implicit,
                                int vs_level, ref walk_result_t res, output ppn_t hppn,
                                output int level, output bit [3:0] perm);
    int levels = (mode == MODE_SV48) ? 4 : 3;
    int width = (mode == MODE_SV48) ? 50 : 41;
    addr_t a = addr_t'(root) << 12;
    int i = levels - 1;
    bit [63:0] pte;
    bit error;
    bit [10:0] index;
    ppn_t ppn;
    int seg;
    segment_t s;

    hppn  = '0;
    level = 0;
    perm  = '0;
    if ((gpa >> width) != 0) return ST_GPF;
    s.g = 1;
    s.first = res.reads.size();
    s.count = 0;
    s.gpa = gpa;
    s.leaf_ok = 0;
    s.leaf_size = 0;
    s.vs_level = vs_level;
    s.gpath = 0;
    seg = res.segs.size();
    res.segs.push_back(s);
    forever begin
      index = (i == levels - 1) ? 11'(gpa >> (12 + 9 * i)) : 11'((gpa >> (12 + 9 * i)) & 9'h1FF);
      res.reads.push_back(a + addr_t'(index) * 8);
      res.read_seg.push_back(seg);
      res.segs[seg].count++;
      pte = mem.read(a + addr_t'(index) * 8, 1'b1, i, error);
      if (error) return ST_AF;
      if (!pte[0] || (!pte[1] && pte[2]) || pte[63:54] != 0) return ST_GPF;
      ppn = pte[53:10];
      if (pte[1] || pte[3]) break;
      if (pte[4] || pte[6] || pte[7]) return ST_GPF;
      i = i - 1;
      if (i < 0) return ST_GPF;
      a = addr_t'(ppn) << 12;
    end
    if (i > 0 && (ppn & ((ppn_t'(1) << (9 * i)) - 1)) != 0) return ST_GPF;
    if (!pte[4] || !pte[6]) return ST_GPF;
    res.segs[seg].leaf_ok   = 1;
    res.segs[seg].leaf_size = size_of(i);
    if (implicit && !pte[1]) return ST_GPF;
    hppn = (ppn & ~((ppn_t'(1) << (9 * i)) - 1)) | (ppn_t'(gpa >> 12) & ((ppn_t'(1) << (9 * i)) - 1));
    level = i;
    perm = {pte[7], pte[3], pte[2], pte[1]};
    return ST_OK;
  endfunction

  // Full walk for one slot key and page, as the privileged specification
  // describes it, with Svade and no Svpbmt or Svnapot.
  function automatic walk_result_t walk(pt_memory mem, int s1_mode, ppn_t s1_root, int s2_mode,
                                        ppn_t s2_root, bit [37:0] page);
    walk_result_t res;
    bit has_g = (s2_mode != MODE_BARE);
    int levels;
    int i;
    addr_t a;
    bit [63:0] pte_gpa;
    addr_t pte_addr;
    bit [63:0] pte;
    bit error;
    bit global_path;
    ppn_t ppn;
    ppn_t gppn;
    ppn_t hppn;
    int glevel;
    bit [3:0] gperm;
    int status;
    segment_t vs_seg;

    res.retry = 0;
    res.s1_status = ST_OK;
    res.s2_status = ST_OK;
    res.implicit = 0;
    res.gpa = '0;
    res.size = 0;
    res.ppn = '0;
    res.s1_perm = '0;
    res.s2_perm = '0;
    res.stages = {s1_mode != MODE_BARE, has_g};
    res.s1_level = 3;
    res.g_level = 3;

    // G stage only: the address is the guest-physical address
    if (s1_mode == MODE_BARE) begin
      res.gpa = {14'b0, page, 12'b0};
      res.s2_status = gstage(mem, s2_mode, s2_root, res.gpa, 0, -1, res, hppn, glevel, gperm);
      if (res.s2_status == ST_OK) begin
        res.ppn = hppn;
        res.size = size_of(glevel);
        res.s2_perm = gperm;
        res.g_level = glevel;
      end
      return res;
    end

    levels = (s1_mode == MODE_SV48) ? 4 : 3;
    a = addr_t'(s1_root) << 12;
    i = levels - 1;
    global_path = 0;
    forever begin
      pte_gpa = 64'(a) + 64'((page >> (9 * i)) & 38'h1FF) * 8;
      if (has_g) begin
        status = gstage(mem, s2_mode, s2_root, pte_gpa, 1, i, res, hppn, glevel, gperm);
        if (status != ST_OK) begin
          res.s1_status = status;
          res.implicit = (status == ST_GPF);
          res.gpa = pte_gpa;
          return res;
        end
        pte_addr = (addr_t'(hppn) << 12) | addr_t'(pte_gpa[11:0]);
      end else begin
        pte_addr = addr_t'(pte_gpa);
      end
      vs_seg.g = 0;
      vs_seg.first = res.reads.size();
      vs_seg.count = 1;
      vs_seg.gpa = pte_gpa;
      vs_seg.leaf_ok = 0;
      vs_seg.leaf_size = 0;
      vs_seg.vs_level = i;
      vs_seg.gpath = global_path;
      res.read_seg.push_back(res.segs.size());
      res.segs.push_back(vs_seg);
      res.reads.push_back(pte_addr);
      pte = mem.read(pte_addr, 1'b0, i, error);
      if (error) begin
        res.s1_status = ST_AF;
        return res;
      end
      if (!pte[0] || (!pte[1] && pte[2]) || pte[63:54] != 0) begin
        res.s1_status = ST_PF;
        return res;
      end
      global_path = global_path | pte[5];
      ppn = pte[53:10];
      if (pte[1] || pte[3]) break;
      if (pte[4] || pte[6] || pte[7]) begin
        res.s1_status = ST_PF;
        return res;
      end
      i = i - 1;
      if (i < 0) begin
        res.s1_status = ST_PF;
        return res;
      end
      a = addr_t'(ppn) << 12;
    end

    // first-stage leaf
    if (i > 0 && (ppn & ((ppn_t'(1) << (9 * i)) - 1)) != 0 || !pte[6]) begin
      res.s1_status = ST_PF;
      return res;
    end
    gppn = (ppn & ~((ppn_t'(1) << (9 * i)) - 1)) | (ppn_t'(page) & ((ppn_t'(1) << (9 * i)) - 1));
    res.s1_perm = {pte[7], global_path, pte[4], pte[3], pte[2], pte[1]};
    res.s1_level = i;
    if (!has_g) begin
      res.ppn  = gppn;
      res.size = size_of(i);
      return res;
    end

    // final guest-physical address
    res.gpa = {8'b0, gppn, 12'b0};
    res.s2_status = gstage(mem, s2_mode, s2_root, res.gpa, 0, -1, res, hppn, glevel, gperm);
    if (res.s2_status == ST_OK) begin
      res.ppn = hppn;
      res.size = size_of(glevel < i ? glevel : i);
      res.s2_perm = gperm;
      res.g_level = glevel;
    end
    return res;
  endfunction

endpackage
