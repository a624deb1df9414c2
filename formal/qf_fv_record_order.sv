// Record order through the host interface

module qf_fv_record_order
  import qf_pkg::*;
#(
    parameter int unsigned MaxWords = qf_pkg::SlotWords
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  qf_rec_word_t            vote_rec_i,
    input  qf_rec_word_t            pass_rec_i,
    input  logic                 tready_i,
    output logic                 vote_rec_ready_o,
    output logic                 pass_rec_ready_o,
    output logic                 tvalid_o,
    output logic [WordWidth-1:0] tdata_o,
    output logic                 tlast_o
);

  localparam int unsigned SeqWidth = 16;
  localparam int unsigned IndexWidth = 6;
  localparam int unsigned ShadowDepth = 16;
  localparam int unsigned ShadowAddrWidth = $clog2(ShadowDepth);
  localparam int unsigned OccupancyWidth = 5;

  typedef struct packed {
    logic [SeqWidth-1:0]   number;
    logic [IndexWidth-1:0] length;
  } shadow_t;

  logic                         accept;
  qf_rec_word_t                    accepted;
  logic                         pop;
  logic                         complete;

  logic        [  SeqWidth-1:0] number_q;
  logic        [IndexWidth-1:0] word_index;
  logic        [OccupancyWidth-1:0] occupancy;
  shadow_t                      shadow_q     [ShadowDepth];
  logic        [ShadowAddrWidth-1:0] shadow_write_q;
  logic        [ShadowAddrWidth-1:0] shadow_read_q;
  logic        [OccupancyWidth-1:0] shadow_count_q;
  logic        [IndexWidth-1:0] beat_q;
  logic        [WordWidth-1:0]  expected_data;
  shadow_t                      head;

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
      .past_valid_o    (),
      .first_word_o    (),
      .complete_o      (complete),
      .word_index_o    (word_index),
      .occupancy_o     (occupancy)
  );

  // Number the offered records
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      number_q <= '0;
    end else if (accept && accepted.last) begin
      number_q <= number_q + 1'b1;
    end
  end

  // Queue the number and length of every kept record
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_write_q <= '0;
      shadow_read_q <= '0;
      shadow_count_q <= '0;
      beat_q <= '0;
    end else begin
      if (complete) begin
        shadow_q[shadow_write_q] <= '{number: number_q, length: word_index + 1'b1};
        shadow_write_q <= shadow_write_q + 1'b1;
      end
      if (pop) begin
        beat_q <= tlast_o ? '0 : beat_q + 1'b1;
        if (tlast_o) begin
          shadow_read_q <= shadow_read_q + 1'b1;
        end
      end
      shadow_count_q <= shadow_count_q + OccupancyWidth'(complete) - OccupancyWidth'(pop && tlast_o);
    end
  end

  assign head = shadow_q[shadow_read_q];

  // Tag every word with its record number and index so that any swap, loss or copy shows.
  // The first word carries no number because a waiting source cannot know it yet.
  function automatic logic [WordWidth-1:0] word_tag(logic [SeqWidth-1:0] number,
                                                    logic [IndexWidth-1:0] index, logic stamp);
    logic [SeqWidth-1:0] mark;
    logic [WordWidth-1:0] tag;
    mark = (index == '0) ? '0 : number;
    tag = {mark, ~mark, mark ^ 16'hA5C3, 10'd0, index};
    if (stamp) begin
      tag[RecSequenceLsb+:SeqWidth] = number;
    end
    return tag;
  endfunction

  assign expected_data = word_tag(head.number, beat_q, beat_q == '0);

  // Sources carry tagged words and fit a slot
  always @(posedge clk_i) begin
    if (accept) begin
      assume (accepted.data == word_tag(number_q, word_index, 1'b0));
      assume (accepted.last || word_index < IndexWidth'(MaxWords - 1));
    end
  end

  // Check every beat against the queue of kept records
  always @(posedge clk_i) begin
    if (rst_ni) begin
      assert (occupancy <= OccupancyWidth'(RecordSlots));
      assert (shadow_count_q == occupancy);
      if (pop) begin
        assert (shadow_count_q != '0);
        assert (beat_q < head.length);
        assert (tlast_o == (beat_q + 1'b1 == head.length));
        assert (tdata_o == expected_data);
      end
    end
  end

  // Show that multi-word records reach the stream
  always @(posedge clk_i) begin
    if (rst_ni) begin
      cover (pop && tlast_o && beat_q != '0);
    end
  end

`ifndef FORMAL
  // Concurrent forms for simulation
  c_record_out :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pop && tlast_o && beat_q != '0);

  a_beat_queued :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> shadow_count_q != '0);

  a_beat_in_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> beat_q < head.length);

  a_last_at_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pop |-> tlast_o == (beat_q + 1'b1 == head.length));

  a_word_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> tdata_o == expected_data);

  a_occupancy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      occupancy <= OccupancyWidth'(RecordSlots) && shadow_count_q == occupancy);
`endif

endmodule
