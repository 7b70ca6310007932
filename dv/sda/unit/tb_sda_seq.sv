// Fence sequencer unit testbench

module tb_sda_seq;

  `include "vt_sda_defs.vh"

  parameter int CYCLES = 60000;
  parameter int RESET_AT = 31000;

  // L1 flushes that come back late or never, and jobs aborted after this
  // many cycles
  localparam int HANG_PERMILLE = 4;
  localparam int ABORT_AFTER = 300;
  localparam int CORE_LIMIT = 33;
  localparam int JOB_LIMIT = 2000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic core_fence_valid;
  wire core_fence_ready;
  logic [FT_W-1:0] core_fence_type;
  logic core_fence_addr_valid;
  logic [VPN_W-1:0] core_fence_addr;
  logic core_fence_asid_valid;
  logic [ASID_W-1:0] core_fence_asid;
  logic core_fence_vmid_valid;
  logic [VMID_W-1:0] core_fence_vmid;
  wire core_fence_ack;
  wire tlb_fence_valid;
  logic tlb_fence_ready;
  wire [FT_W-1:0] tlb_fence_type;
  wire tlb_fence_addr_valid;
  wire [VPN_W-1:0] tlb_fence_addr;
  wire tlb_fence_asid_valid;
  wire [ASID_W-1:0] tlb_fence_asid;
  wire tlb_fence_vmid_valid;
  wire [VMID_W-1:0] tlb_fence_vmid;
  logic tlb_fence_ack;
  wire l1_flush_valid;
  logic l1_flush_ready;
  wire [FT_W-1:0] l1_flush_type;
  wire l1_flush_addr_valid;
  wire [VPN_W-1:0] l1_flush_addr;
  wire l1_flush_asid_valid;
  wire [ASID_W-1:0] l1_flush_asid;
  wire l1_flush_vmid_valid;
  wire [VMID_W-1:0] l1_flush_vmid;
  logic l1_flush_ack;
  logic tgt_job_valid;
  wire seq_job_ready;
  logic [FT_W-1:0] tgt_job_type;
  logic tgt_job_asid_valid;
  logic [ASID_W-1:0] tgt_job_asid;
  logic tgt_job_vmid_valid;
  logic [VMID_W-1:0] tgt_job_vmid;
  logic tgt_job_addr_valid;
  logic [VPN_W-1:0] tgt_job_start;
  logic [PAGES_W-1:0] tgt_job_count;
  logic tgt_job_abort;
  wire seq_job_done;

  vt_sda_seq #(
      .NODES(NODES),
      .OPS(OPS),
      .CQ_DEPTH(CQ_DEPTH),
      .TQ_DEPTH(TQ_DEPTH),
      .PAGES_W(PAGES_W),
      .GEN_W(GEN_W),
      .TIMEOUT_W(TIMEOUT_W),
      .RANGE_MAX_RESET(RANGE_MAX_RESET),
      .TIMEOUT_RESET(TIMEOUT_RESET)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .core_fence_valid(core_fence_valid),
      .core_fence_ready(core_fence_ready),
      .core_fence_type(core_fence_type),
      .core_fence_addr_valid(core_fence_addr_valid),
      .core_fence_addr(core_fence_addr),
      .core_fence_asid_valid(core_fence_asid_valid),
      .core_fence_asid(core_fence_asid),
      .core_fence_vmid_valid(core_fence_vmid_valid),
      .core_fence_vmid(core_fence_vmid),
      .core_fence_ack(core_fence_ack),
      .tlb_fence_valid(tlb_fence_valid),
      .tlb_fence_ready(tlb_fence_ready),
      .tlb_fence_type(tlb_fence_type),
      .tlb_fence_addr_valid(tlb_fence_addr_valid),
      .tlb_fence_addr(tlb_fence_addr),
      .tlb_fence_asid_valid(tlb_fence_asid_valid),
      .tlb_fence_asid(tlb_fence_asid),
      .tlb_fence_vmid_valid(tlb_fence_vmid_valid),
      .tlb_fence_vmid(tlb_fence_vmid),
      .tlb_fence_ack(tlb_fence_ack),
      .l1_flush_valid(l1_flush_valid),
      .l1_flush_ready(l1_flush_ready),
      .l1_flush_type(l1_flush_type),
      .l1_flush_addr_valid(l1_flush_addr_valid),
      .l1_flush_addr(l1_flush_addr),
      .l1_flush_asid_valid(l1_flush_asid_valid),
      .l1_flush_asid(l1_flush_asid),
      .l1_flush_vmid_valid(l1_flush_vmid_valid),
      .l1_flush_vmid(l1_flush_vmid),
      .l1_flush_ack(l1_flush_ack),
      .tgt_job_valid(tgt_job_valid),
      .seq_job_ready(seq_job_ready),
      .tgt_job_type(tgt_job_type),
      .tgt_job_asid_valid(tgt_job_asid_valid),
      .tgt_job_asid(tgt_job_asid),
      .tgt_job_vmid_valid(tgt_job_vmid_valid),
      .tgt_job_vmid(tgt_job_vmid),
      .tgt_job_addr_valid(tgt_job_addr_valid),
      .tgt_job_start(tgt_job_start),
      .tgt_job_count(tgt_job_count),
      .tgt_job_abort(tgt_job_abort),
      .seq_job_done(seq_job_done)
  );

  int cycle = 0;
  int errors = 0;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("%0d ERROR %s", cycle, msg);
  endfunction

  // traffic mix, changed every few thousand cycles
  int core_rate;
  int job_rate;
  int l1_ready_rate;
  int tlb_slow;

  // TLB: ready when idle after a short init pass, acknowledge 1 to 16
  // cycles after presentation
  int tlb_init;
  int tlb_left;
  bit tlb_busy;
  bit tlb_core_owned;
  bit tlb_offered;
  int tlb_offer_age;

  // L1: random ready, acknowledge after 1 to 8 cycles, after hundreds, or
  // never
  int l1_left;
  bit l1_busy;
  bit l1_hung;

  // hart
  int core_age;
  bit core_waiting_ack;
  int core_max;
  longint core_fences;

  // jobs
  bit job_on;
  int job_age;
  int job_pages_expected;
  int job_pages_seen;
  int job_flushes_seen;
  logic [VPN_W-1:0] job_next_page;
  logic [VPN_W-1:0] flush_next_page;
  bit job_was_aborted;
  logic [FT_W-1:0] job_type;
  logic job_addr_valid;
  longint jobs_taken;
  longint jobs_done;
  longint pages_fenced;
  int first_fence_at;
  int first_fence_min;
  int first_fence_max;

  task automatic reset_models();
    core_fence_valid = 1'b0;
    tgt_job_valid = 1'b0;
    tgt_job_abort = 1'b0;
    tlb_fence_ready = 1'b0;
    tlb_fence_ack = 1'b0;
    l1_flush_ready = 1'b0;
    l1_flush_ack = 1'b0;
    tlb_init = 5 + $urandom_range(0, 20);
    tlb_busy = 0;
    tlb_offered = 0;
    l1_busy = 0;
    l1_hung = 0;
    core_waiting_ack = 0;
    job_on = 0;
    core_age = 0;
  endtask

  task automatic new_core_fence();
    core_fence_valid = 1'b1;
    core_fence_type = FT_W'($urandom_range(0, 2));
    core_fence_addr_valid = 1'($urandom);
    core_fence_addr = {$urandom, $urandom};
    core_fence_asid_valid = 1'($urandom);
    core_fence_asid = ASID_W'($urandom);
    core_fence_vmid_valid = 1'($urandom);
    core_fence_vmid = VMID_W'($urandom);
  endtask

  task automatic new_job();
    tgt_job_valid = 1'b1;
    tgt_job_type = FT_W'($urandom_range(0, 2));
    tgt_job_asid_valid = 1'($urandom);
    tgt_job_asid = ASID_W'($urandom);
    tgt_job_vmid_valid = 1'($urandom);
    tgt_job_vmid = VMID_W'($urandom);
    tgt_job_addr_valid = $urandom_range(0, 3) != 0;
    // pages near the top of the space wrap
    tgt_job_start = $urandom_range(0, 7) == 0 ?
        {VPN_W{1'b1}} - VPN_W'($urandom_range(0, 3)) : {$urandom, $urandom};
    tgt_job_count = $urandom_range(0, 9) == 0 ? PAGES_W'(0) : PAGES_W'($urandom_range(1, 6));
  endtask

  // Outputs of the models change a little after the clock edge, and the
  // checks sample just before it.
  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // In reset the hart may present anything, and nothing may pass.
  always @(negedge clk) begin
    if (!rst_n) begin
      reset_models();
      if ($urandom_range(0, 1) == 0) new_core_fence();
      tlb_fence_ready = 1'($urandom);
      l1_flush_ready  = 1'($urandom);
    end else begin
      // checks of the last cycle's handshakes happen at posedge below
      tlb_fence_ack = 1'b0;
      l1_flush_ack  = 1'b0;

      // TLB
      if (tlb_init > 0) begin
        tlb_init--;
        tlb_fence_ready = 1'b0;
      end else begin
        tlb_fence_ready = !tlb_busy;
        if (tlb_busy) begin
          tlb_left--;
          if (tlb_left == 0) begin
            tlb_fence_ack = 1'b1;
          end
        end
      end

      // L1
      if (l1_busy && !l1_hung) begin
        l1_left--;
        if (l1_left == 0) l1_flush_ack = 1'b1;
      end
      l1_flush_ready = $urandom_range(0, 99) < l1_ready_rate;

      // hart
      if (!core_fence_valid && !core_waiting_ack && $urandom_range(0, 999) < core_rate) begin
        new_core_fence();
      end

      // jobs, with an abort once one has run too long
      if (!tgt_job_valid && !job_on && $urandom_range(0, 99) < job_rate) new_job();
      tgt_job_abort = job_on && job_age > ABORT_AFTER;
    end
  end

  // model state and checks at the clock edge
  always @(posedge clk) begin
    if (!rst_n && cycle > 0) begin
      if (tlb_fence_valid || core_fence_ready || core_fence_ack || l1_flush_valid || seq_job_done)
        fail("output high in reset");
    end else if (rst_n) begin
      // TLB takes a fence
      if (tlb_fence_valid && tlb_fence_ready) begin
        if (tlb_busy) fail("TLB fence taken while busy");
        tlb_busy <= 1;
        tlb_core_owned <= core_fence_valid && core_fence_ready;
        tlb_left <= tlb_slow ? 16 - tlb_offer_age : $urandom_range(1, 16 - tlb_offer_age);
        if (!(core_fence_valid && core_fence_ready)) begin
          // sequencer page fence
          if (!job_on) fail("sequencer fence without a job");
          else begin
            if (tlb_fence_type != job_type || tlb_fence_addr_valid != job_addr_valid)
              fail("sequencer fence fields");
            if (job_addr_valid && tlb_fence_addr != job_next_page)
              fail($sformatf("page %h, expected %h", tlb_fence_addr, job_next_page));
            job_next_page  <= job_next_page + 1'b1;
            job_pages_seen <= job_pages_seen + 1;
            pages_fenced   <= pages_fenced + 1;
            if (first_fence_at >= 0) begin
              if (cycle - first_fence_at < first_fence_min)
                first_fence_min <= cycle - first_fence_at;
              if (cycle - first_fence_at > first_fence_max)
                first_fence_max <= cycle - first_fence_at;
              first_fence_at <= -1;
            end
          end
        end else begin
          if (tlb_fence_type != core_fence_type || tlb_fence_addr != core_fence_addr ||
              tlb_fence_asid != core_fence_asid || tlb_fence_vmid != core_fence_vmid)
            fail("hart fence fields");
          core_fences <= core_fences + 1;
        end
      end
      if (tlb_fence_valid && !tlb_fence_ready && tlb_init == 0) begin
        tlb_offered   <= 1;
        tlb_offer_age <= tlb_offer_age + 1;
      end else begin
        tlb_offered   <= 0;
        tlb_offer_age <= 0;
      end
      if (tlb_fence_ack) tlb_busy <= 0;
      if (tlb_fence_ack && tlb_core_owned && !core_fence_ack) fail("hart acknowledge missing");
      if (core_fence_ack && !(tlb_fence_ack && tlb_core_owned)) fail("hart acknowledge misrouted");

      // hart
      if (core_fence_valid && core_fence_ready) begin
        core_fence_valid <= 1'b0;
        core_waiting_ack <= 1;
      end
      if (core_fence_ack) begin
        core_waiting_ack <= 0;
        if (core_age > core_max) core_max <= core_age;
        if (core_age > CORE_LIMIT) fail($sformatf("hart fence took %0d cycles", core_age));
        core_age <= 0;
      end else if ((core_fence_valid || core_waiting_ack) && tlb_init == 0) begin
        core_age <= core_age + 1;
      end

      // L1 takes a flush
      if (l1_flush_valid && l1_flush_ready) begin
        if (l1_busy) fail("L1 flush taken while busy");
        l1_busy <= 1;
        l1_left <= $urandom_range(
            0, 999
        ) < HANG_PERMILLE ? $urandom_range(
            350, 800
        ) : $urandom_range(
            1, 8
        );
        l1_hung <= $urandom_range(0, 999) < HANG_PERMILLE / 2;
        if (job_on && !job_was_aborted) begin
          if (job_addr_valid && l1_flush_addr != flush_next_page) fail("L1 flush page");
          if (l1_flush_type != job_type) fail("L1 flush type");
          flush_next_page  <= flush_next_page + 1'b1;
          job_flushes_seen <= job_flushes_seen + 1;
        end
      end
      if (l1_flush_ack) l1_busy <= 0;

      // jobs
      if (tgt_job_valid && seq_job_ready) begin
        tgt_job_valid <= 1'b0;
        job_on <= 1;
        job_age <= 0;
        job_was_aborted <= 0;
        job_type <= tgt_job_type;
        job_addr_valid <= tgt_job_addr_valid;
        job_next_page <= tgt_job_start;
        flush_next_page <= tgt_job_start;
        job_pages_expected <= tgt_job_addr_valid ? int'(tgt_job_count) : 1;
        job_pages_seen <= 0;
        job_flushes_seen <= 0;
        jobs_taken <= jobs_taken + 1;
        first_fence_at <= (tgt_job_addr_valid && tgt_job_count == 0) ? -1 : cycle;
      end else if (job_on) begin
        job_age <= job_age + 1;
        if (tgt_job_abort) job_was_aborted <= 1;
        if (job_age > JOB_LIMIT) fail("job never finished");
      end
      if (seq_job_done) begin
        if (!job_on) fail("done without a job");
        job_on <= 0;
        jobs_done <= jobs_done + 1;
        if (!job_was_aborted && !tgt_job_abort &&
            (job_pages_seen != job_pages_expected || job_flushes_seen != job_pages_expected))
          fail($sformatf(
               "job done after %0d fences and %0d flushes of %0d",
               job_pages_seen,
               job_flushes_seen,
               job_pages_expected
               ));
      end
    end
  end

  initial begin
    core_fences = 0;
    jobs_taken = 0;
    jobs_done = 0;
    pages_fenced = 0;
    core_max = 0;
    first_fence_at = -1;
    first_fence_min = 1000;
    first_fence_max = 0;
    core_rate = 20;
    job_rate = 30;
    l1_ready_rate = 70;
    tlb_slow = 0;
    reset_models();
    repeat (5) @(posedge clk);
    #2 rst_n = 1'b1;
    for (int c = 0; c < CYCLES; c += 2000) begin
      core_rate = $urandom_range(0, 3) == 0 ? 400 : $urandom_range(5, 150);
      job_rate = $urandom_range(5, 100);
      l1_ready_rate = $urandom_range(20, 100);
      tlb_slow = $urandom_range(0, 3) == 0;
      repeat (2000) @(posedge clk);
      if (c + 2000 > RESET_AT && c <= RESET_AT) begin
        // reset in mid-traffic
        #2 rst_n = 1'b0;
        repeat (3) @(posedge clk);
        #2 rst_n = 1'b1;
      end
    end
    $display("jobs %0d taken %0d done, pages %0d, hart fences %0d", jobs_taken, jobs_done,
             pages_fenced, core_fences);
    $display("hart fence worst %0d cycles (bound %0d)", core_max, CORE_LIMIT);
    $display("job to first TLB fence %0d to %0d cycles", first_fence_min, first_fence_max);
    if (jobs_done < 100 || core_fences < 100) fail("too little traffic");
    if (errors == 0) $display("1 passed, 0 failed");
    else $display("0 passed, 1 failed");
    $finish;
  end

endmodule
