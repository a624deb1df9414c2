// Event latency compensation

module qf_event_comp #(
    parameter type payload_t = logic,
    parameter int unsigned PathLatency = 0
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic             [15:0] analog_delay_i,
    input  logic                    req_valid_i,
    input  qf_pkg::qf_time_t        req_stamp_i,
    input  payload_t                req_payload_i,
    output logic                    rsp_valid_o,
    output qf_pkg::qf_time_t        rsp_stamp_o,
    output payload_t                rsp_payload_o
);

  import qf_pkg::*;

  localparam int unsigned OffsetWidth = 18;
  localparam logic [OffsetWidth-1:0] PathOffset = OffsetWidth'(PathLatency);

  logic                       stage_valid_q;
  qf_time_t                   stage_stamp_q;
  logic     [OffsetWidth-1:0] stage_offset_q;
  payload_t                   stage_payload_q;
  logic                       out_valid_q;
  qf_time_t                   out_stamp_q;
  payload_t                   out_payload_q;

  // Add the fixed path latency to the channel's analog delay
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
    end else begin
      stage_valid_q <= req_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_valid_i) begin
      stage_stamp_q   <= req_stamp_i;
      stage_offset_q  <= PathOffset + OffsetWidth'(analog_delay_i);
      stage_payload_q <= req_payload_i;
    end
  end

  // Subtract the total from the raw stamp
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= stage_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_valid_q) begin
      out_stamp_q   <= stage_stamp_q - TimeWidth'(stage_offset_q);
      out_payload_q <= stage_payload_q;
    end
  end

  assign rsp_valid_o   = out_valid_q;
  assign rsp_stamp_o   = out_stamp_q;
  assign rsp_payload_o = out_payload_q;

  // Fixed compensation latency, checked against a plain delay line
  logic [LatCompensation-1:0] expect_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_valid_q <= '0;
    end else begin
      expect_valid_q <= {expect_valid_q[LatCompensation-2:0], req_valid_i};
    end
  end

  a_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_o == expect_valid_q[LatCompensation-1]);

endmodule
