// Shootdown agent register interface unit testbench

module tb_sda_reg;

  `include "vt_sda_defs.vh"

  parameter int CYCLES = 60000;

  localparam int RESETS = 8;

  // clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic [NODE_W-1:0] node_id;

  // APB
  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [APB_ADDR_W-1:0] apb_paddr;
  logic [APB_DATA_W-1:0] apb_pwdata;
  logic [APB_DATA_W/8-1:0] apb_pstrb;
  wire [APB_DATA_W-1:0] apb_prdata;
  wire apb_pready;
  wire apb_pslverr;

  // initiator side
  wire reg_push_valid;
  wire [FT_W-1:0] reg_push_type;
  wire reg_push_asid_valid;
  wire [ASID_W-1:0] reg_push_asid;
  wire reg_push_vmid_valid;
  wire [VMID_W-1:0] reg_push_vmid;
  wire reg_push_addr_valid;
  wire [VPN_W-1:0] reg_push_start;
  wire [COUNT_W-1:0] reg_push_count;
  wire [NODES-1:0] reg_push_mask;
  logic ini_cq_room;
  wire [GEN_W-1:0] reg_gen;
  wire reg_gen_write;
  wire [TIMEOUT_W-1:0] reg_timeout;
  wire [PAGES_W-1:0] reg_range_max;
  logic [PEND_W-1:0] ini_pending;
  logic ini_hold;
  logic ini_done;
  logic ini_err_timeout;
  logic [NODE_W-1:0] ini_timeout_node;
  logic ini_err_answer;
  logic [NODE_W-1:0] ini_answer_node;
  logic ini_err_stray;
  logic tgt_err_limit;
  wire irq;

  vt_sda_reg #(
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
      .node_id(node_id),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_pstrb(apb_pstrb),
      .apb_prdata(apb_prdata),
      .apb_pready(apb_pready),
      .apb_pslverr(apb_pslverr),
      .reg_push_valid(reg_push_valid),
      .reg_push_type(reg_push_type),
      .reg_push_asid_valid(reg_push_asid_valid),
      .reg_push_asid(reg_push_asid),
      .reg_push_vmid_valid(reg_push_vmid_valid),
      .reg_push_vmid(reg_push_vmid),
      .reg_push_addr_valid(reg_push_addr_valid),
      .reg_push_start(reg_push_start),
      .reg_push_count(reg_push_count),
      .reg_push_mask(reg_push_mask),
      .ini_cq_room(ini_cq_room),
      .reg_gen(reg_gen),
      .reg_gen_write(reg_gen_write),
      .reg_timeout(reg_timeout),
      .reg_range_max(reg_range_max),
      .ini_pending(ini_pending),
      .ini_hold(ini_hold),
      .ini_done(ini_done),
      .ini_err_timeout(ini_err_timeout),
      .ini_timeout_node(ini_timeout_node),
      .ini_err_answer(ini_err_answer),
      .ini_answer_node(ini_answer_node),
      .ini_err_stray(ini_err_stray),
      .tgt_err_limit(tgt_err_limit),
      .irq(irq)
  );

  // expected register state, from the register rules
  typedef struct {
    logic [31:0] type_word;
    logic [31:0] asid;
    logic [31:0] vmid;
    logic [31:0] start_lo;
    logic [31:0] start_hi;
    logic [31:0] count;
    logic [NODES-1:0] mask;
    logic gen_seen;
    logic [31:0] gen;
    logic [31:0] timeout;
    logic [31:0] range_max;
    logic [31:0] done;
    logic [7:0] events;
    logic [7:0] enable;
    logic [31:0] timeout_node;
    logic [31:0] error_node;
  } regs_t;

  regs_t m;
  logic irq_expect;
  int errors = 0;
  int pushes = 0;
  int waited_resets = 0;
  int outcomes[5];  // queued, empty, full, malformed, no GEN

  localparam logic [31:0] LIMIT = 32'((64'd1 << PAGES_W) - 1);

  function automatic void model_reset();
    m = '{default: '0};
    irq_expect = 1'b0;
    m.timeout = TIMEOUT_RESET & ((64'd1 << TIMEOUT_W) - 1);
    m.range_max = RANGE_MAX_RESET > LIMIT ? LIMIT : RANGE_MAX_RESET;
  endfunction

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strb,
                                        logic [31:0] keep);
    logic [31:0] lanes = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
    return ((old & ~lanes) | (data & lanes)) & keep;
  endfunction

  function automatic int mask_word(logic [11:0] addr);
    if (addr >= 12'h100 && addr < 12'h100 + 4 * MASK_WORDS) return (addr - 12'h100) / 4;
    return -1;
  endfunction

  function automatic logic [31:0] read_value(logic [11:0] addr);
    logic [11:0] a = addr & ~12'h3;
    int k = mask_word(a);
    case (a)
      12'h000: return m.type_word;
      12'h004: return m.asid;
      12'h008: return m.vmid;
      12'h00C: return m.start_lo;
      12'h010: return m.start_hi;
      12'h014: return m.count;
      12'h01C:
      return 32'(ini_pending) | (32'(!m.gen_seen) << 8) | (32'(ini_hold) << 9) |
          (32'(!ini_cq_room) << 10);
      12'h020: return m.done;
      12'h024: return 32'(m.events);
      12'h028: return 32'(m.enable);
      12'h02C: return m.gen;
      12'h030: return m.timeout;
      12'h034: return m.range_max;
      12'h038: return m.timeout_node;
      12'h03C: return m.error_node;
      12'h040: return 32'(node_id);
      12'h044:
      return 32'(OPS) | (32'(CQ_DEPTH) << 8) | (32'(TQ_DEPTH) << 16) | (32'(PAGES_W) << 24);
      12'h048: return 32'(NODES);
      default: if (k >= 0) return 32'(m.mask >> (32 * k));
    endcase
    return '0;
  endfunction

  // One access phase: the expected outcome is worked out before the edge
  // from the state the model holds, and the model then steps.
  task automatic check_access();
    logic [11:0] a = apb_paddr & ~12'h3;
    int k = mask_word(a);
    logic [NODES-1:0] others;
    logic malformed;
    logic empty;
    logic exp_push;
    logic exp_err;
    logic exp_empty;
    logic [7:0] set;
    logic [7:0] clear;
    logic [31:0] v;

    set = '0;
    clear = '0;
    exp_push = 1'b0;
    exp_err = 1'b0;
    exp_empty = 1'b0;

    if (!apb_pwrite) begin
      if (apb_prdata !== read_value(apb_paddr)) begin
        $display("ERROR %0t: read %03h gave %08h, expected %08h", $time, apb_paddr, apb_prdata,
                 read_value(apb_paddr));
        errors++;
      end
    end else begin
      case (a)
        12'h000: m.type_word = merge(m.type_word, apb_pwdata, apb_pstrb, 32'h0000_0133);
        12'h004: m.asid = merge(m.asid, apb_pwdata, apb_pstrb, (32'd1 << ASID_W) - 1);
        12'h008: m.vmid = merge(m.vmid, apb_pwdata, apb_pstrb, (32'd1 << VMID_W) - 1);
        12'h00C: m.start_lo = merge(m.start_lo, apb_pwdata, apb_pstrb, 32'hFFFF_FFFF);
        12'h010: m.start_hi = merge(m.start_hi, apb_pwdata, apb_pstrb, (32'd1 << (VPN_W - 32)) - 1);
        12'h014: m.count = merge(m.count, apb_pwdata, apb_pstrb, 32'hFFFF_FFFF);
        12'h018: begin
          others = m.mask & ~(NODES'(1) << node_id);
          malformed = m.type_word[1:0] == 2'd3 || (m.type_word[1:0] == 2'd1 && !m.type_word[5]);
          empty = (m.type_word[8] && m.count == 0) || others == '0;
          if (!m.gen_seen) begin
            exp_err = 1'b1;
            set[EV_NO_GEN] = 1'b1;
            outcomes[4]++;
          end else if (malformed) begin
            exp_err = 1'b1;
            set[EV_MALFORMED] = 1'b1;
            outcomes[3]++;
          end else if (empty) begin
            exp_empty = 1'b1;
            outcomes[1]++;
          end else if (!ini_cq_room) begin
            exp_err = 1'b1;
            set[EV_CQ_FULL] = 1'b1;
            outcomes[2]++;
          end else begin
            exp_push = 1'b1;
            outcomes[0]++;
          end
        end
        12'h024: clear = apb_pwdata[7:0] & {8{apb_pstrb[0]}};
        12'h028: m.enable = 8'(merge(32'(m.enable), apb_pwdata, apb_pstrb, 32'hFF));
        12'h02C: begin
          m.gen = merge(m.gen, apb_pwdata, apb_pstrb, (32'd1 << GEN_W) - 1);
          m.gen_seen = 1'b1;
        end
        12'h030: m.timeout = merge(m.timeout, apb_pwdata, apb_pstrb, (32'd1 << TIMEOUT_W) - 1);
        12'h034: begin
          v = merge(m.range_max, apb_pwdata, apb_pstrb, 32'hFFFF_FFFF);
          m.range_max = v > LIMIT ? LIMIT : v;
        end
        default: begin
          if (k >= 0) begin
            for (int n = 32 * k; n < NODES && n < 32 * k + 32; n++) begin
              if (apb_pstrb[(n%32)/8]) m.mask[n] = apb_pwdata[n%32];
            end
          end
        end
      endcase
    end

    if (a == 12'h018 && apb_pwrite) begin
      if (reg_push_valid !== exp_push || apb_pslverr !== exp_err) begin
        $display("ERROR %0t: push gave valid %0b slverr %0b, expected %0b %0b", $time,
                 reg_push_valid, apb_pslverr, exp_push, exp_err);
        errors++;
      end
    end
    if (exp_push) begin
      pushes++;
      if ({reg_push_type, reg_push_asid_valid, reg_push_vmid_valid, reg_push_addr_valid} !==
          {m.type_word[1:0], m.type_word[4], m.type_word[5], m.type_word[8]} ||
          reg_push_asid !== ASID_W'(m.asid) || reg_push_vmid !== VMID_W'(m.vmid) ||
          reg_push_start !== VPN_W'({m.start_hi, m.start_lo}) || reg_push_count !== m.count ||
          reg_push_mask !== m.mask) begin
        $display("ERROR %0t: pushed fields differ from the staged command", $time);
        errors++;
      end
    end
    if (exp_empty) begin
      set[EV_COMPLETE] = 1'b1;
      m.done++;
    end
    m.events = (m.events & ~clear) | set;
    if (apb_pwrite && a == 12'h02C && !reg_gen_write) begin
      $display("ERROR %0t: GEN write without reg_gen_write", $time);
      errors++;
    end
  endtask

  // events from the initiator and target, applied with the access
  task automatic check_pulses();
    logic [7:0] set = '0;
    set[EV_COMPLETE] = ini_done;
    set[EV_TIMEOUT] = ini_err_timeout;
    set[EV_ERR_ANSWER] = ini_err_answer;
    set[EV_TGT_LIMIT] = tgt_err_limit;
    set[EV_STRAY] = ini_err_stray;
    m.events |= set;
    if (ini_done) m.done++;
    if (ini_err_timeout) m.timeout_node = 32'(ini_timeout_node);
    if (ini_err_answer) m.error_node = 32'(ini_answer_node);
  endtask

  // irq follows EVENT and IRQ_ENABLE one cycle later
  task automatic check_outputs();
    if (irq !== irq_expect) begin
      $display("ERROR %0t: irq %0b, expected %0b", $time, irq, irq_expect);
      errors++;
    end
    irq_expect = |(m.events & m.enable);
    if (reg_gen !== GEN_W'(m.gen) || reg_timeout !== TIMEOUT_W'(m.timeout) ||
        reg_range_max !== PAGES_W'(m.range_max)) begin
      $display("ERROR %0t: configuration outputs differ", $time);
      errors++;
    end
    if ((!apb_psel || apb_pwrite) && apb_prdata !== '0) begin
      $display("ERROR %0t: PRDATA %08h outside a read", $time, apb_prdata);
      errors++;
    end
    if (!apb_pwrite || !apb_psel || !apb_penable || (apb_paddr & ~12'h3) != 12'h018) begin
      if (reg_push_valid !== 1'b0 || apb_pslverr !== 1'b0) begin
        $display("ERROR %0t: push or PSLVERR outside a PUSH write", $time);
        errors++;
      end
    end
  endtask

  // stimulus
  typedef enum int {
    IDLE,
    SETUP,
    ACCESS
  } phase_t;
  phase_t phase;
  int directed_left;
  logic [31:0] directed[$];

  function automatic logic [11:0] random_addr();
    int r = $urandom_range(99);
    if (r < 8) return 12'h018;
    if (r < 12) return 12'h100 + 12'(4 * $urandom_range(MASK_WORDS - 1));
    if (r < 14) return 12'($urandom_range(4095));
    if (r < 16) return 12'h100 + 12'(4 * MASK_WORDS);
    return 12'(4 * $urandom_range(18));
  endfunction

  function automatic logic [31:0] random_data(logic [11:0] addr);
    int r = $urandom_range(9);
    case (addr)
      12'h000:
      return {
        23'd0,
        1'($urandom_range(1)),
        2'd0,
        2'($urandom_range(3)),
        2'd0,
        2'($urandom_range(9) == 0 ? 3 : $urandom_range(2))
      };
      12'h014:
      return r < 3 ? 32'd0 : r < 6 ? 32'($urandom_range(
          70
      )) : r < 8 ? LIMIT + 32'(r - 7) : $urandom;
      12'h034: return r < 4 ? 32'($urandom_range(100)) : r < 7 ? LIMIT + 32'(r - 5) : $urandom;
      12'h024: return 32'($urandom_range(255));
      default: begin
        if (addr >= 12'h100) return r < 3 ? 32'(1) << node_id : r < 5 ? 32'd0 : $urandom;
        return $urandom;
      end
    endcase
  endfunction

  initial begin
    int resets_done = 0;
    int next_reset = CYCLES / (RESETS + 1);
    node_id = NODE_W'($urandom_range(NODES - 1));
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    apb_pwdata = '0;
    apb_pstrb = '0;
    ini_cq_room = 1'b1;
    ini_pending = '0;
    ini_hold = 1'b0;
    ini_done = 1'b0;
    ini_err_timeout = 1'b0;
    ini_timeout_node = '0;
    ini_err_answer = 1'b0;
    ini_answer_node = '0;
    ini_err_stray = 1'b0;
    tgt_err_limit = 1'b0;
    phase = IDLE;
    model_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // Reset in mid-traffic, the master keeps its transfer open. Every
      // other reset waits for a setup phase and holds its access phase
      // through the reset.
      if (cycle == next_reset && resets_done % 2 == 0 && phase != SETUP) next_reset++;
      if (cycle == next_reset && resets_done < RESETS) begin
        if (phase == SETUP && resets_done % 2 == 0) begin
          apb_penable = 1'b1;
          phase = ACCESS;
          waited_resets++;
        end
        rst_n = 1'b0;
        resets_done++;
        next_reset = cycle + CYCLES / (RESETS + 1);
        model_reset();
        repeat ($urandom_range(3, 1)) @(negedge clk);
        if (apb_pready !== 1'b0 || irq !== 1'b0 || reg_push_valid !== 1'b0) begin
          $display("ERROR %0t: output high in reset", $time);
          errors++;
        end
        // the cycle that follows is the first one out of reset
        rst_n = 1'b1;
      end

      // initiator side
      ini_done = $urandom_range(15) == 0;
      ini_err_timeout = $urandom_range(63) == 0;
      ini_timeout_node = NODE_W'($urandom_range(NODES - 1));
      ini_err_answer = $urandom_range(63) == 0;
      ini_answer_node = NODE_W'($urandom_range(NODES - 1));
      ini_err_stray = $urandom_range(63) == 0;
      tgt_err_limit = $urandom_range(63) == 0;
      if ($urandom_range(7) == 0) ini_cq_room = !ini_cq_room;
      if ($urandom_range(7) == 0) ini_pending = PEND_W'($urandom_range(CQ_DEPTH + OPS));
      if ($urandom_range(15) == 0) ini_hold = !ini_hold;

      // APB master
      case (phase)
        IDLE:
        if ($urandom_range(2) == 0) begin
          apb_paddr = random_addr();
          apb_pwrite = $urandom_range(1);
          apb_pwdata = random_data(apb_paddr & ~12'h3);
          apb_pstrb = $urandom_range(3) == 0 ? 4'($urandom_range(15)) : 4'hF;
          apb_psel = 1'b1;
          apb_penable = 1'b0;
          phase = SETUP;
        end
        SETUP: begin
          apb_penable = 1'b1;
          phase = ACCESS;
        end
        default: ;
      endcase

      #1;
      check_outputs();
      if (phase == ACCESS && apb_pready) begin
        check_access();
        phase = IDLE;
      end
      check_pulses();

      @(posedge clk);
      #1;
      if (phase == IDLE) begin
        apb_psel = 1'b0;
        apb_penable = 1'b0;
      end
    end

    $display("resets %0d, with an access waiting %0d", RESETS, waited_resets);
    $display("pushes %0d: queued %0d, empty %0d, full %0d, malformed %0d, no GEN %0d", pushes,
             outcomes[0], outcomes[1], outcomes[2], outcomes[3], outcomes[4]);
    if (outcomes[0] == 0 || outcomes[1] == 0 || outcomes[2] == 0 || outcomes[3] == 0 ||
        outcomes[4] == 0) begin
      $display("ERROR: a push outcome was never reached");
      errors++;
    end
    if (errors == 0) $display("1 passed, 0 failed");
    else $display("0 passed, 1 failed (%0d errors)", errors);
    $finish;
  end

endmodule
