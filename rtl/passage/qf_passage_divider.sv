// Shift-subtract divider

module qf_passage_divider #(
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

  logic                      busy_q;
  logic                      done_q;
  logic [    CountWidth-1:0] count_q;
  logic [  DivisorWidth-1:0] divisor_q;
  logic [RemainderWidth-1:0] remainder_q;
  logic [ QuotientWidth-1:0] tail_q;
  logic [ QuotientWidth-1:0] quotient_q;

  logic [RemainderWidth-1:0] shifted;
  logic [  RemainderWidth:0] difference;

  // Bring down the next dividend bit and try the subtraction
  assign shifted = {remainder_q[DivisorWidth-1:0], tail_q[QuotientWidth-1]};
  assign difference = {1'b0, shifted} - {2'b00, divisor_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      done_q <= 1'b0;
      count_q <= '0;
      divisor_q <= '0;
      remainder_q <= '0;
      tail_q <= '0;
      quotient_q <= '0;
    end else begin
      done_q <= 1'b0;
      if (start_i && !busy_q) begin
        busy_q <= 1'b1;
        count_q <= CountWidth'(QuotientWidth);
        divisor_q <= divisor_i;
        remainder_q <= RemainderWidth'(dividend_i[DividendWidth-1:QuotientWidth]);
        tail_q <= dividend_i[QuotientWidth-1:0];
        quotient_q <= '0;
      end else if (busy_q) begin
        if (difference[RemainderWidth]) begin
          remainder_q <= shifted;
        end else begin
          remainder_q <= difference[RemainderWidth-1:0];
        end
        quotient_q <= {quotient_q[QuotientWidth-2:0], ~difference[RemainderWidth]};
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

  a_remainder_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      busy_q |-> remainder_q < RemainderWidth'(divisor_q));

endmodule
