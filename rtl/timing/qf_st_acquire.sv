// Bit phase from reversals

// Only the acquisition fields of the configuration are read here
/* verilator lint_off UNUSEDSIGNAL */
module qf_st_acquire
  import qf_pkg::*;
#(
    parameter int unsigned UnitWidth = 8
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  qf_st_cfg_t                  cfg_i,
    input  logic                        restart_i,
    input  logic                        sample_valid_i,
    input  logic signed [  IqWidth-1:0] sample_i_i,
    input  logic signed [  IqWidth-1:0] sample_q_i,
    input  logic        [UnitWidth-1:0] bit_phase_i,
    input  logic                        handover_i,
    output logic                        ready_o,
    output logic                        agree_o,
    output logic        [UnitWidth-1:0] position_o
);
  /* verilator lint_on UNUSEDSIGNAL */

  localparam int unsigned Delay = 8;
  localparam int unsigned FillWidth = $clog2(Delay + 1);
  localparam int unsigned ProductWidth = 2 * IqWidth;
  localparam int unsigned TableWidth = 10;
  localparam int unsigned SumWidth = 25;
  localparam int unsigned CordicWidth = SumWidth + 2;
  localparam int unsigned AngleWidth = 16;
  localparam int unsigned Iterations = 12;
  localparam int unsigned StepWidth = 5;
  localparam int unsigned ThreshWidth = SumWidth;

  // Angles in 2^16 per turn. A quarter turn is a quarter bit (64 units), and one sample is 16
  // units, a sixteenth of a turn.
  localparam logic [AngleWidth-1:0] HalfTurn = 16'h8000;
  localparam logic [AngleWidth-1:0] QuarterTurn = 16'h4000;
  localparam logic [AngleWidth-1:0] AgreeLimit = 16'h1000;

  // Quarter-wave table round(256 sin(2 pi m / 64)) for m = 0 to 16
  localparam int unsigned SineEntries = 17;
  localparam logic signed [TableWidth-1:0] QuarterSine[SineEntries] = '{
      10'sd0,
      10'sd25,
      10'sd50,
      10'sd74,
      10'sd98,
      10'sd121,
      10'sd142,
      10'sd162,
      10'sd181,
      10'sd198,
      10'sd213,
      10'sd226,
      10'sd237,
      10'sd245,
      10'sd251,
      10'sd255,
      10'sd256
  };

  // CORDIC angles atan(2^-n) for n = 0 to 11, the last repeated past the final iteration
  localparam int unsigned AngleEntries = 16;
  localparam logic [AngleWidth-1:0] CordicAngle[AngleEntries] = '{
      16'd8192,
      16'd4836,
      16'd2555,
      16'd1297,
      16'd651,
      16'd326,
      16'd163,
      16'd81,
      16'd41,
      16'd20,
      16'd10,
      16'd5,
      16'd5,
      16'd5,
      16'd5,
      16'd5
  };

  // Steps after the sample arrives
  localparam logic [StepWidth-1:0] StepFirstProduct = 5'd1;
  localparam logic [StepWidth-1:0] StepSecondProduct = 5'd2;
  localparam logic [StepWidth-1:0] StepSign = 5'd3;
  localparam logic [StepWidth-1:0] StepTable = 5'd4;
  localparam logic [StepWidth-1:0] StepPart = 5'd5;
  localparam logic [StepWidth-1:0] StepSum = 5'd6;
  localparam logic [StepWidth-1:0] StepScale = 5'd13;
  localparam logic [StepWidth-1:0] StepDecide = 5'd14;

  logic [StepWidth-1:0] step_q;
  logic [FillWidth-1:0] fill_q;
  logic contribute_q;

  logic signed [IqWidth-1:0] line_i_q[Delay];
  logic signed [IqWidth-1:0] line_q_q[Delay];
  logic signed [IqWidth-1:0] current_q_q;
  logic signed [IqWidth-1:0] delayed_q_q;

  logic signed [IqWidth-1:0] factor_a_q;
  logic signed [IqWidth-1:0] factor_b_q;
  logic signed [ProductWidth-1:0] product_q;
  logic signed [ProductWidth-1:0] first_product_q;
  logic reversal_q;

  logic [5:0] table_index;
  logic [1:0] quadrant;
  logic [3:0] offset;
  logic signed [TableWidth-1:0] rising;
  logic signed [TableWidth-1:0] falling;
  logic signed [TableWidth-1:0] cosine;
  logic signed [TableWidth-1:0] sine;

  logic signed [TableWidth-1:0] contribution_re_q;
  logic signed [TableWidth-1:0] contribution_im_q;
  logic signed [SumWidth-1:0] leak_re_q;
  logic signed [SumWidth-1:0] leak_im_q;
  logic signed [SumWidth-1:0] part_re_q;
  logic signed [SumWidth-1:0] part_im_q;
  logic signed [SumWidth-1:0] sum_re_q;
  logic signed [SumWidth-1:0] sum_im_q;

  logic signed [CordicWidth-1:0] seed_x_q;
  logic signed [CordicWidth-1:0] seed_y_q;
  logic seed_turn_q;
  logic signed [CordicWidth-1:0] x_q;
  logic signed [CordicWidth-1:0] y_q;
  logic [AngleWidth-1:0] z_q;
  logic cordic_run_q;
  logic [3:0] iteration_q;
  logic signed [CordicWidth-1:0] x_shifted;
  logic signed [CordicWidth-1:0] y_shifted;
  logic [AngleWidth-1:0] arctangent;

  logic [CordicWidth-1:0] scale_high_q;
  logic [CordicWidth-1:0] scale_low_q;
  logic [AngleWidth-1:0] angle_q;
  logic [CordicWidth-1:0] vector_q;
  logic [ThreshWidth-1:0] thresh_base_q;
  logic [ThreshWidth-1:0] thresh_high_q;
  logic [ThreshWidth-1:0] thresh_low_q;
  logic [ThreshWidth-1:0] thresh_scaled_q;
  logic signed [SumWidth-1:0] magnitude_q;
  logic [AngleWidth-1:0] offset_angle;
  logic stale_q;
  logic ready_q;
  logic agree_q;
  logic [UnitWidth-1:0] position_q;

  // Run the steps of each sample
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= '0;
    end else if (sample_valid_i) begin
      step_q <= StepFirstProduct;
    end else if (step_q != '0) begin
      step_q <= (step_q == StepDecide) ? '0 : step_q + 1'b1;
    end
  end

  // Keep the last eight samples
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q <= '0;
      contribute_q <= 1'b0;
    end else if (restart_i) begin
      fill_q <= '0;
      contribute_q <= 1'b0;
    end else if (sample_valid_i) begin
      contribute_q <= fill_q == FillWidth'(Delay);
      if (fill_q != FillWidth'(Delay)) begin
        fill_q <= fill_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (sample_valid_i) begin
      line_i_q[0] <= sample_i_i;
      line_q_q[0] <= sample_q_i;
      for (int tap = 1; tap < Delay; tap++) begin
        line_i_q[tap] <= line_i_q[tap-1];
        line_q_q[tap] <= line_q_q[tap-1];
      end
      current_q_q <= sample_q_i;
      delayed_q_q <= line_q_q[Delay-1];
    end
  end

  // Share one multiplier between the two products
  // The factors are registered a step ahead, so that no select lies in front of the multiplier.
  always_ff @(posedge clk_i) begin
    if (sample_valid_i) begin
      factor_a_q <= sample_i_i;
      factor_b_q <= line_i_q[Delay-1];
    end else if (step_q == StepFirstProduct) begin
      factor_a_q <= current_q_q;
      factor_b_q <= delayed_q_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_q == StepFirstProduct || step_q == StepSecondProduct) begin
      product_q <= factor_a_q * factor_b_q;
    end
    if (step_q == StepSecondProduct) begin
      first_product_q <= product_q;
    end
    if (step_q == StepSign) begin
      reversal_q <= ($signed({first_product_q[ProductWidth-1], first_product_q}) +
                     $signed({product_q[ProductWidth-1], product_q})) < 0;
    end
  end

  // Look up the bit phase on the quarter-wave table
  assign table_index = 6'((bit_phase_i + UnitWidth'(2)) >> (UnitWidth - 6));
  assign quadrant = table_index[5:4];
  assign offset = table_index[3:0];
  assign rising = QuarterSine[5'(offset)];
  assign falling = QuarterSine[5'd16-5'(offset)];

  always_comb begin
    unique case (quadrant)
      2'd0: begin
        cosine = falling;
        sine   = rising;
      end
      2'd1: begin
        cosine = -rising;
        sine   = falling;
      end
      2'd2: begin
        cosine = -falling;
        sine   = -rising;
      end
      default: begin
        cosine = rising;
        sine   = -falling;
      end
    endcase
  end

  // Sum the reversal sign against the bit phase with a leak
  // A reversal within the last half bit counts plus, so the sum points a quarter bit past the
  // boundary.
  always_ff @(posedge clk_i) begin
    if (step_q == StepSign) begin
      leak_re_q <= sum_re_q >>> cfg_i.acquire_shift;
      leak_im_q <= sum_im_q >>> cfg_i.acquire_shift;
    end
    if (step_q == StepTable) begin
      contribution_re_q <= reversal_q ? cosine : -cosine;
      contribution_im_q <= reversal_q ? sine : -sine;
    end
    if (step_q == StepPart) begin
      part_re_q <= SumWidth'(contribution_re_q) - leak_re_q;
      part_im_q <= SumWidth'(contribution_im_q) - leak_im_q;
    end
  end

  // Turn the sum to the new bit phase when the loop takes it over
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_re_q <= '0;
      sum_im_q <= '0;
    end else if (restart_i) begin
      sum_re_q <= '0;
      sum_im_q <= '0;
    end else if (handover_i) begin
      sum_re_q <= '0;
      sum_im_q <= magnitude_q;
    end else if (step_q == StepSum && contribute_q) begin
      sum_re_q <= sum_re_q + part_re_q;
      sum_im_q <= sum_im_q + part_im_q;
    end
  end

  // Keep the sum turned into the right half-plane for the next sample
  // The sample valid comes late from the input, so only a plain select may sit behind it. A
  // handover can fall in the cycle before a sample, so its value is loaded here directly.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seed_x_q <= '0;
      seed_y_q <= '0;
      seed_turn_q <= 1'b0;
    end else if (restart_i) begin
      seed_x_q <= '0;
      seed_y_q <= '0;
      seed_turn_q <= 1'b0;
    end else if (handover_i) begin
      seed_x_q <= '0;
      seed_y_q <= CordicWidth'(magnitude_q);
      seed_turn_q <= 1'b0;
    end else if (sum_re_q < 0) begin
      seed_x_q <= -CordicWidth'(sum_re_q);
      seed_y_q <= -CordicWidth'(sum_im_q);
      seed_turn_q <= 1'b1;
    end else begin
      seed_x_q <= CordicWidth'(sum_re_q);
      seed_y_q <= CordicWidth'(sum_im_q);
      seed_turn_q <= 1'b0;
    end
  end

  // Take the angle and length of the sum as it stood before this sample
  assign x_shifted  = x_q >>> iteration_q;
  assign y_shifted  = y_q >>> iteration_q;
  assign arctangent = CordicAngle[iteration_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cordic_run_q <= 1'b0;
      iteration_q  <= '0;
    end else if (sample_valid_i) begin
      cordic_run_q <= 1'b1;
      iteration_q  <= '0;
    end else if (cordic_run_q) begin
      cordic_run_q <= iteration_q != 4'(Iterations - 1);
      iteration_q  <= iteration_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sample_valid_i) begin
      x_q <= seed_x_q;
      y_q <= seed_y_q;
      z_q <= seed_turn_q ? HalfTurn : '0;
    end else if (cordic_run_q) begin
      if (y_q < 0) begin
        x_q <= x_q - y_shifted;
        y_q <= y_q + x_shifted;
        z_q <= z_q - arctangent;
      end else begin
        x_q <= x_q + y_shifted;
        y_q <= y_q - x_shifted;
        z_q <= z_q + arctangent;
      end
    end
  end

  // Remove the rotation gain from the length, 0.6074 by shifts
  always_ff @(posedge clk_i) begin
    if (step_q == StepScale) begin
      scale_high_q <= CordicWidth'(x_q >>> 1) + CordicWidth'(x_q >>> 3);
      scale_low_q <= CordicWidth'(x_q >>> 6) + CordicWidth'(x_q >>> 9);
      vector_q <= x_q;
      angle_q <= z_q;
    end
  end

  // Scale the threshold to the rotated length, 1.6484 by shifts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      thresh_base_q <= '0;
      thresh_high_q <= '0;
      thresh_low_q <= '0;
      thresh_scaled_q <= '0;
    end else begin
      thresh_base_q <= ThreshWidth'(cfg_i.acquire_thresh) << cfg_i.acquire_shift;
      thresh_high_q <= thresh_base_q + (thresh_base_q >> 1) + (thresh_base_q >> 3);
      thresh_low_q <= (thresh_base_q >> 6) + (thresh_base_q >> 7);
      thresh_scaled_q <= thresh_high_q + thresh_low_q;
    end
  end

  // Ignore the angle and length of a sum taken before a restart
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_q <= 1'b0;
    end else if (restart_i) begin
      stale_q <= 1'b1;
    end else if (sample_valid_i) begin
      stale_q <= 1'b0;
    end
  end

  // Place the boundary a quarter bit before the angle
  assign offset_angle = angle_q - QuarterTurn;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
      agree_q <= 1'b0;
      position_q <= '0;
      magnitude_q <= '0;
    end else if (restart_i || (step_q == StepDecide && stale_q)) begin
      ready_q <= 1'b0;
      agree_q <= 1'b0;
    end else if (step_q == StepDecide) begin
      ready_q <= vector_q >= CordicWidth'(thresh_scaled_q);
      agree_q <= vector_q >= CordicWidth'(thresh_scaled_q)
          && (offset_angle <= AgreeLimit || offset_angle >= -AgreeLimit);
      position_q <= UnitWidth'((offset_angle + AngleWidth'(128)) >> (AngleWidth - UnitWidth));
      magnitude_q <= SumWidth'(scale_high_q - scale_low_q);
    end
  end

  assign ready_o = ready_q;
  assign agree_o = agree_q;
  assign position_o = position_q;

  // Samples arrive no faster than the steps run
  a_sample_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sample_valid_i |=> !sample_valid_i [* StepDecide]);

  // The loop takes the estimate only after the steps of a sample are done
  a_handover_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) handover_i |-> step_q == '0);

  a_cordic_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) step_q == StepScale |-> !cordic_run_q);

  // The vector loaded at a sample is the sum as it stands, turned into the right half-plane
  a_seed_current :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sample_valid_i |-> seed_turn_q == (sum_re_q < 0)
      && seed_x_q == (seed_turn_q ? -CordicWidth'(sum_re_q) : CordicWidth'(sum_re_q))
      && seed_y_q == (seed_turn_q ? -CordicWidth'(sum_im_q) : CordicWidth'(sum_im_q)));

  a_agree_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) agree_o |-> ready_o);

endmodule
