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
  logic                      keep;
  logic                      complete;
  logic                      pending;

  logic                      past_valid;
  logic                      in_record_q;
  logic                      keep_q;
  logic [    IndexWidth-1:0] word_index_q;
  logic [OccupancyWidth-1:0] occupancy_q;
  logic [    StallWidth-1:0] stall_q;

  // Host interface, with the words and beats it takes
  qf_fv_host_records u_records (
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
      .past_valid_o    (past_valid)
  );

  assign first_word = accept && !in_record_q;

  // Keep a record when a slot is free as its first word is taken
  assign keep = first_word ? (occupancy_q != OccupancyWidth'(RecordSlots)) : keep_q;
  assign complete = accept && accepted.last && keep;
  assign pending = (occupancy_q != '0);

  // Count kept records waiting in the buffer and cycles without a beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_record_q <= 1'b0;
      keep_q <= 1'b0;
      word_index_q <= '0;
      occupancy_q <= '0;
      stall_q <= '0;
    end else begin
      if (accept) begin
        in_record_q <= !accepted.last;
        keep_q <= keep;
        word_index_q <= accepted.last ? '0 : word_index_q + 1'b1;
      end
      occupancy_q <= occupancy_q + OccupancyWidth'(complete) - OccupancyWidth'(pop && tlast_o);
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
      assume (accepted.last || word_index_q < IndexWidth'(SlotWords - 1));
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
      assert (occupancy_q <= OccupancyWidth'(RecordSlots));
      assert (!pop || pending);
    end
  end

  // Show that the bound is reached and the buffer fills
  always @(posedge clk_i) begin
    if (rst_ni) begin
      cover (stall_q == StallWidth'(StallBound));
      cover (occupancy_q == OccupancyWidth'(RecordSlots) && first_word);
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
  assert property (@(posedge clk_i) disable iff (!rst_ni) occupancy_q <= OccupancyWidth'(RecordSlots));

  c_stall_bound :
  cover property (@(posedge clk_i) disable iff (!rst_ni) stall_q == StallWidth'(StallBound));

  c_full_drop :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      occupancy_q == OccupancyWidth'(RecordSlots) && first_word);
`endif

endmodule
