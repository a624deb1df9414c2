// Record path under test

module tb_record_path_top
  import qf_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 psel_i,
    input  logic                 penable_i,
    input  logic                 pwrite_i,
    input  logic [         11:0] paddr_i,
    input  logic [         31:0] pwdata_i,
    input  logic [          3:0] pstrb_i,
    output logic                 pready_o,
    output logic [         31:0] prdata_o,
    output logic                 pslverr_o,
    input  logic                 vote_valid_i,
    input  logic                 vote_last_i,
    input  logic [WordWidth-1:0] vote_data_i,
    output logic                 vote_ready_o,
    input  logic                 pass_valid_i,
    input  logic                 pass_last_i,
    input  logic [WordWidth-1:0] pass_data_i,
    output logic                 pass_ready_o,
    output logic                 tvalid_o,
    input  logic                 tready_i,
    output logic [WordWidth-1:0] tdata_o,
    output logic                 tlast_o,
    output logic                 irq_o
);

  qf_rec_word_t vote_rec;
  qf_rec_word_t pass_rec;
  qf_cfg_t cfg;

  assign vote_rec = '{valid: vote_valid_i, last: vote_last_i, data: vote_data_i};
  assign pass_rec = '{valid: pass_valid_i, last: pass_last_i, data: pass_data_i};

  qf_host_if u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .psel_i           (psel_i),
      .penable_i        (penable_i),
      .pwrite_i         (pwrite_i),
      .paddr_i          (paddr_i),
      .pwdata_i         (pwdata_i),
      .pstrb_i          (pstrb_i),
      .pprot_i          (3'b000),
      .pready_o         (pready_o),
      .prdata_o         (prdata_o),
      .pslverr_o        (pslverr_o),
      .passage_active_i (1'b0),
      .selftest_active_i(1'b0),
      .time_i           ('0),
      .status_i         ('0),
      .vote_rec_i       (vote_rec),
      .vote_rec_ready_o (vote_ready_o),
      .pass_rec_i       (pass_rec),
      .pass_rec_ready_o (pass_ready_o),
      .tvalid_o         (tvalid_o),
      .tready_i         (tready_i),
      .tdata_o          (tdata_o),
      .tlast_o          (tlast_o),
      .irq_o            (irq_o),
      .cfg_o            (cfg)
  );

  // The configuration is not looked at here
  logic unused_cfg;
  assign unused_cfg = ^cfg;

endmodule
