// Shootdown agent tests

// verilator lint_off DECLFILENAME
package vt_sda_test_pkg;

  import vt_sda_ref_pkg::*;
  import vt_sda_tb_pkg::*;
  import vt_sda_env_pkg::*;

  class vt_sda_test;
    sda_env env;
    vt_sda_ref model;
    sda_fw fw[];
    string test_name;
    int agents;
    int errors;

    function new(sda_env environment, string name);
      env = environment;
      model = environment.model;
      test_name = name;
      agents = environment.agents;
      fw = new[agents];
      for (int a = 0; a < agents; a++) fw[a] = new(env, a);
    endfunction

    function void fail(string text);
      errors++;
      if (errors <= 20) $display("ERROR test cycle %0d: %s", env.cycle, text);
    endfunction

    function void check(bit condition, string text);
      if (!condition) fail(text);
    endfunction

    function void measure(string what, string value);
      $display("MEASURE %s %s: %s", test_name, what, value);
    endfunction

    `include "vt_sda_tests_common.svh"
    `include "vt_sda_tests_basic.svh"
    `include "vt_sda_tests_review.svh"
    `include "vt_sda_tests_error.svh"
    `include "vt_sda_tests_reset.svh"
    `include "vt_sda_tests_random.svh"
    `include "vt_sda_tests_measure.svh"
    `include "vt_sda_tests_model.svh"
    `include "vt_sda_tests_cover.svh"

    task run();
      wait_out_of_reset();
      case (test_name)
        "smoke": test_smoke();
        "regs": test_regs();
        "fence_types": test_fence_types();
        "malformed": test_malformed();
        "range_empty": test_range_empty();
        "range_limits": test_range_limits();
        "range_max_clamp": test_range_max_clamp();
        "gvma_range": test_gvma_range();
        "push_no_gen": test_push_no_gen();
        "cq_full": test_cq_full();
        "tq_full": test_tq_full();
        "cross_initiators": test_cross_initiators();
        "inject": test_inject();
        "timeout_ini": test_timeout_ini();
        "timeout_tgt": test_timeout_tgt();
        "timeout_race": test_timeout_race();
        "s1_late_answer": test_s1_late_answer();
        "s1_wrap": test_s1_wrap();
        "s2_hart_sweep": test_s2_hart_sweep();
        "s3_range": test_range_limits();
        "s4_hung_drain": test_s4_hung_drain();
        "s5_gvma": test_gvma_range();
        "reset_ini": test_reset_ini();
        "reset_tgt": test_reset_tgt();
        "reset_system": test_reset_system();
        "reset_first_cycle": test_reset_first_cycle();
        "reset_async_edge": test_reset_async_edge();
        "random": test_random(0);
        "random_errors": test_random(1);
        "random_resets": test_random(2);
        "random_timeouts": test_random(3);
        "measure_fanout": test_measure_fanout();
        "measure_latency": test_measure_latency();
        "measure_hart": test_measure_hart();
        "measure_target": test_measure_target();
        "ce1_gen_match": test_ce1_gen_match();
        "ce2_gen_after_timeout": test_ce2_gen_after_timeout();
        "ce3_gen_after_reset": test_ce3_gen_after_reset();
        "ce4_limit_tlb_inflight": test_ce4_limit_tlb_inflight();
        "ce5_limit_l1_inflight": test_ce5_limit_l1_inflight();
        "ce6_apply_after_l1": test_ce6_apply_after_l1();
        "ce7_reset_with_drain": test_ce7_reset_with_drain();
        "ce8_hung_drain": test_s4_hung_drain();
        "ce9_drain_batch": test_ce9_drain_batch();
        "ce10_drain_clamp": test_ce10_drain_clamp();
        "ce11_op_keeps_gen": test_ce11_op_keeps_gen();
        "cover_hart_types": test_cover_hart_types();
        "cover_ranges": test_cover_ranges();
        "cover_queues": test_cover_queues();
        "cover_resets": test_cover_resets();
        default: begin
          fail($sformatf("unknown test %s", test_name));
          return;
        end
      endcase
      finish();
    endtask
  endclass

endpackage
// verilator lint_on DECLFILENAME
