// Time base and event capture

module qf_timebase
  import qf_pkg::*;
#(
    parameter type cfg_t = qf_pkg::qf_tb_cfg_t,
    parameter type odo_t = qf_pkg::qf_odo_t,
    parameter type status_t = qf_pkg::qf_tb_status_t
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  cfg_t     cfg_i,
    input  logic     pps_i,
    input  logic     odo_pulse_i,
    output qf_time_t time_o,
    output odo_t     odo_o,
    output status_t  status_o
);

  logic     [31:0] increment;
  qf_time_t        time_now;

  logic            pps_sync;
  logic            pps_last_q;
  logic            pps_edge_q;
  logic            pps_valid;
  qf_time_t        pps_stamp;
  logic            pps_enabled;

  logic            odo_sync;
  logic            odo_last_q;
  logic            odo_edge_q;
  logic            odo_valid;
  qf_time_t        odo_stamp;
  logic     [ 3:0] settled_q;
  logic     [31:0] odo_edges_q;
  logic     [31:0] odo_count;
  logic     [31:0] odo_count_q;
  qf_time_t        odo_stamp_q;

  // Count ticks with the disciplined increment
  qf_time_counter u_counter (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .step_fraction_i(increment),
      .step_whole_i   (~increment[31]),
      .time_o         (time_now)
  );

  assign time_o = time_now;

  // Synchronize both pins
  qf_sync_2ff u_pps_sync (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .async_i(pps_i),
      .sync_o (pps_sync)
  );

  qf_sync_2ff u_odo_sync (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .async_i(odo_pulse_i),
      .sync_o (odo_sync)
  );

  // Register the rising edges
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pps_last_q <= 1'b0;
      pps_edge_q <= 1'b0;
      odo_last_q <= 1'b0;
      odo_edge_q <= 1'b0;
    end else begin
      pps_last_q <= pps_sync;
      pps_edge_q <= pps_sync && !pps_last_q;
      odo_last_q <= odo_sync;
      odo_edge_q <= odo_sync && !odo_last_q;
    end
  end

  // Refer the 1PPS edge to the pin
  qf_event_comp #(
      .payload_t  (logic),
      .PathLatency(LatPps)
  ) u_pps_comp (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .analog_delay_i(16'd0),
      .req_valid_i   (pps_edge_q),
      .req_stamp_i   (time_now),
      .req_payload_i (cfg_i.pps_enable),
      .rsp_valid_o   (pps_valid),
      .rsp_stamp_o   (pps_stamp),
      .rsp_payload_o (pps_enabled)
  );

  qf_pps_discipline #(
      .cfg_t(cfg_t)
  ) u_discipline (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg_i),
      .pulse_valid_i  (pps_valid && pps_enabled),
      .pulse_stamp_i  (pps_stamp),
      .increment_o    (increment),
      .holdover_o     (status_o.holdover),
      .pps_valid_o    (status_o.pps_valid),
      .outlier_count_o(status_o.outlier_count),
      .missing_count_o(status_o.missing_count),
      .reseed_count_o (status_o.reseed_count),
      .fault_o        (status_o.ev_pps_fault)
  );

  assign status_o.increment = increment;

  // Refer the odometer edge to the pin
  qf_event_comp #(
      .payload_t  (logic [31:0]),
      .PathLatency(LatOdometer)
  ) u_odo_comp (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .analog_delay_i(16'd0),
      .req_valid_i   (odo_edge_q),
      .req_stamp_i   (time_now),
      .req_payload_i (odo_edges_q + 1'b1),
      .rsp_valid_o   (odo_valid),
      .rsp_stamp_o   (odo_stamp),
      .rsp_payload_o (odo_count)
  );

  // Count edges as they are taken, so each count travels with its stamp
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      odo_edges_q <= '0;
    end else if (odo_edge_q) begin
      odo_edges_q <= odo_edges_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      odo_count_q <= '0;
      odo_stamp_q <= '0;
    end else if (odo_valid) begin
      odo_count_q <= odo_count;
      odo_stamp_q <= odo_stamp;
    end
  end

  assign odo_o.count = odo_count_q;
  assign odo_o.stamp = odo_stamp_q;

  // Mark the cycles after the counter pipeline has filled
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settled_q <= '0;
    end else begin
      settled_q <= {settled_q[2:0], 1'b1};
    end
  end

  // Time advances by at most two ticks and never stands for two cycles
  a_time_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) settled_q[0] |-> (time_now - $past(
      time_now
  )) <= qf_time_t'(2));

  a_time_moves :
  assert property (@(posedge clk_i) disable iff (!rst_ni) settled_q[3] |-> time_now != $past(
      time_now, 2
  ));

  // Increment within 1000 ppm of one tick per cycle
  a_increment :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ($signed(
      increment
  ) <= 32'sd4_294_967) && ($signed(
      increment
  ) >= -32'sd4_294_967));

  // Fixed edge-to-stamp latency
  a_pps_stamp :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pps_valid |-> $past(
      pps_edge_q, LatCompensation
  ) && (pps_stamp == $past(
      time_now, LatCompensation
  ) - TimeWidth'(LatPps)));

  a_odo_stamp :
  assert property (@(posedge clk_i) disable iff (!rst_ni) odo_valid |-> $past(
      odo_edge_q, LatCompensation
  ) && (odo_stamp == $past(
      time_now, LatCompensation
  ) - TimeWidth'(LatOdometer)));

endmodule
