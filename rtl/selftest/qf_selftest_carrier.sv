// Self-test carrier and DBPSK modulation

module qf_selftest_carrier
  import qf_pkg::*;
#(
    localparam int unsigned PhaseWidth  = 32,
    localparam int unsigned SampleWidth = 16
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic        [ PhaseWidth-1:0] freq_word_i,
    input  logic        [SampleWidth-1:0] amplitude_i,
    input  logic                          start_i,
    input  logic                          stop_i,
    input  logic                          bit_i,
    input  logic                          final_i,
    output logic                          advance_o,
    output logic                          end_o,
    output logic                          sending_o,
    output logic                          bit_start_o,
    output logic                          run_o,
    output logic signed [SampleWidth-1:0] x_o
);

  localparam int unsigned WrapsPerBit = 8;
  localparam int unsigned WrapWidth = $clog2(WrapsPerBit);
  localparam int unsigned TableIndexWidth = 8;
  localparam int unsigned MagnitudeWidth = 15;
  localparam int unsigned ProductWidth = 2 * MagnitudeWidth;
  localparam int unsigned RoundShift = 15;
  localparam int unsigned AmplitudeSplit = 8;
  localparam int unsigned HighWidth = ProductWidth - AmplitudeSplit;
  localparam int unsigned LowWidth = MagnitudeWidth + AmplitudeSplit;
  localparam logic [PhaseWidth-1:0] FreqWordMin = 32'd53_619_982;
  localparam logic [PhaseWidth-1:0] FreqWordMax = 32'd53_754_200;
  localparam logic [MagnitudeWidth-1:0] AmplitudeMax = 15'd24_575;

  typedef logic [MagnitudeWidth-1:0] magnitude_t;

  // Clamped settings
  logic        [             PhaseWidth-1:0] freq_word_q;
  magnitude_t                                amplitude_q;

  // Phase stage
  logic                                      sending_q;
  logic        [             PhaseWidth-1:0] phase_q;
  logic        [              WrapWidth-1:0] wraps_q;
  logic                                      negative_q;
  logic                                      bit_start_q;

  // Table, product and sample stages
  logic                                      table_run_q;
  logic                                      table_negative_q;
  magnitude_t                                magnitude_q;
  logic                                      product_run_q;
  logic                                      product_negative_q;
  logic        [              HighWidth-1:0] product_high_q;
  logic        [               LowWidth-1:0] product_low_q;
  logic                                      sample_run_q;
  logic signed [            SampleWidth-1:0] sample_q;

  logic        [               PhaseWidth:0] phase_sum;
  logic                                      wrap;
  logic                                      bit_boundary;
  logic        [        TableIndexWidth-1:0] table_index;
  magnitude_t                                table_magnitude;
  // The low bits of the sum only carry into the rounded part
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [           ProductWidth-1:0] product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [ProductWidth-RoundShift-1:0] rounded;
  logic signed [            SampleWidth-1:0] sample_magnitude;

  // Clamp the settings
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freq_word_q <= FreqWordMin;
      amplitude_q <= '0;
    end else begin
      if (freq_word_i < FreqWordMin) begin
        freq_word_q <= FreqWordMin;
      end else if (freq_word_i > FreqWordMax) begin
        freq_word_q <= FreqWordMax;
      end else begin
        freq_word_q <= freq_word_i;
      end
      amplitude_q <= (amplitude_i > SampleWidth'(AmplitudeMax)) ? AmplitudeMax
          : amplitude_i[MagnitudeWidth-1:0];
    end
  end

  // Start a bit at every eighth wrap
  assign phase_sum = {1'b0, phase_q} + {1'b0, freq_word_q};
  assign wrap = phase_sum[PhaseWidth];
  assign bit_boundary = sending_q && wrap && wraps_q == WrapWidth'(WrapsPerBit - 1);
  assign advance_o = !stop_i && (start_i || (bit_boundary && !final_i));
  assign end_o = !stop_i && bit_boundary && final_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sending_q <= 1'b0;
      phase_q <= '0;
      wraps_q <= '0;
      negative_q <= 1'b0;
      bit_start_q <= 1'b0;
    end else if (stop_i) begin
      sending_q   <= 1'b0;
      bit_start_q <= 1'b0;
    end else if (start_i) begin
      sending_q <= 1'b1;
      phase_q <= '0;
      wraps_q <= '0;
      // The sign before the first bit counts as negative, so the first preamble bit goes out
      // positive.
      negative_q <= !bit_i;
      bit_start_q <= 1'b1;
    end else begin
      bit_start_q <= 1'b0;
      if (sending_q) begin
        phase_q <= phase_sum[PhaseWidth-1:0];
        if (wrap) begin
          wraps_q <= wraps_q + 1'b1;
        end
        if (bit_boundary) begin
          if (final_i) begin
            sending_q <= 1'b0;
          end else begin
            negative_q  <= negative_q ^ bit_i;
            bit_start_q <= 1'b1;
          end
        end
      end
    end
  end

  // Fold the phase onto the quarter wave
  assign table_index = phase_q[PhaseWidth-2] ? ~phase_q[PhaseWidth-3-:TableIndexWidth]
      : phase_q[PhaseWidth-3-:TableIndexWidth];

  qf_selftest_sine u_sine (
      .index_i    (table_index),
      .magnitude_o(table_magnitude)
  );

  // Scale by the amplitude in two halves, then add, round and apply the sign
  assign product = {product_high_q, {AmplitudeSplit{1'b0}}} + ProductWidth'(product_low_q)
      + ProductWidth'(1 << (RoundShift - 1));
  assign rounded = product[ProductWidth-1:RoundShift];
  assign sample_magnitude = SampleWidth'(rounded);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_run_q <= 1'b0;
      table_negative_q <= 1'b0;
      magnitude_q <= '0;
      product_run_q <= 1'b0;
      product_negative_q <= 1'b0;
      product_high_q <= '0;
      product_low_q <= '0;
      sample_run_q <= 1'b0;
      sample_q <= '0;
    end else begin
      table_run_q <= sending_q && !stop_i;
      table_negative_q <= negative_q ^ phase_q[PhaseWidth-1];
      magnitude_q <= table_magnitude;
      product_run_q <= table_run_q && !stop_i;
      product_negative_q <= table_negative_q;
      product_high_q <= magnitude_q * amplitude_q[MagnitudeWidth-1:AmplitudeSplit];
      product_low_q <= magnitude_q * amplitude_q[AmplitudeSplit-1:0];
      sample_run_q <= product_run_q && !stop_i;
      sample_q <= product_negative_q ? -sample_magnitude : sample_magnitude;
    end
  end

  assign sending_o = sending_q;
  assign bit_start_o = bit_start_q;
  assign run_o = sample_run_q && !stop_i;
  assign x_o = sample_q;

  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !sending_q);

  a_sample_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sample_run_q |-> int'(sample_q) <= int'(AmplitudeMax) && int'(sample_q) >= -int'(AmplitudeMax));

  a_bit_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bit_start_q |=> !bit_start_q [* 2 * CyclesPerBit / 3]);

endmodule
