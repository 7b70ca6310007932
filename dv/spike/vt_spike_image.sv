// Page-table images and expected loads for the Spike cross-check

module vt_spike_image;
  import vt_model_pkg::*;

  localparam bit [7:0] DATA = FLAG_V | FLAG_R | FLAG_W | FLAG_A | FLAG_D;
  localparam bit [7:0] GDATA = DATA | FLAG_U;
  localparam bit [7:0] CODE = FLAG_V | FLAG_R | FLAG_X | FLAG_A;
  localparam bit [7:0] GCODE = CODE | FLAG_U;

  // The program page that runs in S, VS and HS mode. Every table maps it
  // at the same address so that it can be fetched under any translation.
  localparam bit [PPN_W-1:0] PROBE_PAGE = 44'h80010;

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

  function automatic void add_case(int index, bit [63:0] va);
    vt_expect e;
    e = model.translate(contexts[index], VPN_W'(va >> 12), make_attr(ACC_LOAD, 1'b1));
    $fdisplay(out, "case %0d %h %s %h %h %0d", index, va, status_name(e.rsp.status), e.rsp.ppn,
              e.rsp.gpa, e.rsp.implicit);
  endfunction

  function automatic void map_probe(vt_table_t s1, vt_table_t g);
    if (g.mode != AMODE_BARE) builder.map(g, VPN_W'(PROBE_PAGE), PROBE_PAGE, GCODE);
    if (s1.mode != AMODE_BARE) builder.map(s1, VPN_W'(PROBE_PAGE), PROBE_PAGE, CODE);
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
    sv39 = add_context(make_context(1'b0, 14'd0, 16'd1, s1, bare_table()));

    // V=0, Sv48
    s1   = builder.new_s1(AMODE_SV48);
    map_probe(s1, bare_table());
    builder.map(s1, 52'h1_2345_6789, 44'h88010, DATA);
    builder.map(s1, 52'hf_fff8_0000_0005, 44'h88011, DATA);
    builder.map(s1, 52'h4_0000_0200, 44'h90200, DATA, PG_2M);
    builder.map(s1, 52'h2_0004_0000, 44'hc0000, DATA, PG_1G);
    builder.map(s1, 52'h800_0000, 44'h0, DATA, PG_512G);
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

    // A level-1 pointer to a guest page that the G stage does not map, so
    // the walk faults on the implicit read of the level-0 PTE.
    builder.write_pte(vs, 52'h00a05, 1, make_pte(44'h30000, FLAG_V));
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
    both48 = add_context(make_context(1'b1, 14'd2, 16'd1, vs, g));

    // V=1, vsatp Bare, hgatp Sv39x4
    g = builder.new_g(AMODE_SV39);
    map_probe(bare_table(), g);
    builder.map(g, 52'h10_0000, 44'h88060, GDATA);
    builder.map(g, 52'h10_0200, 44'h90600, GDATA, PG_2M);
    builder.map(g, 52'h4_0000, 44'hc0000, GDATA, PG_1G);
    g_only = add_context(make_context(1'b1, 14'd3, 16'd0, bare_table(), g));

    // V=1, vsatp Sv39, hgatp Bare
    vs = builder.new_vs(AMODE_SV39, bare_table());
    map_probe(vs, bare_table());
    builder.map(vs, 52'h00300, 44'h88070, DATA);
    builder.map(vs, 52'h00400, 44'h90800, DATA, PG_2M);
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

    // image, one line per non-zero word
    foreach (image.words[word]) begin
      if (image.words[word] != 0) $fdisplay(out, "mem %h %h", {word, 3'b000}, image.words[word]);
    end
    $fdisplay(out, "tables %h %h", 44'h80100, builder.next_host);

    $fclose(out);
    $finish;
  end
endmodule
