// Front-end decimating FIR and gain

module qf_fe_fir
  import qf_pkg::*;
#(
    parameter type iq_t = qf_pkg::qf_iq_t,
    localparam int unsigned DataWidth = IqWidth,
    localparam int unsigned GainWidth = 16,
    localparam int unsigned CountWidth = 16
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic        [ GainWidth-1:0] gain_i,
    input  logic                         in_valid_i,
    input  logic signed [ DataWidth-1:0] in_i_i,
    input  logic signed [ DataWidth-1:0] in_q_i,
    input  logic        [           1:0] in_phase_i,
    output iq_t                          iq_o,
    output logic        [CountWidth-1:0] sat_count_o
);

  localparam int unsigned Pairs = FirTaps / 2;
  localparam int unsigned PositionWidth = $clog2(FirTaps);
  localparam int unsigned IndexWidth = $clog2(Pairs);
  localparam int unsigned TickWidth = $clog2(CyclesPerAdcSample);
  localparam logic [TickWidth-1:0] LastTick = TickWidth'(CyclesPerAdcSample - 1);
  localparam int unsigned GainSlot = 4;
  localparam int unsigned CoefWidth = 16;
  localparam int unsigned CoefFrac = 17;
  localparam int unsigned GainFrac = 8;
  localparam int unsigned OperandWidth = DataWidth + 2;
  localparam int unsigned FactorWidth = GainWidth + 1;
  localparam int unsigned ProductWidth = OperandWidth + FactorWidth;
  localparam int unsigned AccWidth = 36;
  localparam int unsigned WordFrac = 1;
  localparam int unsigned WordShift = CoefFrac - WordFrac;
  localparam int unsigned OutShift = GainFrac + WordFrac;
  localparam int unsigned RoundWidth = ProductWidth - OutShift;
  localparam logic signed [AccWidth-1:0] WordHalf = AccWidth'(1) <<< (WordShift - 1);
  localparam logic signed [ProductWidth-1:0] OutHalf = ProductWidth'(1) <<< (OutShift - 1);
  localparam logic signed [RoundWidth-1:0] OutMax = RoundWidth'({1'b0, {(DataWidth - 1) {1'b1}}});
  localparam logic signed [RoundWidth-1:0] OutMin = -OutMax - RoundWidth'(1);

  typedef enum logic [1:0] {
    SlotIdle,
    SlotPair,
    SlotGain
  } slot_kind_e;

  typedef struct packed {
    slot_kind_e kind;
    logic first;
    logic finish;
    logic [IndexWidth-1:0] index;
    logic [PositionWidth-1:0] newer;
    logic [PositionWidth-1:0] older;
  } slot_t;

  localparam slot_t IdleSlot = '{kind: SlotIdle, default: '0};

  // The 40 slots of an output start at the burst of the sample with phase 3. Slot 0 adds the
  // pair that completes the current output, slot 4 runs its gain multiply, and the other slots
  // work through the next output's pairs from the oldest down. A pair whose newer sample is
  // the one just written sits at position 0 of the line.
  function automatic slot_t decode(input logic [1:0] phase, input logic [TickWidth-1:0] tick);
    logic [1:0] block;
    int slot;
    int order;
    int pair;
    int offset;
    slot_t result;
    block  = phase + 2'd1;
    slot   = int'(block) * CyclesPerAdcSample + int'(tick);
    order  = (slot < GainSlot) ? slot - 1 : slot - 2;
    pair   = Pairs - 1 - order;
    offset = (slot < CyclesPerAdcSample) ? -1 : int'(phase);
    result = IdleSlot;
    if (slot == 0) begin
      result.kind   = SlotPair;
      result.finish = 1'b1;
      result.newer  = '0;
      result.older  = PositionWidth'(FirTaps - 1);
    end else if (slot == GainSlot) begin
      result.kind = SlotGain;
    end else if (order < Pairs - 1) begin
      result.kind  = SlotPair;
      result.first = (order == 0);
      result.index = IndexWidth'(pair);
      result.newer = PositionWidth'(pair + offset - 3);
      result.older = PositionWidth'(FirTaps - 4 + offset - pair);
    end
    return result;
  endfunction

  // Select one line entry, reading zero past the end so that no position is undefined. The
  // indexed read keeps the simulators from unrolling a compare for every tap.
  function automatic logic [DataWidth-1:0] pick(input logic [FirTaps-1:0][DataWidth-1:0] line,
                                                input logic [PositionWidth-1:0] position);
    return (position < PositionWidth'(FirTaps)) ? line[position] : '0;
  endfunction

  logic [FirTaps-1:0][DataWidth-1:0] line_i_q;
  logic [FirTaps-1:0][DataWidth-1:0] line_q_q;

  logic active_q;
  logic [1:0] phase_q;
  logic [TickWidth-1:0] tick_q;
  slot_t slot_q;

  slot_kind_e read_kind_q;
  logic read_first_q;
  logic read_finish_q;
  logic signed [DataWidth-1:0] newer_i_q;
  logic signed [DataWidth-1:0] older_i_q;
  logic signed [DataWidth-1:0] newer_q_q;
  logic signed [DataWidth-1:0] older_q_q;
  logic signed [CoefWidth-1:0] coef;
  logic signed [CoefWidth-1:0] coef_q;

  slot_kind_e operand_kind_q;
  logic operand_first_q;
  logic operand_finish_q;
  logic signed [OperandWidth-1:0] operand_i_q;
  logic signed [OperandWidth-1:0] operand_q_q;
  logic signed [FactorWidth-1:0] factor_q;

  slot_kind_e product_kind_q;
  logic product_first_q;
  logic product_finish_q;
  logic signed [ProductWidth-1:0] product_i_q;
  logic signed [ProductWidth-1:0] product_q_q;

  logic signed [AccWidth-1:0] acc_i_q;
  logic signed [AccWidth-1:0] acc_q_q;
  logic summed_q;
  logic signed [AccWidth-1:0] word_sum_i;
  logic signed [AccWidth-1:0] word_sum_q;
  logic signed [OperandWidth-1:0] word_i_q;
  logic signed [OperandWidth-1:0] word_q_q;
  logic word_fresh_q;

  logic scaled_q;
  logic signed [RoundWidth-1:0] round_i_q;
  logic signed [RoundWidth-1:0] round_q_q;
  logic high_i;
  logic low_i;
  logic high_q;
  logic low_q;

  logic out_valid_q;
  logic signed [DataWidth-1:0] out_i_q;
  logic signed [DataWidth-1:0] out_q_q;

  // Shift the mixed samples into the line
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_i_q <= '0;
      line_q_q <= '0;
    end else if (in_valid_i) begin
      line_i_q <= {line_i_q[FirTaps-2:0], in_i_i};
      line_q_q <= {line_q_q[FirTaps-2:0], in_q_i};
    end
  end

  // Step through the ten slots of each sample
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      phase_q  <= '0;
      tick_q   <= '0;
      slot_q   <= IdleSlot;
    end else if (in_valid_i) begin
      active_q <= 1'b1;
      phase_q  <= in_phase_i;
      tick_q   <= '0;
      slot_q   <= decode(in_phase_i, '0);
    end else if (active_q && tick_q != LastTick) begin
      tick_q <= tick_q + TickWidth'(1);
      slot_q <= decode(phase_q, tick_q + TickWidth'(1));
    end else begin
      active_q <= 1'b0;
      slot_q   <= IdleSlot;
    end
  end

  // Read the pair and its coefficient
  qf_fe_fir_coef #(
      .IndexWidth(IndexWidth),
      .CoefWidth (CoefWidth)
  ) u_coef (
      .index_i(slot_q.index),
      .coef_o (coef)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_kind_q   <= SlotIdle;
      read_first_q  <= 1'b0;
      read_finish_q <= 1'b0;
    end else begin
      read_kind_q   <= slot_q.kind;
      read_first_q  <= slot_q.first;
      read_finish_q <= slot_q.finish;
    end
  end

  always_ff @(posedge clk_i) begin
    if (slot_q.kind == SlotPair) begin
      newer_i_q <= pick(line_i_q, slot_q.newer);
      older_i_q <= pick(line_i_q, slot_q.older);
      newer_q_q <= pick(line_q_q, slot_q.newer);
      older_q_q <= pick(line_q_q, slot_q.older);
      coef_q <= coef;
    end
  end

  // Load the multiplier with a pre-added pair or the gain
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      operand_kind_q   <= SlotIdle;
      operand_first_q  <= 1'b0;
      operand_finish_q <= 1'b0;
    end else begin
      operand_kind_q   <= read_kind_q;
      operand_first_q  <= read_first_q;
      operand_finish_q <= read_finish_q;
    end
  end

  always_ff @(posedge clk_i) begin
    unique case (read_kind_q)
      SlotPair: begin
        operand_i_q <= OperandWidth'(newer_i_q) + OperandWidth'(older_i_q);
        operand_q_q <= OperandWidth'(newer_q_q) + OperandWidth'(older_q_q);
        factor_q <= FactorWidth'(coef_q);
      end
      SlotGain: begin
        operand_i_q <= word_i_q;
        operand_q_q <= word_q_q;
        factor_q <= FactorWidth'({1'b0, gain_i});
      end
      default: ;
    endcase
  end

  // Multiply, one multiplier per rail
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_kind_q   <= SlotIdle;
      product_first_q  <= 1'b0;
      product_finish_q <= 1'b0;
    end else begin
      product_kind_q   <= operand_kind_q;
      product_first_q  <= operand_first_q;
      product_finish_q <= operand_finish_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (operand_kind_q != SlotIdle) begin
      product_i_q <= operand_i_q * factor_q;
      product_q_q <= operand_q_q * factor_q;
    end
  end

  // Accumulate the pairs of one output
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_i_q  <= '0;
      acc_q_q  <= '0;
      summed_q <= 1'b0;
    end else begin
      summed_q <= (product_kind_q == SlotPair) && product_finish_q;
      if (product_kind_q == SlotPair) begin
        if (product_first_q) begin
          acc_i_q <= AccWidth'(product_i_q);
          acc_q_q <= AccWidth'(product_q_q);
        end else begin
          acc_i_q <= acc_i_q + AccWidth'(product_i_q);
          acc_q_q <= acc_q_q + AccWidth'(product_q_q);
        end
      end
    end
  end

  // Round the finished sum to the gain operand
  assign word_sum_i = acc_i_q + WordHalf;
  assign word_sum_q = acc_q_q + WordHalf;

  always_ff @(posedge clk_i) begin
    if (summed_q) begin
      word_i_q <= OperandWidth'(word_sum_i >>> WordShift);
      word_q_q <= OperandWidth'(word_sum_q >>> WordShift);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_fresh_q <= 1'b0;
    end else if (summed_q) begin
      word_fresh_q <= 1'b1;
    end else if (read_kind_q == SlotGain) begin
      word_fresh_q <= 1'b0;
    end
  end

  // Round the gained word
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scaled_q <= 1'b0;
    end else begin
      scaled_q <= (product_kind_q == SlotGain);
    end
  end

  always_ff @(posedge clk_i) begin
    if (product_kind_q == SlotGain) begin
      round_i_q <= RoundWidth'((product_i_q + OutHalf) >>> OutShift);
      round_q_q <= RoundWidth'((product_q_q + OutHalf) >>> OutShift);
    end
  end

  // Saturate to the output width and count
  assign high_i = round_i_q > OutMax;
  assign low_i  = round_i_q < OutMin;
  assign high_q = round_q_q > OutMax;
  assign low_q  = round_q_q < OutMin;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_i_q <= '0;
      out_q_q <= '0;
      sat_count_o <= '0;
    end else begin
      out_valid_q <= scaled_q;
      if (scaled_q) begin
        out_i_q <= high_i ? DataWidth'(OutMax) : low_i ? DataWidth'(OutMin) : DataWidth'(round_i_q);
        out_q_q <= high_q ? DataWidth'(OutMax) : low_q ? DataWidth'(OutMin) : DataWidth'(round_q_q);
        if ((high_i || low_i || high_q || low_q) && sat_count_o != '1) begin
          sat_count_o <= sat_count_o + CountWidth'(1);
        end
      end
    end
  end

  always_comb begin
    iq_o = '0;
    iq_o.valid = out_valid_q;
    iq_o.i = out_i_q;
    iq_o.q = out_q_q;
  end

  // Multiplier schedule
  logic [IndexWidth:0] product_count_q;
  logic counted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_count_q <= '0;
      counted_q <= 1'b0;
    end else if (product_kind_q == SlotPair) begin
      product_count_q <= product_first_q ? (IndexWidth + 1)'(1) : product_count_q + 1'b1;
      counted_q <= counted_q || product_first_q;
    end
  end

  if (FirTaps % 2 != 0 || FirTaps > 2 * (CyclesPerIqSample - 1) || FirTaps < 60) begin : g_bad_taps
    $error("the slot schedule needs an even tap count from 60 to 78");
  end

  a_whole_burst :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i |-> !active_q || tick_q == LastTick);

  a_pair_positions :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_q.kind == SlotPair |-> slot_q.newer < PositionWidth'(FirTaps)
          && slot_q.older < PositionWidth'(FirTaps) && slot_q.newer < slot_q.older);

  a_gain_after_sum :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_kind_q == SlotGain |-> word_fresh_q && !summed_q);

  a_first_follows_finish :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      product_kind_q == SlotPair && product_first_q |-> summed_q);

  a_pairs_per_output :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      summed_q && counted_q |-> product_count_q == (IndexWidth + 1)'(Pairs));

  a_word_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      summed_q |-> (&word_sum_i[AccWidth-1:WordShift+OperandWidth-1]
          || !(|word_sum_i[AccWidth-1:WordShift+OperandWidth-1]))
          && (&word_sum_q[AccWidth-1:WordShift+OperandWidth-1]
          || !(|word_sum_q[AccWidth-1:WordShift+OperandWidth-1])));

endmodule
