// System testbench: scoreboard of completed shootdown commands

// verilator lint_off DECLFILENAME
package vt_sys_pkg;

  import vt_model_pkg::*;

  // Checks the answers of one TLB against the commands that completed for
  // it, and knows nothing of the fences at its port. An old translation is
  // accepted until a completed command covers its change. RETRY answers are
  // the port scoreboard's business, so they are only counted here.
  class vt_cmd_board extends vt_scoreboard;
    int unsigned commands;
    int unsigned retries_seen;

    function new(vt_ref_model reference_model);
      super.new(reference_model);
    endfunction

    function bit response(int port, int lane, bit [ID_W-1:0] id, vt_rsp_t rsp,
                          longint unsigned cycle);
      int key;
      key = port * PEND + int'(id);
      if (rsp.status == ST_RETRY && pending.exists(key)) begin
        pending.delete(key);
        retries_seen++;
        return 1;
      end
      return super.response(port, lane, id, rsp, cycle);
    endfunction

    // A fence that the command made the target apply, with the image version
    // of the push, so that every change stored before the push is covered
    function void complete(vt_fence_t f, int unsigned version);
      fences.push_back('{f: f, version: version});
      commands++;
    endfunction
  endclass

  // Fabric log kinds: presented at a node output, accepted from it,
  // delivered to a node input, or discarded at a node in reset
  localparam int LOG_PRESENT = 0;
  localparam int LOG_SEND = 1;
  localparam int LOG_DELIVER = 2;
  localparam int LOG_DISCARD = 3;

  // one pushed command, as firmware staged it
  typedef struct {
    vt_fence_t f;
    bit [31:0] count;
    bit [31:0] mask;
    int unsigned version;
    longint unsigned push_cycle;
  } vt_sys_cmd_t;

  // The fences a target applies for a command: hfence.gvma and counts
  // above RANGE_MAX lose the address, sfence.vma its VMID and hfence.gvma
  // its ASID, and a range becomes one fence a page.
  function automatic void command_fences(vt_fence_t f, bit [31:0] count, bit [31:0] range_max,
                                         ref vt_fence_t list[$]);
    vt_fence_t one;
    one = f;
    if (f.kind == FT_SFENCE) one.vmid_valid = 0;
    if (f.kind == FT_HGVMA) begin
      one.asid_valid = 0;
      one.addr_valid = 0;
    end
    if (one.addr_valid && count > range_max) one.addr_valid = 0;
    if (!one.addr_valid) begin
      list.push_back(one);
      return;
    end
    for (int unsigned k = 0; k < count; k++) begin
      one.addr = f.addr + VPN_W'(k);
      list.push_back(one);
    end
  endfunction

endpackage
// verilator lint_on DECLFILENAME
