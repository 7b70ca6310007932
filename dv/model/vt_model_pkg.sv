// Veldt-TLB reference model, page-table builder and scoreboard

// Classes share one file with the package, and the shared include brings
// parameters and fields that a given class does not use.
// verilator lint_off DECLFILENAME
// verilator lint_off UNUSEDPARAM
// verilator lint_off UNUSEDSIGNAL
package vt_model_pkg;

  `include "vt_defs.vh"

  // architectural MODE values of satp, vsatp and hgatp
  localparam bit [3:0] AMODE_BARE = 4'd0;
  localparam bit [3:0] AMODE_SV39 = 4'd8;
  localparam bit [3:0] AMODE_SV48 = 4'd9;

  // PTE flag bits
  localparam bit [7:0] FLAG_V = 8'h01;
  localparam bit [7:0] FLAG_R = 8'h02;
  localparam bit [7:0] FLAG_W = 8'h04;
  localparam bit [7:0] FLAG_X = 8'h08;
  localparam bit [7:0] FLAG_U = 8'h10;
  localparam bit [7:0] FLAG_G = 8'h20;
  localparam bit [7:0] FLAG_A = 8'h40;
  localparam bit [7:0] FLAG_D = 8'h80;

  // leaf sizes, also the RISC-V level of the leaf
  localparam int PG_4K = 0;
  localparam int PG_2M = 1;
  localparam int PG_1G = 2;
  localparam int PG_512G = 3;

  // table kinds
  localparam bit [1:0] TK_S1 = 2'd0;
  localparam bit [1:0] TK_VS = 2'd1;
  localparam bit [1:0] TK_G = 2'd2;

  // response lanes
  localparam int LANE_HIT = 0;
  localparam int LANE_WALK = 1;
  localparam int LANE_ANY = 2;

  // AXI responses
  localparam bit [1:0] RESP_OKAY = 2'b00;
  localparam bit [1:0] RESP_SLVERR = 2'b10;
  localparam bit [1:0] RESP_DECERR = 2'b11;

  typedef struct packed {
    bit v;
    bit [VMID_W-1:0] vmid;
    bit [ASID_W-1:0] asid;
    bit [3:0] s1_mode;
    bit [PPN_W-1:0] s1_ppn;
    bit [3:0] s2_mode;
    bit [PPN_W-1:0] s2_ppn;
  } vt_context_t;

  typedef struct packed {
    bit [1:0] acc;
    bit hlvx;
    bit priv;
    bit sum;
    bit mxr;
    bit vmxr;
  } vt_attr_t;

  typedef struct packed {
    bit [ST_W-1:0] status;
    bit [PPN_W-1:0] ppn;
    bit [SIZE_W-1:0] size;
    bit [P1_WIDTH-1:0] s1_perm;
    bit [P2_WIDTH-1:0] s2_perm;
    bit [SF_W-1:0] stages;
    bit [GPA_W-1:0] gpa;
    bit implicit;
  } vt_rsp_t;

  typedef struct packed {
    bit [FT_W-1:0] kind;
    bit addr_valid;
    bit [VPN_W-1:0] addr;
    bit asid_valid;
    bit [ASID_W-1:0] asid;
    bit vmid_valid;
    bit [VMID_W-1:0] vmid;
  } vt_fence_t;

  // A page table. The root is a host PPN for TK_S1 and TK_G, and a guest PPN
  // for TK_VS, whose pages live behind the G-stage table in g_mode/g_root.
  typedef struct packed {
    bit [1:0] kind;
    bit [3:0] mode;
    bit [PPN_W-1:0] root;
    bit [3:0] g_mode;
    bit [PPN_W-1:0] g_root;
  } vt_table_t;

  // one logged PTE write
  typedef struct packed {
    int unsigned seq;
    bit [1:0] kind;
    bit [VPN_W-1:0] vpn;
    int level;
    bit [PA_W-1:0] pa;
    bit [63:0] old_value;
    bit [63:0] new_value;
  } vt_change_t;

  // one AXI read, for round-trip measurement
  typedef struct packed {
    bit [AXI_ID_W-1:0] id;
    bit [PA_W-1:0] addr;
    longint unsigned ar_cycle;
    longint unsigned r_cycle;
    bit [1:0] resp;
  } vt_axi_read_t;

  // R beat placed for the reads of one word issued before ar_by, or for the
  // next of them only
  typedef struct packed {
    longint unsigned beat;
    longint unsigned ar_by;
    bit once;
  } vt_beat_t;

  // record of an accepted fence
  typedef struct packed {
    vt_fence_t   f;
    int unsigned version;
  } vt_fence_rec_t;

  // outstanding request
  typedef struct packed {
    bit [VPN_W-1:0] vpn;
    vt_context_t ctx;
    vt_attr_t attr;
    longint unsigned cycle;
  } vt_req_rec_t;

  // accepted fence, with its accept cycle and, once given, its acknowledge
  typedef struct packed {
    vt_fence_t f;
    longint unsigned cycle;
    bit acked;
    longint unsigned ack;
  } vt_fence_seen_t;

  // cycles from and to, both included
  typedef struct packed {
    longint unsigned from;
    longint unsigned to;
  } vt_span_t;

  // RETRY answer waiting for its check
  typedef struct packed {
    vt_req_rec_t req;
    int port;
    int lane;
    bit [ID_W-1:0] id;
    longint unsigned cycle;
  } vt_retry_rec_t;

  function automatic bit [63:0] make_pte(bit [PPN_W-1:0] ppn, bit [7:0] flags);
    return {10'd0, ppn, 2'b00, flags};
  endfunction

  function automatic vt_table_t bare_table();
    vt_table_t t;
    t = '0;
    t.kind = TK_G;
    return t;
  endfunction

  function automatic vt_context_t make_context(bit v, bit [VMID_W-1:0] vmid, bit [ASID_W-1:0] asid,
                                               vt_table_t s1, vt_table_t s2);
    vt_context_t c;
    c = '0;
    c.v = v;
    c.vmid = vmid;
    c.asid = asid;
    c.s1_mode = s1.mode;
    c.s1_ppn = s1.root;
    c.s2_mode = s2.mode;
    c.s2_ppn = s2.root;
    return c;
  endfunction

  function automatic vt_attr_t make_attr(bit [1:0] acc, bit priv, bit sum = 0, bit mxr = 0,
                                         bit vmxr = 0, bit hlvx = 0);
    vt_attr_t a;
    a.acc  = acc;
    a.hlvx = hlvx;
    a.priv = priv;
    a.sum  = sum;
    a.mxr  = mxr;
    a.vmxr = vmxr;
    return a;
  endfunction

  function automatic string status_name(bit [ST_W-1:0] status);
    case (status)
      ST_OK: return "OK";
      ST_PF: return "PF";
      ST_GPF: return "GPF";
      ST_AF: return "AF";
      ST_RETRY: return "RETRY";
      default: return $sformatf("ST%0d", status);
    endcase
  endfunction

  function automatic string rsp_text(vt_rsp_t r);
    case (r.status)
      ST_OK:
      return $sformatf(
          "OK ppn=%h size=%0d s1=%b s2=%b stages=%b", r.ppn, r.size, r.s1_perm, r.s2_perm, r.stages
      );
      ST_GPF: return $sformatf("GPF gpa=%h implicit=%0d", r.gpa, r.implicit);
      default: return status_name(r.status);
    endcase
  endfunction

  function automatic string context_text(vt_context_t c);
    return $sformatf(
        "ctx v=%0d vmid=%0d asid=%0d s1=%0d/%h s2=%0d/%h",
        c.v,
        c.vmid,
        c.asid,
        c.s1_mode,
        c.s1_ppn,
        c.s2_mode,
        c.s2_ppn
    );
  endfunction

  function automatic int levels_of(bit [3:0] mode);
    return (mode == AMODE_SV48) ? 4 : 3;
  endfunction

  // table index of vpn at a level; the root of a G-stage table takes two more bits
  function automatic bit [63:0] table_index(bit [VPN_W-1:0] vpn, int level, int levels,
                                            bit wide_root);
    bit [VPN_W-1:0] shifted;
    shifted = vpn >> (9 * level);
    if (wide_root && level == levels - 1) return 64'(shifted[10:0]);
    return 64'(shifted[8:0]);
  endfunction

  function automatic bit [63:0] pte_address(bit [PPN_W-1:0] table_ppn, bit [VPN_W-1:0] vpn,
                                            int level, int levels, bit wide_root);
    return {8'd0, table_ppn, 12'd0} + (table_index(vpn, level, levels, wide_root) << 3);
  endfunction

  function automatic bit pte_is_pointer(bit [63:0] pte);
    return pte[0] && pte[3:1] == 3'b000;
  endfunction

  function automatic bit pte_is_leaf(bit [63:0] pte);
    return pte[0] && (pte[1] || pte[3]);
  endfunction

  // PPN of the 4 KiB page inside a leaf of the given level
  function automatic bit [PPN_W-1:0] leaf_page(bit [63:0] pte, bit [VPN_W-1:0] vpn, int level);
    bit [PPN_W-1:0] mask;
    mask = (PPN_W'(1) << (9 * level)) - 1;
    return (pte[53:10] & ~mask) | (PPN_W'(vpn) & mask);
  endfunction

  // Sparse physical memory with a write log and AXI error map
  class vt_image;
    bit [63:0] words[bit [PA_W-4:0]];
    bit [1:0] error_resp[bit [PA_W-4:0]];
    int unsigned random_errors[bit [PA_W-4:0]];
    int unsigned history[bit [PA_W-4:0]][$];
    vt_change_t changes[$];
    int unsigned version;
    int unsigned baseline;

    function bit [63:0] read(bit [PA_W-1:0] pa);
      if (words.exists(pa[PA_W-1:3])) return words[pa[PA_W-1:3]];
      return 64'd0;
    endfunction

    function bit [63:0] read_at(bit [PA_W-1:0] pa, int unsigned at_version);
      bit [PA_W-4:0] word;
      word = pa[PA_W-1:3];
      if (at_version < version && history.exists(word)) begin
        foreach (history[word][k]) begin
          if (changes[history[word][k]].seq > at_version)
            return changes[history[word][k]].old_value;
        end
      end
      return read(pa);
    endfunction

    function void write(bit [PA_W-1:0] pa, bit [63:0] value, bit [1:0] kind = TK_S1,
                        bit [VPN_W-1:0] vpn = 0, int level = 0);
      vt_change_t c;
      version++;
      c.seq = version;
      c.kind = kind;
      c.vpn = vpn;
      c.level = level;
      c.pa = {pa[PA_W-1:3], 3'b000};
      c.old_value = read(pa);
      c.new_value = value;
      history[pa[PA_W-1:3]].push_back(changes.size());
      changes.push_back(c);
      words[pa[PA_W-1:3]] = value;
    endfunction

    function void poke(bit [PA_W-1:0] pa, bit [63:0] value);
      words[pa[PA_W-1:3]] = value;
    endfunction

    // The log up to here is dropped, so read_at is exact only from the
    // baseline on. Seal before traffic starts, never during it.
    function void seal();
      baseline = version;
      changes.delete();
      history.delete();
    endfunction

    function void set_error(bit [PA_W-1:0] pa, bit [1:0] resp);
      if (resp == RESP_OKAY) error_resp.delete(pa[PA_W-1:3]);
      else error_resp[pa[PA_W-1:3]] = resp;
    endfunction

    function void clear_errors();
      error_resp.delete();
    endfunction

    function void note_random_error(bit [PA_W-1:0] pa);
      if (random_errors.exists(pa[PA_W-1:3])) random_errors[pa[PA_W-1:3]]++;
      else random_errors[pa[PA_W-1:3]] = 1;
    endfunction
  endclass

  // Page-table builder over a vt_image
  class vt_pt_builder;
    vt_image image;
    bit [PPN_W-1:0] next_host;
    bit [PPN_W-1:0] guest_table_base;
    bit [PPN_W-1:0] next_guest[bit [PPN_W-1:0]];

    function new(vt_image memory, bit [PPN_W-1:0] host_base = 44'h80000,
                 bit [PPN_W-1:0] guest_base = 44'h7f000);
      image = memory;
      next_host = host_base;
      guest_table_base = guest_base;
    endfunction

    function bit [PPN_W-1:0] alloc_host(int unsigned pages = 1, int unsigned align = 1);
      bit [PPN_W-1:0] ppn;
      if (align > 1) next_host = ((next_host + PPN_W'(align) - 1) / PPN_W'(align)) * PPN_W'(align);
      ppn = next_host;
      next_host += PPN_W'(pages);
      return ppn;
    endfunction

    function bit [PPN_W-1:0] alloc_guest(vt_table_t g, int unsigned pages = 1,
                                         bit [7:0] flags = 8'hd7);
      bit [PPN_W-1:0] gppn;
      if (g.mode == AMODE_BARE) return alloc_host(pages);
      if (!next_guest.exists(g.root)) next_guest[g.root] = guest_table_base;
      gppn = next_guest[g.root];
      next_guest[g.root] += PPN_W'(pages);
      for (int unsigned k = 0; k < pages; k++) map(g, VPN_W'(gppn + k), alloc_host(), flags);
      return gppn;
    endfunction

    function vt_table_t new_s1(bit [3:0] mode);
      vt_table_t t;
      t = '0;
      t.kind = TK_S1;
      t.mode = mode;
      if (mode != AMODE_BARE) t.root = alloc_host();
      return t;
    endfunction

    function vt_table_t new_g(bit [3:0] mode);
      vt_table_t t;
      t = '0;
      t.kind = TK_G;
      t.mode = mode;
      if (mode != AMODE_BARE) t.root = alloc_host(4, 4);
      return t;
    endfunction

    function vt_table_t new_vs(bit [3:0] mode, vt_table_t g);
      vt_table_t t;
      t = '0;
      t.kind = TK_VS;
      t.mode = mode;
      t.g_mode = g.mode;
      t.g_root = g.root;
      if (mode != AMODE_BARE) t.root = alloc_guest(g);
      return t;
    endfunction

    function vt_table_t g_of(vt_table_t t);
      vt_table_t g;
      g = bare_table();
      g.mode = t.g_mode;
      g.root = t.g_root;
      return g;
    endfunction

    function bit [PA_W-1:0] host_addr(vt_table_t g, bit [63:0] gpa);
      bit [PPN_W-1:0] table_ppn;
      bit [63:0] addr;
      bit [63:0] pte;
      int levels;
      if (g.mode == AMODE_BARE) return gpa[PA_W-1:0];
      levels = levels_of(g.mode);
      table_ppn = g.root;
      for (int i = levels - 1; i >= 0; i--) begin
        addr = pte_address(table_ppn, VPN_W'(gpa >> 12), i, levels, 1);
        pte  = image.read(addr[PA_W-1:0]);
        if (pte_is_leaf(pte)) return {leaf_page(pte, VPN_W'(gpa >> 12), i), gpa[11:0]};
        if (!pte_is_pointer(pte)) break;
        table_ppn = pte[53:10];
      end
      $error("vt_pt_builder: guest address %h is not mapped by the G-stage table at %h", gpa,
             g.root);
      return 0;
    endfunction

    // host address of an address in the table's own space
    function bit [PA_W-1:0] table_host(vt_table_t t, bit [63:0] addr);
      if (t.kind == TK_VS) return host_addr(g_of(t), addr);
      return addr[PA_W-1:0];
    endfunction

    function bit [PPN_W-1:0] new_table_page(vt_table_t t);
      if (t.kind == TK_VS) return alloc_guest(g_of(t));
      return alloc_host();
    endfunction

    // Write one PTE, creating missing tables above it. A new subtree is
    // written bottom-up and linked last, so no walk sees a half-built path.
    function void install(vt_table_t t, bit [VPN_W-1:0] vpn, int level, bit [63:0] value);
      bit [63:0] plan_addr[$];
      bit [63:0] plan_value[$];
      int plan_level[$];
      bit [PPN_W-1:0] table_ppn;
      bit [PPN_W-1:0] fresh;
      bit [63:0] addr;
      bit [63:0] pte;
      bit creating;
      int levels;

      if (t.mode == AMODE_BARE) begin
        $error("vt_pt_builder: no table for a Bare stage");
        return;
      end
      levels = levels_of(t.mode);
      if (level >= levels) begin
        $error("vt_pt_builder: level %0d does not exist in mode %0d", level, t.mode);
        return;
      end

      table_ppn = t.root;
      creating  = 0;
      for (int i = levels - 1; i > level; i--) begin
        addr = pte_address(table_ppn, vpn, i, levels, t.kind == TK_G);
        pte  = creating ? 64'd0 : image.read(table_host(t, addr));
        if (!creating && pte_is_pointer(pte)) begin
          table_ppn = pte[53:10];
        end else begin
          creating = 1;
          fresh = new_table_page(t);
          plan_addr.push_back(addr);
          plan_value.push_back(make_pte(fresh, FLAG_V));
          plan_level.push_back(i);
          table_ppn = fresh;
        end
      end
      plan_addr.push_back(pte_address(table_ppn, vpn, level, levels, t.kind == TK_G));
      plan_value.push_back(value);
      plan_level.push_back(level);

      // a G-stage superpage over the guest pages that hold VS tables
      if (t.kind == TK_G && level > 0 && pte_is_leaf(value) && next_guest.exists(t.root)) begin
        bit [VPN_W-1:0] first;
        bit [VPN_W-1:0] last;
        first = VPN_W'(guest_table_base) >> (9 * level);
        last  = VPN_W'(next_guest[t.root] - 1) >> (9 * level);
        if ((vpn >> (9 * level)) >= first && (vpn >> (9 * level)) <= last)
          $warning(
              "vt_pt_builder: G-stage leaf at %h (level %0d) covers VS table pages", vpn, level
          );
      end

      for (int k = plan_addr.size() - 1; k >= 0; k--) begin
        image.write(table_host(t, plan_addr[k]), plan_value[k], t.kind, vpn, plan_level[k]);
      end
    endfunction

    function void map(vt_table_t t, bit [VPN_W-1:0] vpn, bit [PPN_W-1:0] ppn, bit [7:0] flags,
                      int size = PG_4K);
      install(t, vpn, size, make_pte(ppn, flags));
    endfunction

    function void unmap(vt_table_t t, bit [VPN_W-1:0] vpn, int size = PG_4K);
      bit [63:0] addr;
      addr = pte_addr(t, vpn, size);
      if (addr != '1) image.write(table_host(t, addr), 64'd0, t.kind, vpn, size);
    endfunction

    function void protect(vt_table_t t, bit [VPN_W-1:0] vpn, bit [7:0] flags, int size = PG_4K);
      bit [63:0] addr;
      bit [63:0] pte;
      addr = pte_addr(t, vpn, size);
      if (addr == '1) return;
      pte = image.read(table_host(t, addr));
      image.write(table_host(t, addr), {pte[63:8], flags}, t.kind, vpn, size);
    endfunction

    function void write_pte(vt_table_t t, bit [VPN_W-1:0] vpn, int level, bit [63:0] value);
      install(t, vpn, level, value);
    endfunction

    function bit [63:0] read_pte(vt_table_t t, bit [VPN_W-1:0] vpn, int level);
      bit [63:0] addr;
      addr = pte_addr(t, vpn, level);
      if (addr == '1) return 64'd0;
      return image.read(table_host(t, addr));
    endfunction

    // all ones when the path to that level does not exist
    function bit [63:0] pte_addr(vt_table_t t, bit [VPN_W-1:0] vpn, int level);
      bit [PPN_W-1:0] table_ppn;
      bit [63:0] pte;
      int levels;
      levels = levels_of(t.mode);
      table_ppn = t.root;
      for (int i = levels - 1; i > level; i--) begin
        pte = image.read(table_host(t, pte_address(table_ppn, vpn, i, levels, t.kind == TK_G)));
        if (!pte_is_pointer(pte)) return '1;
        table_ppn = pte[53:10];
      end
      return pte_address(table_ppn, vpn, level, levels, t.kind == TK_G);
    endfunction
  endclass

  // Expected outcome of one request
  class vt_expect;
    vt_rsp_t rsp;
    int lane;
    int reads;
    bit cacheable;
    bit global_leaf;
    bit splinter;
    int s1_size;
    int s2_size;
    bit [PA_W-1:0] path[$];

    function new();
      rsp = '0;
      reads = 0;
      lane = LANE_WALK;
      s1_size = -1;
      s2_size = -1;
    endfunction

    // The permissions of an absent stage are not specified, except that an
    // identity answer carries none.
    function bit accepts(vt_rsp_t got);
      bit identity;
      if (got.status != rsp.status) return 0;
      identity = rsp.stages == 2'b00;
      case (rsp.status)
        ST_OK: begin
          if (got.ppn != rsp.ppn || got.size != rsp.size || got.stages != rsp.stages) return 0;
          if ((identity || rsp.stages[SF_S1]) && got.s1_perm != rsp.s1_perm) return 0;
          if ((identity || rsp.stages[SF_S2]) && got.s2_perm != rsp.s2_perm) return 0;
          return 1;
        end
        ST_GPF:  return got.gpa == rsp.gpa && got.implicit == rsp.implicit;
        default: return 1;
      endcase
    endfunction

    function bit lane_ok(int got_lane);
      return lane == LANE_ANY || lane == got_lane;
    endfunction

    function string show();
      string lane_name;
      lane_name = (lane == LANE_HIT) ? "hit" : (lane == LANE_WALK) ? "walk" : "any";
      return $sformatf("%s (%s lane, %0d reads)", rsp_text(rsp), lane_name, reads);
    endfunction
  endclass

  // Transaction-level translation model
  class vt_ref_model;
    vt_image image;
    bit hyp;

    function new(vt_image memory, bit hyp_build = 1);
      image = memory;
      hyp   = hyp_build;
    endfunction

    // one PTE read; returns 0 on an AXI error
    function bit fetch(bit [63:0] pa, int at_version, vt_expect e, output bit [63:0] pte);
      bit [PA_W-1:0] addr;
      addr = pa[PA_W-1:0];
      e.reads++;
      e.path.push_back(addr);
      pte = (at_version < 0) ? image.read(addr) : image.read_at(addr, at_version);
      return !image.error_resp.exists(addr[PA_W-1:3]);
    endfunction

    // common structural checks of one PTE at a level; 1 = well formed
    function bit pte_ok(bit [63:0] pte, int level, bit g_stage);
      if (!pte[0]) return 0;
      if (pte[2] && !pte[1]) return 0;
      if (pte[63:54] != 0) return 0;
      if (pte_is_pointer(pte)) return level > 0 && pte[7:6] == 2'b00 && !pte[4];
      if (level > 0 && (pte[53:10] & ((PPN_W'(1) << (9 * level)) - 1)) != 0) return 0;
      if (!pte[6]) return 0;
      if (g_stage && !pte[4]) return 0;
      return 1;
    endfunction

    // G-stage translation of one guest-physical address
    function bit [WST_W-1:0] g_walk(vt_context_t ctx, bit [63:0] gpa, int at_version, vt_expect e,
                                    output bit [63:0] leaf, output int leaf_level);
      int levels;
      bit [PPN_W-1:0] table_ppn;
      bit [63:0] pte;
      levels = levels_of(ctx.s2_mode);
      leaf = 0;
      leaf_level = 0;
      if ((gpa >> ((levels == 4) ? 50 : 41)) != 0) return WST_GPF;
      table_ppn = ctx.s2_ppn;
      for (int i = levels - 1; i >= 0; i--) begin
        if (!fetch(pte_address(table_ppn, VPN_W'(gpa >> 12), i, levels, 1), at_version, e, pte))
          return WST_AF;
        if (!pte_ok(pte, i, 1)) return WST_GPF;
        if (pte_is_leaf(pte)) begin
          leaf = pte;
          leaf_level = i;
          return WST_OK;
        end
        table_ppn = pte[53:10];
      end
      return WST_GPF;
    endfunction

    function bit s1_allows(bit [63:0] pte, vt_attr_t attr, bit v);
      bit emxr;
      emxr = attr.mxr | (v & attr.vmxr);
      if (!attr.priv && !pte[4]) return 0;
      if (attr.priv && pte[4] && (attr.acc == ACC_FETCH || !attr.sum)) return 0;
      case (attr.acc)
        ACC_FETCH: return pte[3];
        ACC_LOAD:  return attr.hlvx ? pte[3] : (pte[1] || (pte[3] && emxr));
        default:   return pte[2] && pte[7];
      endcase
    endfunction

    function bit s2_allows(bit [63:0] pte, vt_attr_t attr);
      case (attr.acc)
        ACC_FETCH: return pte[3];
        ACC_LOAD:  return attr.hlvx ? pte[3] : (pte[1] || (pte[3] && attr.mxr));
        default:   return pte[2] && pte[7];
      endcase
    endfunction

    function vt_expect translate(vt_context_t ctx, bit [VPN_W-1:0] vpn, vt_attr_t attr,
                                 int at_version = -1);
      vt_expect e;
      bit v;
      bit s1_on;
      bit s2_on;
      bit [WST_W-1:0] s1_status;
      bit [WST_W-1:0] s2_status;
      bit [63:0] s1_leaf;
      bit [63:0] s2_leaf;
      bit [63:0] pte;
      bit [63:0] pte_gpa;
      bit [63:0] g_leaf;
      bit [63:0] final_gpa;
      bit [PPN_W-1:0] table_ppn;
      bit [PA_W-1:0] host;
      int s1_level;
      int s2_level;
      int g_level;
      int levels;
      int size;
      bit global_path;

      e = new();
      global_path = 0;
      v = hyp && ctx.v;
      s1_on = ctx.s1_mode != AMODE_BARE;
      s2_on = v && ctx.s2_mode != AMODE_BARE;
      e.rsp.stages = {s1_on, s2_on};

      // identity
      if (!s1_on && !s2_on) begin
        e.lane = LANE_HIT;
        e.rsp.stages = 2'b00;
        if (vpn[VPN_W-1:PPN_W] != 0) begin
          e.rsp.status = ST_AF;
        end else begin
          e.rsp.status = ST_OK;
          e.rsp.ppn = vpn[PPN_W-1:0];
          e.rsp.size = SIZE_4K;
        end
        return e;
      end

      // address range
      if (s1_on) begin
        bit [VPN_W-1:0] upper;
        upper = (ctx.s1_mode == AMODE_SV48) ? (vpn >> 35) : (vpn >> 26);
        if (upper != 0 && upper != ((ctx.s1_mode == AMODE_SV48) ? 52'h1ffff : 52'h3ffffff)) begin
          e.lane = LANE_HIT;
          e.rsp.status = ST_PF;
          return e;
        end
      end else if ((vpn >> ((ctx.s2_mode == AMODE_SV48) ? 38 : 29)) != 0) begin
        e.lane = LANE_HIT;
        e.rsp.status = ST_GPF;
        e.rsp.gpa = {vpn, 12'd0};
        return e;
      end

      // first stage
      s1_status = WST_OK;
      s1_leaf   = 0;
      s1_level  = 0;
      if (s1_on) begin
        levels = levels_of(ctx.s1_mode);
        table_ppn = ctx.s1_ppn;
        s1_status = WST_PF;
        for (int i = levels - 1; i >= 0; i--) begin
          pte_gpa = pte_address(table_ppn, vpn, i, levels, 0);
          if (s2_on) begin
            bit [WST_W-1:0] g_status;
            g_status = g_walk(ctx, pte_gpa, at_version, e, g_leaf, g_level);
            if (g_status == WST_OK && !g_leaf[1]) g_status = WST_GPF;
            if (g_status != WST_OK) begin
              s1_status = g_status;
              e.rsp.gpa = pte_gpa;
              e.rsp.implicit = 1;
              break;
            end
            host = {leaf_page(g_leaf, VPN_W'(pte_gpa >> 12), g_level), pte_gpa[11:0]};
          end else begin
            host = pte_gpa[PA_W-1:0];
          end
          if (!fetch({8'd0, host}, at_version, e, pte)) begin
            s1_status = WST_AF;
            break;
          end
          if (!pte_ok(pte, i, 0)) break;
          global_path |= pte[5];
          if (pte_is_leaf(pte)) begin
            s1_status = WST_OK;
            s1_leaf   = pte;
            s1_level  = i;
            break;
          end
          table_ppn = pte[53:10];
        end
        final_gpa = {8'd0, leaf_page(s1_leaf, vpn, s1_level), 12'd0};
        e.s1_size = s1_level;
      end else begin
        final_gpa = {vpn, 12'd0};
      end

      // G stage of the final address
      s2_status = WST_OK;
      s2_leaf   = 0;
      s2_level  = 3;
      if (s1_status == WST_OK && s2_on) begin
        s2_status = g_walk(ctx, final_gpa, at_version, e, s2_leaf, s2_level);
        e.s2_size = s2_level;
      end

      // outcome
      e.cacheable = s1_status == WST_OK && s2_status == WST_OK;
      if (s1_status != WST_OK) begin
        e.rsp.status = (s1_status == WST_AF) ? ST_AF : (s1_status == WST_GPF) ? ST_GPF : ST_PF;
        if (s1_status != WST_GPF) begin
          e.rsp.gpa = 0;
          e.rsp.implicit = 0;
        end
        return e;
      end
      if (s1_on && !s1_allows(s1_leaf, attr, v)) begin
        e.rsp.status = ST_PF;
        e.lane = e.cacheable ? LANE_ANY : LANE_WALK;
        return e;
      end
      if (s2_status != WST_OK) begin
        e.rsp.status = (s2_status == WST_AF) ? ST_AF : ST_GPF;
        if (s2_status == WST_GPF) e.rsp.gpa = {final_gpa[63:12], 12'd0};
        return e;
      end
      if (s2_on && !s2_allows(s2_leaf, attr)) begin
        e.rsp.status = ST_GPF;
        e.rsp.gpa = {final_gpa[63:12], 12'd0};
        return e;
      end

      // combined translation
      size = s1_on ? s1_level : 3;
      if (s2_on && s2_level < size) size = s2_level;
      if (size > PG_1G) size = PG_1G;
      e.splinter = s1_on && size < s1_level;
      e.global_leaf = s1_on && global_path;
      e.lane = LANE_ANY;
      e.rsp.status = ST_OK;
      e.rsp.size = SIZE_W'(size);
      e.rsp.ppn = s2_on ? leaf_page(s2_leaf, VPN_W'(final_gpa >> 12), s2_level) :
          final_gpa[12+:PPN_W];
      if (s1_on) e.rsp.s1_perm = {s1_leaf[7], global_path, s1_leaf[4:1]};
      if (s2_on) e.rsp.s2_perm = {s2_leaf[7], s2_leaf[3:1]};
      return e;
    endfunction
  endclass

  // Response checker with page-table change windows
  class vt_scoreboard;
    vt_ref_model model;
    int unsigned checked;
    int unsigned errors;
    int unsigned retries;
    int unsigned old_accepted;
    int unsigned fence_violations;
    int unsigned global_accepted;
    int unsigned hits;
    int unsigned walk_answers;
    int unsigned faults;
    int unsigned verbose;
    int unsigned max_messages;
    int unsigned closed_before;
    vt_req_rec_t pending[int];
    vt_context_t contexts[$];
    bit context_seen[vt_context_t];
    vt_fence_rec_t fences[$];
    vt_fence_rec_t fence_open[$];

    // RETRY rules: fences since reset, contexts that take a slot, and the
    // walk-lane answers that may have left a split page in a context
    int unsigned retries_fence;
    int unsigned retries_slots;
    int unsigned retry_errors;
    int unsigned retries_late;
    vt_fence_seen_t fence_log[$];
    vt_retry_rec_t retry_wait[$];
    bit slot_keys[vt_context_t];
    longint unsigned split_marks[vt_context_t][$];
    longint unsigned global_split_marks[bit [VMID_W:0]][$];

    // Slot-table retirements. holder_use keeps every context that may hold a
    // slot with the cycle of its last accepted request. A fence that retires
    // the context removes it, a slot-table retirement does not, so the map
    // is an upper bound of the slots held. retire_open and retire_spans give
    // the cycles in which the slot table may have retired a context, and
    // no_slot_at the accept cycles in which every slot may have been taken.
    longint unsigned holder_use[vt_context_t];
    longint unsigned ready_bound[vt_context_t];
    longint unsigned retire_open[vt_context_t];
    vt_span_t retire_spans[vt_context_t][$];
    bit no_slot_at[longint unsigned];
    int unsigned retires_no_slot;

    function new(vt_ref_model reference_model);
      model   = reference_model;
      verbose = 0;
      if (!$value$plusargs("VT_SB_VERBOSE=%d", verbose)) verbose = 0;
      max_messages = 20;
    endfunction

    function void fail(string text);
      errors++;
      if (errors <= max_messages) $error("vt_scoreboard: %s", text);
    endfunction

    function void request(int port, bit [ID_W-1:0] id, bit [VPN_W-1:0] vpn, vt_context_t ctx,
                          vt_attr_t attr, longint unsigned cycle);
      int key;
      key = port * PEND + int'(id);
      if (verbose > 1)
        $display("vt_scoreboard: cycle %0d port %0d id %0d accepted, vpn %h", cycle, port, id, vpn);
      if (pending.exists(key))
        fail($sformatf("port %0d id %0d accepted again while outstanding", port, id));
      pending[key] = '{vpn: vpn, ctx: ctx, attr: attr, cycle: cycle};
      if (takes_slot(ctx)) begin
        slot_keys[slot_key(ctx)] = 1;
        slot_use(slot_key(ctx), cycle);
      end
      settle(cycle);
      if (!context_seen.exists(ctx)) begin
        context_seen[ctx] = 1;
        contexts.push_back(ctx);
      end
    endfunction

    // What a fence orders (interface specification, fence port): without an
    // address every first-stage PTE, with an address the first-stage leaf
    // PTEs that map it, and hfence.gvma every G-stage PTE. A fence that names
    // an ASID leaves global mappings unordered. A change is taken as a leaf
    // change when the old entry is a leaf, or is invalid and the new one a leaf.
    function bit orders(vt_fence_t f, vt_change_t c, bit old_global);
      int span;
      if (f.kind == FT_HGVMA) return c.kind == TK_G;
      if (c.kind == TK_G) return 0;
      if (f.asid_valid && old_global) return 0;
      if (!f.addr_valid) return 1;
      if (pte_is_pointer(c.old_value)) return 0;
      if (!pte_is_leaf(c.old_value) && !pte_is_leaf(c.new_value)) return 0;
      span = 9 * c.level;
      return (f.addr >> span) == (c.vpn >> span);
    endfunction

    function bit context_covered(vt_fence_t f, vt_context_t ctx);
      bit v;
      v = model.hyp && ctx.v;
      case (f.kind)
        FT_SFENCE: return !v && (!f.asid_valid || f.asid == ctx.asid);
        FT_HVVMA:  return v && f.vmid == ctx.vmid && (!f.asid_valid || f.asid == ctx.asid);
        FT_HGVMA:  return v && (!f.vmid_valid || f.vmid == ctx.vmid);
        default:   return 0;
      endcase
    endfunction

    function bit closed(vt_change_t c, vt_context_t ctx, bit old_global);
      foreach (fences[k]) begin
        if (fences[k].version >= c.seq && context_covered(fences[k].f, ctx) &&
            orders(fences[k].f, c, old_global))
          return 1;
      end
      return 0;
    endfunction

    // The slot table key: with V=0 the block ignores the G-stage fields
    function vt_context_t slot_key(vt_context_t c);
      vt_context_t k;
      k = c;
      if (!(model.hyp && c.v)) begin
        k.v = 0;
        k.vmid = 0;
        k.s2_mode = 0;
        k.s2_ppn = 0;
      end
      k.s1_ppn = (k.s1_mode == AMODE_BARE) ? 0 : k.s1_ppn;
      return k;
    endfunction

    function bit takes_slot(vt_context_t c);
      return c.s1_mode != AMODE_BARE || (model.hyp && c.v && c.s2_mode != AMODE_BARE);
    endfunction

    // The slot table retires a LIVE slot when a new context finds every slot
    // LIVE or reserved, or ahead of time while 15 slots are LIVE, and then it
    // takes the least recently used one. Nothing else at the ports says when,
    // so we allow it for any holder in the first case, and in the second for
    // a holder that 14 other holders have used since its own last request.
    function void slot_use(vt_context_t key, longint unsigned cycle);
      int others;
      others = holder_use.num() - (holder_use.exists(key) ? 1 : 0);
      if (others >= SLOTS) begin
        no_slot_at[cycle] = 1;
        foreach (holder_use[k]) if (k != key) retire_spans[k].push_back('{from: cycle, to: cycle});
      end
      // The slot table skips the slot of the lookup it serves, so a
      // retirement of this context ends in the cycle before its use.
      if (retire_open.exists(key)) begin
        if (retire_open[key] < cycle) retire_spans[key].push_back('{from: retire_open[key], to: cycle - 1});
        retire_open.delete(key);
      end
      holder_use[key] = cycle;
      if (verbose > 0) $display("vt_scoreboard: cycle %0d slot use %s, %0d may hold a slot", cycle,
                                context_text(key), holder_use.num());
      slot_review(cycle);
    endfunction

    // A context is also used when the slot it waits for becomes ready, which
    // the ports do not show. That happens after one of its requests was
    // accepted and before that request's walk answer, so a context with a
    // request outstanding counts as used now, and one whose walk was
    // answered as used at the answer.
    function longint unsigned use_bound(vt_context_t key, bit waiting[vt_context_t],
                                        longint unsigned cycle);
      longint unsigned bound;
      bound = holder_use[key];
      if (ready_bound.exists(key) && ready_bound[key] > bound) bound = ready_bound[key];
      if (waiting.exists(key)) bound = cycle;
      return bound;
    endfunction

    function void slot_review(longint unsigned cycle);
      int newer;
      bit may_retire;
      bit waiting[vt_context_t];
      foreach (pending[k]) if (takes_slot(pending[k].ctx)) waiting[slot_key(pending[k].ctx)] = 1;
      foreach (holder_use[k]) begin
        may_retire = 0;
        if (holder_use.num() >= SLOTS - 1) begin
          newer = 0;
          foreach (holder_use[j])
            if (j != k && use_bound(j, waiting, cycle) > holder_use[k]) newer++;
          may_retire = newer >= SLOTS - 2;
        end
        if (may_retire && !retire_open.exists(k)) retire_open[k] = cycle;
        if (!may_retire && retire_open.exists(k)) begin
          retire_spans[k].push_back('{from: retire_open[k], to: cycle});
          retire_open.delete(k);
        end
      end
      foreach (retire_open[k]) begin
        if (!holder_use.exists(k)) begin
          retire_spans[k].push_back('{from: retire_open[k], to: cycle});
          retire_open.delete(k);
        end
      end
    endfunction

    // A fence without an address, or hfence.gvma, retires the slots of the
    // contexts it covers. A context with a request outstanding may wait on a
    // reserved slot, which keeps its reservation, so it stays in the map. So
    // does a context with a request accepted in the fence's own cycle, since
    // the order of the two calls is free.
    function void slot_fence(vt_fence_t f, longint unsigned cycle);
      vt_context_t gone[$];
      bit waiting[vt_context_t];
      if (f.addr_valid && f.kind != FT_HGVMA) return;
      foreach (pending[k]) waiting[slot_key(pending[k].ctx)] = 1;
      foreach (holder_use[k])
        if (holder_use[k] < cycle && context_covered(f, k) && !waiting.exists(k)) gone.push_back(k);
      foreach (gone[k]) holder_use.delete(gone[k]);
      slot_review(cycle);
    endfunction

    // The slot-table view behind a RETRY that the rules refuse
    function void slot_dump(vt_retry_rec_t r);
      vt_context_t key;
      key = slot_key(r.req.ctx);
      $display("vt_scoreboard: slot view now: %0d may hold a slot", holder_use.num());
      foreach (holder_use[k])
        $display("vt_scoreboard:   %s last request %0d%s", context_text(k), holder_use[k],
                 k == key ? " (this context)" : "");
      if (retire_spans.exists(key))
        foreach (retire_spans[key][j])
          $display("vt_scoreboard:   this context retirable %0d to %0d", retire_spans[key][j].from,
                   retire_spans[key][j].to);
      foreach (fence_log[j])
        if (fence_log[j].cycle + 3000 > r.req.cycle)
          $display("vt_scoreboard:   fence at %0d: %s addr %0d asid %0d/%0d", fence_log[j].cycle,
                   fence_log[j].f.kind == FT_SFENCE ? "sfence" : fence_log[j].f.kind == FT_HVVMA ?
                   "hvvma" : "hgvma", fence_log[j].f.addr_valid, fence_log[j].f.asid_valid,
                   fence_log[j].f.asid);
    endfunction

    function bit slot_retired_between(vt_context_t ctx, longint unsigned from, longint unsigned to);
      vt_context_t key;
      key = slot_key(ctx);
      if (retire_open.exists(key) && retire_open[key] <= to) return 1;
      if (retire_spans.exists(key))
        foreach (retire_spans[key][k])
          if (retire_spans[key][k].from <= to && retire_spans[key][k].to >= from) return 1;
      return 0;
    endfunction

    // The region of an address fence: VPN bits 37 down to 18 (Sv39) or 27
    // (Sv48), the naturally aligned block of the largest first-stage page
    function bit in_region(vt_context_t ctx, bit [VPN_W-1:0] vpn, bit [VPN_W-1:0] addr);
      int low;
      if (ctx.s1_mode == AMODE_BARE) return 0;
      low = (ctx.s1_mode == AMODE_SV48) ? 27 : 18;
      return ((vpn ^ addr) & (((VPN_W'(1) << 38) - 1) >> low << low)) == 0;
    endfunction

    function bit [VMID_W:0] group_of(vt_context_t ctx);
      return (model.hyp && ctx.v) ? {1'b1, ctx.vmid} : '0;
    endfunction

    // The context may hold a split page at a fence accepted in cycle at: a
    // walk-lane answer of a split translation to it (or, global, to its V
    // and VMID) in at+2 or earlier, and no fence without an address and no
    // hfence.gvma that covers it since
    function bit may_hold_split(vt_context_t ctx, longint unsigned at);
      longint unsigned marks[$];
      longint signed cleared;
      vt_context_t key;
      key = slot_key(ctx);
      if (split_marks.exists(key)) marks = split_marks[key];
      if (ctx.s1_mode != AMODE_BARE && global_split_marks.exists(group_of(ctx)))
        foreach (global_split_marks[group_of(ctx)][j]) marks.push_back(global_split_marks[group_of(ctx)][j]);
      if (marks.size() == 0) return 0;
      cleared = -1;
      foreach (fence_log[j]) begin
        if (fence_log[j].cycle >= at) break;
        if (!context_covered(fence_log[j].f, ctx)) continue;
        if (!fence_log[j].f.addr_valid || fence_log[j].f.kind == FT_HGVMA)
          cleared = longint'(fence_log[j].cycle);
      end
      foreach (marks[m]) if (longint'(marks[m]) > cleared && marks[m] <= at + 2) return 1;
      return 0;
    endfunction

    // RETRY allowed by a fence accepted in cycle at, for an exposed request
    function bit fence_allows(vt_fence_t f, longint unsigned at, vt_context_t ctx,
                              bit [VPN_W-1:0] vpn);
      if (!context_covered(f, ctx)) return 0;
      if (!f.addr_valid || f.kind == FT_HGVMA) return 1;
      if (in_region(ctx, vpn, f.addr)) return 1;
      return may_hold_split(ctx, at);
    endfunction

    function string fence_name(vt_fence_t f);
      string kind;
      kind = (f.kind == FT_SFENCE) ? "sfence.vma" : (f.kind == FT_HVVMA) ? "hfence.vvma" :
          "hfence.gvma";
      return $sformatf(
          "%s addr %s asid %s vmid %s",
          kind,
          f.addr_valid ? $sformatf(
              "%h", f.addr
          ) : "-",
          f.asid_valid ? $sformatf(
              "%0d", f.asid
          ) : "-",
          f.vmid_valid ? $sformatf(
              "%0d", f.vmid
          ) : "-"
      );
    endfunction

    function string from_p(longint unsigned at, longint unsigned p);
      longint offset;
      offset = longint'(at) - longint'(p);
      if (offset == 0) return "P";
      return (offset > 0) ? $sformatf("P+%0d", offset) : $sformatf("P%0d", offset);
    endfunction

    // A RETRY that a fence's form allows, given in the cycle of its
    // acknowledge or later. Every one is printed, beyond the usual cap.
    function void late_retry(vt_retry_rec_t r, vt_fence_seen_t s);
      errors++;
      retry_errors++;
      retries_late++;
      $display(
          "ERROR vt_scoreboard cycle %0d: %s accepted in cycle P=%0d, fence_ack in %s: walk-lane RETRY in %s (cycle %0d) to port %0d id %0d vpn %h accepted in %s (cycle %0d) %s, %0d contexts may hold a slot",
          r.cycle, fence_name(s.f), s.cycle, from_p(s.ack, s.cycle), from_p(r.cycle, s.cycle),
          r.cycle, r.port, r.id, r.req.vpn, from_p(r.req.cycle, s.cycle), r.req.cycle,
          context_text(r.req.ctx), holder_use.num());
    endfunction

    // A RETRY is allowed only as the interface specification lists: on the
    // walk lane for a request exposed to a fence (accepted no later than P+2
    // and not answered before P) that the fence's form allows, before the
    // fence's acknowledge, and on either lane once enough contexts take slots
    // for the slot table to retire one.
    function void check_retry(vt_retry_rec_t r);
      string where;
      int late;
      where = $sformatf("port %0d id %0d %s lane at cycle %0d vpn %h %s", r.port, r.id,
                        r.lane == LANE_HIT ? "hit" : "walk", r.cycle, r.req.vpn,
                        context_text(r.req.ctx));
      if (!takes_slot(r.req.ctx)) begin
        retry_errors++;
        fail($sformatf("%s: RETRY for a context that holds no slot", where));
        return;
      end
      if (r.lane == LANE_HIT && no_slot_at.exists(r.req.cycle)) begin
        retires_no_slot++;
        retries_slots++;
        return;
      end
      if (r.lane == LANE_WALK && slot_retired_between(r.req.ctx, r.req.cycle, r.cycle)) begin
        retries_slots++;
        return;
      end
      if (r.lane == LANE_WALK) begin
        // newest fence first, back to the first one the request missed
        late = -1;
        for (int k = fence_log.size() - 1; k >= 0; k--) begin
          if (fence_log[k].cycle > r.cycle) continue;
          if (r.req.cycle > fence_log[k].cycle + 2) break;
          if (!fence_allows(fence_log[k].f, fence_log[k].cycle, r.req.ctx, r.req.vpn)) continue;
          if (fence_log[k].acked && fence_log[k].ack <= r.cycle) begin
            if (late < 0) late = k;
            continue;
          end
          retries_fence++;
          return;
        end
        if (late >= 0) begin
          late_retry(r, fence_log[late]);
          return;
        end
      end
      retry_errors++;
      fail($sformatf("%s: RETRY that no fence and no slot retirement allows (accepted at cycle %0d, %0d contexts took slots, %0d may hold one)",
                     where, r.req.cycle, slot_keys.num(), holder_use.num()));
      if (retry_errors <= 4) slot_dump(r);
    endfunction

    // RETRY answers wait three cycles, so that every fence and answer that
    // bears on them has been reported
    function void settle(longint unsigned now);
      while (retry_wait.size() != 0 && retry_wait[0].cycle + 3 < now)
        check_retry(retry_wait.pop_front());
    endfunction

    function void settle_all();
      while (retry_wait.size() != 0) check_retry(retry_wait.pop_front());
    endfunction

    // A walk-lane answer of a page whose first-stage leaf is larger than the
    // translation's size may leave a split page, in every context of its V
    // and VMID with a first stage when the leaf is global
    function void note_split(vt_context_t ctx, vt_expect e, longint unsigned cycle);
      if (!e.cacheable || e.s1_size < 1) return;
      if (e.s1_size != PG_512G && (e.s2_size < 0 || e.s2_size >= e.s1_size)) return;
      split_marks[slot_key(ctx)].push_back(cycle);
      if (e.global_leaf) global_split_marks[group_of(ctx)].push_back(cycle);
    endfunction

    function bit random_error_on(vt_expect e);
      foreach (e.path[k]) if (model.image.random_errors.exists(e.path[k][PA_W-1:3])) return 1;
      return 0;
    endfunction

    // Candidate answers for one request, newest first, back to the first
    // change on a walk path that a fence has closed.
    function void collect(vt_context_t ctx, bit [VPN_W-1:0] vpn, vt_attr_t attr,
                          ref vt_expect candidates[$], output vt_expect fenced);
      vt_expect e;
      vt_change_t c;
      bit on_path[bit [PA_W-4:0]];
      e = model.translate(ctx, vpn, attr);
      candidates.push_back(e);
      foreach (e.path[k]) on_path[e.path[k][PA_W-1:3]] = 1;
      fenced = null;
      for (int k = model.image.changes.size() - 1; k >= 0; k--) begin
        c = model.image.changes[k];
        if (c.seq <= closed_before) break;
        if (!on_path.exists(c.pa[PA_W-1:3])) continue;
        e = model.translate(ctx, vpn, attr, int'(c.seq) - 1);
        if (closed(c, ctx, e.global_leaf)) begin
          fenced = e;
          break;
        end
        candidates.push_back(e);
        foreach (e.path[j]) on_path[e.path[j][PA_W-1:3]] = 1;
      end
    endfunction

    // A global leaf belongs to every address space of its V and VMID that
    // has a first stage, so another such context's global translation is a
    // valid answer too.
    function bit global_alias(vt_context_t ctx, bit [VPN_W-1:0] vpn, vt_attr_t attr, int lane,
                              vt_rsp_t rsp, output vt_expect found);
      vt_expect candidates[$];
      vt_expect fenced;
      vt_context_t other;
      bit v;
      found = null;
      if (ctx.s1_mode == AMODE_BARE) return 0;
      if (rsp.status != ST_OK && rsp.status != ST_PF) return 0;
      if (rsp.status == ST_OK && !rsp.s1_perm[P1_G]) return 0;
      v = model.hyp && ctx.v;
      foreach (contexts[k]) begin
        other = contexts[k];
        if (other == ctx || other.s1_mode == AMODE_BARE) continue;
        if ((model.hyp && other.v) != v || (v && other.vmid != ctx.vmid)) continue;
        candidates.delete();
        collect(other, vpn, attr, candidates, fenced);
        foreach (candidates[j]) begin
          if (!candidates[j].global_leaf || !candidates[j].cacheable) continue;
          if (candidates[j].accepts(rsp) && candidates[j].lane_ok(lane)) begin
            found = candidates[j];
            return 1;
          end
        end
      end
      return 0;
    endfunction

    function bit response(int port, int lane, bit [ID_W-1:0] id, vt_rsp_t rsp,
                          longint unsigned cycle);
      int key;
      vt_req_rec_t req;
      vt_expect candidates[$];
      vt_expect fenced;
      vt_expect aliased;
      string where;
      string got;
      string expected;

      key = port * PEND + int'(id);
      where = $sformatf("port %0d id %0d %s lane at cycle %0d", port, id,
                        lane == LANE_HIT ? "hit" : "walk", cycle);
      if (verbose > 1) $display("vt_scoreboard: %s: %s", where, rsp_text(rsp));
      if (!pending.exists(key)) begin
        fail($sformatf("%s: response with no outstanding request", where));
        return 0;
      end
      req = pending[key];
      pending.delete(key);
      checked++;
      settle(cycle);
      if (lane == LANE_WALK && rsp.status != ST_RETRY && takes_slot(req.ctx)) begin
        ready_bound[slot_key(req.ctx)] = cycle;
        slot_review(cycle);
      end

      if (rsp.status == ST_RETRY) begin
        retries++;
        retry_wait.push_back('{req: req, port: port, lane: lane, id: id, cycle: cycle});
        return 1;
      end

      collect(req.ctx, req.vpn, req.attr, candidates, fenced);

      foreach (candidates[k]) begin
        if (candidates[k].accepts(rsp) && candidates[k].lane_ok(lane)) begin
          if (lane == LANE_WALK) note_split(req.ctx, candidates[k], cycle);
          if (k > 0) old_accepted++;
          if (lane == LANE_HIT && rsp.status == ST_OK) hits++;
          if (lane == LANE_WALK) walk_answers++;
          if (rsp.status != ST_OK) faults++;
          return 1;
        end
      end

      if (rsp.status == ST_AF) begin
        foreach (candidates[k]) begin
          if (random_error_on(candidates[k])) begin
            faults++;
            return 1;
          end
        end
      end

      if (global_alias(req.ctx, req.vpn, req.attr, lane, rsp, aliased)) begin
        if (lane == LANE_WALK) note_split(req.ctx, aliased, cycle);
        global_accepted++;
        if (lane == LANE_HIT && rsp.status == ST_OK) hits++;
        if (rsp.status != ST_OK) faults++;
        return 1;
      end

      got = rsp_text(rsp);
      expected = candidates[0].show();
      if (fenced != null && fenced.accepts(rsp) && fenced.lane_ok(lane)) begin
        fence_violations++;
        fail($sformatf(
             "%s vpn %h: %s was removed by an acknowledged fence, expected %s",
             where,
             req.vpn,
             got,
             expected
             ));
        return 0;
      end
      foreach (candidates[k]) begin
        if (candidates[k].accepts(rsp)) begin
          fail($sformatf(
               "%s vpn %h: %s on the wrong lane, expected %s",
               where,
               req.vpn,
               got,
               candidates[k].show()
               ));
          return 0;
        end
      end
      for (int k = 1; k < candidates.size(); k++) begin
        expected = {expected, " or ", candidates[k].show()};
      end
      where = {where, $sformatf(" vpn %h ", req.vpn), context_text(req.ctx)};
      fail($sformatf("%s attr=%b: got %s, expected %s", where, req.attr, got, expected));
      return 0;
    endfunction

    function void fence(vt_fence_t f, longint unsigned cycle);
      settle(cycle);
      fence_log.push_back('{f: f, cycle: cycle, acked: 0, ack: 0});
      slot_fence(f, cycle);
      if (fence_open.size() != 0)
        fail($sformatf("fence accepted at cycle %0d before the last ack", cycle));
      fence_open.push_back('{f: f, version: model.image.version});
    endfunction

    function void fence_ack(longint unsigned cycle);
      if (fence_open.size() == 0) begin
        fail($sformatf("fence_ack at cycle %0d with no fence in progress", cycle));
        return;
      end
      fences.push_back(fence_open.pop_front());
      fence_log[fence_log.size()-1].acked = 1;
      fence_log[fence_log.size()-1].ack   = cycle;
    endfunction

    function void reset(longint unsigned cycle);
      settle_all();
      pending.delete();
      fence_open.delete();
      fences.delete();
      fence_log.delete();
      slot_keys.delete();
      holder_use.delete();
      ready_bound.delete();
      retire_open.delete();
      retire_spans.delete();
      no_slot_at.delete();
      split_marks.delete();
      global_split_marks.delete();
      closed_before = model.image.version;
    endfunction

    function int outstanding();
      return pending.size();
    endfunction

    function void report();
      settle_all();
      $display(
          "vt_scoreboard: %0d checked, %0d errors, %0d retries, %0d hits, %0d walk answers, %0d faults",
          checked, errors, retries, hits, walk_answers, faults);
      $display(
          "vt_scoreboard: %0d old translations, %0d global translations of other contexts, %0d fence violations, %0d outstanding",
          old_accepted, global_accepted, fence_violations, pending.size());
      $display(
          "vt_scoreboard: RETRY allowed by a fence %0d, by slot pressure %0d (%0d with no slot), not allowed %0d (%0d contexts took slots since the last reset, %0d refused after a fence_ack)",
          retries_fence, retries_slots, retires_no_slot, retry_errors, slot_keys.num(),
          retries_late);
    endfunction
  endclass

endpackage
// verilator lint_on UNUSEDSIGNAL
// verilator lint_on UNUSEDPARAM
// verilator lint_on DECLFILENAME
