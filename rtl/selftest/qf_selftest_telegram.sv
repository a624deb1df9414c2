// Self-test telegram source

module qf_selftest_telegram
  import qf_pkg::*;
#(
    parameter type expect_read_t = qf_pkg::qf_expect_read_t,
    localparam int unsigned SequenceWidth = 14
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             load_i,
    input  logic                             build_i,
    input  logic         [   HeaderBits-1:0] header_i,
    input  logic         [    PrbsWidth-1:0] seed_i,
    input  logic         [              3:0] repeat_i,
    input  logic                             advance_i,
    output logic                             bit_o,
    output logic                             final_o,
    output logic         [SequenceWidth-1:0] sequence_o,
    input  expect_read_t                     expect_read_i,
    output logic         [    WordWidth-1:0] expect_data_o
);

  localparam int unsigned FrameBits = SyncBits + PayloadBits + CrcBits;
  localparam int unsigned PositionWidth = $clog2(FrameBits);
  localparam int unsigned BuildWidth = $clog2(PayloadBits + 1);

  typedef logic [WordWidth-1:0] word_t;

  // Telegram store and builders
  logic  [  PayloadBits-1:0] payload_q;
  logic  [      CrcBits-1:0] crc_q;
  logic  [    PrbsWidth-1:0] prbs_q;
  logic  [   BuildWidth-1:0] build_count_q;

  // Sending sequence
  logic  [SequenceWidth-1:0] sequence_q;
  logic                      bit_q;
  word_t                     expect_q;

  logic                      data_bit;
  logic                      payload_bit;
  logic                      crc_feedback;
  logic  [    FrameBits-1:0] frame;
  logic  [SequenceWidth-1:0] total_bits;
  logic  [PositionWidth-1:0] position;
  word_t [    BankWords-1:0] bank;

  // Pick the payload bit
  assign data_bit = prbs_q[PrbsWidth-1] ^ prbs_q[PrbsWidth-4];
  assign payload_bit = build_count_q < BuildWidth'(HeaderBits) ? header_i[~build_count_q[$clog2(
      HeaderBits
  )-1:0]] : data_bit;
  assign crc_feedback = crc_q[CrcBits-1] ^ payload_bit;

  // Build the payload, its PRBS and its CRC
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      payload_q <= '0;
      crc_q <= CrcInit;
      prbs_q <= '1;
      build_count_q <= '0;
    end else if (load_i) begin
      crc_q <= CrcInit;
      prbs_q <= (seed_i == '0) ? '1 : seed_i;
      build_count_q <= '0;
    end else if (build_i) begin
      payload_q <= {payload_q[PayloadBits-2:0], payload_bit};
      crc_q <= {crc_q[CrcBits-2:0], 1'b0} ^ (crc_feedback ? CrcPolynomial : '0);
      if (build_count_q >= BuildWidth'(HeaderBits)) begin
        prbs_q <= {prbs_q[PrbsWidth-2:0], data_bit};
      end
      build_count_q <= build_count_q + 1'b1;
    end
  end

  // Join sync word, payload and CRC
  assign frame = {SyncWord, payload_q, crc_q ^ CrcFinalXor};

  // Select the next bit on air
  assign total_bits = SequenceWidth'(PreambleBits) + (SequenceWidth'((repeat_i == '0) ? 4'd1 : repeat_i)
      << PositionWidth);
  assign position = sequence_q[PositionWidth-1:0] - PositionWidth'(PreambleBits);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sequence_q <= '0;
      bit_q <= 1'b1;
    end else begin
      if (load_i) begin
        sequence_q <= '0;
      end else if (advance_i) begin
        sequence_q <= sequence_q + 1'b1;
      end
      bit_q <= (sequence_q < SequenceWidth'(PreambleBits)) || frame[~position];
    end
  end

  assign bit_o = bit_q;
  assign final_o = sequence_q == total_bits;
  assign sequence_o = sequence_q;

  // Answer the voter's reads
  assign bank = {payload_q, crc_q ^ CrcFinalXor, {(WordWidth - CrcBits) {1'b0}}};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_q <= '0;
    end else if (expect_read_i.enable) begin
      expect_q <= bank[~expect_read_i.word];
    end
  end

  assign expect_data_o = expect_q;

  if (FrameBits != 1 << PositionWidth) begin : g_bad_frame
    $error("qf_selftest_telegram: a frame of %0d bits is not a power of two", FrameBits);
  end

  a_build_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      build_i |-> build_count_q < BuildWidth'(PayloadBits));

  a_advance_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) advance_i |-> !final_o);

endmodule
