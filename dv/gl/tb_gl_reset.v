// Gate-level reset check of the synthesized netlist, from unknown state
`timescale 1ns / 1ps

module tb_gl_reset;

  `include "vt_defs.vh"

  // Every flop and RAM word starts at X. The inputs are X for the first
  // cycles too, then idle while rst_n is low and after its release.
  parameter UNKNOWN_CYCLES = 2;
  parameter RESET_CYCLES = 8;
  parameter IDLE_CYCLES = 1000;

  reg clk = 1'b0;
  reg rst_n;
  always #5 clk = ~clk;

  // inputs
  reg ireq_valid;
  reg [ID_W-1:0] ireq_id;
  reg [VPN_W-1:0] ireq_vpn;
  reg [1:0] ireq_acc;
  reg ireq_hlvx;
  reg ireq_priv;
  reg ireq_sum;
  reg ireq_mxr;
  reg ireq_vmxr;
  reg ireq_v;
  reg [VMID_W-1:0] ireq_vmid;
  reg [ASID_W-1:0] ireq_asid;
  reg [3:0] ireq_s1_mode;
  reg [PPN_W-1:0] ireq_s1_ppn;
  reg [3:0] ireq_s2_mode;
  reg [PPN_W-1:0] ireq_s2_ppn;
  reg dreq_valid;
  reg [ID_W-1:0] dreq_id;
  reg [VPN_W-1:0] dreq_vpn;
  reg [1:0] dreq_acc;
  reg dreq_hlvx;
  reg dreq_priv;
  reg dreq_sum;
  reg dreq_mxr;
  reg dreq_vmxr;
  reg dreq_v;
  reg [VMID_W-1:0] dreq_vmid;
  reg [ASID_W-1:0] dreq_asid;
  reg [3:0] dreq_s1_mode;
  reg [PPN_W-1:0] dreq_s1_ppn;
  reg [3:0] dreq_s2_mode;
  reg [PPN_W-1:0] dreq_s2_ppn;
  reg m_axi_arready;
  reg m_axi_rvalid;
  reg [WALK_W-1:0] m_axi_rid;
  reg [AXI_DATA_W-1:0] m_axi_rdata;
  reg [1:0] m_axi_rresp;
  reg m_axi_rlast;
  reg fence_valid;
  reg [FT_W-1:0] fence_type;
  reg fence_addr_valid;
  reg [VPN_W-1:0] fence_addr;
  reg fence_asid_valid;
  reg [ASID_W-1:0] fence_asid;
  reg fence_vmid_valid;
  reg [VMID_W-1:0] fence_vmid;

  // outputs
  wire ireq_ready;
  wire dreq_ready;
  wire m_axi_arvalid;
  wire [WALK_W-1:0] m_axi_arid;
  wire [PA_W-1:0] m_axi_araddr;
  wire [7:0] m_axi_arlen;
  wire [2:0] m_axi_arsize;
  wire [1:0] m_axi_arburst;
  wire m_axi_arlock;
  wire [3:0] m_axi_arcache;
  wire [2:0] m_axi_arprot;
  wire m_axi_rready;
  wire irsp_hit_valid;
  wire [ID_W-1:0] irsp_hit_id;
  wire [ST_W-1:0] irsp_hit_status;
  wire [PPN_W-1:0] irsp_hit_ppn;
  wire [SIZE_W-1:0] irsp_hit_size;
  wire [P1_WIDTH-1:0] irsp_hit_s1_perm;
  wire [P2_WIDTH-1:0] irsp_hit_s2_perm;
  wire [SF_W-1:0] irsp_hit_stages;
  wire [GPA_W-1:0] irsp_hit_gpa;
  wire irsp_hit_implicit;
  wire irsp_walk_valid;
  wire [ID_W-1:0] irsp_walk_id;
  wire [ST_W-1:0] irsp_walk_status;
  wire [PPN_W-1:0] irsp_walk_ppn;
  wire [SIZE_W-1:0] irsp_walk_size;
  wire [P1_WIDTH-1:0] irsp_walk_s1_perm;
  wire [P2_WIDTH-1:0] irsp_walk_s2_perm;
  wire [SF_W-1:0] irsp_walk_stages;
  wire [GPA_W-1:0] irsp_walk_gpa;
  wire irsp_walk_implicit;
  wire drsp_hit_valid;
  wire [ID_W-1:0] drsp_hit_id;
  wire [ST_W-1:0] drsp_hit_status;
  wire [PPN_W-1:0] drsp_hit_ppn;
  wire [SIZE_W-1:0] drsp_hit_size;
  wire [P1_WIDTH-1:0] drsp_hit_s1_perm;
  wire [P2_WIDTH-1:0] drsp_hit_s2_perm;
  wire [SF_W-1:0] drsp_hit_stages;
  wire [GPA_W-1:0] drsp_hit_gpa;
  wire drsp_hit_implicit;
  wire drsp_walk_valid;
  wire [ID_W-1:0] drsp_walk_id;
  wire [ST_W-1:0] drsp_walk_status;
  wire [PPN_W-1:0] drsp_walk_ppn;
  wire [SIZE_W-1:0] drsp_walk_size;
  wire [P1_WIDTH-1:0] drsp_walk_s1_perm;
  wire [P2_WIDTH-1:0] drsp_walk_s2_perm;
  wire [SF_W-1:0] drsp_walk_stages;
  wire [GPA_W-1:0] drsp_walk_gpa;
  wire drsp_walk_implicit;
  wire fence_ready;
  wire fence_ack;
  wire [EV_N-1:0] perf_event;

  // netlist
  vt_tlb u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .ireq_valid(ireq_valid),
      .ireq_id(ireq_id),
      .ireq_vpn(ireq_vpn),
      .ireq_acc(ireq_acc),
      .ireq_hlvx(ireq_hlvx),
      .ireq_priv(ireq_priv),
      .ireq_sum(ireq_sum),
      .ireq_mxr(ireq_mxr),
      .ireq_vmxr(ireq_vmxr),
      .ireq_v(ireq_v),
      .ireq_vmid(ireq_vmid),
      .ireq_asid(ireq_asid),
      .ireq_s1_mode(ireq_s1_mode),
      .ireq_s1_ppn(ireq_s1_ppn),
      .ireq_s2_mode(ireq_s2_mode),
      .ireq_s2_ppn(ireq_s2_ppn),
      .dreq_valid(dreq_valid),
      .dreq_id(dreq_id),
      .dreq_vpn(dreq_vpn),
      .dreq_acc(dreq_acc),
      .dreq_hlvx(dreq_hlvx),
      .dreq_priv(dreq_priv),
      .dreq_sum(dreq_sum),
      .dreq_mxr(dreq_mxr),
      .dreq_vmxr(dreq_vmxr),
      .dreq_v(dreq_v),
      .dreq_vmid(dreq_vmid),
      .dreq_asid(dreq_asid),
      .dreq_s1_mode(dreq_s1_mode),
      .dreq_s1_ppn(dreq_s1_ppn),
      .dreq_s2_mode(dreq_s2_mode),
      .dreq_s2_ppn(dreq_s2_ppn),
      .m_axi_arready(m_axi_arready),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .fence_valid(fence_valid),
      .fence_type(fence_type),
      .fence_addr_valid(fence_addr_valid),
      .fence_addr(fence_addr),
      .fence_asid_valid(fence_asid_valid),
      .fence_asid(fence_asid),
      .fence_vmid_valid(fence_vmid_valid),
      .fence_vmid(fence_vmid),
      .ireq_ready(ireq_ready),
      .dreq_ready(dreq_ready),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock(m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_rready(m_axi_rready),
      .irsp_hit_valid(irsp_hit_valid),
      .irsp_hit_id(irsp_hit_id),
      .irsp_hit_status(irsp_hit_status),
      .irsp_hit_ppn(irsp_hit_ppn),
      .irsp_hit_size(irsp_hit_size),
      .irsp_hit_s1_perm(irsp_hit_s1_perm),
      .irsp_hit_s2_perm(irsp_hit_s2_perm),
      .irsp_hit_stages(irsp_hit_stages),
      .irsp_hit_gpa(irsp_hit_gpa),
      .irsp_hit_implicit(irsp_hit_implicit),
      .irsp_walk_valid(irsp_walk_valid),
      .irsp_walk_id(irsp_walk_id),
      .irsp_walk_status(irsp_walk_status),
      .irsp_walk_ppn(irsp_walk_ppn),
      .irsp_walk_size(irsp_walk_size),
      .irsp_walk_s1_perm(irsp_walk_s1_perm),
      .irsp_walk_s2_perm(irsp_walk_s2_perm),
      .irsp_walk_stages(irsp_walk_stages),
      .irsp_walk_gpa(irsp_walk_gpa),
      .irsp_walk_implicit(irsp_walk_implicit),
      .drsp_hit_valid(drsp_hit_valid),
      .drsp_hit_id(drsp_hit_id),
      .drsp_hit_status(drsp_hit_status),
      .drsp_hit_ppn(drsp_hit_ppn),
      .drsp_hit_size(drsp_hit_size),
      .drsp_hit_s1_perm(drsp_hit_s1_perm),
      .drsp_hit_s2_perm(drsp_hit_s2_perm),
      .drsp_hit_stages(drsp_hit_stages),
      .drsp_hit_gpa(drsp_hit_gpa),
      .drsp_hit_implicit(drsp_hit_implicit),
      .drsp_walk_valid(drsp_walk_valid),
      .drsp_walk_id(drsp_walk_id),
      .drsp_walk_status(drsp_walk_status),
      .drsp_walk_ppn(drsp_walk_ppn),
      .drsp_walk_size(drsp_walk_size),
      .drsp_walk_s1_perm(drsp_walk_s1_perm),
      .drsp_walk_s2_perm(drsp_walk_s2_perm),
      .drsp_walk_stages(drsp_walk_stages),
      .drsp_walk_gpa(drsp_walk_gpa),
      .drsp_walk_implicit(drsp_walk_implicit),
      .fence_ready(fence_ready),
      .fence_ack(fence_ack),
      .perf_event(perf_event)
  );

  // control outputs, in the order of the report
  localparam CONTROLS = 10;
  wire [CONTROLS-1:0] control = {
    ireq_ready,
    dreq_ready,
    fence_ready,
    irsp_hit_valid,
    irsp_walk_valid,
    drsp_hit_valid,
    drsp_walk_valid,
    fence_ack,
    m_axi_arvalid,
    m_axi_rready
  };

  function [8*16-1:0] control_name;
    input integer index;
    case (index)
      9: control_name = "ireq_ready";
      8: control_name = "dreq_ready";
      7: control_name = "fence_ready";
      6: control_name = "irsp_hit_valid";
      5: control_name = "irsp_walk_valid";
      4: control_name = "drsp_hit_valid";
      3: control_name = "drsp_walk_valid";
      2: control_name = "fence_ack";
      1: control_name = "m_axi_arvalid";
      default: control_name = "m_axi_rready";
    endcase
  endfunction

  // data outputs are listed per lane or channel
  task show_unknown;
    input [8*40-1:0] when;
    integer n;
    begin
      $write("unknown %0s:", when);
      for (n = CONTROLS - 1; n >= 0; n = n - 1) begin
        if (control[n] === 1'bx || control[n] === 1'bz) $write(" %0s", control_name(n));
      end
      if (^{m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst, m_axi_arlock,
            m_axi_arcache, m_axi_arprot} === 1'bx)
        $write(" (AR payload)");
      if (^{irsp_hit_id, irsp_hit_status, irsp_hit_ppn, irsp_hit_size, irsp_hit_s1_perm,
            irsp_hit_s2_perm, irsp_hit_stages, irsp_hit_gpa, irsp_hit_implicit} === 1'bx)
        $write(" (irsp_hit payload)");
      if (^{irsp_walk_id, irsp_walk_status, irsp_walk_ppn, irsp_walk_size, irsp_walk_s1_perm,
            irsp_walk_s2_perm, irsp_walk_stages, irsp_walk_gpa, irsp_walk_implicit} === 1'bx)
        $write(" (irsp_walk payload)");
      if (^{drsp_hit_id, drsp_hit_status, drsp_hit_ppn, drsp_hit_size, drsp_hit_s1_perm,
            drsp_hit_s2_perm, drsp_hit_stages, drsp_hit_gpa, drsp_hit_implicit} === 1'bx)
        $write(" (drsp_hit payload)");
      if (^{drsp_walk_id, drsp_walk_status, drsp_walk_ppn, drsp_walk_size, drsp_walk_s1_perm,
            drsp_walk_s2_perm, drsp_walk_stages, drsp_walk_gpa, drsp_walk_implicit} === 1'bx)
        $write(" (drsp_walk payload)");
      if (^perf_event === 1'bx) $write(" perf_event");
      $write("\n");
    end
  endtask

  task drive_inputs;
    input value;
    begin
      {ireq_valid, ireq_id, ireq_vpn, ireq_acc, ireq_hlvx, ireq_priv, ireq_sum, ireq_mxr, ireq_vmxr,
       ireq_v, ireq_vmid, ireq_asid, ireq_s1_mode, ireq_s1_ppn, ireq_s2_mode, ireq_s2_ppn} =
          {(1 + ID_W + VPN_W + 8 + VMID_W + ASID_W + 8 + 2 * PPN_W) {value}};
      {dreq_valid, dreq_id, dreq_vpn, dreq_acc, dreq_hlvx, dreq_priv, dreq_sum, dreq_mxr, dreq_vmxr,
       dreq_v, dreq_vmid, dreq_asid, dreq_s1_mode, dreq_s1_ppn, dreq_s2_mode, dreq_s2_ppn} =
          {(1 + ID_W + VPN_W + 8 + VMID_W + ASID_W + 8 + 2 * PPN_W) {value}};
      {m_axi_rvalid, m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast} =
          {(1 + WALK_W + AXI_DATA_W + 3) {value}};
      {fence_valid, fence_type, fence_addr_valid, fence_addr, fence_asid_valid, fence_asid,
       fence_vmid_valid, fence_vmid} = {(1 + FT_W + 1 + VPN_W + 1 + ASID_W + 1 + VMID_W) {value}};
      m_axi_arready = (value === 1'b0) ? 1'b1 : value;
    end
  endtask

  // sequence and checks, sampled at the falling edge
  integer cycle;
  integer known_from;
  integer ready_at;
  integer unknown_samples;
  integer busy_samples;
  integer n;

  initial begin
    rst_n = 1'bx;
    drive_inputs(1'bx);
    repeat (UNKNOWN_CYCLES) @(negedge clk);
    show_unknown("with rst_n unknown");

    rst_n = 1'b0;
    drive_inputs(1'b0);
    @(negedge clk);
    show_unknown("in the first reset cycle");
    repeat (RESET_CYCLES - 1) @(negedge clk);
    show_unknown("before the release");

    rst_n = 1'b1;
    known_from = 0;
    ready_at = -1;
    unknown_samples = 0;
    busy_samples = 0;
    for (cycle = 0; cycle < IDLE_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      if (^control === 1'bx) begin
        unknown_samples = unknown_samples + 1;
        known_from = cycle + 1;
        if (unknown_samples <= 10) begin
          $write("cycle %0d after the release: ", cycle + 1);
          show_unknown("control");
        end
      end else begin
        if (ready_at < 0 && (ireq_ready || dreq_ready || fence_ready)) ready_at = cycle + 1;
        if (irsp_hit_valid || irsp_walk_valid || drsp_hit_valid || drsp_walk_valid || fence_ack ||
            m_axi_arvalid || !m_axi_rready)
          busy_samples = busy_samples + 1;
      end
    end
    show_unknown("at the end of the idle window");

    $display(
        "controls known from cycle %0d after the release, %0d unknown samples in %0d idle cycles",
        known_from, unknown_samples, IDLE_CYCLES);
    $display("first ready %0d cycles after the release", ready_at);
    $display("%0d idle cycles with a response valid, fence_ack, AR valid or RREADY low",
             busy_samples);
    if (known_from == 0 && busy_samples == 0 && ready_at > 0) $display("GL RESET PASSED");
    else $display("GL RESET FAILED");
    $finish;
  end

endmodule
