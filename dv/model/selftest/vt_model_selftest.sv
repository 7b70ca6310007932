// Hand-computed cases for the reference model, scoreboard and memory model

module vt_model_selftest;

  import vt_model_pkg::*;

  int unsigned failures;
  int unsigned cases;

  vt_image image;
  vt_pt_builder builder;
  vt_ref_model model;
  vt_scoreboard board;

  localparam vt_attr_t LOAD_S = '{acc: ACC_LOAD, hlvx: 0, priv: 1, sum: 0, mxr: 0, vmxr: 0};
  localparam vt_attr_t LOAD_U = '{acc: ACC_LOAD, hlvx: 0, priv: 0, sum: 0, mxr: 0, vmxr: 0};
  localparam vt_attr_t STORE_S = '{acc: ACC_STORE, hlvx: 0, priv: 1, sum: 0, mxr: 0, vmxr: 0};
  localparam vt_attr_t STORE_U = '{acc: ACC_STORE, hlvx: 0, priv: 0, sum: 0, mxr: 0, vmxr: 0};
  localparam vt_attr_t FETCH_S = '{acc: ACC_FETCH, hlvx: 0, priv: 1, sum: 0, mxr: 0, vmxr: 0};
  localparam vt_attr_t FETCH_U = '{acc: ACC_FETCH, hlvx: 0, priv: 0, sum: 0, mxr: 0, vmxr: 0};

  localparam bit [7:0] RWAD = FLAG_V | FLAG_R | FLAG_W | FLAG_A | FLAG_D;
  localparam bit [7:0] URWAD = RWAD | FLAG_U;

  function void fresh(bit hyp = 1);
    image = new();
    builder = new(image);
    model = new(image, hyp);
    board = new(model);
    board.max_messages = 0;
  endfunction

  function void note(string name, bit ok, string detail);
    cases++;
    if (!ok) begin
      failures++;
      $display("FAIL %s: %s", name, detail);
    end
  endfunction

  function void check_ok(string name, vt_expect e, bit [PPN_W-1:0] ppn, bit [SIZE_W-1:0] size,
                         bit [P1_WIDTH-1:0] s1, bit [P2_WIDTH-1:0] s2, bit [SF_W-1:0] stages,
                         int reads);
    vt_rsp_t want;
    want = '0;
    want.status = ST_OK;
    want.ppn = ppn;
    want.size = size;
    want.s1_perm = s1;
    want.s2_perm = s2;
    want.stages = stages;
    note(name, e.accepts(want
         ) && e.rsp.status == ST_OK && e.lane == LANE_ANY && e.cacheable &&
             (reads < 0 || e.reads == reads),
         $sformatf("got %s", e.show()));
  endfunction

  function void check_fault(string name, vt_expect e, bit [ST_W-1:0] status, int lane, int reads);
    note(name, e.rsp.status == status && e.lane == lane && (reads < 0 || e.reads == reads),
         $sformatf("want %s, got %s", status_name(status), e.show()));
  endfunction

  function void check_gpf(string name, vt_expect e, bit [GPA_W-1:0] gpa, bit implicit, int lane,
                          int reads);
    note(name,
         e.rsp.status == ST_GPF && e.rsp.gpa == gpa && e.rsp.implicit == implicit &&
         e.lane == lane && (reads < 0 || e.reads == reads),
         $sformatf("want GPF gpa=%h implicit=%0d, got %s", gpa, implicit, e.show()));
  endfunction

  function void check_word(string name, bit [PA_W-1:0] pa, bit [63:0] value);
    note(name, image.read(pa) == value, $sformatf(
         "word %h is %h, want %h", pa, image.read(pa), value));
  endfunction

  function vt_attr_t with_bits(vt_attr_t a, bit sum = 0, bit mxr = 0, bit vmxr = 0, bit hlvx = 0);
    a.sum  = sum;
    a.mxr  = mxr;
    a.vmxr = vmxr;
    a.hlvx = hlvx;
    return a;
  endfunction

  // Sv39, V=0, 4 KiB page at VA 0x1234_5000
  task automatic sv39_page();
    vt_table_t s1;
    vt_context_t ctx;
    vt_expect e;
    fresh();
    s1 = builder.new_s1(AMODE_SV39);
    builder.map(s1, 52'h12345, 44'hABCDE, RWAD);
    ctx = make_context(0, 0, 16'd5, s1, bare_table());

    // vpn[2]=0, vpn[1]=0x91, vpn[0]=0x145; tables at 0x80000, 0x80001, 0x80002
    check_word("sv39 root pte", 56'h8000_0000, 64'h2000_0401);
    check_word("sv39 level-1 pte", 56'h8000_1488, 64'h2000_0801);
    check_word("sv39 leaf pte", 56'h8000_2a28, 64'h2af3_78c7);

    e = model.translate(ctx, 52'h12345, LOAD_S);
    check_ok("sv39 load", e, 44'hABCDE, SIZE_4K, 6'b100011, 4'b0000, 2'b10, 3);
    note("sv39 path",
         e.path.size() == 3 && e.path[0] == 56'h8000_0000 &&
         e.path[1] == 56'h8000_1488 && e.path[2] == 56'h8000_2a28,
         "path");
    check_ok("sv39 store", model.translate(ctx, 52'h12345, STORE_S), 44'hABCDE, SIZE_4K, 6'b100011,
             4'b0000, 2'b10, 3);
    check_fault("sv39 fetch without X", model.translate(ctx, 52'h12345, FETCH_S), ST_PF, LANE_ANY,
                3);
    check_fault("sv39 U load of S page", model.translate(ctx, 52'h12345, LOAD_U), ST_PF, LANE_ANY,
                3);

    // G in a non-leaf PTE makes the translation global
    image.write(56'h8000_0000, 64'h2000_0421);
    check_ok("sv39 G on the root pointer", model.translate(ctx, 52'h12345, LOAD_S), 44'hABCDE,
             SIZE_4K, 6'b110011, 4'b0000, 2'b10, 3);
    image.write(56'h8000_0000, 64'h2000_0401);

    // unmapped neighbour: leaf level reads a zero PTE
    check_fault("sv39 unmapped", model.translate(ctx, 52'h12346, LOAD_S), ST_PF, LANE_WALK, 3);

    // VA 0x40_0000_1000 has bit 38 set and bits 63:39 clear
    check_fault("sv39 non-canonical", model.translate(ctx, 52'h400_0001, LOAD_S), ST_PF, LANE_HIT,
                0);

    // all ones above bit 38 is canonical and walks (root index 0x100 is empty)
    check_fault("sv39 canonical high", model.translate(ctx, 52'hF_FFFF_FC00_0001, LOAD_S), ST_PF,
                LANE_WALK, 1);
  endtask

  // Sv48, V=0, 2 MiB user page at VA 0x7F12_3460_0000
  task automatic sv48_megapage();
    vt_table_t   s1;
    vt_context_t ctx;
    fresh();
    s1 = builder.new_s1(AMODE_SV48);
    builder.map(s1, 52'h7_F123_4600, 44'h12_3400, FLAG_V | FLAG_R | FLAG_X | FLAG_U | FLAG_A,
                PG_2M);
    ctx = make_context(0, 0, 16'd9, s1, bare_table());

    // vpn[3]=0xFE, vpn[2]=0x48, vpn[1]=0x1A3; tables at 0x80000, 0x80001, 0x80002
    check_word("sv48 level-3 pte", 56'h8000_07f0, 64'h2000_0401);
    check_word("sv48 level-2 pte", 56'h8000_1240, 64'h2000_0801);
    check_word("sv48 leaf pte", 56'h8000_2d18, 64'h48d0_005b);

    check_ok("sv48 U load", model.translate(ctx, 52'h7_F123_4655, LOAD_U), 44'h12_3455, SIZE_2M,
             6'b001101, 4'b0000, 2'b10, 3);
    check_ok("sv48 U fetch", model.translate(ctx, 52'h7_F123_4655, FETCH_U), 44'h12_3455, SIZE_2M,
             6'b001101, 4'b0000, 2'b10, 3);
    check_fault("sv48 S load of U page, SUM=0", model.translate(ctx, 52'h7_F123_4655, LOAD_S),
                ST_PF, LANE_ANY, 3);
    check_ok("sv48 S load of U page, SUM=1", model.translate(
             ctx, 52'h7_F123_4655, with_bits(LOAD_S, .sum(1))), 44'h12_3455, SIZE_2M, 6'b001101,
             4'b0000, 2'b10, 3);
    check_fault("sv48 S fetch of U page, SUM=1", model.translate(
                ctx, 52'h7_F123_4655, with_bits(FETCH_S, .sum(1))), ST_PF, LANE_ANY, 3);
    check_fault("sv48 U store to read-only page", model.translate(ctx, 52'h7_F123_4655, STORE_U),
                ST_PF, LANE_ANY, 3);

    // bit 47 set, bits 63:48 clear
    check_fault("sv48 non-canonical", model.translate(ctx, 52'h8_0000_0000, LOAD_U), ST_PF,
                LANE_HIT, 0);

    // same leaf moved off its 2 MiB alignment
    builder.write_pte(s1, 52'h7_F123_4600, 1, make_pte(
                      44'h12_3401, FLAG_V | FLAG_R | FLAG_X | FLAG_U | FLAG_A));
    check_fault("sv48 misaligned megapage", model.translate(ctx, 52'h7_F123_4655, LOAD_U), ST_PF,
                LANE_WALK, 3);
  endtask

  // Sv39, V=0, 1 GiB page at VA 0x4000_0000 and one malformed root PTE per fault
  task automatic sv39_gigapage_faults();
    vt_table_t s1;
    vt_context_t ctx;
    bit [7:0] rwxad;
    fresh();
    rwxad = RWAD | FLAG_X;
    s1 = builder.new_s1(AMODE_SV39);
    builder.map(s1, 52'h4_0000, 44'hC_0000, rwxad, PG_1G);
    ctx = make_context(0, 0, 16'd1, s1, bare_table());
    check_word("sv39 gigapage pte", 56'h8000_0008, 64'h3000_00cf);
    check_ok("sv39 gigapage", model.translate(ctx, 52'h4_1234, LOAD_S), 44'hC_1234, SIZE_1G,
             6'b100111, 4'b0000, 2'b10, 1);

    // root indexes 2 to 10
    builder.write_pte(s1, 52'h8_0000, 2, 64'h3000_00ce);
    check_fault("V clear", model.translate(ctx, 52'h8_0000, LOAD_S), ST_PF, LANE_WALK, 1);
    builder.write_pte(s1, 52'hC_0000, 2, make_pte(44'hC_0000, FLAG_V | FLAG_W | FLAG_A));
    check_fault("W without R", model.translate(ctx, 52'hC_0000, LOAD_S), ST_PF, LANE_WALK, 1);
    builder.write_pte(s1, 52'h10_0000, 2, 64'h1000_0000_3000_00cf);
    check_fault("reserved bit 60", model.translate(ctx, 52'h10_0000, LOAD_S), ST_PF, LANE_WALK, 1);
    builder.write_pte(s1, 52'h14_0000, 2, make_pte(44'hC_0001, rwxad));
    check_fault("misaligned gigapage", model.translate(ctx, 52'h14_0000, LOAD_S), ST_PF, LANE_WALK,
                1);
    builder.write_pte(s1, 52'h18_0000, 2, make_pte(44'hC_0000, rwxad & ~FLAG_A));
    check_fault("A clear", model.translate(ctx, 52'h18_0000, LOAD_S), ST_PF, LANE_WALK, 1);
    builder.write_pte(s1, 52'h1C_0000, 2, make_pte(44'h9_0000, FLAG_V | FLAG_A));
    check_fault("non-leaf with A", model.translate(ctx, 52'h1C_0000, LOAD_S), ST_PF, LANE_WALK, 1);
    builder.write_pte(s1, 52'h20_0000, 0, make_pte(44'h9_0000, FLAG_V));
    check_fault("non-leaf at level 0", model.translate(ctx, 52'h20_0000, LOAD_S), ST_PF, LANE_WALK,
                3);
    builder.write_pte(s1, 52'h24_0000, 2, make_pte(44'h10_0000, RWAD & ~FLAG_D));
    check_ok("D clear, load", model.translate(ctx, 52'h24_0000, LOAD_S), 44'h10_0000, SIZE_1G,
             6'b000011, 4'b0000, 2'b10, 1);
    check_fault("D clear, store", model.translate(ctx, 52'h24_0000, STORE_S), ST_PF, LANE_ANY, 1);
    builder.map(s1, 52'h28_0000, 44'h14_0000, rwxad, PG_1G);
    image.set_error(56'h8000_0050, RESP_SLVERR);
    check_fault("AXI error on the root PTE", model.translate(ctx, 52'h28_0000, LOAD_S), ST_AF,
                LANE_WALK, 1);

    // execute-only page: MXR, VS-level MXR under V=0, HLVX
    builder.map(s1, 52'h2C_0000, 44'h18_0000, FLAG_V | FLAG_X | FLAG_A, PG_1G);
    check_fault("X-only load", model.translate(ctx, 52'h2C_0000, LOAD_S), ST_PF, LANE_ANY, 1);
    check_ok("X-only load, MXR", model.translate(ctx, 52'h2C_0000, with_bits(LOAD_S, .mxr(1))),
             44'h18_0000, SIZE_1G, 6'b000100, 4'b0000, 2'b10, 1);
    check_fault("X-only load, VMXR with V=0", model.translate(
                ctx, 52'h2C_0000, with_bits(LOAD_S, .vmxr(1))), ST_PF, LANE_ANY, 1);
    check_ok("X-only HLVX", model.translate(ctx, 52'h2C_0000, with_bits(LOAD_S, .hlvx(1))),
             44'h18_0000, SIZE_1G, 6'b000100, 4'b0000, 2'b10, 1);
    check_fault("R-only HLVX", model.translate(ctx, 52'h24_0000, with_bits(LOAD_S, .hlvx(1))),
                ST_PF, LANE_ANY, 1);
  endtask

  // Sv39 over Sv39x4. The G root takes 0x80000-0x80003, the VS root is guest
  // page 0x7F000 at host 0x80004, and the data page is guest 0x80 at host 0x90000.
  task automatic nested_sv39();
    vt_table_t g;
    vt_table_t vs;
    vt_context_t ctx;
    vt_expect e;
    fresh();
    g  = builder.new_g(AMODE_SV39);
    vs = builder.new_vs(AMODE_SV39, g);
    builder.map(g, 52'h80, 44'h9_0000, URWAD);
    builder.map(vs, 52'h12345, 44'h80, URWAD | FLAG_X);
    ctx = make_context(1, 14'd3, 16'd7, vs, g);

    // G entries of the VS tables: root index 1, level-1 index 0x1F8, leaf index 0..2
    note("nested roots", g.root == 44'h8_0000 && vs.root == 44'h7_F000, "roots");
    check_word("G pte of the VS root", 56'h8000_6000, 64'h2000_10d7);
    check_word("G pte of the VS level-1 table", 56'h8000_6008, 64'h2000_24d7);
    check_word("G pte of the VS level-0 table", 56'h8000_6010, 64'h2000_28d7);
    check_word("VS root pte", 56'h8000_4000, 64'h1fc0_0401);
    check_word("VS leaf pte", 56'h8000_aa28, 64'h2_00df);

    e = model.translate(ctx, 52'h12345, LOAD_U);
    check_ok("nested load", e, 44'h9_0000, SIZE_4K, 6'b101111, 4'b1011, 2'b11, 15);
    note("nested path",
         e.path[0] == 56'h8000_0008 && e.path[1] == 56'h8000_5fc0 &&
         e.path[2] == 56'h8000_6000 && e.path[3] == 56'h8000_4000 && e.path[14] == 56'h8000_8400,
         "path");

    // the G leaf of the data page has no X
    check_gpf("nested fetch, G without X", model.translate(ctx, 52'h12345, FETCH_U), 64'h8_0000, 0,
              LANE_WALK, 15);

    // first-stage fault wins over the G-stage fault
    check_fault("nested S fetch of U page", model.translate(ctx, 52'h12345, FETCH_S), ST_PF,
                LANE_ANY, 15);

    // G stage read-only for the data page
    builder.protect(g, 52'h80, URWAD & ~FLAG_W);
    check_gpf("nested store, G read-only", model.translate(ctx, 52'h12345, STORE_U), 64'h8_0000, 0,
              LANE_WALK, 15);
    check_ok("nested load, G read-only", model.translate(ctx, 52'h12345, LOAD_U), 44'h9_0000,
             SIZE_4K, 6'b101111, 4'b1001, 2'b11, 15);

    // G leaf without U is malformed
    builder.protect(g, 52'h80, RWAD);
    check_gpf("G leaf without U", model.translate(ctx, 52'h12345, LOAD_U), 64'h8_0000, 0, LANE_WALK,
              15);
    builder.protect(g, 52'h80, URWAD);

    // AXI error on the G leaf of the data page
    image.set_error(56'h8000_8400, RESP_DECERR);
    check_fault("AXI error on the final G read", model.translate(ctx, 52'h12345, LOAD_U), ST_AF,
                LANE_WALK, 15);
    image.clear_errors();

    // AXI error on the VS leaf itself
    image.set_error(56'h8000_aa28, RESP_SLVERR);
    check_fault("AXI error on a VS PTE read", model.translate(ctx, 52'h12345, LOAD_U), ST_AF,
                LANE_WALK, 12);
    image.clear_errors();

    // AXI error on the G leaf of the VS level-0 table
    image.set_error(56'h8000_6010, RESP_SLVERR);
    check_fault("AXI error on a G read for a VS table", model.translate(ctx, 52'h12345, LOAD_U),
                ST_AF, LANE_WALK, 11);
    image.clear_errors();

    // VS level-0 table page readable only as X in the G stage, even with MXR
    builder.protect(g, 52'h7F002, FLAG_V | FLAG_X | FLAG_U | FLAG_A);
    check_gpf("implicit GPF", model.translate(ctx, 52'h12345, with_bits(LOAD_U, .mxr(1))),
              64'h7F00_2A28, 1, LANE_WALK, 11);
    builder.protect(g, 52'h7F002, URWAD);
    check_ok("implicit access restored", model.translate(ctx, 52'h12345, LOAD_U), 44'h9_0000,
             SIZE_4K, 6'b101111, 4'b1011, 2'b11, 15);
  endtask

  // Sv48 over Sv48x4: G tables 0x80005-0x80007 for the VS table pages, 0x80008
  // and 0x80009 for the data page, VS tables at guest 0x7F000-0x7F003
  task automatic nested_sv48();
    vt_table_t g;
    vt_table_t vs;
    vt_context_t ctx;
    vt_expect e;
    fresh();
    g  = builder.new_g(AMODE_SV48);
    vs = builder.new_vs(AMODE_SV48, g);
    builder.map(g, 52'h80, 44'h9_0000, URWAD);
    builder.map(vs, 52'h12345, 44'h80, URWAD | FLAG_X);
    ctx = make_context(1, 14'd5, 16'd1, vs, g);
    check_word("Sv48x4 pte of the VS root", 56'h8000_7000, 64'h2000_10d7);
    check_word("Sv48 VS leaf pte", 56'h8000_ca28, 64'h2_00df);
    e = model.translate(ctx, 52'h12345, LOAD_U);
    check_ok("nested Sv48 load", e, 44'h9_0000, SIZE_4K, 6'b101111, 4'b1011, 2'b11, 24);
    note("nested Sv48 path",
         e.path[0] == 56'h8000_0000 && e.path[1] == 56'h8000_5008 &&
         e.path[2] == 56'h8000_6fc0 && e.path[3] == 56'h8000_7000 &&
         e.path[4] == 56'h8000_4000 && e.path[23] == 56'h8000_9400,
         "path");
  endtask

  // G stage only, Sv39x4
  task automatic g_only_sv39();
    vt_table_t   g;
    vt_context_t ctx;
    fresh();
    g = builder.new_g(AMODE_SV39);
    builder.map(g, 52'h1_2345, 44'hAB_CDEF, URWAD | FLAG_X);
    ctx = make_context(1, 14'd2, 16'd0, bare_table(), g);
    check_word("Sv39x4 leaf pte", 56'h8000_5a28, 64'h2_af37_bcdf);
    check_ok("G only Sv39x4", model.translate(ctx, 52'h1_2345, FETCH_U), 44'hAB_CDEF, SIZE_4K,
             6'b000000, 4'b1111, 2'b01, 3);
    check_gpf("G only, beyond 41 bits", model.translate(ctx, 52'h2000_0000, LOAD_S),
              64'h200_0000_0000, 0, LANE_HIT, 0);
  endtask

  // Address limits and page sizes across the two stages
  task automatic nested_limits();
    vt_table_t   g;
    vt_table_t   vs;
    vt_context_t ctx;
    fresh();
    g   = builder.new_g(AMODE_SV39);
    vs  = builder.new_vs(AMODE_SV39, g);
    ctx = make_context(1, 14'd4, 16'd0, vs, g);

    // a VS pointer to guest page 2^29 puts the next table beyond 41 bits
    builder.write_pte(vs, 52'h4_0000, 2, make_pte(44'h2000_0000, FLAG_V));
    check_gpf("VS table beyond 41 bits", model.translate(ctx, 52'h4_0000, LOAD_U),
              64'h200_0000_0000, 1, LANE_WALK, 4);

    // a VS leaf naming guest page 2^29
    builder.map(vs, 52'h1000, 44'h2000_0000, URWAD);
    check_gpf("final address beyond 41 bits", model.translate(ctx, 52'h1000, LOAD_U),
              64'h200_0000_0000, 0, LANE_WALK, 12);

    // 2 MiB VS page over 4 KiB G pages is cached as 4 KiB
    builder.map(vs, 52'h200, 44'h200, URWAD, PG_2M);
    builder.map(g, 52'h205, 44'h9_5000, URWAD);
    begin
      vt_expect e;
      e = model.translate(ctx, 52'h205, LOAD_U);
      check_ok("splinter", e, 44'h9_5000, SIZE_4K, 6'b101011, 4'b1011, 2'b11, 11);
      note("splinter flag", e.splinter && e.s1_size == PG_2M && e.s2_size == PG_4K, e.show());
    end

    // 4 KiB VS page over a 1 GiB G page
    builder.map(g, 52'h8_0000, 44'h40_0000, URWAD | FLAG_X, PG_1G);
    builder.map(vs, 52'h3000, 44'h8_1234, URWAD);
    check_ok("G gigapage under a VS page", model.translate(ctx, 52'h3000, LOAD_U), 44'h40_1234,
             SIZE_4K, 6'b101011, 4'b1111, 2'b11, 13);
  endtask

  // G stage only (vsatp Bare), Sv48x4, with a 512 GiB leaf
  task automatic g_only();
    vt_table_t   g;
    vt_context_t ctx;
    fresh();
    g = builder.new_g(AMODE_SV48);
    builder.map(g, 52'h800_0000, 44'h800_0000, URWAD, PG_512G);
    ctx = make_context(1, 14'd2, 16'd0, bare_table(), g);
    check_ok("G only, 512 GiB leaf", model.translate(ctx, 52'h923_4567, LOAD_S), 44'h923_4567,
             SIZE_1G, 6'b000000, 4'b1011, 2'b01, 1);
    check_gpf("G only, fetch", model.translate(ctx, 52'h923_4567, FETCH_S), 64'h923_4567_000, 0,
              LANE_WALK, 1);
    check_gpf("G only, beyond 50 bits", model.translate(ctx, 52'h40_0000_0000, LOAD_S),
              64'h4_0000_0000_0000, 0, LANE_HIT, 0);

    // G-stage MXR comes from sstatus.MXR only
    builder.map(g, 52'h10, 44'hA_0000, FLAG_V | FLAG_X | FLAG_U | FLAG_A);
    check_gpf("G X-only load", model.translate(ctx, 52'h10, LOAD_S), 64'h1_0000, 0, LANE_WALK, 4);
    check_gpf("G X-only load, VMXR", model.translate(ctx, 52'h10, with_bits(LOAD_S, .vmxr(1))),
              64'h1_0000, 0, LANE_WALK, 4);
    check_ok("G X-only load, MXR", model.translate(ctx, 52'h10, with_bits(LOAD_S, .mxr(1))),
             44'hA_0000, SIZE_4K, 6'b000000, 4'b0100, 2'b01, 4);
  endtask

  // VS stage over a Bare G stage, and VS-level MXR
  task automatic vs_only();
    vt_table_t   vs;
    vt_context_t ctx;
    fresh();
    vs = builder.new_vs(AMODE_SV39, bare_table());
    builder.map(vs, 52'h12345, 44'hABCDE, FLAG_V | FLAG_X | FLAG_A);
    ctx = make_context(1, 14'd6, 16'd2, vs, bare_table());
    note("VS-only root is a host page", vs.root == 44'h8_0000, "root");
    check_word("VS-only leaf pte", 56'h8000_2a28, 64'h2af3_7849);
    check_fault("VS-only X-only load", model.translate(ctx, 52'h12345, LOAD_S), ST_PF, LANE_ANY, 3);
    check_ok("VS-only X-only load, VMXR", model.translate(
             ctx, 52'h12345, with_bits(LOAD_S, .vmxr(1))), 44'hABCDE, SIZE_4K, 6'b000100, 4'b0000,
             2'b10, 3);
  endtask

  // No stage at all
  task automatic identity();
    vt_context_t ctx;
    fresh();
    ctx = make_context(0, 0, 16'd3, bare_table(), bare_table());
    check_fault("identity V=0", model.translate(ctx, 52'h12_3456_789A, STORE_U), ST_OK, LANE_HIT,
                0);
    note("identity ppn", model.translate(ctx, 52'h12_3456_789A, STORE_U
         ).rsp.ppn == 44'h12_3456_789A, "ppn");
    check_fault("identity beyond 56 bits", model.translate(ctx, 52'h1000_0000_0000, LOAD_S), ST_AF,
                LANE_HIT, 0);
    ctx.v = 1;
    ctx.vmid = 14'd9;
    check_fault("identity V=1", model.translate(ctx, 52'h5, FETCH_U), ST_OK, LANE_HIT, 0);

    // HYP=0 ignores V and hgatp
    fresh(0);
    ctx = make_context(1, 14'd1, 16'd3, bare_table(), builder.new_g(AMODE_SV39));
    check_fault("HYP=0 ignores hgatp", model.translate(ctx, 52'h77, LOAD_S), ST_OK, LANE_HIT, 0);
  endtask

  // Old and new translations around a change and its fence
  task automatic scoreboard_windows();
    vt_table_t s1;
    vt_context_t ctx;
    vt_rsp_t old_rsp;
    vt_rsp_t new_rsp;
    vt_fence_t f;
    bit ok;
    fresh();
    s1 = builder.new_s1(AMODE_SV39);
    builder.map(s1, 52'h12345, 44'hABCDE, RWAD);
    ctx = make_context(0, 0, 16'd5, s1, bare_table());
    image.seal();

    old_rsp = '0;
    old_rsp.status = ST_OK;
    old_rsp.ppn = 44'hABCDE;
    old_rsp.size = SIZE_4K;
    old_rsp.s1_perm = 6'b100011;
    old_rsp.stages = 2'b10;
    new_rsp = old_rsp;
    new_rsp.ppn = 44'hBBBBB;

    board.request(1, 3'd1, 52'h12345, ctx, LOAD_S, 10);
    note("sb plain hit", board.response(1, LANE_HIT, 3'd1, old_rsp, 13), "rejected");
    board.request(1, 3'd1, 52'h12345, ctx, LOAD_S, 20);
    note("sb new before change", !board.response(1, LANE_HIT, 3'd1, new_rsp, 23), "accepted");

    // remap, then both are fine until a covering fence is acknowledged
    builder.map(s1, 52'h12345, 44'hBBBBB, RWAD);
    board.request(0, 3'd2, 52'h12345, ctx, LOAD_S, 30);
    note("sb old after change", board.response(0, LANE_HIT, 3'd2, old_rsp, 33), "rejected");
    board.request(0, 3'd2, 52'h12345, ctx, LOAD_S, 34);
    note("sb new after change", board.response(0, LANE_WALK, 3'd2, new_rsp, 90), "rejected");

    // fences that do not cover the page or the context
    f = '0;
    f.kind = FT_SFENCE;
    f.addr_valid = 1;
    f.addr = 52'h55555;
    board.fence(f, 100);
    board.fence_ack(104);
    f.addr = 52'h12345;
    f.asid_valid = 1;
    f.asid = 16'd6;
    board.fence(f, 110);
    board.fence_ack(114);
    f.asid_valid = 0;
    f.kind = FT_HVVMA;
    board.fence(f, 120);
    board.fence_ack(124);
    board.request(0, 3'd3, 52'h12345, ctx, LOAD_S, 130);
    note("sb old after other fences", board.response(0, LANE_HIT, 3'd3, old_rsp, 133), "rejected");

    // covering fence: old still fine before the ack, not after
    f.kind = FT_SFENCE;
    board.fence(f, 140);
    board.request(0, 3'd4, 52'h12345, ctx, LOAD_S, 141);
    note("sb old before ack", board.response(0, LANE_HIT, 3'd4, old_rsp, 144), "rejected");
    board.fence_ack(145);
    board.request(0, 3'd4, 52'h12345, ctx, LOAD_S, 150);
    ok = board.response(0, LANE_HIT, 3'd4, old_rsp, 153);
    note("sb old after ack", !ok && board.fence_violations == 1, "accepted");
    board.request(0, 3'd4, 52'h12345, ctx, LOAD_S, 160);
    note("sb new after ack", board.response(0, LANE_HIT, 3'd4, new_rsp, 163), "rejected");

    // RETRY after a fence without an address, unknown IDs and lanes
    board.request(1, 3'd7, 52'h12345, ctx, LOAD_S, 170);
    f.addr_valid = 0;
    board.fence(f, 171);
    note("sb retry", board.response(1, LANE_WALK, 3'd7, '{status: ST_RETRY, default: 0}, 173
         ) && board.retries == 1, "retry");
    board.fence_ack(176);
    note("sb unknown id", !board.response(1, LANE_WALK, 3'd7, new_rsp, 174), "accepted");
    board.request(1, 3'd5, 52'h12346, ctx, LOAD_S, 180);
    note("sb walk fault on the hit lane", !board.response(
         1, LANE_HIT, 3'd5, '{status: ST_PF, default: 0}, 183), "accepted");
    note("sb error count", board.errors == 4, $sformatf("%0d errors", board.errors));
    note("sb old accepted count", board.old_accepted == 3, $sformatf("%0d", board.old_accepted));
    note("sb nothing outstanding", board.outstanding() == 0, "outstanding");
  endtask

  // G-stage changes are closed only by hfence.gvma of the VMID
  task automatic scoreboard_gstage();
    vt_table_t g;
    vt_table_t vs;
    vt_context_t ctx;
    vt_rsp_t old_rsp;
    vt_fence_t f;
    fresh();
    g  = builder.new_g(AMODE_SV39);
    vs = builder.new_vs(AMODE_SV39, g);
    builder.map(g, 52'h80, 44'h9_0000, URWAD);
    builder.map(vs, 52'h12345, 44'h80, URWAD);
    ctx = make_context(1, 14'd3, 16'd7, vs, g);
    image.seal();
    old_rsp = '0;
    old_rsp.status = ST_OK;
    old_rsp.ppn = 44'h9_0000;
    old_rsp.s1_perm = 6'b101011;
    old_rsp.s2_perm = 4'b1011;
    old_rsp.stages = 2'b11;

    builder.map(g, 52'h80, 44'h9_1000, URWAD);
    f = '0;
    f.kind = FT_HVVMA;
    f.vmid = 14'd3;
    f.addr_valid = 1;
    f.addr = 52'h55;
    board.fence(f, 10);
    board.fence_ack(12);
    f.kind = FT_HGVMA;
    f.addr_valid = 0;
    f.vmid_valid = 1;
    f.vmid = 14'd4;
    board.fence(f, 20);
    board.fence_ack(22);
    board.request(1, 3'd0, 52'h12345, ctx, LOAD_U, 30);
    note("sb G change open", board.response(1, LANE_HIT, 3'd0, old_rsp, 33), "rejected");
    builder.map(g, 52'h81, 44'h9_3000, URWAD);
    f.vmid = 14'd3;
    f.addr_valid = 1;
    f.addr = 52'h80;
    board.fence(f, 40);
    board.fence_ack(42);
    board.request(1, 3'd0, 52'h12345, ctx, LOAD_U, 50);
    note("sb G change closed", !board.response(1, LANE_HIT, 3'd0, old_rsp, 53), "accepted");

    // hfence.gvma orders no VS-stage entry, hfence.vvma without an address does
    builder.map(vs, 52'h12345, 44'h81, URWAD);
    old_rsp.ppn = 44'h9_1000;
    board.request(1, 3'd0, 52'h12345, ctx, LOAD_U, 54);
    note("sb VS change open", board.response(1, LANE_HIT, 3'd0, old_rsp, 57), "rejected");
    f.addr_valid = 0;
    board.fence(f, 58);
    board.fence_ack(59);
    board.request(1, 3'd0, 52'h12345, ctx, LOAD_U, 60);
    note("sb VS change not ordered by hfence.gvma", board.response(1, LANE_HIT, 3'd0, old_rsp, 63),
         "rejected");
    f.kind = FT_HVVMA;
    f.vmid_valid = 0;
    board.fence(f, 64);
    board.fence_ack(66);
    board.request(1, 3'd0, 52'h12345, ctx, LOAD_U, 67);
    note("sb VS change closed by hfence.vvma", !board.response(1, LANE_HIT, 3'd0, old_rsp, 69),
         "accepted");

    // reset empties the block, so older translations are gone too
    builder.map(g, 52'h81, 44'h9_2000, URWAD);
    board.reset(70);
    board.request(1, 3'd0, 52'h12345, ctx, LOAD_U, 400);
    old_rsp.ppn = 44'h9_3000;
    note("sb reset closes changes", !board.response(1, LANE_HIT, 3'd0, old_rsp, 403), "accepted");
  endtask

  // RETRY rules of the interface specification
  task automatic scoreboard_retry();
    vt_table_t s39;
    vt_table_t s48;
    vt_table_t g;
    vt_table_t vs;
    vt_context_t a;
    vt_context_t b;
    vt_context_t c;
    vt_context_t n;
    vt_context_t n2;
    vt_context_t idc;
    vt_context_t extra;
    vt_fence_t f;
    vt_rsp_t retry;
    int unsigned errors;
    longint unsigned t;
    fresh();
    s39 = builder.new_s1(AMODE_SV39);
    s48 = builder.new_s1(AMODE_SV48);
    g = builder.new_g(AMODE_SV39);
    vs = builder.new_vs(AMODE_SV39, g);
    builder.map(s39, 52'h40201, 44'h1_0000, URWAD);
    // a 2 MiB global VS page over 4 KiB G pages: a split translation
    builder.map(vs, 52'h200, 44'h400, URWAD | FLAG_G, PG_2M);
    builder.map(g, 52'h405, 44'h2_0000, URWAD);
    a = make_context(0, 0, 16'd5, s39, bare_table());
    b = make_context(0, 0, 16'd6, s48, bare_table());
    c = make_context(1, 14'd2, 16'd0, bare_table(), g);
    n = make_context(1, 14'd4, 16'd1, vs, g);
    n2 = make_context(1, 14'd4, 16'd2, vs, g);
    idc = make_context(0, 0, 16'd7, bare_table(), bare_table());
    image.seal();
    retry = '0;
    retry.status = ST_RETRY;
    t = 1000;

    // no fence at all
    errors = board.errors;
    board.request(0, 3'd0, 52'h40201, a, LOAD_S, t);
    void'(board.response(0, LANE_WALK, 3'd0, retry, t + 20));
    board.settle_all();
    note("sb RETRY with no fence", board.errors == errors + 1, "accepted");

    // whole-context sfence.vma: exposed from P-... to P+2, answered from P
    t = 2000;
    f = '0;
    f.kind = FT_SFENCE;
    board.request(0, 3'd0, 52'h40201, a, LOAD_S, t - 40);
    board.request(0, 3'd1, 52'h40201, a, LOAD_S, t + 2);
    board.request(0, 3'd2, 52'h40201, a, LOAD_S, t + 3);
    board.request(0, 3'd3, 52'h40201, a, LOAD_S, t - 10);
    errors = board.errors;
    void'(board.response(0, LANE_WALK, 3'd3, retry, t - 1));
    board.settle_all();
    note("sb RETRY answered before the fence", board.errors == errors + 1, "accepted");
    board.fence(f, t);
    board.fence_ack(t + 10);
    errors = board.errors;
    void'(board.response(0, LANE_WALK, 3'd0, retry, t + 4));
    void'(board.response(0, LANE_WALK, 3'd1, retry, t + 9));
    board.settle_all();
    note("sb RETRY exposed to a fence without an address", board.errors == errors, "rejected");
    errors = board.errors;
    void'(board.response(0, LANE_WALK, 3'd2, retry, t + 9));
    board.settle_all();
    note("sb RETRY accepted after P+2", board.errors == errors + 1, $sformatf(
         "%0d errors", board.errors - errors));

    // no RETRY from a fence in the cycle of its acknowledge or later, unless
    // a later fence that the request is exposed to allows it
    t = 2500;
    board.request(0, 3'd0, 52'h40201, a, LOAD_S, t - 20);
    board.request(0, 3'd1, 52'h40201, a, LOAD_S, t - 20);
    board.request(0, 3'd2, 52'h40201, a, LOAD_S, t + 1);
    board.fence(f, t);
    board.fence_ack(t + 6);
    errors = board.errors;
    void'(board.response(0, LANE_WALK, 3'd0, retry, t + 5));
    void'(board.response(0, LANE_WALK, 3'd1, retry, t + 6));
    board.settle_all();
    note("sb RETRY in the cycle of fence_ack",
         board.errors == errors + 1 && board.retries_late == 1, $sformatf(
         "%0d errors", board.errors - errors));
    board.fence(f, t + 10);
    board.fence_ack(t + 15);
    void'(board.response(0, LANE_WALK, 3'd2, retry, t + 12));
    board.settle_all();
    note("sb RETRY after fence_ack from a later fence", board.errors == errors + 1, "rejected");
    board.request(0, 3'd0, 52'h40201, a, LOAD_S, t + 20);
    board.fence(f, t + 21);
    board.fence_ack(t + 26);
    f.addr_valid = 1;
    f.addr = 52'h80000;
    board.fence(f, t + 30);
    board.fence_ack(t + 36);
    void'(board.response(0, LANE_WALK, 3'd0, retry, t + 32));
    board.settle_all();
    note("sb RETRY after fence_ack, later address fence outside the region",
         board.errors == errors + 2 && board.retries_late == 2, "accepted");

    // address fence of VA 0x4020_1000 in Sv39 and Sv48 contexts
    t = 3000;
    f.addr_valid = 1;
    f.addr = 52'h40201;
    board.request(0, 3'd0, 52'h7ffff, a, LOAD_S, t - 5);
    board.request(0, 3'd1, 52'h80000, a, LOAD_S, t - 5);
    board.request(0, 3'd2, 52'h3ffff, a, LOAD_S, t - 5);
    board.request(1, 3'd0, 52'h7_0000, b, LOAD_S, t - 5);
    board.request(1, 3'd1, 52'h800_0000, b, LOAD_S, t - 5);
    board.request(1, 3'd2, 52'h40201, a, LOAD_S, t - 5);
    board.fence(f, t);
    board.fence_ack(t + 12);
    errors = board.errors;
    void'(board.response(0, LANE_WALK, 3'd0, retry, t + 8));
    void'(board.response(1, LANE_WALK, 3'd0, retry, t + 8));
    board.settle_all();
    note("sb RETRY in the region of an address fence", board.errors == errors, "rejected");
    void'(board.response(0, LANE_WALK, 3'd1, retry, t + 8));
    board.settle_all();
    note("sb RETRY above the 1 GiB region", board.errors == errors + 1, "accepted");
    void'(board.response(0, LANE_WALK, 3'd2, retry, t + 8));
    board.settle_all();
    note("sb RETRY below the 1 GiB region", board.errors == errors + 2, "accepted");
    void'(board.response(1, LANE_WALK, 3'd1, retry, t + 8));
    board.settle_all();
    note("sb RETRY outside the 512 GiB region", board.errors == errors + 3, "accepted");
    void'(board.response(1, LANE_HIT, 3'd2, retry, t + 8));
    board.settle_all();
    note("sb RETRY on the hit lane", board.errors == errors + 4, "accepted");

    // a context without a first stage, and identity
    t = 4000;
    f.kind = FT_HVVMA;
    f.vmid = 14'd2;
    f.addr = 52'h123;
    board.request(0, 3'd0, 52'h123, c, LOAD_U, t - 5);
    board.request(0, 3'd1, 52'h123, idc, LOAD_U, t - 5);
    board.fence(f, t);
    board.fence_ack(t + 6);
    errors = board.errors;
    void'(board.response(0, LANE_WALK, 3'd0, retry, t + 8));
    board.settle_all();
    note("sb RETRY of a G-only context after an address fence", board.errors == errors + 1, "accepted");
    f.addr_valid = 0;
    board.request(0, 3'd0, 52'h123, c, LOAD_U, t + 10);
    board.fence(f, t + 11);
    board.fence_ack(t + 20);
    void'(board.response(0, LANE_WALK, 3'd0, retry, t + 18));
    void'(board.response(0, LANE_WALK, 3'd1, retry, t + 18));
    board.settle_all();
    note("sb RETRY of a G-only context after hfence.vvma, of identity never", board.errors == errors + 2,
         $sformatf("%0d errors", board.errors - errors));

    // split page: allowed outside the region until a fence retires the context
    t = 5000;
    board.request(1, 3'd0, 52'h205, n, LOAD_U, t);
    note("sb split answer", board.response(1, LANE_WALK, 3'd0, model.translate(n, 52'h205, LOAD_U).rsp, t + 60),
         "rejected");
    f.kind = FT_HVVMA;
    f.vmid = 14'd4;
    f.addr_valid = 1;
    f.addr = 52'h4_0000;
    f.asid_valid = 0;
    board.request(1, 3'd1, 52'h1_0000, n, LOAD_U, t + 70);
    board.request(1, 3'd2, 52'h1_0000, n2, LOAD_U, t + 70);
    board.fence(f, t + 80);
    board.fence_ack(t + 92);
    errors = board.errors;
    void'(board.response(1, LANE_WALK, 3'd1, retry, t + 90));
    void'(board.response(1, LANE_WALK, 3'd2, retry, t + 90));
    board.settle_all();
    note("sb RETRY of a context that may hold a split page", board.errors == errors, "rejected");
    board.request(1, 3'd1, 52'h1_0000, n, LOAD_U, t + 100);
    board.fence(f, t + 110);
    board.fence_ack(t + 122);
    void'(board.response(1, LANE_WALK, 3'd1, retry, t + 120));
    board.settle_all();
    note("sb RETRY of a split context after a second address fence", board.errors == errors, "rejected");
    f.addr_valid = 0;
    f.asid_valid = 1;
    f.asid = 16'd1;
    board.fence(f, t + 130);
    board.fence_ack(t + 135);
    f.addr_valid = 1;
    f.asid_valid = 0;
    board.request(1, 3'd1, 52'h1_0000, n, LOAD_U, t + 140);
    board.request(1, 3'd2, 52'h1_0000, n2, LOAD_U, t + 140);
    board.fence(f, t + 150);
    board.fence_ack(t + 162);
    void'(board.response(1, LANE_WALK, 3'd1, retry, t + 160));
    board.settle_all();
    note("sb RETRY after a fence without an address retired the split context", board.errors == errors + 1,
         "accepted");
    void'(board.response(1, LANE_WALK, 3'd2, retry, t + 160));
    board.settle_all();
    note("sb RETRY of another ASID with the global split page", board.errors == errors + 1, "rejected");

    // slot-table retirements: the least recently used of 15 holders, any
    // holder when a new context finds 16, and hit-lane RETRY only then
    t = 6000;
    board.reset(t - 10);
    errors = board.errors;
    board.request(1, 3'd3, 52'h40201, a, LOAD_S, t);
    for (int k = 0; k < 14; k++) begin
      extra = a;
      extra.asid = 16'(100 + k);
      board.request(0, 3'd4, 52'h40201, extra, LOAD_S, t + 10 + k * 10);
      void'(board.response(0, LANE_HIT, 3'd4, model.translate(extra, 52'h40201, LOAD_S).rsp,
                           t + 13 + k * 10));
    end
    f = '0;
    f.kind = FT_SFENCE;
    f.addr_valid = 1;
    f.addr = 52'h40201;
    board.fence(f, t + 190);
    board.fence_ack(t + 195);
    void'(board.response(1, LANE_WALK, 3'd3, retry, t + 200));
    board.settle_all();
    note("sb RETRY of the least recently used of 15 holders, after a fence_ack",
         board.errors == errors && board.retries_slots == 1, $sformatf(
         "%0d errors", board.errors - errors));
    extra = a;
    extra.asid = 16'd100;
    board.request(1, 3'd3, 52'h40201, extra, LOAD_S, t + 210);
    void'(board.response(1, LANE_WALK, 3'd3, retry, t + 250));
    board.settle_all();
    note("sb RETRY of the most recently used of 15 holders", board.errors == errors + 1,
         "accepted");
    extra.asid = 16'd200;
    board.request(0, 3'd4, 52'h40201, extra, LOAD_S, t + 260);
    void'(board.response(0, LANE_HIT, 3'd4, retry, t + 263));
    board.settle_all();
    note("sb hit-lane RETRY with 15 other holders", board.errors == errors + 2, "accepted");
    extra.asid = 16'd201;
    board.request(0, 3'd4, 52'h40201, extra, LOAD_S, t + 270);
    void'(board.response(0, LANE_HIT, 3'd4, retry, t + 273));
    board.settle_all();
    note("sb hit-lane RETRY with 16 other holders", board.errors == errors + 2,
         $sformatf("%0d errors", board.errors - errors));
    f = '0;
    f.kind = FT_SFENCE;
    board.fence(f, t + 300);
    board.fence_ack(t + 305);
    extra.asid = 16'd202;
    board.request(0, 3'd4, 52'h40201, extra, LOAD_S, t + 310);
    void'(board.response(0, LANE_HIT, 3'd4, retry, t + 313));
    board.request(1, 3'd3, 52'h40201, idc, LOAD_S, t + 320);
    void'(board.response(1, LANE_HIT, 3'd3, retry, t + 323));
    board.settle_all();
    note("sb a fence without an address frees the slots, identity never", board.errors == errors + 4,
         $sformatf("%0d errors", board.errors - errors));
    board.reset(t + 400);
    board.request(1, 3'd3, 52'h40201, a, LOAD_S, t + 410);
    void'(board.response(1, LANE_HIT, 3'd3, retry, t + 413));
    board.settle_all();
    note("sb reset forgets the contexts", board.errors == errors + 5, "accepted");
  endtask

  // Superpage address fences, older open changes and random AXI errors
  task automatic scoreboard_details();
    vt_table_t s1;
    vt_context_t ctx;
    vt_rsp_t rsp;
    vt_fence_t f;
    fresh();
    s1 = builder.new_s1(AMODE_SV39);
    builder.map(s1, 52'h200, 44'h4_0000, RWAD, PG_2M);
    ctx = make_context(0, 0, 16'd5, s1, bare_table());
    image.seal();
    rsp = '0;
    rsp.status = ST_OK;
    rsp.ppn = 44'h4_0005;
    rsp.size = SIZE_2M;
    rsp.s1_perm = 6'b100011;
    rsp.stages = 2'b10;

    // remap the 2 MiB page, fence its first 4 KiB page: page 0x205 is covered too
    builder.map(s1, 52'h200, 44'h6_0000, RWAD, PG_2M);
    f = '0;
    f.kind = FT_SFENCE;
    f.addr_valid = 1;
    f.addr = 52'h200;
    board.fence(f, 10);
    board.fence_ack(12);
    board.request(0, 3'd0, 52'h205, ctx, LOAD_S, 20);
    note("sb superpage fence", !board.response(0, LANE_HIT, 3'd0, rsp, 23), "accepted");

    // two later changes, the older one fenced: only the newest two remain
    builder.map(s1, 52'h200, 44'h8_0000, RWAD, PG_2M);
    f.addr_valid = 0;
    board.fence(f, 30);
    board.fence_ack(32);
    builder.map(s1, 52'h200, 44'hA_0000, RWAD, PG_2M);
    rsp.ppn = 44'h8_0005;
    board.request(0, 3'd0, 52'h205, ctx, LOAD_S, 40);
    note("sb open change", board.response(0, LANE_HIT, 3'd0, rsp, 43), "rejected");
    rsp.ppn = 44'h6_0005;
    board.request(0, 3'd0, 52'h205, ctx, LOAD_S, 50);
    note("sb change before the fence", !board.response(0, LANE_HIT, 3'd0, rsp, 53), "accepted");

    // a global page of another address space of the same VMID
    begin
      vt_table_t   other;
      vt_context_t other_ctx;
      other = builder.new_s1(AMODE_SV39);
      builder.map(other, 52'h300, 44'hC_0000, RWAD | FLAG_G);
      builder.map(s1, 52'h300, 44'hD_0000, RWAD);
      other_ctx = make_context(0, 0, 16'd9, other, bare_table());
      rsp.ppn = 44'hC_0000;
      rsp.size = SIZE_4K;
      rsp.s1_perm = 6'b110011;
      board.request(1, 3'd2, 52'h300, ctx, LOAD_S, 54);
      note("sb global of a context not seen", !board.response(1, LANE_HIT, 3'd2, rsp, 57),
           "accepted");
      board.request(0, 3'd2, 52'h300, other_ctx, LOAD_S, 58);
      note("sb global", board.response(0, LANE_HIT, 3'd2, rsp, 61), "rejected");
      board.request(1, 3'd2, 52'h300, ctx, LOAD_S, 62);
      note("sb global of another context", board.response(1, LANE_HIT, 3'd2, rsp, 65
           ) && board.global_accepted == 1, "rejected");
      board.request(1, 3'd2, 52'h300, ctx, STORE_U, 66);
      note("sb global of another context, PF", board.response(
           1, LANE_HIT, 3'd2, '{status: ST_PF, default: 0}, 69), "rejected");
    end

    // an address fence orders a leaf, not a pointer on the path
    begin
      bit [PPN_W-1:0] table_ppn;
      vt_rsp_t earlier;
      builder.map(s1, 52'h400, 44'hE_0000, RWAD);
      f.addr_valid = 0;
      board.fence(f, 74);
      board.fence_ack(79);
      earlier = model.translate(ctx, 52'h400, LOAD_S).rsp;
      table_ppn = builder.alloc_host();
      image.poke({table_ppn, 12'd0}, make_pte(44'hF_0000, RWAD));
      builder.write_pte(s1, 52'h400, 1, make_pte(table_ppn, FLAG_V));
      f.addr_valid = 1;
      f.addr = 52'h400;
      board.fence(f, 80);
      board.fence_ack(86);
      board.request(0, 3'd3, 52'h400, ctx, LOAD_S, 90);
      note("sb pointer change not ordered by an address fence", board.response(
           0, LANE_HIT, 3'd3, earlier, 93), "rejected");
      f.addr_valid = 0;
      board.fence(f, 94);
      board.fence_ack(99);
      board.request(0, 3'd3, 52'h400, ctx, LOAD_S, 100);
      note("sb pointer change ordered by a fence without an address", !board.response(
           0, LANE_HIT, 3'd3, earlier, 103), "accepted");
    end

    // an access fault is acceptable where a random error was injected on the path
    board.request(0, 3'd1, 52'h205, ctx, LOAD_S, 60);
    note("sb AF without an error", !board.response(
         0, LANE_WALK, 3'd1, '{status: ST_AF, default: 0}, 63), "accepted");
    image.note_random_error(56'h8000_1008);
    board.request(0, 3'd1, 52'h205, ctx, LOAD_S, 70);
    note("sb AF after a random error", board.response(
         0, LANE_WALK, 3'd1, '{status: ST_AF, default: 0}, 73), "rejected");
  endtask

  // AXI memory model
  logic clk;
  logic rst_n;
  logic arvalid;
  logic arready;
  logic [2:0] arid;
  logic [55:0] araddr;
  logic [7:0] arlen;
  logic rvalid;
  logic [2:0] rid;
  logic [127:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic [127:0] r_data[8];
  logic [1:0] r_resp[8];
  int unsigned r_beats;
  int unsigned r_lasts;

  vt_axi_mem #(
      .SEED(7)
  ) u_mem (
      .clk(clk),
      .rst_n(rst_n),
      .m_axi_arvalid(arvalid),
      .m_axi_arready(arready),
      .m_axi_arid(arid),
      .m_axi_araddr(araddr),
      .m_axi_arlen(arlen),
      .m_axi_arsize(3'd3),
      .m_axi_arburst(2'b01),
      .m_axi_arlock(1'b0),
      .m_axi_arcache(4'b0011),
      .m_axi_arprot(3'b001),
      .m_axi_rvalid(rvalid),
      .m_axi_rready(1'b1),
      .m_axi_rid(rid),
      .m_axi_rdata(rdata),
      .m_axi_rresp(rresp),
      .m_axi_rlast(rlast)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_beats <= 0;
      r_lasts <= 0;
    end else if (rvalid) begin
      r_data[rid] <= rdata;
      r_resp[rid] <= rresp;
      r_beats <= r_beats + 1;
      r_lasts <= r_lasts + int'(rlast);
    end
  end

  task automatic read(bit [2:0] id, bit [55:0] addr, bit [7:0] len = 0);
    @(negedge clk);
    arvalid = 1'b1;
    arid = id;
    araddr = addr;
    arlen = len;
    while (!arready) @(negedge clk);
    @(negedge clk);
    arvalid = 1'b0;
  endtask

  task automatic memory_cases();
    fresh();
    image.write(56'h1000, 64'h1111_2222_3333_4444);
    image.write(56'h1008, 64'h5555_6666_7777_8888);
    image.set_error(56'h2000, RESP_SLVERR);
    u_mem.set_image(image);
    u_mem.quiet = 1;
    arvalid = 1'b0;
    arid = '0;
    araddr = '0;
    arlen = '0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    // default latency, both lanes of one 16-byte block, an error, ARREADY stalls
    u_mem.configure(40, 120, 50, 30);
    read(3'd0, 56'h1000);
    read(3'd1, 56'h1008);
    read(3'd2, 56'h2000);
    repeat (200) @(posedge clk);
    note("axi three beats", r_beats == 3, $sformatf("%0d beats", r_beats));
    note("axi lane 0", r_data[0] == 128'h5555_6666_7777_8888_1111_2222_3333_4444, "data");
    note("axi lane 1", r_data[1] == 128'h5555_6666_7777_8888_1111_2222_3333_4444, "data");
    note("axi error", r_resp[2] == RESP_SLVERR && r_resp[0] == RESP_OKAY, "resp");
    foreach (u_mem.log[k]) begin
      longint unsigned trip;
      trip = u_mem.log[k].r_cycle - u_mem.log[k].ar_cycle;
      note("axi latency", trip >= 40 && trip <= 140, $sformatf("round trip %0d", trip));
    end
    note("axi no protocol error", u_mem.protocol_errors == 0, "protocol");
    note("axi RLAST", r_lasts == r_beats, "RLAST low");

    // six reads with a short latency come back out of order
    u_mem.configure(2, 30, 0, 0);
    u_mem.clear_log();
    for (int k = 0; k < 6; k++) read(3'(k), 56'h1000);
    repeat (40) @(posedge clk);
    begin
      bit in_order;
      in_order = 1;
      foreach (u_mem.log[k]) if (k > 0 && u_mem.log[k].id < u_mem.log[k-1].id) in_order = 0;
      note("axi out of order", u_mem.log.size() == 6 && !in_order, "order");
    end

    // placed beats: two reads of one word one a cycle from the placed cycle,
    // and a read issued after its placement ended with the usual latency
    u_mem.configure(3, 3, 0, 0);
    u_mem.clear_log();
    begin
      longint unsigned beat;
      longint unsigned got[int];
      longint unsigned trip;
      beat = u_mem.cycle + 20;
      u_mem.place_beat(56'h1000, beat, beat);
      u_mem.place_beat(56'h1008, beat, u_mem.cycle);
      read(3'd0, 56'h1000);
      read(3'd1, 56'h1000);
      read(3'd2, 56'h1008);
      repeat (30) @(posedge clk);
      foreach (u_mem.log[k]) got[int'(u_mem.log[k].id)] = u_mem.log[k].r_cycle;
      trip = 0;
      foreach (u_mem.log[k]) if (u_mem.log[k].id == 3'd2) trip = u_mem.log[k].r_cycle - u_mem.log[k].ar_cycle;
      note("axi placed beats", got.num() == 3 && got[0] == beat && got[1] == beat + 1, $sformatf(
           "beats %0d and %0d cycles after the placed one", longint'(got[0]) - longint'(beat),
           longint'(got[1]) - longint'(beat)));
      note("axi placement ended", trip == 4, $sformatf("round trip %0d", trip));
    end
    u_mem.clear_beats();

    // placements used once, one passed before its handshake, and a placed
    // beat while R gaps hold back every other
    u_mem.clear_log();
    begin
      longint unsigned beat;
      longint unsigned ar;
      longint unsigned got[int];
      longint unsigned trip[int];
      beat = u_mem.cycle + 20;
      u_mem.place_beat(56'h1000, beat, .once(1));
      u_mem.place_beat(56'h1008, u_mem.cycle, .once(1));
      read(3'd0, 56'h1000);
      read(3'd1, 56'h1000);
      read(3'd2, 56'h1008);
      repeat (30) @(posedge clk);
      u_mem.configure(3, 3, 0, 100);
      read(3'd3, 56'h1000);
      ar = u_mem.cycle - 1;
      u_mem.place_beat(56'h1008, ar + 4, .once(1));
      read(3'd4, 56'h1008);
      repeat (10) @(posedge clk);
      u_mem.configure(3, 3, 0, 0);
      repeat (5) @(posedge clk);
      foreach (u_mem.log[k]) begin
        got[int'(u_mem.log[k].id)] = u_mem.log[k].r_cycle;
        trip[int'(u_mem.log[k].id)] = u_mem.log[k].r_cycle - u_mem.log[k].ar_cycle;
      end
      note("axi placed once", got.num() == 5 && got[0] == beat && trip[1] == 4, $sformatf(
           "first beat %0d cycles after the placed one, round trip of the second %0d",
           longint'(got[0]) - longint'(beat), trip[1]));
      note("axi placed beat passed", trip[2] == 1, $sformatf("round trip %0d", trip[2]));
      note("axi placed beat through R gaps", got[4] == ar + 4 && got[3] > ar + 10, $sformatf(
           "placed beat %0d cycles after the placed one, held beat %0d cycles after its AR",
           longint'(got[4]) - longint'(ar + 4), longint'(got[3]) - longint'(ar)));
    end

    // ARLEN 1 and a seventh outstanding read are protocol errors
    u_mem.configure(100, 100, 0, 0);
    read(3'd0, 56'h1000, 8'd1);
    for (int k = 1; k < 7; k++) read(3'(k % 6), 56'h1000);
    note("axi protocol errors", u_mem.protocol_errors == 3, $sformatf(
         "%0d protocol errors", u_mem.protocol_errors));

    // reset drops what is outstanding
    rst_n = 1'b0;
    @(posedge clk);
    rst_n = 1'b1;
    repeat (150) @(posedge clk);
    note("axi reset drops reads", r_beats == 0 && u_mem.outstanding() == 0, $sformatf(
         "%0d beats after reset", r_beats));

    // a reset drops placements too
    u_mem.configure(3, 3, 0, 0);
    u_mem.clear_log();
    u_mem.place_beat(56'h1000, u_mem.cycle + 30);
    rst_n = 1'b0;
    @(posedge clk);
    rst_n = 1'b1;
    read(3'd0, 56'h1000);
    repeat (10) @(posedge clk);
    note("axi reset drops placements", u_mem.log.size() == 1 &&
         u_mem.log[0].r_cycle - u_mem.log[0].ar_cycle == 4, "placed beat after reset");
  endtask

  initial begin
    sv39_page();
    sv48_megapage();
    sv39_gigapage_faults();
    nested_sv39();
    nested_sv48();
    nested_limits();
    g_only();
    g_only_sv39();
    vs_only();
    identity();
    scoreboard_windows();
    scoreboard_gstage();
    scoreboard_details();
    scoreboard_retry();
    memory_cases();
    $display("model self-test: %0d passed, %0d failed", cases - failures, failures);
    if (failures != 0) $fatal(1, "model self-test failed");
    $finish;
  end

endmodule
