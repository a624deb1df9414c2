// Decoded telegram copy

module qf_framer_copy (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         start_i,
    input  logic                         shift_i,
    input  logic                         payload_i,
    input  logic                         bit_i,
    input  logic                         check_i,
    output logic [qf_pkg::WordWidth-1:0] word_o,
    output logic                         crc_ok_o
);

  import qf_pkg::*;

  logic [  CrcBits-1:0] crc_q;
  logic [WordWidth-1:0] word_q;
  logic                 crc_ok_q;
  logic                 feedback;

  assign feedback = crc_q[CrcBits-1] ^ bit_i;

  // Shift the captured bit, the CRC over the payload only
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      crc_q <= CrcInit;
    end else if (shift_i) begin
      word_q <= {word_q[WordWidth-2:0], bit_i};
      if (payload_i) begin
        crc_q <= {crc_q[CrcBits-2:0], 1'b0} ^ (feedback ? CrcPolynomial : '0);
      end
    end
  end

  // Compare with the received CRC in the low half of the last word
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_ok_q <= 1'b0;
    end else if (check_i) begin
      crc_ok_q <= ((crc_q ^ CrcFinalXor) == word_q[CrcBits-1:0]);
    end
  end

  assign word_o   = word_q;
  assign crc_ok_o = crc_ok_q;

  // A copy starts only between captured bits
  a_start_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(start_i && (shift_i || check_i)));

endmodule
