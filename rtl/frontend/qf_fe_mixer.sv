// Front-end fs/8 quadrature mixer

module qf_fe_mixer
  import qf_pkg::*;
#(
    localparam int unsigned PhaseWidth = 3,
    localparam int unsigned DataWidth  = IqWidth
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         in_valid_i,
    input  logic signed [ DataWidth-1:0] in_i,
    input  logic        [PhaseWidth-1:0] in_phase_i,
    output logic                         out_valid_o,
    output logic signed [ DataWidth-1:0] out_i_o,
    output logic signed [ DataWidth-1:0] out_q_o,
    output logic        [           1:0] out_phase_o
);

  // sqrt(2)/2 is 11585 / 2^14 = 2^-1 + 2^-3 + 2^-4 + 2^-6 + 2^-8 + 2^-14
  localparam int unsigned ScaleFrac = 14;
  localparam int unsigned SumWidth = DataWidth + ScaleFrac + 1;
  localparam logic signed [SumWidth-1:0] RoundHalf = SumWidth'(1) <<< (ScaleFrac - 1);
  localparam int unsigned Stages = 3;

  typedef enum logic [1:0] {
    RailDirect,
    RailScaled,
    RailZero
  } rail_source_e;

  logic [Stages-1:0] valid_q;
  logic [Stages-1:0][PhaseWidth-1:0] phase_q;
  logic [Stages-1:0][DataWidth-1:0] direct_q;

  logic signed [SumWidth-1:0] wide;
  logic signed [SumWidth-1:0] part_high_q;
  logic signed [SumWidth-1:0] part_middle_q;
  logic signed [SumWidth-1:0] part_low_q;
  logic signed [SumWidth-1:0] upper_q;
  logic signed [SumWidth-1:0] lower_q;
  logic signed [DataWidth-1:0] scaled_q;

  logic signed [DataWidth-1:0] direct;
  rail_source_e source_i;
  rail_source_e source_q;
  logic negate_i;
  logic negate_q;
  logic signed [DataWidth-1:0] magnitude_i;
  logic signed [DataWidth-1:0] magnitude_q;

  // Carry valid, phase and the unscaled word beside the scaler
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      phase_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], in_valid_i};
      phase_q <= {phase_q[Stages-2:0], in_phase_i};
    end
  end

  always_ff @(posedge clk_i) begin
    direct_q <= {direct_q[Stages-2:0], in_i};
  end

  // Scale by sqrt(2)/2 in three add stages
  assign wide = SumWidth'(in_i);

  always_ff @(posedge clk_i) begin
    part_high_q <= (wide <<< 13) + (wide <<< 11);
    part_middle_q <= (wide <<< 10) + (wide <<< 8);
    part_low_q <= (wide <<< 6) + wide;
    upper_q <= part_high_q + part_middle_q;
    lower_q <= part_low_q + RoundHalf;
    scaled_q <= DataWidth'((upper_q + lower_q) >>> ScaleFrac);
  end

  // Pick each rail from the phase of exp(-j*pi*k/4)
  always_comb begin
    unique case (phase_q[Stages-1])
      3'd0: begin
        source_i = RailDirect;
        negate_i = 1'b0;
        source_q = RailZero;
        negate_q = 1'b0;
      end
      3'd1: begin
        source_i = RailScaled;
        negate_i = 1'b0;
        source_q = RailScaled;
        negate_q = 1'b1;
      end
      3'd2: begin
        source_i = RailZero;
        negate_i = 1'b0;
        source_q = RailDirect;
        negate_q = 1'b1;
      end
      3'd3: begin
        source_i = RailScaled;
        negate_i = 1'b1;
        source_q = RailScaled;
        negate_q = 1'b1;
      end
      3'd4: begin
        source_i = RailDirect;
        negate_i = 1'b1;
        source_q = RailZero;
        negate_q = 1'b0;
      end
      3'd5: begin
        source_i = RailScaled;
        negate_i = 1'b1;
        source_q = RailScaled;
        negate_q = 1'b0;
      end
      3'd6: begin
        source_i = RailZero;
        negate_i = 1'b0;
        source_q = RailDirect;
        negate_q = 1'b0;
      end
      default: begin
        source_i = RailScaled;
        negate_i = 1'b0;
        source_q = RailScaled;
        negate_q = 1'b0;
      end
    endcase
  end

  assign direct = direct_q[Stages-1];

  always_comb begin
    unique case (source_i)
      RailDirect: magnitude_i = direct;
      RailScaled: magnitude_i = scaled_q;
      default: magnitude_i = '0;
    endcase
    unique case (source_q)
      RailDirect: magnitude_q = direct;
      RailScaled: magnitude_q = scaled_q;
      default: magnitude_q = '0;
    endcase
  end

  assign out_i_o = negate_i ? -magnitude_i : magnitude_i;
  assign out_q_o = negate_q ? -magnitude_q : magnitude_q;
  assign out_valid_o = valid_q[Stages-1];
  assign out_phase_o = phase_q[Stages-1][1:0];

  // Negation never wraps, because the DC stage keeps its output off the most negative code
  a_no_wrap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o |-> magnitude_i != {1'b1, {(DataWidth - 1) {1'b0}}}
          && magnitude_q != {1'b1, {(DataWidth - 1) {1'b0}}});

endmodule
