// Shift-subtract divider

module qf_divider #(
    parameter int unsigned DividendWidth = 86,
    parameter int unsigned DivisorWidth  = 56,
    parameter int unsigned QuotientWidth = 31
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     start_i,
    input  logic [DividendWidth-1:0] dividend_i,
    input  logic [ DivisorWidth-1:0] divisor_i,
    output logic                     busy_o,
    output logic                     done_o,
    output logic [QuotientWidth-1:0] quotient_o
);

  localparam int unsigned RemainderWidth = DivisorWidth + 1;
  localparam int unsigned CountWidth = $clog2(QuotientWidth + 1);
  localparam int unsigned LowWidth = (RemainderWidth + 1) / 2;
  localparam int unsigned HighWidth = RemainderWidth - LowWidth + 1;
  localparam int unsigned FullWidth = LowWidth + HighWidth;

  logic                     busy_q;
  logic                     done_q;
  logic [   CountWidth-1:0] count_q;
  logic [ DivisorWidth-1:0] divisor_q;
  logic [    HighWidth-1:0] high_q;
  logic                     carry_q;
  logic [     LowWidth-1:0] low_q;
  logic [QuotientWidth-1:0] tail_q;
  logic [QuotientWidth-1:0] quotient_q;

  logic                     negative;
  logic                     subtract;
  logic [    FullWidth-1:0] operand;
  logic [       LowWidth:0] low_sum;
  logic [    HighWidth-1:0] high_sum;
  logic                     next_negative;

  // The remainder is (high_q + carry_q) * 2^LowWidth + low_q. The carry out of the lower part is
  // kept in carry_q and added into the upper part one step later, so that no carry chain spans
  // the whole remainder in one cycle. high_q has a guard bit for the pending carry.

  // Take the sign of the remainder with the pending carry
  assign negative = high_q[HighWidth-1] && !(high_q == '1 && carry_q);

  // Bring down the next dividend bit, then subtract the divisor or add it back
  // The remainder is kept in non-restoring form, between minus the divisor and the divisor, so
  // that the add needs no select behind it. Its sign after each step gives the same quotient bit
  // as a trial subtraction, and the negative remainder left at the end is not used.
  assign subtract = !negative;
  assign operand = subtract ? ~FullWidth'(divisor_q) : FullWidth'(divisor_q);

  assign low_sum = {1'b0, low_q[LowWidth-2:0], tail_q[QuotientWidth-1]} +
      {1'b0, operand[LowWidth-1:0]} + (LowWidth + 1)'(subtract);
  assign high_sum = {high_q[HighWidth-2:0], low_q[LowWidth-1]} + operand[FullWidth-1:LowWidth] +
      {(HighWidth - 1)'(carry_q), 1'b0};

  assign next_negative = high_sum[HighWidth-1] && !(high_sum == '1 && low_sum[LowWidth]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      done_q <= 1'b0;
      count_q <= '0;
      divisor_q <= '0;
      high_q <= '0;
      carry_q <= 1'b0;
      low_q <= '0;
      tail_q <= '0;
      quotient_q <= '0;
    end else begin
      done_q <= 1'b0;
      if (start_i && !busy_q) begin
        busy_q <= 1'b1;
        count_q <= CountWidth'(QuotientWidth);
        divisor_q <= divisor_i;
        {high_q, low_q} <= FullWidth'(dividend_i[DividendWidth-1:QuotientWidth]);
        carry_q <= 1'b0;
        tail_q <= dividend_i[QuotientWidth-1:0];
        quotient_q <= '0;
      end else if (busy_q) begin
        high_q <= high_sum;
        carry_q <= low_sum[LowWidth];
        low_q <= low_sum[LowWidth-1:0];
        quotient_q <= {quotient_q[QuotientWidth-2:0], !next_negative};
        tail_q <= tail_q << 1;
        count_q <= count_q - 1'b1;
        if (count_q == CountWidth'(1'b1)) begin
          busy_q <= 1'b0;
          done_q <= 1'b1;
        end
      end
    end
  end

  assign busy_o = busy_q;
  assign done_o = done_q;
  assign quotient_o = quotient_q;

  // The quotient must fit, so the head of the dividend is below the divisor
  a_head_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_i && !busy_q |->
      (RemainderWidth'(dividend_i[DividendWidth-1:QuotientWidth]) < RemainderWidth'(divisor_i)));

  a_no_start_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !busy_q);

  // The remainder stays between minus the divisor and the divisor
  logic signed [FullWidth-1:0] remainder;
  logic signed [FullWidth-1:0] divisor_signed;

  assign remainder = $signed({high_q + HighWidth'(carry_q), low_q});
  assign divisor_signed = $signed(FullWidth'(divisor_q));

  a_remainder_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      busy_q |-> (remainder < divisor_signed) && (remainder >= -divisor_signed));

endmodule
