// Veldt-TLB top-level test sequences

// verilator lint_off DECLFILENAME
package vt_test_pkg;

  import vt_model_pkg::*;
  import vt_tb_pkg::*;

  class vt_test;
    vt_l1_agent l1[2];
    vt_core core;
    vt_tb_state st;
    vt_image image;
    vt_pt_builder builder;
    vt_ref_model model;
    vt_scoreboard board;
    int hyp;
    int dedup;
    string test_name;
    int unsigned errors;

    function new(vt_l1_agent l1i, vt_l1_agent l1d, vt_core core_model, vt_tb_state state,
                 vt_image memory, vt_pt_builder table_builder, vt_ref_model reference,
                 vt_scoreboard scoreboard, int hyp_build, int dedup_build, string name);
      l1[0] = l1i;
      l1[1] = l1d;
      core = core_model;
      st = state;
      image = memory;
      builder = table_builder;
      model = reference;
      board = scoreboard;
      hyp = hyp_build;
      dedup = dedup_build;
      test_name = name;
    endfunction

    function void fail(string text);
      errors++;
      if (errors <= 20) $display("ERROR test cycle %0d: %s", st.cycle, text);
    endfunction

    function void check(bit condition, string text);
      if (!condition) fail(text);
    endfunction

    `include "vt_tests_common.svh"
    `include "vt_tests_walk.svh"
    `include "vt_tests_fault.svh"
    `include "vt_tests_context.svh"
    `include "vt_tests_stress.svh"
    `include "vt_tests_review.svh"
    `include "vt_tests_order.svh"
    `include "vt_tests_protocol.svh"
    `include "vt_tests_fence.svh"
    `include "vt_tests_mix.svh"
    `include "vt_tests_corner.svh"
    `include "vt_tests_superpage.svh"
    `include "vt_tests_capacity.svh"
    `include "vt_tests_walker.svh"
    `include "vt_tests_gfence.svh"
    `include "vt_tests_retry.svh"
    `include "vt_tests_lane.svh"
    `include "vt_tests_lane_order.svh"
    `include "vt_tests_lane_stream.svh"
    `include "vt_tests_lane_ack.svh"
    `include "vt_tests_lane_run.svh"
    `include "vt_tests_lane_mix.svh"
    `include "vt_tests_lane_retry.svh"
    `include "vt_tests_lane_spare.svh"
    `include "vt_tests_lane_review.svh"

  endclass

endpackage
// verilator lint_on DECLFILENAME
