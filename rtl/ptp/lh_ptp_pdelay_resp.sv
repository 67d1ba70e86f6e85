// Placeholder of the peer delay responder with its ports only. It answers no Pdelay_Req and counts nothing.
module lh_ptp_pdelay_resp
  import lh_pkg::*;
  import lh_engine_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    input logic [          7:0] i_domain,
    input logic [PORT_ID_W-1:0] i_own_port,

    input logic     i_req_valid,
    input ptp_msg_t i_req,

    output logic       o_resp_valid,
    output tx_answer_t o_resp,
    input  logic       i_resp_ready,
    output logic       o_fup_valid,
    output tx_answer_t o_fup,
    input  logic       i_fup_ready,
    input  logic       i_done_valid,
    input  tx_done_t   i_done,

    output logic [       1:0] o_waiting,
    output logic [N_PCNT-1:0] o_cnt_pulse
);

  assign o_resp_valid = 1'b0;
  assign o_resp = '0;
  assign o_fup_valid = 1'b0;
  assign o_fup = '0;
  assign o_waiting = '0;
  assign o_cnt_pulse = '0;

  // verilator lint_off UNUSEDSIGNAL
  logic unused_inputs;
  // verilator lint_on UNUSEDSIGNAL
  assign unused_inputs = ^{i_clk, i_rst_n, i_clear, i_domain, i_own_port, i_req_valid, i_req, i_resp_ready,
                           i_fup_ready, i_done_valid, i_done};

endmodule
