// Compensation stage under test

module tb_event_comp_top
  import qf_pkg::*;
(
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic     [15:0] analog_delay_i,
    input  logic            req_valid_i,
    input  qf_time_t        req_stamp_i,
    input  logic     [ 7:0] req_tag_i,
    output logic            rsp_valid_o,
    output qf_time_t        rsp_stamp_o,
    output logic     [ 7:0] rsp_tag_o
);

  qf_event_comp #(
      .payload_t  (logic [7:0]),
      .PathLatency(1234)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .analog_delay_i(analog_delay_i),
      .req_valid_i   (req_valid_i),
      .req_stamp_i   (req_stamp_i),
      .req_payload_i (req_tag_i),
      .rsp_valid_o   (rsp_valid_o),
      .rsp_stamp_o   (rsp_stamp_o),
      .rsp_payload_o (rsp_tag_o)
  );

endmodule
