// Fault tests, included in vt_test

    typedef struct {
      vt_context_t ctx;
      bit [VPN_W-1:0] vpn;
      vt_attr_t attr;
      bit [ST_W-1:0] status;
      bit [GPA_W-1:0] gpa;
      bit implicit;
      string what;
    } fault_case_t;

    fault_case_t faults[$];

    function void add_fault(vt_context_t ctx, bit [VPN_W-1:0] vpn, vt_attr_t attr,
                            bit [ST_W-1:0] status, bit [GPA_W-1:0] gpa, bit implicit, string what);
      fault_case_t f;
      f.ctx = ctx;
      f.vpn = vpn;
      f.attr = attr;
      f.status = status;
      f.gpa = gpa;
      f.implicit = implicit;
      f.what = what;
      faults.push_back(f);
    endfunction

    // Each case runs twice, because a fault must never be cached.
    task run_faults(int lane = LANE_WALK);
      vt_l1_answer_t a;
      foreach (faults[k]) begin
        for (int round = 0; round < 2; round++) begin
          access(round, faults[k].ctx, faults[k].vpn, faults[k].attr, a);
          if (faults[k].status == ST_GPF) expect_gpf(a, faults[k].gpa, faults[k].implicit, faults[k].what);
          else expect_status(a, faults[k].status, faults[k].what);
          if (faults[k].status != ST_OK) expect_lane(a, lane, faults[k].what);
        end
      end
    endtask

    // malformed PTE values of one level, in the order of the walk checks
    function bit [63:0] malformed(bit [63:0] good, int kind, bit leaf);
      case (kind)
        0: return good & ~64'(FLAG_V);
        1: return (good & ~64'(FLAG_R)) | 64'(FLAG_W);
        2: return good | (64'd1 << 54);
        3: return good | (64'd1 << 61);
        4: return good | (64'd1 << 63);
        5: return leaf ? (good & ~64'(FLAG_A)) : (good | 64'(FLAG_A));
        6: return leaf ? good : (good | 64'(FLAG_D));
        default: return leaf ? good : (good | 64'(FLAG_U));
      endcase
    endfunction

    localparam int MALFORMED_KINDS = 8;

    // Structural checks in the first stage (V=0 and VS) and in the G stage
    task test_fault_struct();
      vt_table_t s1;
      vt_table_t g;
      vt_table_t vs;
      vt_table_t none;
      vt_context_t c0;
      vt_context_t c1;
      vt_context_t cg;
      bit [VPN_W-1:0] vpn;
      bit [VPN_W-1:0] gpn;
      bit [PPN_W-1:0] frame;
      bit [63:0] pte;
      bit [63:0] addr;
      int region;
      none = '0;

      s1 = builder.new_s1(AMODE_SV39);
      c0 = make_context(0, 0, 16'd1, s1, none);
      if (hyp != 0) begin
        g = builder.new_g(AMODE_SV39);
        vs = builder.new_vs(AMODE_SV39, g);
        c1 = make_context(1, 14'd2, 16'd1, vs, g);
        cg = make_context(1, 14'd3, 16'd0, none, g);
      end

      // first stage, leaf and non-leaf, V=0 and VS
      region = 0;
      for (int stage = 0; stage < ((hyp != 0) ? 2 : 1); stage++) begin
        for (int level = 0; level < 3; level++) begin
          for (int kind = 0; kind < MALFORMED_KINDS; kind++) begin
            // a leaf at level 0, a pointer above it
            if (level == 0 && kind > 5) continue;
            region++;
            vpn = VPN_W'(region) << 18;
            gpn = (VPN_W'(region) + 52'h100) << 9;
            frame = builder.alloc_host();
            if (stage == 0) begin
              builder.map(s1, vpn, frame, F_URWX);
              pte = builder.read_pte(s1, vpn, level);
              builder.write_pte(s1, vpn, level, malformed(pte, kind, level == 0));
              add_fault(c0, vpn, load_u(), ST_PF, 0, 0,
                        $sformatf("satp PTE level %0d malformed %0d", level, kind));
            end else begin
              builder.map(g, gpn, frame, F_G_ALL);
              builder.map(vs, vpn, PPN_W'(gpn), F_URWX);
              pte = builder.read_pte(vs, vpn, level);
              builder.write_pte(vs, vpn, level, malformed(pte, kind, level == 0));
              add_fault(c1, vpn, load_u(), ST_PF, 0, 0,
                        $sformatf("vsatp PTE level %0d malformed %0d", level, kind));
            end
          end
        end

        // misaligned superpages and a pointer at the last level
        for (int level = 1; level < 3; level++) begin
          region++;
          vpn = VPN_W'(region) << 18;
          frame = builder.alloc_host(int'(pages_of(level)) * 2, int'(pages_of(level))) + 44'h1;
          if (stage == 0) begin
            builder.map(s1, vpn, frame, F_URWX, level);
            add_fault(c0, vpn, load_u(), ST_PF, 0, 0, $sformatf("satp misaligned level %0d", level));
          end else begin
            gpn = (VPN_W'(region) + 52'h100) << 18;
            builder.map(vs, vpn, PPN_W'(gpn) + 44'h1, F_URWX, level);
            builder.map(g, gpn, builder.alloc_host(PAGES_1G, PAGES_1G), F_G_ALL, PG_1G);
            add_fault(c1, vpn, load_u(), ST_PF, 0, 0, $sformatf("vsatp misaligned level %0d", level));
          end
        end
        region++;
        vpn = VPN_W'(region) << 18;
        if (stage == 0) begin
          builder.map(s1, vpn, builder.alloc_host(), F_URWX);
          builder.write_pte(s1, vpn, 0, make_pte(builder.alloc_host(), F_PTR));
          add_fault(c0, vpn, load_u(), ST_PF, 0, 0, "satp pointer at level 0");
        end else begin
          gpn = (VPN_W'(region) + 52'h100) << 9;
          builder.map(g, gpn, builder.alloc_host(), F_G_ALL);
          builder.map(vs, vpn, PPN_W'(gpn), F_URWX);
          builder.write_pte(vs, vpn, 0, make_pte(PPN_W'(gpn), F_PTR));
          add_fault(c1, vpn, load_u(), ST_PF, 0, 0, "vsatp pointer at level 0");
        end
      end

      if (hyp != 0) begin
        // G stage of the final address, G-only and nested
        for (int level = 0; level < 3; level++) begin
          for (int kind = 0; kind < MALFORMED_KINDS + 1; kind++) begin
            if (level == 0 && kind > 5 && kind < MALFORMED_KINDS) continue;
            region++;
            gpn = (VPN_W'(region) + 52'h100) << 18;
            frame = builder.alloc_host();
            builder.map(g, gpn, frame, F_G_ALL);
            pte = builder.read_pte(g, gpn, level);
            // the last kind is a G leaf without U
            if (kind == MALFORMED_KINDS) begin
              if (level != 0) continue;
              builder.write_pte(g, gpn, 0, pte & ~64'(FLAG_U));
            end else begin
              builder.write_pte(g, gpn, level, malformed(pte, kind, level == 0));
            end
            add_fault(cg, gpn, load_u(), ST_GPF, {gpn, 12'd0}, 0,
                      $sformatf("G-only hgatp PTE level %0d malformed %0d", level, kind));
            vpn = (VPN_W'(region) << 18) + 52'h7;
            builder.map(vs, vpn, PPN_W'(gpn), F_URWX);
            add_fault(c1, vpn, load_u(), ST_GPF, {gpn, 12'd0}, 0,
                      $sformatf("nested hgatp PTE level %0d malformed %0d", level, kind));
          end
        end

        // guest-physical address beyond Sv39x4, as the final address and as a table
        region++;
        vpn = VPN_W'(region) << 18;
        builder.map(vs, vpn, 44'h2000_0000 + 44'h5, F_URWX);
        add_fault(c1, vpn, load_u(), ST_GPF, {52'h2000_0005, 12'd0}, 0, "final GPA beyond Sv39x4");
        region++;
        vpn = VPN_W'(region) << 18;
        builder.map(vs, vpn, 44'h42, F_URWX);
        builder.write_pte(vs, vpn, 1, make_pte(44'h3000_0000, F_PTR));
        addr = pte_address(44'h3000_0000, vpn, 0, 3, 0);
        add_fault(c1, vpn, load_u(), ST_GPF, addr, 1, "VS table GPA beyond Sv39x4");
      end

      image.seal();
      start_block();
      run_faults();
    endtask

    // first-stage rule, written from the interface specification
    function bit s1_permits(bit [7:0] f, vt_attr_t a, bit v);
      bit mxr;
      mxr = a.mxr || (v && a.vmxr);
      if (!a.priv && !f[4]) return 0;
      if (a.priv && f[4]) begin
        if (a.acc == ACC_FETCH) return 0;
        if (!a.sum) return 0;
      end
      if (a.acc == ACC_FETCH) return f[3];
      if (a.acc == ACC_STORE) return f[2] && f[7];
      if (a.hlvx) return f[3];
      return f[1] || (mxr && f[3]);
    endfunction

    function bit s2_permits(bit [7:0] f, vt_attr_t a);
      if (a.acc == ACC_FETCH) return f[3];
      if (a.acc == ACC_STORE) return f[2] && f[7];
      if (a.hlvx) return f[3];
      return f[1] || (a.mxr && f[3]);
    endfunction

    function vt_attr_t attr_of(int code);
      vt_attr_t a;
      a = make_attr(ACC_LOAD, 0);
      a.acc = (code % 4 == 3) ? ACC_LOAD : 2'(code % 4);
      a.hlvx = (code % 4 == 3);
      a.priv = code[2];
      a.sum = code[3];
      a.mxr = code[4];
      a.vmxr = code[5];
      return a;
    endfunction

    // First-stage permissions per access type and privilege, with SUM, MXR,
    // VS-level MXR and HLVX
    task test_fault_perm();
      bit [7:0] flags[$];
      vt_table_t s1;
      vt_table_t g;
      vt_table_t vs;
      vt_context_t ctx[2];
      bit [VPN_W-1:0] vpn;
      bit [PPN_W-1:0] frame[2][$];
      int tags[$];
      int ports[$];
      int expect_ok_list[$];
      vt_attr_t attrs[$];
      vt_l1_answer_t a;
      int contexts;
      flags = '{F_URW, F_UR, F_UX, F_URX, F_SRWX, FLAG_V | FLAG_R | FLAG_W | FLAG_U | FLAG_A,
                F_URWX | FLAG_G, FLAG_V | FLAG_X | FLAG_A, F_SRW};

      s1 = builder.new_s1(AMODE_SV39);
      ctx[0] = make_context(0, 0, 16'd1, s1, bare_table());
      contexts = 1;
      if (hyp != 0) begin
        g = builder.new_g(AMODE_SV39);
        vs = builder.new_vs(AMODE_SV48, g);
        ctx[1] = make_context(1, 14'd5, 16'd1, vs, g);
        contexts = 2;
      end
      foreach (flags[k]) begin
        vpn = 52'h1000 + VPN_W'(k);
        frame[0].push_back(builder.alloc_host());
        builder.map(s1, vpn, frame[0][k], flags[k]);
        if (hyp != 0) begin
          frame[1].push_back(builder.alloc_host());
          builder.map(g, 52'h2000 + VPN_W'(k), frame[1][k], F_G_ALL);
          builder.map(vs, vpn, 44'h2000 + PPN_W'(k), flags[k]);
        end
      end
      image.seal();
      start_block();

      // every page with every attribute code, both ports at once so that the
      // requests merge on walks and then hit
      for (int c = 0; c < contexts; c++) begin
        foreach (flags[k]) begin
          for (int code = 0; code < 64; code++) begin
            vt_attr_t at;
            if (c == 0 && code[5]) continue;
            at = attr_of(code);
            tags.push_back(send(code % 2, ctx[c], 52'h1000 + VPN_W'(k), at));
            ports.push_back(code % 2);
            attrs.push_back(at);
            expect_ok_list.push_back(s1_permits(flags[k], at, c == 1) ? int'(frame[c][k]) : -1);
          end
        end
        wait_idle();
      end
      foreach (tags[k]) begin
        a = answer(ports[k], tags[k]);
        if (expect_ok_list[k] < 0)
          expect_status(a, ST_PF, $sformatf("permission case %0d attr %b", k, attrs[k]));
        else
          expect_ok(a, PPN_W'(expect_ok_list[k]), SIZE_4K, $sformatf("permission case %0d attr %b",
                                                                        k, attrs[k]));
      end
    endtask

    // G-stage permissions: every access counts as U-mode, only sstatus.MXR applies
    task test_fault_gperm();
      bit [7:0] gflags[$];
      vt_table_t g;
      vt_table_t vs;
      vt_table_t none;
      vt_context_t ctx[2];
      bit [VPN_W-1:0] gpn;
      bit [PPN_W-1:0] frame[$];
      int tags[$];
      int ports[$];
      int expected[$];
      bit [VPN_W-1:0] gpns[$];
      vt_l1_answer_t a;
      if (hyp == 0) begin
        $display("test %s needs HYP=1, skipped", test_name);
        return;
      end
      none = '0;
      gflags = '{F_G_R, FLAG_V | FLAG_X | FLAG_U | FLAG_A, FLAG_V | FLAG_R | FLAG_W | FLAG_U | FLAG_A,
                 F_URW, F_URX, F_URWX};
      g = builder.new_g(AMODE_SV48);
      vs = builder.new_vs(AMODE_SV39, g);
      ctx[0] = make_context(1, 14'd6, 16'd1, vs, g);
      ctx[1] = make_context(1, 14'd6, 16'd0, none, g);
      foreach (gflags[k]) begin
        gpn = 52'h3000 + VPN_W'(k);
        frame.push_back(builder.alloc_host());
        builder.map(g, gpn, frame[k], gflags[k]);
        builder.map(vs, 52'h1000 + VPN_W'(k), PPN_W'(gpn), F_URWX);
      end
      image.seal();
      start_block();

      for (int c = 0; c < 2; c++) begin
        foreach (gflags[k]) begin
          for (int code = 0; code < 64; code++) begin
            vt_attr_t at;
            at = attr_of(code);
            // keep the first stage out of the way: U-mode, or S with SUM
            at.priv = 0;
            gpn = 52'h3000 + VPN_W'(k);
            tags.push_back(send(code % 2, ctx[c], (c == 0) ? 52'h1000 + VPN_W'(k) : gpn, at));
            ports.push_back(code % 2);
            gpns.push_back(gpn);
            expected.push_back(s2_permits(gflags[k], at) ? int'(frame[k]) : -1);
          end
        end
      end
      wait_idle();
      foreach (tags[k]) begin
        a = answer(ports[k], tags[k]);
        if (expected[k] < 0) begin
          expect_gpf(a, {gpns[k], 12'd0}, 0, $sformatf("G permission case %0d", k));
          expect_lane(a, LANE_WALK, $sformatf("G permission case %0d", k));
        end else begin
          expect_ok(a, PPN_W'(expected[k]), SIZE_4K, $sformatf("G permission case %0d", k));
        end
      end
    endtask

    // G-stage faults on implicit reads of VS-stage tables
    task test_fault_implicit();
      vt_table_t g;
      vt_table_t vs;
      vt_context_t ctx;
      bit [VPN_W-1:0] vpn;
      bit [63:0] pte_gpa;
      bit [VPN_W-1:0] table_gpn;
      bit [63:0] gpte;
      bit [7:0] bad[$];
      vt_attr_t at;
      if (hyp == 0) begin
        $display("test %s needs HYP=1, skipped", test_name);
        return;
      end
      // execute-only, no U, no A, invalid, writable without read
      bad = '{FLAG_V | FLAG_X | FLAG_U | FLAG_A, FLAG_V | FLAG_R | FLAG_W | FLAG_A | FLAG_D,
              FLAG_V | FLAG_R | FLAG_U, 8'h00, FLAG_V | FLAG_W | FLAG_U | FLAG_A};
      g = builder.new_g(AMODE_SV39);
      vs = builder.new_vs(AMODE_SV39, g);
      ctx = make_context(1, 14'd7, 16'd2, vs, g);
      foreach (bad[k]) begin
        for (int level = 0; level < 2; level++) begin
          vpn = (VPN_W'(k * 2 + level + 1) << 18) + 52'h3;
          builder.map(g, 52'h5_0000 + VPN_W'(k * 2 + level), builder.alloc_host(), F_G_ALL);
          builder.map(vs, vpn, 44'h5_0000 + PPN_W'(k * 2 + level), F_URWX);
          pte_gpa = builder.pte_addr(vs, vpn, level);
          table_gpn = VPN_W'(pte_gpa >> 12);
          gpte = builder.read_pte(g, table_gpn, 0);
          builder.write_pte(g, table_gpn, 0, {gpte[63:8], bad[k]});
          // MXR must not help an implicit read
          at = load_u();
          at.mxr = (k == 0) || k[0];
          add_fault(ctx, vpn, at, ST_GPF, pte_gpa, 1,
                    $sformatf("implicit read of VS level %0d table, G flags %h", level, bad[k]));
        end
      end
      image.seal();
      start_block();
      run_faults();
    endtask

    // AXI errors at every kind of read
    task test_fault_axi();
      vt_table_t s1;
      vt_table_t g;
      vt_table_t vs;
      vt_context_t c0;
      vt_context_t c1;
      bit [VPN_W-1:0] vpn;
      bit [63:0] addr;
      bit [1:0] resp;
      s1 = builder.new_s1(AMODE_SV48);
      c0 = make_context(0, 0, 16'd1, s1, bare_table());
      for (int level = 0; level < 4; level++) begin
        vpn = (VPN_W'(level + 1) << 27) + 52'h11;
        resp = level[0] ? RESP_DECERR : RESP_SLVERR;
        builder.map(s1, vpn, builder.alloc_host(), F_URWX);
        image.set_error(builder.table_host(s1, builder.pte_addr(s1, vpn, level)), resp);
        add_fault(c0, vpn, load_u(), ST_AF, 0, 0, $sformatf("AXI error on satp level %0d", level));
      end
      if (hyp != 0) begin
        g = builder.new_g(AMODE_SV39);
        vs = builder.new_vs(AMODE_SV39, g);
        c1 = make_context(1, 14'd8, 16'd1, vs, g);
        for (int k = 0; k < 5; k++) begin
          vpn = (VPN_W'(k + 1) << 18) + 52'h5;
          resp = k[0] ? RESP_DECERR : RESP_SLVERR;
          builder.map(g, 52'h6_0000 + VPN_W'(k), builder.alloc_host(), F_G_ALL);
          builder.map(vs, vpn, 44'h6_0000 + PPN_W'(k), F_URWX);
          case (k)
            // VS leaf and VS level 1 table reads
            0, 1: addr = builder.table_host(vs, builder.pte_addr(vs, vpn, k));
            // G leaf of the final address, and its level 1 table
            2, 3: addr = builder.pte_addr(g, 52'h6_0000 + VPN_W'(k), k - 2);
            // G leaf of the page that holds the VS level 0 table
            default: addr = builder.pte_addr(g, VPN_W'(builder.pte_addr(vs, vpn, 0) >> 12), k - 4);
          endcase
          image.set_error(addr[PA_W-1:0], resp);
          add_fault(c1, vpn, load_u(), ST_AF, 0, 0, $sformatf("AXI error on nested read %0d", k));
        end
      end
      image.seal();
      start_block();
      run_faults();
    endtask

    // Address-range faults come on the hit lane, also for a page already cached
    task test_fault_range();
      vt_table_t s39;
      vt_table_t s48;
      vt_table_t g39;
      vt_table_t g48;
      vt_table_t none;
      vt_context_t c39;
      vt_context_t c48;
      vt_context_t cg39;
      vt_context_t cg48;
      vt_l1_answer_t a;
      bit [PPN_W-1:0] frame;
      none = '0;
      s39 = builder.new_s1(AMODE_SV39);
      s48 = builder.new_s1(AMODE_SV48);
      c39 = make_context(0, 0, 16'd1, s39, none);
      c48 = make_context(0, 0, 16'd2, s48, none);
      frame = builder.alloc_host();
      builder.map(s39, 52'h1, frame, F_URWX);
      builder.map(s48, 52'h1, frame, F_URWX);
      add_fault(c39, 52'h400_0001, load_u(), ST_PF, 0, 0, "Sv39 VA[38] set, upper clear");
      add_fault(c39, 52'h4_0000_0001, load_u(), ST_PF, 0, 0, "Sv39 VA[46] set");
      add_fault(c39, 52'h40_0000_0001, load_u(), ST_PF, 0, 0, "Sv39 VA[50] set");
      add_fault(c39, 52'h8_0000_0000_0001, fetch_u(), ST_PF, 0, 0, "Sv39 VA[63] set");
      add_fault(c48, 52'h8_0000_0001, load_u(), ST_PF, 0, 0, "Sv48 VA[47] set, upper clear");
      add_fault(c48, 52'hf_fff0_0000_0001, store_u(), ST_PF, 0, 0, "Sv48 upper set, VA[47] clear");
      add_fault(c48, 52'h10_0000_0001, load_u(), ST_PF, 0, 0, "Sv48 VA[48] set");
      if (hyp != 0) begin
        g39 = builder.new_g(AMODE_SV39);
        g48 = builder.new_g(AMODE_SV48);
        cg39 = make_context(1, 14'd1, 16'd0, none, g39);
        cg48 = make_context(1, 14'd2, 16'd0, none, g48);
        builder.map(g39, 52'h1, frame, F_G_ALL);
        builder.map(g48, 52'h1, frame, F_G_ALL);
        add_fault(cg39, 52'h2000_0001, load_u(), ST_GPF, {52'h2000_0001, 12'd0}, 0,
                  "Sv39x4 GPA at 2^41");
        add_fault(cg39, 52'h4_0000_0001, load_u(), ST_GPF, {52'h4_0000_0001, 12'd0}, 0,
                  "Sv39x4 GPA at 2^46");
        add_fault(cg48, 52'h40_0000_0001, load_u(), ST_GPF, {52'h40_0000_0001, 12'd0}, 0,
                  "Sv48x4 GPA at 2^50");
        add_fault(cg48, 52'hf_ffff_ffff_ffff, load_u(), ST_GPF, {52'hf_ffff_ffff_ffff, 12'd0}, 0,
                  "Sv48x4 GPA all ones");
      end
      image.seal();
      start_block();

      // cache page 1 in every context first
      access(PORT_D, c39, 52'h1, load_u(), a);
      expect_ok(a, frame, SIZE_4K, "Sv39 page 1");
      access(PORT_D, c48, 52'h1, load_u(), a);
      expect_ok(a, frame, SIZE_4K, "Sv48 page 1");
      if (hyp != 0) begin
        access(PORT_D, cg39, 52'h1, load_u(), a);
        expect_ok(a, frame, SIZE_4K, "Sv39x4 page 1");
        access(PORT_D, cg48, 52'h1, load_u(), a);
        expect_ok(a, frame, SIZE_4K, "Sv48x4 page 1");
      end
      run_faults(LANE_HIT);
    endtask
