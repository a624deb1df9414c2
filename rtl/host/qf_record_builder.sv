// Record builder

module qf_record_builder #(
    parameter type rec_word_t = qf_pkg::qf_rec_word_t
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // Record sources
    input  rec_word_t                         vote_rec_i,
    output logic                              vote_rec_ready_o,
    input  rec_word_t                         pass_rec_i,
    output logic                              pass_rec_ready_o,
    // Buffer write side
    input  logic                              full_i,
    output logic                              word_valid_o,
    output logic                              word_keep_o,
    output logic                              word_last_o,
    output logic      [qf_pkg::WordWidth-1:0] word_data_o,
    // Sequence and drop report
    output logic      [                 15:0] seq_next_o,
    output logic                              ev_drop_o
);

  import qf_pkg::*;

  localparam int unsigned SeqWidth = 16;

  typedef enum logic [1:0] {
    GrantNone,
    GrantVote,
    GrantPass
  } grant_e;

  grant_e grant_q;
  logic first_q;
  logic keep_q;
  logic [SeqWidth-1:0] seq_q;

  rec_word_t source;
  logic accept;
  logic keep;
  logic [WordWidth-1:0] data;

  logic word_valid_q;
  logic word_keep_q;
  logic word_last_q;
  logic [WordWidth-1:0] word_data_q;
  logic ev_drop_q;

  // Select the granted source
  always_comb begin
    case (grant_q)
      GrantVote: source = vote_rec_i;
      GrantPass: source = pass_rec_i;
      GrantNone: source = '0;
      default:   source = '0;
    endcase
  end

  assign vote_rec_ready_o = (grant_q == GrantVote);
  assign pass_rec_ready_o = (grant_q == GrantPass);
  assign accept = source.valid;

  // Grant at a record boundary, voter first
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_q <= GrantNone;
    end else if (grant_q == GrantNone) begin
      if (vote_rec_i.valid) begin
        grant_q <= GrantVote;
      end else if (pass_rec_i.valid) begin
        grant_q <= GrantPass;
      end
    end else if (accept && source.last) begin
      grant_q <= GrantNone;
    end
  end

  // Decide on the first word whether the record gets a slot
  assign keep = first_q ? !full_i : keep_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= 1'b1;
      keep_q  <= 1'b0;
      seq_q   <= '0;
    end else if (accept) begin
      first_q <= source.last;
      keep_q  <= keep;
      if (first_q) begin
        seq_q <= seq_q + 1'b1;
      end
    end
  end

  // Stamp the sequence number into the header word
  always_comb begin
    data = source.data;
    if (first_q) begin
      data[RecSequenceLsb+:SeqWidth] = seq_q;
    end
  end

  // Register the word towards the buffer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_valid_q <= 1'b0;
      word_keep_q  <= 1'b0;
      word_last_q  <= 1'b0;
      ev_drop_q    <= 1'b0;
    end else begin
      word_valid_q <= accept;
      word_keep_q  <= keep;
      word_last_q  <= source.last;
      ev_drop_q    <= accept && first_q && full_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      word_data_q <= data;
    end
  end

  assign word_valid_o = word_valid_q;
  assign word_keep_o = word_keep_q;
  assign word_last_o = word_last_q;
  assign word_data_o = word_data_q;
  assign seq_next_o = seq_q;
  assign ev_drop_o = ev_drop_q;

  // Sources hold their record until granted
  a_vote_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      vote_rec_i.valid && !vote_rec_ready_o |=> vote_rec_i.valid && $stable(
      vote_rec_i.data
  ) && $stable(
      vote_rec_i.last
  ));

  a_pass_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pass_rec_i.valid && !pass_rec_ready_o |=> pass_rec_i.valid && $stable(
      pass_rec_i.data
  ) && $stable(
      pass_rec_i.last
  ));

  a_one_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(vote_rec_ready_o && pass_rec_ready_o));

  // The buffer counts a slot as used one cycle after the last word, so its full check is
  // only right while a record boundary leaves one idle cycle
  a_boundary_gap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept && source.last |=> !accept);

  a_voter_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_q == GrantNone && vote_rec_i.valid |=> grant_q == GrantVote);

endmodule
