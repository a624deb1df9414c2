// ADC stuck-bit, frozen-word and clipping monitor

module qf_fe_adc_monitor
  import qf_pkg::*;
#(
    localparam int unsigned CountWidth = 16
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic        [          11:0] clip_limit_i,
    input  logic                         sample_valid_i,
    input  logic signed [  AdcWidth-1:0] sample_i,
    output logic        [  AdcWidth-1:0] stuck_mask_o,
    output logic                         frozen_o,
    output logic                         clip_fault_o,
    output logic        [CountWidth-1:0] clip_count_o,
    output logic                         fault_event_o
);

  localparam int unsigned WindowSamples = 4096;
  localparam int unsigned WindowWidth = $clog2(WindowSamples);
  localparam int unsigned ClipWidth = WindowWidth + 1;
  localparam int unsigned SpanWidth = AdcWidth;
  localparam int unsigned SignBit = AdcWidth - 1;
  localparam int unsigned SignSpanLog2 = AdcWidth - 2;
  localparam logic signed [AdcWidth-1:0] CodeMin = {1'b1, {(AdcWidth - 1) {1'b0}}};
  localparam logic signed [AdcWidth-1:0] CodeMax = {1'b0, {(AdcWidth - 1) {1'b1}}};

  logic [WindowWidth-1:0] count_q;
  logic signed [AdcWidth-1:0] min_q;
  logic signed [AdcWidth-1:0] max_q;
  logic [AdcWidth-1:0] ones_q;
  logic [AdcWidth-1:0] zeros_q;
  logic [ClipWidth-1:0] clip_q;

  logic signed [AdcWidth-1:0] min_next;
  logic signed [AdcWidth-1:0] max_next;
  logic [AdcWidth-1:0] ones_next;
  logic [AdcWidth-1:0] zeros_next;
  logic [ClipWidth-1:0] clip_next;
  logic window_last;

  logic end_q;
  logic signed [AdcWidth-1:0] end_min_q;
  logic signed [AdcWidth-1:0] end_max_q;
  logic [AdcWidth-1:0] end_changed_q;
  logic [ClipWidth-1:0] end_clip_q;

  logic judge_q;
  logic [SpanWidth-1:0] span_q;
  logic [AdcWidth-1:0] changed_q;
  logic [ClipWidth-1:0] clip_total_q;

  logic [AdcWidth-1:0] stuck;
  logic frozen;
  logic clip_fault;

  // Fold the new sample into the running window
  always_comb begin
    min_next   = (sample_i < min_q) ? sample_i : min_q;
    max_next   = (sample_i > max_q) ? sample_i : max_q;
    ones_next  = ones_q | sample_i;
    zeros_next = zeros_q | ~sample_i;
    clip_next  = clip_q + ClipWidth'(sample_i == CodeMin || sample_i == CodeMax);
  end

  assign window_last = (count_q == '1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      min_q   <= CodeMax;
      max_q   <= CodeMin;
      ones_q  <= '0;
      zeros_q <= '0;
      clip_q  <= '0;
      end_q   <= 1'b0;
    end else begin
      end_q <= sample_valid_i && window_last;
      if (sample_valid_i) begin
        count_q <= count_q + WindowWidth'(1);
        if (window_last) begin
          min_q   <= CodeMax;
          max_q   <= CodeMin;
          ones_q  <= '0;
          zeros_q <= '0;
          clip_q  <= '0;
        end else begin
          min_q   <= min_next;
          max_q   <= max_next;
          ones_q  <= ones_next;
          zeros_q <= zeros_next;
          clip_q  <= clip_next;
        end
      end
    end
  end

  // Keep the finished window for judging
  always_ff @(posedge clk_i) begin
    if (sample_valid_i && window_last) begin
      end_min_q <= min_next;
      end_max_q <= max_next;
      end_changed_q <= ones_next & zeros_next;
      end_clip_q <= clip_next;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      judge_q <= 1'b0;
    end else begin
      judge_q <= end_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (end_q) begin
      span_q <= SpanWidth'(end_max_q - end_min_q);
      changed_q <= end_changed_q;
      clip_total_q <= end_clip_q;
    end
  end

  // Flag bits that held still over a span that must have moved them
  for (genvar b = 0; b < SignBit; b++) begin : g_stuck
    assign stuck[b] = !changed_q[b] && (span_q >> (b + 1)) != '0;
  end

  // The sign rule cannot use the span alone, because a stuck sign bit keeps every code on one
  // side of zero. It flags a sign that held over half the one-sided range instead.
  assign stuck[SignBit] = !changed_q[SignBit] && (span_q >> SignSpanLog2) != '0;
  assign frozen = (changed_q == '0);
  assign clip_fault = clip_total_q > ClipWidth'(clip_limit_i);

  // Publish the window result
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stuck_mask_o <= '0;
      frozen_o <= 1'b0;
      clip_fault_o <= 1'b0;
      clip_count_o <= '0;
      fault_event_o <= 1'b0;
    end else begin
      fault_event_o <= 1'b0;
      if (judge_q) begin
        stuck_mask_o <= stuck;
        frozen_o <= frozen;
        clip_fault_o <= clip_fault;
        clip_count_o <= CountWidth'(clip_total_q);
        fault_event_o <= (stuck & ~stuck_mask_o) != '0 || (frozen && !frozen_o)
            || (clip_fault && !clip_fault_o);
      end
    end
  end

  // Window bookkeeping
  a_snapshot_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) end_q |-> !sample_valid_i);

  a_range_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) end_q |-> end_min_q <= end_max_q);

  a_event_on_judge :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fault_event_o |-> $past(judge_q));

endmodule
