// Field envelope per bit period

module qf_passage_envelope
  import qf_pkg::*;
#(
    parameter type iq_t = qf_pkg::qf_iq_t,
    parameter int unsigned EnvelopeWidth = 32
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  qf_time_t                     time_i,
    input  iq_t                          iq_i,
    output logic                         envelope_valid_o,
    output logic     [EnvelopeWidth-1:0] envelope_o,
    output qf_time_t                     envelope_stamp_o
);

  localparam int unsigned IndexWidth = $clog2(SamplesPerBit);
  localparam int unsigned SquareWidth = 2 * IqWidth;
  localparam int unsigned SumWidth = EnvelopeWidth + IndexWidth;
  localparam int unsigned Latency = 4;

  logic        [ IndexWidth-1:0] index_q;
  logic                          sample_valid_q;
  logic                          sample_first_q;
  logic                          sample_last_q;
  logic signed [    IqWidth-1:0] sample_i_q;
  logic signed [    IqWidth-1:0] sample_q_q;
  logic                          square_valid_q;
  logic                          square_first_q;
  logic                          square_last_q;
  logic        [SquareWidth-1:0] square_i_q;
  logic        [SquareWidth-1:0] square_q_q;
  logic                          power_valid_q;
  logic                          power_first_q;
  logic                          power_last_q;
  logic        [SquareWidth-1:0] power_q;
  logic        [   SumWidth-1:0] sum_q;
  logic                          done_q;
  qf_time_t                      group_stamp_q;
  qf_time_t                      stamp_q;

  logic signed [SquareWidth-1:0] square_i;
  logic signed [SquareWidth-1:0] square_q;

  assign square_i = sample_i_q * sample_i_q;
  assign square_q = sample_q_q * sample_q_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q <= '0;
      sample_valid_q <= 1'b0;
      sample_first_q <= 1'b0;
      sample_last_q <= 1'b0;
      sample_i_q <= '0;
      sample_q_q <= '0;
      square_valid_q <= 1'b0;
      square_first_q <= 1'b0;
      square_last_q <= 1'b0;
      square_i_q <= '0;
      square_q_q <= '0;
      power_valid_q <= 1'b0;
      power_first_q <= 1'b0;
      power_last_q <= 1'b0;
      power_q <= '0;
      sum_q <= '0;
      done_q <= 1'b0;
      group_stamp_q <= '0;
      stamp_q <= '0;
    end else begin
      // Take the sample and stamp the first of the group
      sample_valid_q <= iq_i.valid;
      if (iq_i.valid) begin
        sample_i_q <= iq_i.i;
        sample_q_q <= iq_i.q;
        sample_first_q <= (index_q == '0);
        sample_last_q <= (index_q == '1);
        index_q <= index_q + 1'b1;
        if (index_q == '0) begin
          group_stamp_q <= time_i;
        end
      end

      // Square both rails
      square_valid_q <= sample_valid_q;
      if (sample_valid_q) begin
        square_i_q <= $unsigned(square_i);
        square_q_q <= $unsigned(square_q);
        square_first_q <= sample_first_q;
        square_last_q <= sample_last_q;
      end

      // Add the rails
      power_valid_q <= square_valid_q;
      if (square_valid_q) begin
        power_q <= square_i_q + square_q_q;
        power_first_q <= square_first_q;
        power_last_q <= square_last_q;
      end

      // Sum the group
      done_q <= power_valid_q && power_last_q;
      if (power_valid_q) begin
        sum_q <= (power_first_q ? '0 : sum_q) + SumWidth'(power_q);
      end
      if (power_valid_q && power_last_q) begin
        stamp_q <= group_stamp_q;
      end
    end
  end

  // Divide by the group size
  assign envelope_valid_o = done_q;
  assign envelope_o = sum_q[SumWidth-1:IndexWidth];
  assign envelope_stamp_o = stamp_q;

  // Fixed pipeline behind the last sample of each group
  a_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) envelope_valid_o |-> $past(
      iq_i.valid, Latency
  ));

  a_stamp_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      iq_i.valid && (index_q == '0) |=> group_stamp_q == $past(
      time_i
  ));

  a_power_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      power_valid_q |-> power_q <= {1'b1, {(SquareWidth - 1) {1'b0}}});

endmodule
