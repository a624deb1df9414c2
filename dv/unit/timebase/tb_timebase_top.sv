// Time base under test

module tb_timebase_top
  import qf_pkg::*;
(
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            pps_enable_i,
    input  logic     [31:0] nominal_second_i,
    input  logic     [ 4:0] kp_shift_i,
    input  logic     [ 4:0] ki_shift_i,
    input  logic            pps_i,
    input  logic            odo_pulse_i,
    output qf_time_t        time_o,
    output logic     [31:0] odo_count_o,
    output qf_time_t        odo_stamp_o,
    output logic            holdover_o,
    output logic            pps_valid_o,
    output logic     [31:0] increment_o,
    output logic     [15:0] outlier_count_o,
    output logic     [15:0] missing_count_o,
    output logic     [15:0] reseed_count_o,
    output logic            ev_pps_fault_o,
    input  logic     [31:0] counter_fraction_i,
    input  logic            counter_whole_i,
    output qf_time_t        counter_time_o
);

  qf_tb_cfg_t    cfg;
  qf_odo_t       odo;
  qf_tb_status_t status;

  always_comb begin
    cfg = '0;
    cfg.pps_enable = pps_enable_i;
    cfg.nominal_second = nominal_second_i;
    cfg.kp_shift = kp_shift_i;
    cfg.ki_shift = ki_shift_i;
  end

  qf_timebase u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .cfg_i      (cfg),
      .pps_i      (pps_i),
      .odo_pulse_i(odo_pulse_i),
      .time_o     (time_o),
      .odo_o      (odo),
      .status_o   (status)
  );

  assign odo_count_o = odo.count;
  assign odo_stamp_o = odo.stamp;
  assign holdover_o = status.holdover;
  assign pps_valid_o = status.pps_valid;
  assign increment_o = status.increment;
  assign outlier_count_o = status.outlier_count;
  assign missing_count_o = status.missing_count;
  assign reseed_count_o = status.reseed_count;
  assign ev_pps_fault_o = status.ev_pps_fault;

  // Second counter started just below a section carry
  qf_time_counter #(
      .ResetTicks(64'h0000_0002_FFFF_E000)
  ) u_counter (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .step_fraction_i(counter_fraction_i),
      .step_whole_i   (counter_whole_i),
      .time_o         (counter_time_o)
  );

endmodule
