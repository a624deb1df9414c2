// Record stream handshake and progress

module qf_fv_record_stream
  import qf_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  qf_rec_word_t         vote_rec_i,
    input  qf_rec_word_t         pass_rec_i,
    input  logic                 tready_i,
    output logic                 vote_rec_ready_o,
    output logic                 pass_rec_ready_o,
    output logic                 tvalid_o,
    output logic [WordWidth-1:0] tdata_o,
    output logic                 tlast_o
);

  // A complete record reaches the stream three cycles after its last word is taken
  localparam int unsigned StallBound = 3;
  localparam int unsigned IndexWidth = 6;
  localparam int unsigned OccupancyWidth = 5;
  localparam int unsigned StallWidth = 3;

  logic                      accept;
  qf_rec_word_t              accepted;
  logic                      pop;
  logic                      first_word;
  logic                      pending;

  logic                      past_valid;
  logic [    IndexWidth-1:0] word_index;
  logic [OccupancyWidth-1:0] occupancy;
  logic [    StallWidth-1:0] stall_q;

  // Host interface, with the words and beats it takes
  qf_fv_host_records #(
      .IndexWidth    (IndexWidth),
      .OccupancyWidth(OccupancyWidth)
  ) u_records (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .vote_rec_i      (vote_rec_i),
      .pass_rec_i      (pass_rec_i),
      .tready_i        (tready_i),
      .vote_rec_ready_o(vote_rec_ready_o),
      .pass_rec_ready_o(pass_rec_ready_o),
      .tvalid_o        (tvalid_o),
      .tdata_o         (tdata_o),
      .tlast_o         (tlast_o),
      .accept_o        (accept),
      .accepted_o      (accepted),
      .pop_o           (pop),
      .past_valid_o    (past_valid),
      .first_word_o    (first_word),
      .complete_o      (),
      .word_index_o    (word_index),
      .occupancy_o     (occupancy)
  );

  assign pending = (occupancy != '0);

  // Count cycles without a beat while a record waits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_q <= '0;
    end else begin
      if (pending && tready_i && !pop) begin
        stall_q <= (stall_q == '1) ? stall_q : stall_q + 1'b1;
      end else begin
        stall_q <= '0;
      end
    end
  end

  // Sources fit a record into a slot
  always @(posedge clk_i) begin
    if (accept) begin
      assume (accepted.last || word_index < IndexWidth'(SlotWords - 1));
    end
  end

  // Hold the beat under backpressure and move within the bound
  always @(posedge clk_i) begin
    if (past_valid && rst_ni && $past(rst_ni) && $past(tvalid_o && !tready_i)) begin
      assert (tvalid_o);
      assert (tdata_o == $past(tdata_o));
      assert (tlast_o == $past(tlast_o));
    end
    if (rst_ni) begin
      assert (stall_q <= StallWidth'(StallBound));
      assert (occupancy <= OccupancyWidth'(RecordSlots));
      assert (!pop || pending);
    end
  end

  // Show that the bound is reached and the buffer fills
  always @(posedge clk_i) begin
    if (rst_ni) begin
      cover (stall_q == StallWidth'(StallBound));
      cover (occupancy == OccupancyWidth'(RecordSlots) && first_word);
    end
  end

`ifndef FORMAL
  // Concurrent forms for simulation
  a_beat_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tvalid_o && !tready_i |=> tvalid_o && $stable(tdata_o) && $stable(tlast_o));

  a_progress :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      not ((pending && tready_i && !pop) [* StallBound + 1]));

  a_beat_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> pending);

  a_occupancy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) occupancy <= OccupancyWidth'(RecordSlots));

  c_stall_bound :
  cover property (@(posedge clk_i) disable iff (!rst_ni) stall_q == StallWidth'(StallBound));

  c_full_drop :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      occupancy == OccupancyWidth'(RecordSlots) && first_word);
`endif

endmodule
