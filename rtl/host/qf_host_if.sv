// Host interface

module qf_host_if #(
    parameter type cfg_t = qf_pkg::qf_cfg_t,
    parameter type status_t = qf_pkg::qf_status_t,
    parameter type rec_word_t = qf_pkg::qf_rec_word_t,
    parameter type ctrl_t = qf_pkg::qf_host_ctrl_t
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    // APB4 registers
    input  logic                                     psel_i,
    input  logic                                     penable_i,
    input  logic                                     pwrite_i,
    input  logic             [                 11:0] paddr_i,
    input  logic             [                 31:0] pwdata_i,
    input  logic             [                  3:0] pstrb_i,
    input  logic             [                  2:0] pprot_i,
    output logic                                     pready_o,
    output logic             [                 31:0] prdata_o,
    output logic                                     pslverr_o,
    // Apply gate
    input  logic                                     passage_active_i,
    input  logic                                     selftest_active_i,
    // Observed state
    input  qf_pkg::qf_time_t                         time_i,
    input  status_t                                  status_i,
    // Record sources
    input  rec_word_t                                vote_rec_i,
    output logic                                     vote_rec_ready_o,
    input  rec_word_t                                pass_rec_i,
    output logic                                     pass_rec_ready_o,
    // Record stream
    output logic                                     tvalid_o,
    input  logic                                     tready_i,
    output logic             [qf_pkg::WordWidth-1:0] tdata_o,
    output logic                                     tlast_o,
    // Interrupt, configuration and host requests
    output logic                                     irq_o,
    output cfg_t                                     cfg_o,
    output logic                                     cfg_load_o,
    output ctrl_t                                    ctrl_o,
    output logic                                     ev_drop_o
);

  import qf_pkg::*;

  logic full;
  logic word_valid;
  logic word_keep;
  logic word_last;
  logic [WordWidth-1:0] word_data;
  logic [15:0] seq_next;
  logic ev_drop;
  logic ev_record;
  logic read_ready;
  logic read;
  logic read_valid;
  logic read_last;
  logic [WordWidth-1:0] read_data;
  logic release_slot;
  logic [3:0] slots_used;

  qf_apb_regs #(
      .cfg_t   (cfg_t),
      .status_t(status_t),
      .ctrl_t  (ctrl_t)
  ) u_regs (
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
      .status_i         (status_i),
      .slots_used_i     (slots_used),
      .seq_next_i       (seq_next),
      .ev_record_i      (ev_record),
      .ev_drop_i        (ev_drop),
      .irq_o            (irq_o),
      .cfg_o            (cfg_o),
      .cfg_load_o       (cfg_load_o),
      .ctrl_o           (ctrl_o)
  );

  qf_record_builder #(
      .rec_word_t(rec_word_t)
  ) u_builder (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .vote_rec_i      (vote_rec_i),
      .vote_rec_ready_o(vote_rec_ready_o),
      .pass_rec_i      (pass_rec_i),
      .pass_rec_ready_o(pass_rec_ready_o),
      .full_i          (full),
      .word_valid_o    (word_valid),
      .word_keep_o     (word_keep),
      .word_last_o     (word_last),
      .word_data_o     (word_data),
      .seq_next_o      (seq_next),
      .ev_drop_o       (ev_drop)
  );

  qf_record_buffer u_buffer (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .word_valid_i(word_valid),
      .word_keep_i (word_keep),
      .word_last_i (word_last),
      .word_data_i (word_data),
      .full_o      (full),
      .ev_record_o (ev_record),
      .read_ready_o(read_ready),
      .read_i      (read),
      .read_valid_o(read_valid),
      .read_last_o (read_last),
      .read_data_o (read_data),
      .release_i   (release_slot),
      .slots_used_o(slots_used)
  );

  qf_axis_egress u_egress (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .read_ready_i(read_ready),
      .read_o      (read),
      .read_valid_i(read_valid),
      .read_last_i (read_last),
      .read_data_i (read_data),
      .release_o   (release_slot),
      .tvalid_o    (tvalid_o),
      .tready_i    (tready_i),
      .tdata_o     (tdata_o),
      .tlast_o     (tlast_o)
  );

  assign ev_drop_o = ev_drop;

endmodule
