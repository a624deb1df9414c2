// Register block under test

module tb_apb_regs_top
  import qf_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              psel_i,
    input  logic                              penable_i,
    input  logic                              pwrite_i,
    input  logic     [                  11:0] paddr_i,
    input  logic     [                  31:0] pwdata_i,
    input  logic     [                   3:0] pstrb_i,
    input  logic     [                   2:0] pprot_i,
    output logic                              pready_o,
    output logic     [                  31:0] prdata_o,
    output logic                              pslverr_o,
    input  logic                              passage_active_i,
    input  logic                              selftest_active_i,
    input  qf_time_t                          time_i,
    input  logic     [$bits(qf_status_t)-1:0] status_i,
    input  logic     [                   3:0] slots_used_i,
    input  logic     [                  15:0] seq_next_i,
    input  logic                              ev_record_i,
    input  logic                              ev_drop_i,
    output logic                              irq_o,
    output logic     [   $bits(qf_cfg_t)-1:0] cfg_o,
    output logic                              cfg_load_o,
    output logic                              ctrl_o_selftest,
    output logic     [        FaultWidth-1:0] ctrl_o_fault_clear
);

  qf_cfg_t cfg;
  qf_host_ctrl_t ctrl;

  qf_apb_regs u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .psel_i           (psel_i),
      .penable_i        (penable_i),
      .pwrite_i         (pwrite_i),
      .paddr_i          (paddr_i),
      .pwdata_i         (pwdata_i),
      .pstrb_i          (pstrb_i),
      .pprot_i          (pprot_i),
      .pready_o         (pready_o),
      .prdata_o         (prdata_o),
      .pslverr_o        (pslverr_o),
      .passage_active_i (passage_active_i),
      .selftest_active_i(selftest_active_i),
      .time_i           (time_i),
      .status_i         (qf_status_t'(status_i)),
      .slots_used_i     (slots_used_i),
      .seq_next_i       (seq_next_i),
      .ev_record_i      (ev_record_i),
      .ev_drop_i        (ev_drop_i),
      .irq_o            (irq_o),
      .cfg_o            (cfg),
      .cfg_load_o       (cfg_load_o),
      .ctrl_o           (ctrl)
  );

  assign cfg_o = cfg;
  assign ctrl_o_selftest = ctrl.selftest_request;
  assign ctrl_o_fault_clear = ctrl.fault_clear;

endmodule
