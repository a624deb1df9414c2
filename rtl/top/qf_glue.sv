// Reset release and event compensation

module qf_glue
  import qf_pkg::*;
#(
    parameter type done_t  = qf_pkg::qf_frame_done_t,
    parameter type event_t = qf_pkg::qf_pass_event_t
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    output logic                           rst_no,
    input  logic   [NumChannels-1:0][15:0] analog_delay_i,
    input  done_t  [NumChannels-1:0]       done_i,
    output done_t  [NumChannels-1:0]       done_o,
    input  event_t [NumChannels-1:0]       event_i,
    output event_t [NumChannels-1:0]       event_o
);

  logic rst_n;

  // Release the reset
  qf_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  assign rst_no = rst_n;

  for (genvar c = 0; c < NumChannels; c++) begin : g_chan
    logic     sync_valid;
    qf_time_t sync_stamp;
    done_t    sync_payload;
    logic     pass_valid;
    qf_time_t pass_stamp;
    event_t   pass_payload;

    // Refer the sync stamp to the antenna plane
    qf_event_comp #(
        .payload_t  (done_t),
        .PathLatency(LatBoundary)
    ) u_sync_comp (
        .clk_i         (clk_i),
        .rst_ni        (rst_n),
        .analog_delay_i(analog_delay_i[c]),
        .req_valid_i   (done_i[c].valid),
        .req_stamp_i   (done_i[c].stamp),
        .req_payload_i (done_i[c]),
        .rsp_valid_o   (sync_valid),
        .rsp_stamp_o   (sync_stamp),
        .rsp_payload_o (sync_payload)
    );

    always_comb begin
      done_o[c] = sync_payload;
      done_o[c].valid = sync_valid;
      done_o[c].stamp = sync_stamp;
    end

    // Refer the passage event to the antenna plane
    qf_event_comp #(
        .payload_t  (event_t),
        .PathLatency(LatEnvelope)
    ) u_passage_comp (
        .clk_i         (clk_i),
        .rst_ni        (rst_n),
        .analog_delay_i(analog_delay_i[c]),
        .req_valid_i   (event_i[c].valid),
        .req_stamp_i   (event_i[c].stamp),
        .req_payload_i (event_i[c]),
        .rsp_valid_o   (pass_valid),
        .rsp_stamp_o   (pass_stamp),
        .rsp_payload_o (pass_payload)
    );

    always_comb begin
      event_o[c] = pass_payload;
      event_o[c].valid = pass_valid;
      event_o[c].stamp = pass_stamp;
    end
  end

  // Reset held while the board reset is low
  a_reset_held :
  assert property (@(posedge clk_i) !rst_ni |-> !rst_no);

  // Release two edges after the board reset
  a_reset_release :
  assert property (@(posedge clk_i) $rose(rst_no) |-> $past(rst_ni) && $past(rst_ni, 2));

endmodule
