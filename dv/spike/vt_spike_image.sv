// Page-table images and expected answers for the Spike cross-check

module vt_spike_image;
  import vt_model_pkg::*;

  localparam bit [7:0] DATA = FLAG_V | FLAG_R | FLAG_W | FLAG_A | FLAG_D;
  localparam bit [7:0] GDATA = DATA | FLAG_U;
  localparam bit [7:0] CODE = FLAG_V | FLAG_R | FLAG_X | FLAG_A;
  localparam bit [7:0] GCODE = CODE | FLAG_U;
  localparam bit [7:0] RDONLY = FLAG_V | FLAG_R | FLAG_A | FLAG_D;
  localparam bit [7:0] GRDONLY = RDONLY | FLAG_U;
  localparam bit [7:0] CLEAN = FLAG_V | FLAG_R | FLAG_W | FLAG_A;
  localparam bit [7:0] GCLEAN = CLEAN | FLAG_U;
  localparam bit [7:0] XONLY = FLAG_V | FLAG_X | FLAG_A;
  localparam bit [7:0] GXONLY = XONLY | FLAG_U;
  localparam bit [7:0] RWX = DATA | FLAG_X;
  localparam bit [7:0] GRWX = RWX | FLAG_U;

  // access kinds, numbered as in vt_spike_gen.py
  localparam int LOAD = 0;
  localparam int STORE = 1;
  localparam int FETCH = 2;
  localparam int HLVX = 3;
  localparam int AMO = 4;

  // sstatus and vsstatus bits of a case, and effective privilege U
  localparam bit [4:0] S_SUM = 5'b00001;
  localparam bit [4:0] S_MXR = 5'b00010;
  localparam bit [4:0] VS_SUM = 5'b00100;
  localparam bit [4:0] VS_MXR = 5'b01000;
  localparam bit [4:0] USER = 5'b10000;

  // PTE bits 63:54 that a well-formed entry keeps clear
  localparam bit [63:0] PTE_RESERVED = 64'h1 << 54;
  localparam bit [63:0] PTE_PBMT = 64'h1 << 61;
  localparam bit [63:0] PTE_NAPOT = 64'h1 << 63;

  // The program pages that run in S, VS and HS mode, and in U and VU mode.
  // Every table maps them at the same address so that they can be fetched
  // under any translation.
  localparam bit [PPN_W-1:0] PROBE_PAGE = 44'h800f0;
  localparam bit [PPN_W-1:0] USER_PROBE_PAGE = 44'h800f1;

  // Host pages below Spike memory. Reads there raise an access fault on
  // Spike, and the model gets DECERR for every word of them.
  localparam bit [PPN_W-1:0] NO_MEMORY = 44'h70000;

  vt_image image;
  vt_pt_builder builder;
  vt_ref_model model;
  vt_context_t contexts[$];
  int out;

  function automatic int add_context(vt_context_t ctx);
    bit [63:0] first_stage;
    bit [63:0] g_stage;
    int index;
    first_stage = {ctx.s1_mode, ctx.asid, ctx.s1_ppn};
    g_stage = {ctx.s2_mode, 2'b00, ctx.vmid, ctx.s2_ppn};
    contexts.push_back(ctx);
    index = contexts.size() - 1;
    if (ctx.v) $fdisplay(out, "ctx %0d 1 %h %h %h", index, 64'd0, first_stage, g_stage);
    else $fdisplay(out, "ctx %0d 0 %h %h %h", index, first_stage, 64'd0, 64'd0);
    return index;
  endfunction

  // The SUM bit that governs the first stage is vsstatus.SUM with V=1, and
  // the other one is still set on Spike to show that it has no effect.
  function automatic void add_case(int index, bit [63:0] va, int kind = LOAD, bit [4:0] status = 0);
    vt_expect e;
    vt_attr_t attr;
    bit [1:0] acc;
    bit sum;
    string answer;
    acc = (kind == STORE || kind == AMO) ? ACC_STORE : (kind == FETCH) ? ACC_FETCH : ACC_LOAD;
    sum = contexts[index].v ? status[2] : status[0];
    attr = make_attr(acc, !status[4], sum, status[1], status[3], kind == HLVX);
    e = model.translate(contexts[index], VPN_W'(va >> 12), attr);
    answer = status_name(e.rsp.status);
    $fdisplay(out, "case %0d %h %0d %h %s %h %h %0d", index, va, kind, status, answer, e.rsp.ppn,
              e.rsp.gpa, e.rsp.implicit);
  endfunction

  function automatic void map_probe(vt_table_t s1, vt_table_t g);
    if (g.mode != AMODE_BARE) begin
      builder.map(g, VPN_W'(PROBE_PAGE), PROBE_PAGE, GCODE);
      builder.map(g, VPN_W'(USER_PROBE_PAGE), USER_PROBE_PAGE, GCODE);
    end
    if (s1.mode != AMODE_BARE) begin
      builder.map(s1, VPN_W'(PROBE_PAGE), PROBE_PAGE, CODE);
      builder.map(s1, VPN_W'(USER_PROBE_PAGE), USER_PROBE_PAGE, CODE | FLAG_U);
    end
  endfunction

  // set bits in a PTE that the builder wrote, pointer or leaf
  function automatic void spoil(vt_table_t t, bit [VPN_W-1:0] vpn, int level, bit [63:0] bits);
    builder.write_pte(t, vpn, level, builder.read_pte(t, vpn, level) | bits);
  endfunction

  function automatic void no_memory(bit [PPN_W-1:0] ppn);
    for (int word = 0; word < 512; word++) begin
      image.set_error({ppn, 12'd0} + PA_W'(8 * word), RESP_DECERR);
    end
  endfunction

  initial begin
    string path;
    vt_table_t s1;
    vt_table_t vs;
    vt_table_t g;
    int sv39;
    int sv48;
    int both39;
    int both48;
    int g_only;
    int vs_only;
    int twin;

    if (!$value$plusargs("out=%s", path)) path = "vt_spike_image.txt";
    out = $fopen(path, "w");
    if (out == 0) $fatal(1, "cannot open %s", path);

    // Host frames for tables start above the program, which sits at
    // 0x8000_0000 where Spike loads it.
    image = new();
    builder = new(image, 44'h80100);
    model = new(image, 1'b1);

    // V=0, Sv39
    s1 = builder.new_s1(AMODE_SV39);
    map_probe(s1, bare_table());
    builder.map(s1, 52'h00401, 44'h88001, DATA);
    builder.map(s1, 52'hf_ffff_fc00_0123, 44'h88002, DATA);
    builder.map(s1, 52'h00402, 44'h88003, FLAG_V | FLAG_R | FLAG_W);
    builder.map(s1, 52'h00403, 44'h88004, DATA | FLAG_U);
    builder.map(s1, 52'h40200, 44'h90000, DATA, PG_2M);
    builder.map(s1, 52'hc0000, 44'hc0000, DATA, PG_1G);
    builder.map(s1, 52'h00404, 44'h88005, RDONLY);
    builder.map(s1, 52'h00405, 44'h88006, CLEAN);
    builder.map(s1, 52'h00406, 44'h88007, XONLY);
    builder.map(s1, 52'h00407, 44'h88008, CODE | FLAG_U);
    builder.map(s1, 52'h00408, 44'h88009, RWX);
    builder.map(s1, 52'h00409, 44'h8800a, FLAG_V | FLAG_X);
    builder.map(s1, 52'h40400, 44'h90a00, RWX, PG_2M);
    builder.map(s1, 52'h0040a, 44'h8800b, XONLY | FLAG_U);
    builder.map(s1, 52'h0040b, 44'h8800c, FLAG_V | FLAG_R | FLAG_W | FLAG_U);
    builder.map(s1, 52'h0040c, 44'h8800d, CLEAN | FLAG_U);

    // malformed leaves
    builder.write_pte(s1, 52'h00410, 0, make_pte(44'h88020, DATA) | PTE_RESERVED);
    builder.write_pte(s1, 52'h00411, 0, make_pte(44'h88020, DATA) | PTE_PBMT);
    builder.write_pte(s1, 52'h00412, 0, make_pte(44'h88020, DATA) | PTE_NAPOT);
    builder.map(s1, 52'h00413, 44'h88020, FLAG_V | FLAG_W | FLAG_A | FLAG_D);
    builder.map(s1, 52'h00414, 44'h88020, FLAG_V | FLAG_W | FLAG_X | FLAG_A | FLAG_D);
    builder.write_pte(s1, 52'h00415, 0, make_pte(44'h88020, FLAG_V));
    builder.map(s1, 52'h40600, 44'h90c01, DATA, PG_2M);
    builder.map(s1, 52'h10_0000, 44'hc0200, DATA, PG_1G);

    // malformed pointers, each over a leaf that would be fine
    builder.map(s1, 52'h00a00, 44'h88021, DATA);
    spoil(s1, 52'h00a00, 1, 64'(FLAG_A));
    builder.map(s1, 52'h00c00, 44'h88021, DATA);
    spoil(s1, 52'h00c00, 1, 64'(FLAG_D));
    builder.map(s1, 52'h00e00, 44'h88021, DATA);
    builder.map(s1, 52'h00e01, 44'h88021, DATA | FLAG_U);
    spoil(s1, 52'h00e00, 1, 64'(FLAG_U));
    builder.map(s1, 52'h01000, 44'h88021, DATA);
    spoil(s1, 52'h01000, 1, PTE_RESERVED);
    builder.map(s1, 52'h14_0000, 44'h88021, DATA);
    spoil(s1, 52'h14_0000, 2, 64'(FLAG_U));

    // level-0 table where no memory answers
    builder.write_pte(s1, 52'h01200, 1, make_pte(NO_MEMORY, FLAG_V));
    no_memory(NO_MEMORY);
    sv39 = add_context(make_context(1'b0, 14'd0, 16'd1, s1, bare_table()));

    // V=0, Sv48
    s1   = builder.new_s1(AMODE_SV48);
    map_probe(s1, bare_table());
    builder.map(s1, 52'h1_2345_6789, 44'h88010, DATA);
    builder.map(s1, 52'hf_fff8_0000_0005, 44'h88011, DATA);
    builder.map(s1, 52'h4_0000_0200, 44'h90200, DATA, PG_2M);
    builder.map(s1, 52'h2_0004_0000, 44'hc0000, DATA, PG_1G);
    builder.map(s1, 52'h800_0000, 44'h0, DATA, PG_512G);
    builder.map(s1, 52'h1_2345_678b, 44'h88012, RWX);
    builder.map(s1, 52'h1_2345_678c, 44'h88013, DATA | FLAG_U);
    builder.map(s1, 52'h3_0000_0000, 44'h88014, DATA);
    spoil(s1, 52'h3_0000_0000, 3, 64'(FLAG_D));
    builder.map(s1, 52'h4_8000_0000, 44'h4_0000, DATA, PG_512G);
    sv48 = add_context(make_context(1'b0, 14'd0, 16'd2, s1, bare_table()));

    // V=1, Sv39 over Sv39x4
    g = builder.new_g(AMODE_SV39);
    vs = builder.new_vs(AMODE_SV39, g);
    map_probe(vs, g);
    builder.map(vs, 52'h00500, 44'h10000, DATA);
    builder.map(g, 52'h10000, 44'h88030, GDATA);
    builder.map(vs, 52'h00600, 44'h20000, DATA, PG_2M);
    builder.map(g, 52'h20005, 44'h88031, GDATA);
    builder.map(vs, 52'h00501, 44'h40003, DATA);
    builder.map(g, 52'h40000, 44'h90400, GDATA, PG_2M);
    builder.map(vs, 52'h40000, 44'hc0000, DATA, PG_1G);
    builder.map(vs, 52'h00800, 44'hc0200, DATA, PG_2M);
    builder.map(g, 52'hc0000, 44'hc0000, GDATA, PG_1G);
    builder.map(vs, 52'h00502, 44'h10001, DATA);
    builder.map(vs, 52'h00503, 44'h10002, DATA);
    builder.map(g, 52'h10002, 44'h88032, FLAG_V | FLAG_X | FLAG_U | FLAG_A);
    builder.map(vs, 52'h00504, 44'h10003, DATA);
    builder.map(g, 52'h10003, 44'h88040, GDATA);
    builder.map(vs, 52'h00505, 44'h10004, DATA);
    builder.map(g, 52'h10004, 44'h88033, GRDONLY);
    builder.map(vs, 52'h00506, 44'h10005, DATA);
    builder.map(g, 52'h10005, 44'h88034, GCLEAN);
    builder.map(vs, 52'h00507, 44'h10006, RDONLY);
    builder.map(g, 52'h10006, 44'h88035, GDATA);
    builder.map(vs, 52'h00508, 44'h10007, CLEAN);
    builder.map(g, 52'h10007, 44'h88036, GDATA);
    builder.map(vs, 52'h00509, 44'h10004, RDONLY);
    builder.map(vs, 52'h0050a, 44'h10008, RWX);
    builder.map(g, 52'h10008, 44'h88037, GRWX);
    builder.map(vs, 52'h0050b, 44'h10009, XONLY);
    builder.map(g, 52'h10009, 44'h88038, GXONLY);
    builder.map(vs, 52'h0050c, 44'h1000a, CODE);
    builder.map(g, 52'h1000a, 44'h88039, GDATA);
    builder.map(vs, 52'h0050d, 44'h1000b, DATA);
    builder.map(g, 52'h1000b, 44'h8803a, GRWX);
    builder.map(vs, 52'h0050e, 44'h1000c, DATA | FLAG_U);
    builder.map(g, 52'h1000c, 44'h8803b, GDATA);
    builder.map(vs, 52'h0050f, 44'h1000d, CODE | FLAG_U);
    builder.map(g, 52'h1000d, 44'h8803c, GRWX);

    // A level-1 pointer to a guest page that the G stage does not map, so
    // the walk faults on the implicit read of the level-0 PTE.
    builder.write_pte(vs, 52'h00a05, 1, make_pte(44'h30000, FLAG_V));

    // A level-0 table on a guest page that the G stage maps execute-only.
    // The implicit read needs R there, even with MXR set.
    builder.write_pte(vs, 52'h00e05, 1, make_pte(44'h30010, FLAG_V));
    builder.map(g, 52'h30010, builder.alloc_host(), GXONLY);

    // A level-0 table on a guest page that the G stage maps read-only. A
    // store through it needs only R for the implicit read, because the
    // walk never writes A or D.
    builder.write_pte(vs, 52'h01005, 1, make_pte(44'h30020, FLAG_V));
    builder.map(g, 52'h30020, builder.alloc_host(), GRDONLY);
    builder.write_pte(vs, 52'h01005, 0, make_pte(44'h1000e, DATA));
    builder.map(g, 52'h1000e, 44'h8803d, GDATA);

    // pages for VU mode and for HLV with SPVP clear
    builder.map(vs, 52'h0051c, 44'h1001c, DATA | FLAG_U);
    builder.map(g, 52'h1001c, 44'h88042, GRDONLY);
    builder.map(vs, 52'h0051d, 44'h1001d, XONLY | FLAG_U);
    builder.map(g, 52'h1001d, 44'h88043, GRWX);

    // malformed VS-stage leaves and pointers
    builder.write_pte(vs, 52'h01200, 0, make_pte(44'h10000, DATA) | PTE_RESERVED);
    builder.write_pte(vs, 52'h01201, 0, make_pte(44'h10000, DATA) | PTE_PBMT);
    builder.write_pte(vs, 52'h01202, 0, make_pte(44'h10000, DATA) | PTE_NAPOT);
    builder.map(vs, 52'h01203, 44'h10000, FLAG_V | FLAG_W | FLAG_A | FLAG_D);
    builder.write_pte(vs, 52'h01204, 0, make_pte(44'h10000, FLAG_V));
    builder.map(vs, 52'h01400, 44'h20201, DATA, PG_2M);
    builder.map(vs, 52'h01600, 44'h10000, DATA);
    spoil(vs, 52'h01600, 1, 64'(FLAG_A));
    builder.map(vs, 52'h01800, 44'h10000, DATA);
    spoil(vs, 52'h01800, 1, 64'(FLAG_D));
    builder.map(vs, 52'h01a00, 44'h10000, DATA);
    builder.map(vs, 52'h01a01, 44'h1000c, DATA | FLAG_U);
    spoil(vs, 52'h01a00, 1, 64'(FLAG_U));
    builder.map(vs, 52'h01c00, 44'h10000, DATA);
    spoil(vs, 52'h01c00, 1, PTE_RESERVED);

    // malformed G-stage leaves and pointers under the final address
    builder.map(vs, 52'h00510, 44'h10010, DATA);
    builder.write_pte(g, 52'h10010, 0, make_pte(44'h88044, GDATA) | PTE_RESERVED);
    builder.map(vs, 52'h00511, 44'h10011, DATA);
    builder.map(g, 52'h10011, 44'h88044, FLAG_V | FLAG_W | FLAG_U | FLAG_A | FLAG_D);
    builder.map(vs, 52'h00512, 44'h10012, DATA);
    builder.map(g, 52'h10012, 44'h88044, DATA);
    builder.map(vs, 52'h0051e, 44'h10012, DATA | FLAG_U);
    builder.map(vs, 52'h0051f, 44'h10012, RWX);
    builder.map(vs, 52'h00513, 44'h10013, DATA);
    builder.write_pte(g, 52'h10013, 0, make_pte(44'h88044, FLAG_V));
    builder.map(vs, 52'h00514, 44'h10014, DATA);
    builder.write_pte(g, 52'h10014, 0, make_pte(44'h88044, GDATA) | PTE_PBMT);
    builder.map(vs, 52'h00515, 44'h50005, DATA);
    builder.map(g, 52'h50000, 44'h90e01, GDATA, PG_2M);
    builder.map(vs, 52'h00516, 44'h60000, DATA);
    builder.map(g, 52'h60000, 44'h88044, GDATA);
    spoil(g, 52'h60000, 1, 64'(FLAG_A));
    builder.map(vs, 52'h00517, 44'h60200, DATA);
    builder.map(g, 52'h60200, 44'h88044, GDATA);
    spoil(g, 52'h60200, 1, 64'(FLAG_D));
    builder.map(vs, 52'h00518, 44'h60400, DATA);
    builder.map(g, 52'h60400, 44'h88044, GDATA);
    spoil(g, 52'h60400, 1, 64'(FLAG_U));
    builder.map(vs, 52'h00519, 44'h60600, DATA);
    builder.map(g, 52'h60600, 44'h88044, GDATA);
    spoil(g, 52'h60600, 1, PTE_RESERVED);
    builder.map(vs, 52'h0051a, 44'h20_0000, DATA);
    builder.map(g, 52'h20_0000, 44'h88044, GDATA);
    spoil(g, 52'h20_0000, 2, 64'(FLAG_U));

    // Guest 0x80200 and not 0x80000, whose level-1 entry leads to the
    // probe pages.
    builder.map(vs, 52'h0051b, 44'h80200, DATA);
    builder.write_pte(g, 52'h80200, 1, make_pte(NO_MEMORY + 2, FLAG_V));
    no_memory(NO_MEMORY + 2);

    // level-0 VS tables on guest pages that the G stage maps badly
    builder.write_pte(vs, 52'h01e05, 1, make_pte(44'h30030, FLAG_V));
    builder.map(g, 52'h30030, builder.alloc_host(), DATA);
    builder.write_pte(vs, 52'h02005, 1, make_pte(44'h30040, FLAG_V));
    builder.write_pte(g, 52'h30040, 0, make_pte(builder.alloc_host(), GDATA) | PTE_RESERVED);
    builder.write_pte(vs, 52'h02205, 1, make_pte(44'h30050, FLAG_V));
    builder.map(g, 52'h30050, NO_MEMORY + 1, GDATA);
    no_memory(NO_MEMORY + 1);
    both39 = add_context(make_context(1'b1, 14'd1, 16'd1, vs, g));

    // V=1, Sv48 over Sv48x4
    g = builder.new_g(AMODE_SV48);
    vs = builder.new_vs(AMODE_SV48, g);
    map_probe(vs, g);
    builder.map(vs, 52'h1_0000_0003, 44'h1_0000_0003, DATA);
    builder.map(g, 52'h1_0000_0003, 44'h88050, GDATA);
    builder.map(vs, 52'h1_0000_0200, 44'h4000_0400, DATA, PG_2M);
    builder.map(g, 52'h4000_0000, 44'hc0000, GDATA, PG_1G);
    builder.map(vs, 52'h800_0000, 44'h0, DATA, PG_512G);
    builder.map(g, 52'h12_3456, 44'h88051, GDATA);
    builder.map(vs, 52'h1_0000_0004, 44'h1_0000_0004, DATA);
    builder.map(vs, 52'h1_0000_0005, 44'h40_0000_0000, DATA);
    builder.map(vs, 52'h1_0000_0006, 44'h1_0000_0006, RWX);
    builder.map(g, 52'h1_0000_0006, 44'h88052, GRWX);
    builder.map(vs, 52'h1_0000_0007, 44'h1_0000_0007, RWX);
    both48 = add_context(make_context(1'b1, 14'd2, 16'd1, vs, g));

    // V=1, vsatp Bare, hgatp Sv39x4
    g = builder.new_g(AMODE_SV39);
    map_probe(bare_table(), g);
    builder.map(g, 52'h10_0000, 44'h88060, GDATA);
    builder.map(g, 52'h10_0200, 44'h90600, GDATA, PG_2M);
    builder.map(g, 52'h4_0000, 44'hc0000, GDATA, PG_1G);
    builder.map(g, 52'h10_0002, 44'h88061, GRDONLY);
    builder.map(g, 52'h10_0003, 44'h88062, GXONLY);
    builder.map(g, 52'h10_0004, 44'h88063, GCODE);
    builder.write_pte(g, 52'h10_0010, 0, make_pte(44'h88064, GDATA) | PTE_RESERVED);
    builder.map(g, 52'h10_0011, 44'h88064, DATA);
    builder.map(g, 52'h10_0012, 44'h88064, FLAG_V | FLAG_W | FLAG_U | FLAG_A | FLAG_D);
    builder.map(g, 52'hc0000, 44'hc0200, GDATA, PG_1G);
    builder.write_pte(g, 52'h10_0400, 1, make_pte(NO_MEMORY + 3, FLAG_V));
    no_memory(NO_MEMORY + 3);
    g_only = add_context(make_context(1'b1, 14'd3, 16'd0, bare_table(), g));

    // V=1, vsatp Sv39, hgatp Bare
    vs = builder.new_vs(AMODE_SV39, bare_table());
    map_probe(vs, bare_table());
    builder.map(vs, 52'h00300, 44'h88070, DATA);
    builder.map(vs, 52'h00400, 44'h90800, DATA, PG_2M);
    builder.map(vs, 52'h00302, 44'h88071, CLEAN);
    builder.map(vs, 52'h00303, 44'h88072, CODE);
    builder.map(vs, 52'h00304, 44'h88073, XONLY);
    builder.map(vs, 52'h00305, 44'h88074, DATA | FLAG_U);
    builder.write_pte(vs, 52'h00600, 1, make_pte(NO_MEMORY + 4, FLAG_V));
    no_memory(NO_MEMORY + 4);
    vs_only = add_context(make_context(1'b1, 14'd4, 16'd1, vs, bare_table()));

    // Second VM whose page reaches the same host frame as 0x504 of the first
    g = builder.new_g(AMODE_SV39);
    vs = builder.new_vs(AMODE_SV39, g);
    map_probe(vs, g);
    builder.map(vs, 52'h00777, 44'h15000, DATA);
    builder.map(g, 52'h15000, 44'h88040, GDATA);
    twin = add_context(make_context(1'b1, 14'd6, 16'd1, vs, g));

    image.seal();

    // Sv39: 4 KiB, 2 MiB and 1 GiB leaves, then page faults
    add_case(sv39, 64'h0000_0000_0040_1000);
    add_case(sv39, 64'h0000_0000_0040_1ff8);
    add_case(sv39, 64'hffff_ffc0_0012_3010);
    add_case(sv39, 64'h0000_0000_4025_3008);
    add_case(sv39, 64'h0000_0000_d234_5010);
    add_case(sv39, 64'h0000_0000_0060_0000);
    add_case(sv39, 64'h0000_0080_0000_0000);
    add_case(sv39, 64'h0000_0000_0040_2000);
    add_case(sv39, 64'h0000_0000_0040_3000);

    // Sv48: 4 KiB, 2 MiB, 1 GiB and 512 GiB leaves, then page faults
    add_case(sv48, 64'h0000_1234_5678_9000);
    add_case(sv48, 64'hffff_8000_0000_5020);
    add_case(sv48, 64'h0000_4000_0021_7000);
    add_case(sv48, 64'h0000_2000_7ff0_0018);
    add_case(sv48, 64'h0000_0080_8802_0008);
    add_case(sv48, 64'h0001_0000_0000_0000);
    add_case(sv48, 64'h0000_1234_5678_a000);

    // Sv39 over Sv39x4: splinters, superpages in both stages, faults
    add_case(both39, 64'h0000_0000_0050_0000);
    add_case(both39, 64'h0000_0000_0060_5000);
    add_case(both39, 64'h0000_0000_0050_1040);
    add_case(both39, 64'h0000_0000_6345_6000);
    add_case(both39, 64'h0000_0000_0080_7000);
    add_case(both39, 64'h0000_0000_0050_2010);
    add_case(both39, 64'h0000_0000_0050_3000);
    add_case(both39, 64'h0000_0000_00c0_0000);
    add_case(both39, 64'h0000_0000_00a0_5000);
    add_case(both39, 64'h0000_0000_0050_4000);

    // Sv48 over Sv48x4
    add_case(both48, 64'h0000_1000_0000_3000);
    add_case(both48, 64'h0000_1000_0020_9000);
    add_case(both48, 64'h0000_0081_2345_6008);
    add_case(both48, 64'h0000_1000_0000_4000);
    add_case(both48, 64'h0000_1000_0000_5000);

    // G stage only
    add_case(g_only, 64'h0000_0001_0000_0100);
    add_case(g_only, 64'h0000_0001_0020_3000);
    add_case(g_only, 64'h0000_0000_4abc_d000);
    add_case(g_only, 64'h0000_0001_0000_1000);
    add_case(g_only, 64'h0000_0200_0000_0018);

    // VS stage only
    add_case(vs_only, 64'h0000_0000_0030_0000);
    add_case(vs_only, 64'h0000_0000_0041_2000);
    add_case(vs_only, 64'h0000_0000_0030_1000);

    // two guest pages of different VMs on one host frame
    add_case(twin, 64'h0000_0000_0077_7000);

    // Sv39 stores: W, D and A, U with and without SUM, MXR gives no write
    add_case(sv39, 64'h0000_0000_0040_1008, STORE);
    add_case(sv39, 64'h0000_0000_4025_3010, STORE);
    add_case(sv39, 64'h0000_0000_d234_5018, STORE);
    add_case(sv39, 64'h0000_0000_0040_8010, STORE);
    add_case(sv39, 64'h0000_0000_0040_4000, STORE);
    add_case(sv39, 64'h0000_0000_0040_5000, STORE);
    add_case(sv39, 64'h0000_0000_0040_2000, STORE);
    add_case(sv39, 64'h0000_0000_0060_0000, STORE);
    add_case(sv39, 64'h0000_0080_0000_0000, STORE);
    add_case(sv39, 64'h0000_0000_0040_3000, STORE);
    add_case(sv39, 64'h0000_0000_0040_3010, STORE, S_SUM);
    add_case(sv39, 64'h0000_0000_0040_6000, STORE, S_MXR);

    // Sv39 loads under SUM and MXR
    add_case(sv39, 64'h0000_0000_0040_3018, LOAD, S_SUM);
    add_case(sv39, 64'h0000_0000_0040_3020, LOAD, VS_SUM);
    add_case(sv39, 64'h0000_0000_0040_6000, LOAD);
    add_case(sv39, 64'h0000_0000_0040_6008, LOAD, S_MXR);
    add_case(sv39, 64'h0000_0000_0040_6010, LOAD, VS_MXR);

    // Sv39 fetches: X, U never from S mode, A, superpages
    add_case(sv39, 64'h0000_0000_0040_8000, FETCH);
    add_case(sv39, 64'h0000_0000_0040_6008, FETCH);
    add_case(sv39, 64'h0000_0000_0040_1000, FETCH);
    add_case(sv39, 64'h0000_0000_0040_7000, FETCH);
    add_case(sv39, 64'h0000_0000_0040_7008, FETCH, S_SUM);
    add_case(sv39, 64'h0000_0000_0040_9000, FETCH);
    add_case(sv39, 64'h0000_0000_0060_0000, FETCH);
    add_case(sv39, 64'h0000_0080_0000_0000, FETCH);
    add_case(sv39, 64'h0000_0000_4041_1ff0, FETCH);
    add_case(sv39, 64'h0000_0000_d234_5010, FETCH);
    add_case(sv39, 64'h0000_0000_0040_4008, FETCH, S_MXR);

    // Sv48 stores and fetches
    add_case(sv48, 64'h0000_0080_8802_0010, STORE);
    add_case(sv48, 64'h0001_0000_0000_0000, STORE);
    add_case(sv48, 64'h0000_1234_5678_b008, STORE);
    add_case(sv48, 64'h0000_1234_5678_b000, FETCH);
    add_case(sv48, 64'h0000_1234_5678_9000, FETCH);
    add_case(sv48, 64'h0000_1234_5678_a000, FETCH);

    // Sv39 over Sv39x4 stores: W and D in each stage, first stage first
    add_case(both39, 64'h0000_0000_0050_0008, STORE);
    add_case(both39, 64'h0000_0000_6345_6ff8, STORE);
    add_case(both39, 64'h0000_0000_0050_5000, STORE);
    add_case(both39, 64'h0000_0000_0050_6000, STORE);
    add_case(both39, 64'h0000_0000_0050_7000, STORE);
    add_case(both39, 64'h0000_0000_0050_8000, STORE);
    add_case(both39, 64'h0000_0000_0050_9000, STORE);
    add_case(both39, 64'h0000_0000_0050_2010, STORE);
    add_case(both39, 64'h0000_0000_00a0_5008, STORE);
    add_case(both39, 64'h0000_0000_00e0_5018, STORE, S_MXR);
    add_case(both39, 64'h0000_0000_0050_a010, STORE);
    add_case(both39, 64'h0000_0000_0050_e000, STORE, VS_SUM);
    add_case(both39, 64'h0000_0000_0050_e008, STORE, S_SUM);

    // Sv39 over Sv39x4 fetches
    add_case(both39, 64'h0000_0000_0050_a000, FETCH);
    add_case(both39, 64'h0000_0000_0050_b000, FETCH);
    add_case(both39, 64'h0000_0000_0050_c000, FETCH);
    add_case(both39, 64'h0000_0000_0050_d000, FETCH);
    add_case(both39, 64'h0000_0000_0050_f000, FETCH, VS_SUM);
    add_case(both39, 64'h0000_0000_0050_2000, FETCH);
    add_case(both39, 64'h0000_0000_00a0_5000, FETCH);
    add_case(both39, 64'h0000_0000_00e0_5010, FETCH);

    // Sv39 over Sv39x4 HLVX: X in place of R in both stages
    add_case(both39, 64'h0000_0000_0050_a008, HLVX);
    add_case(both39, 64'h0000_0000_0050_b008, HLVX);
    add_case(both39, 64'h0000_0000_0050_c008, HLVX);
    add_case(both39, 64'h0000_0000_0050_d008, HLVX);
    add_case(both39, 64'h0000_0000_0050_0000, HLVX);
    add_case(both39, 64'h0000_0000_0050_f008, HLVX);
    add_case(both39, 64'h0000_0000_0050_f010, HLVX, VS_SUM);
    add_case(both39, 64'h0000_0000_00e0_5000, HLVX);
    add_case(both39, 64'h0000_0000_0050_d010, HLVX, S_MXR | VS_MXR);
    add_case(both39, 64'h0000_0000_0050_c010, HLVX, S_MXR);

    // Sv39 over Sv39x4 loads: SUM of each stage, MXR of each stage
    add_case(both39, 64'h0000_0000_0050_e010, LOAD, S_SUM);
    add_case(both39, 64'h0000_0000_0050_e018, LOAD, VS_SUM);
    add_case(both39, 64'h0000_0000_0050_b010, LOAD);
    add_case(both39, 64'h0000_0000_0050_b018, LOAD, VS_MXR);
    add_case(both39, 64'h0000_0000_0050_b020, LOAD, S_MXR);
    add_case(both39, 64'h0000_0000_0050_3008, LOAD, VS_MXR);
    add_case(both39, 64'h0000_0000_0050_3010, LOAD, S_MXR);
    add_case(both39, 64'h0000_0000_00e0_5008, LOAD, S_MXR | VS_MXR);

    // VS-stage table on a read-only guest page
    add_case(both39, 64'h0000_0000_0100_5000, LOAD);
    add_case(both39, 64'h0000_0000_0100_5008, STORE);

    // Sv48 over Sv48x4
    add_case(both48, 64'h0000_1000_0000_3008, STORE);
    add_case(both48, 64'h0000_1000_0000_5000, STORE);
    add_case(both48, 64'h0000_1000_0000_4000, FETCH);
    add_case(both48, 64'h0000_1000_0000_6000, FETCH);
    add_case(both48, 64'h0000_1000_0000_6008, HLVX);
    add_case(both48, 64'h0000_1000_0000_7000, FETCH);
    add_case(both48, 64'h0000_1000_0000_7008, HLVX);

    // G stage only
    add_case(g_only, 64'h0000_0001_0000_0108, STORE);
    add_case(g_only, 64'h0000_0001_0020_3008, STORE);
    add_case(g_only, 64'h0000_0001_0000_2000, STORE);
    add_case(g_only, 64'h0000_0001_0000_4000, STORE, S_MXR);
    add_case(g_only, 64'h0000_0200_0000_0018, STORE);
    add_case(g_only, 64'h0000_0001_0000_4008, FETCH);
    add_case(g_only, 64'h0000_0001_0000_3000, FETCH);
    add_case(g_only, 64'h0000_0001_0000_0000, FETCH);
    add_case(g_only, 64'h0000_0001_0000_1000, FETCH);
    add_case(g_only, 64'h0000_0200_0000_0000, FETCH);
    add_case(g_only, 64'h0000_0001_0000_3008, HLVX);
    add_case(g_only, 64'h0000_0001_0000_2008, HLVX);
    add_case(g_only, 64'h0000_0001_0000_3010, LOAD);
    add_case(g_only, 64'h0000_0001_0000_3018, LOAD, VS_MXR);
    add_case(g_only, 64'h0000_0001_0000_3020, LOAD, S_MXR);

    // VS stage only
    add_case(vs_only, 64'h0000_0000_0030_0008, STORE);
    add_case(vs_only, 64'h0000_0000_0030_2000, STORE);
    add_case(vs_only, 64'h0000_0000_0030_3000, STORE);
    add_case(vs_only, 64'h0000_0000_0030_3008, FETCH);
    add_case(vs_only, 64'h0000_0000_0041_2000, FETCH);
    add_case(vs_only, 64'h0000_0000_0030_3010, HLVX);
    add_case(vs_only, 64'h0000_0000_0030_0010, HLVX);
    add_case(vs_only, 64'h0000_0000_0030_4000, LOAD);
    add_case(vs_only, 64'h0000_0000_0030_4008, LOAD, VS_MXR);

    // a store through the second VM reaches the shared frame
    add_case(twin, 64'h0000_0000_0077_7008, STORE);
    add_case(twin, 64'h0000_0000_0077_7010, AMO);

    // Sv39 from U mode: U pages only, SUM has no effect, MXR does
    add_case(sv39, 64'h0000_0000_0040_3000, LOAD, USER);
    add_case(sv39, 64'h0000_0000_0040_3008, STORE, USER);
    add_case(sv39, 64'h0000_0000_0040_3010, AMO, USER);
    add_case(sv39, 64'h0000_0000_0040_7000, FETCH, USER);
    add_case(sv39, 64'h0000_0000_0040_7008, LOAD, USER);
    add_case(sv39, 64'h0000_0000_0040_1000, LOAD, USER);
    add_case(sv39, 64'h0000_0000_0040_1008, LOAD, USER | S_SUM);
    add_case(sv39, 64'h0000_0000_0040_1010, STORE, USER | S_SUM);
    add_case(sv39, 64'h0000_0000_0040_8000, FETCH, USER);
    add_case(sv39, 64'h0000_0000_0040_3018, FETCH, USER);
    add_case(sv39, 64'h0000_0000_0040_a000, LOAD, USER);
    add_case(sv39, 64'h0000_0000_0040_a008, LOAD, USER | S_MXR);
    add_case(sv39, 64'h0000_0000_0040_a010, LOAD, USER | VS_MXR);
    add_case(sv39, 64'h0000_0000_0040_a018, FETCH, USER);
    add_case(sv39, 64'h0000_0000_0040_b000, LOAD, USER);
    add_case(sv39, 64'h0000_0000_0040_c000, LOAD, USER);
    add_case(sv39, 64'h0000_0000_0040_c008, STORE, USER);
    add_case(sv39, 64'h0000_0000_0060_0000, LOAD, USER);
    add_case(sv39, 64'h0000_0080_0000_0000, LOAD, USER);

    // Sv39 AMOs, which need what a store needs
    add_case(sv39, 64'h0000_0000_0040_1010, AMO);
    add_case(sv39, 64'h0000_0000_4025_3018, AMO);
    add_case(sv39, 64'h0000_0000_0040_4008, AMO);
    add_case(sv39, 64'h0000_0000_0040_5008, AMO);
    add_case(sv39, 64'h0000_0000_0040_6018, AMO, S_MXR);
    add_case(sv39, 64'h0000_0000_0040_3020, AMO, S_SUM);
    add_case(sv39, 64'h0000_0000_0040_3028, AMO);

    // Sv39 walk checks
    add_case(sv39, 64'h0000_0000_0041_0000);
    add_case(sv39, 64'h0000_0000_0041_1000);
    add_case(sv39, 64'h0000_0000_0041_2000);
    add_case(sv39, 64'h0000_0000_0041_3000);
    add_case(sv39, 64'h0000_0000_0041_3008, STORE);
    add_case(sv39, 64'h0000_0000_0041_4000, FETCH);
    add_case(sv39, 64'h0000_0000_0041_5000);
    add_case(sv39, 64'h0000_0000_4060_0000);
    add_case(sv39, 64'h0000_0001_0000_0000);
    add_case(sv39, 64'h0000_0000_00a0_0000);
    add_case(sv39, 64'h0000_0000_00c0_0000, STORE);
    add_case(sv39, 64'h0000_0000_00e0_0000);
    add_case(sv39, 64'h0000_0000_0100_0000);
    add_case(sv39, 64'h0000_0001_4000_0000);
    add_case(sv39, 64'h0000_0000_00e0_1000, LOAD, USER);
    add_case(sv39, 64'h0000_0000_0120_0000);
    add_case(sv39, 64'h0000_0000_0120_0008, STORE);
    add_case(sv39, 64'h0000_0000_0120_0010, FETCH);
    add_case(sv39, 64'h0000_0000_0120_0018, LOAD, USER);

    // Sv48 from U mode, AMO and walk checks
    add_case(sv48, 64'h0000_1234_5678_c000, LOAD, USER);
    add_case(sv48, 64'h0000_1234_5678_9000, LOAD, USER);
    add_case(sv48, 64'h0000_1234_5678_9008, AMO);
    add_case(sv48, 64'h0000_3000_0000_0000);
    add_case(sv48, 64'h0000_4800_0000_0000);

    // Sv39 over Sv39x4 from VU mode and with SPVP clear
    add_case(both39, 64'h0000_0000_0050_e000, LOAD, USER);
    add_case(both39, 64'h0000_0000_0050_e008, STORE, USER);
    add_case(both39, 64'h0000_0000_0050_e010, AMO, USER);
    add_case(both39, 64'h0000_0000_0050_0000, LOAD, USER);
    add_case(both39, 64'h0000_0000_0050_0008, LOAD, USER | VS_SUM);
    add_case(both39, 64'h0000_0000_0050_0010, STORE, USER | VS_SUM | S_SUM);
    add_case(both39, 64'h0000_0000_0050_f000, FETCH, USER);
    add_case(both39, 64'h0000_0000_0050_f010, LOAD, USER);
    add_case(both39, 64'h0000_0000_0050_a000, FETCH, USER);
    add_case(both39, 64'h0000_0000_0050_f008, HLVX, USER);
    add_case(both39, 64'h0000_0000_0050_a008, HLVX, USER);
    add_case(both39, 64'h0000_0000_0051_c000, LOAD, USER);
    add_case(both39, 64'h0000_0000_0051_c008, STORE, USER);
    add_case(both39, 64'h0000_0000_0051_d000, LOAD, USER);
    add_case(both39, 64'h0000_0000_0051_d008, LOAD, USER | VS_MXR);
    add_case(both39, 64'h0000_0000_0051_d010, LOAD, USER | S_MXR);
    add_case(both39, 64'h0000_0000_0051_d018, HLVX, USER);
    add_case(both39, 64'h0000_0000_0051_d020, FETCH, USER);

    // Sv39 over Sv39x4 AMOs
    add_case(both39, 64'h0000_0000_0050_0018, AMO);
    add_case(both39, 64'h0000_0000_0050_5008, AMO);
    add_case(both39, 64'h0000_0000_0050_7008, AMO);

    // VS-stage walk checks
    add_case(both39, 64'h0000_0000_0120_0000);
    add_case(both39, 64'h0000_0000_0120_1000);
    add_case(both39, 64'h0000_0000_0120_2000);
    add_case(both39, 64'h0000_0000_0120_3000);
    add_case(both39, 64'h0000_0000_0120_3008, STORE);
    add_case(both39, 64'h0000_0000_0120_4000);
    add_case(both39, 64'h0000_0000_0140_0000);
    add_case(both39, 64'h0000_0000_0160_0000);
    add_case(both39, 64'h0000_0000_0180_0000, STORE);
    add_case(both39, 64'h0000_0000_01a0_0000);
    add_case(both39, 64'h0000_0000_01c0_0000, FETCH);
    add_case(both39, 64'h0000_0000_01a0_1000, LOAD, USER);

    // G-stage walk checks on the final address
    add_case(both39, 64'h0000_0000_0051_0000);
    add_case(both39, 64'h0000_0000_0051_1000);
    add_case(both39, 64'h0000_0000_0051_1008, STORE);
    add_case(both39, 64'h0000_0000_0051_2000);
    add_case(both39, 64'h0000_0000_0051_e000, LOAD, USER);
    add_case(both39, 64'h0000_0000_0051_f000, HLVX);
    add_case(both39, 64'h0000_0000_0051_3000);
    add_case(both39, 64'h0000_0000_0051_4000);
    add_case(both39, 64'h0000_0000_0051_5000);
    add_case(both39, 64'h0000_0000_0051_6000);
    add_case(both39, 64'h0000_0000_0051_7000, STORE);
    add_case(both39, 64'h0000_0000_0051_8000);
    add_case(both39, 64'h0000_0000_0051_9000);
    add_case(both39, 64'h0000_0000_0051_a000);
    add_case(both39, 64'h0000_0000_0051_b000);
    add_case(both39, 64'h0000_0000_0051_b008, STORE);

    // G-stage walk checks on VS-stage table reads
    add_case(both39, 64'h0000_0000_01e0_5000);
    add_case(both39, 64'h0000_0000_01e0_5008, STORE);
    add_case(both39, 64'h0000_0000_0200_5000);
    add_case(both39, 64'h0000_0000_0220_5000);
    add_case(both39, 64'h0000_0000_0220_5008, STORE);
    add_case(both39, 64'h0000_0000_0220_5010, FETCH);

    // Sv48 over Sv48x4
    add_case(both48, 64'h0000_1000_0000_3000, LOAD, USER);
    add_case(both48, 64'h0000_1000_0000_3010, AMO);

    // G stage only
    add_case(g_only, 64'h0000_0001_0000_0100, LOAD, USER);
    add_case(g_only, 64'h0000_0001_0000_0108, STORE, USER);
    add_case(g_only, 64'h0000_0001_0000_4000, FETCH, USER);
    add_case(g_only, 64'h0000_0001_0000_3008, HLVX, USER);
    add_case(g_only, 64'h0000_0001_0000_0110, AMO);
    add_case(g_only, 64'h0000_0001_0000_2008, AMO);
    add_case(g_only, 64'h0000_0001_0001_0000);
    add_case(g_only, 64'h0000_0001_0001_1000);
    add_case(g_only, 64'h0000_0001_0001_1008, LOAD, USER);
    add_case(g_only, 64'h0000_0001_0001_2000);
    add_case(g_only, 64'h0000_0000_c000_0000);
    add_case(g_only, 64'h0000_0001_0040_0000);

    // VS stage only
    add_case(vs_only, 64'h0000_0000_0030_5000, LOAD, USER);
    add_case(vs_only, 64'h0000_0000_0030_5008, STORE, USER);
    add_case(vs_only, 64'h0000_0000_0030_0000, LOAD, USER);
    add_case(vs_only, 64'h0000_0000_0030_0018, AMO);
    add_case(vs_only, 64'h0000_0000_0060_0000);

    // image, one line per non-zero word
    foreach (image.words[word]) begin
      if (image.words[word] != 0) $fdisplay(out, "mem %h %h", {word, 3'b000}, image.words[word]);
    end
    $fdisplay(out, "tables %h %h", 44'h80100, builder.next_host);

    $fclose(out);
    $finish;
  end
endmodule
