// Iterative CORDIC engine

module qf_cr_cordic #(
    parameter int unsigned Width = 20,
    parameter int unsigned AngleWidth = 20,
    parameter int unsigned Iterations = 16,
    parameter bit Vectoring = 1'b0,
    parameter bit FoldStart = 1'b1
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         start_i,
    input  logic signed [     Width-1:0] x_i,
    input  logic signed [     Width-1:0] y_i,
    input  logic signed [AngleWidth-1:0] angle_i,
    output logic                         done_o,
    output logic signed [     Width-1:0] x_o,
    output logic signed [     Width-1:0] y_o,
    output logic signed [AngleWidth-1:0] angle_o
);

  localparam int unsigned StepWidth = $clog2(Iterations);
  localparam int unsigned TableSize = 24;
  localparam int unsigned TableWidth = 32;

  // Arctangent of 2^-i with 2^32 units per turn
  localparam logic [TableWidth-1:0] AtanTurns[TableSize] = '{
      32'd536870912,
      32'd316933406,
      32'd167458907,
      32'd85004756,
      32'd42667331,
      32'd21354465,
      32'd10679838,
      32'd5340245,
      32'd2670163,
      32'd1335087,
      32'd667544,
      32'd333772,
      32'd166886,
      32'd83443,
      32'd41722,
      32'd20861,
      32'd10430,
      32'd5215,
      32'd2608,
      32'd1304,
      32'd652,
      32'd326,
      32'd163,
      32'd81
  };

  localparam logic signed [AngleWidth-1:0] HalfTurn = $signed({1'b1, {(AngleWidth - 1) {1'b0}}});

  typedef logic [AngleWidth-1:0] angle_table_t[Iterations];

  function automatic angle_table_t scale_table();
    angle_table_t result;
    for (int i = 0; i < int'(Iterations); i++) begin
      result[i] = AngleWidth'((AtanTurns[i] + (32'd1 << (TableWidth - AngleWidth - 1)))
                              >> (TableWidth - AngleWidth));
    end
    return result;
  endfunction

  localparam angle_table_t AtanTable = scale_table();

  logic                         busy_q;
  logic                         done_q;
  logic        [ StepWidth-1:0] step_q;
  logic signed [     Width-1:0] x_q;
  logic signed [     Width-1:0] y_q;
  logic signed [AngleWidth-1:0] angle_q;

  logic                         flip;
  logic                         clockwise;
  logic signed [     Width-1:0] x_shift;
  logic signed [     Width-1:0] y_shift;
  logic signed [AngleWidth-1:0] atan_step;

  // Fold the start vector into the converging half plane
  // Without FoldStart the caller delivers a folded start, so the load needs no negation.
  always_comb begin
    if (!FoldStart) begin
      flip = 1'b0;
    end else if (Vectoring) begin
      flip = x_i[Width-1];
    end else begin
      flip = angle_i[AngleWidth-1] ^ angle_i[AngleWidth-2];
    end
  end

  // Pick the micro-rotation direction
  assign clockwise = Vectoring ? !y_q[Width-1] : angle_q[AngleWidth-1];
  assign x_shift   = x_q >>> step_q;
  assign y_shift   = y_q >>> step_q;
  assign atan_step = $signed(AtanTable[step_q]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      done_q <= 1'b0;
      step_q <= '0;
    end else begin
      done_q <= 1'b0;
      if (start_i) begin
        busy_q <= 1'b1;
        step_q <= '0;
      end else if (busy_q) begin
        if (step_q == StepWidth'(Iterations - 1)) begin
          busy_q <= 1'b0;
          done_q <= 1'b1;
          step_q <= '0;
        end else begin
          step_q <= step_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      x_q <= flip ? -x_i : x_i;
      y_q <= flip ? -y_i : y_i;
      angle_q <= flip ? angle_i + HalfTurn : angle_i;
    end else if (busy_q) begin
      if (clockwise) begin
        x_q <= x_q + y_shift;
        y_q <= y_q - x_shift;
        angle_q <= angle_q + atan_step;
      end else begin
        x_q <= x_q - y_shift;
        y_q <= y_q + x_shift;
        angle_q <= angle_q - atan_step;
      end
    end
  end

  assign done_o = done_q;
  assign x_o = x_q;
  assign y_o = y_q;
  assign angle_o = angle_q;

  // Engine timing
  if (Iterations > TableSize || AngleWidth >= TableWidth) begin : g_bad_size
    $error("CORDIC table too short for the requested precision");
  end

  a_no_restart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !busy_q);

  if (!FoldStart) begin : g_folded_start
    a_start_folded :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        start_i |-> (Vectoring ? !x_i[Width-1] : angle_i[AngleWidth-1] == angle_i[AngleWidth-2]));
  end

  // Carry the expected done in a shift register, because a long delay costs the simulators one
  // tracked state per cycle.
  logic [Iterations:0] expect_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_q <= '0;
    end else begin
      expect_q <= {expect_q[Iterations-1:0], start_i};
    end
  end

  a_done_after_iterations :
  assert property (@(posedge clk_i) disable iff (!rst_ni) expect_q[Iterations] |-> done_o);

endmodule
