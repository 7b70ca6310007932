// L1 TLB request model pins, one per request port

module vt_l1_model
  import vt_model_pkg::*;
  import vt_tb_pkg::*;
#(
    parameter int PORT = 0
) (
    input logic clk,
    input logic rst_n,
    input longint unsigned cycle,
    input logic init_done,
    input logic quiet,
    input logic other_valid,
    output logic req_valid,
    output logic [ID_W-1:0] req_id,
    output vt_l1_req_t req,
    input logic req_ready,
    input logic hit_valid,
    input logic [ID_W-1:0] hit_id,
    input vt_rsp_t hit_rsp,
    input logic walk_valid,
    input logic [ID_W-1:0] walk_id,
    input vt_rsp_t walk_rsp
);

  vt_l1_agent agent;

  initial begin
    agent = new(PORT);
    req_valid = 1'b0;
    req_id = '0;
    req = '0;
  end

  always @(negedge clk) begin
    agent.step(cycle, rst_n, init_done, quiet, other_valid, req_ready, hit_valid, hit_id, hit_rsp,
               walk_valid, walk_id, walk_rsp);
  end

  always @(posedge clk) begin
    req_valid <= agent.presenting;
    req_id <= agent.current_id;
    req <= agent.current.req;
  end

endmodule
