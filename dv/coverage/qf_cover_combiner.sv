// Combiner cover points

module qf_cover_combiner
  import qf_pkg::*;
(
    input logic                             clk_i,
    input logic                             rst_ni,
    input qf_comb_ctl_t                     ctl_i,
    input qf_comb_bit_t                     comb_i,
    input qf_comb_status_t                  status_i,
    input logic                             decided_i,
    input logic signed     [CombAccWidth:0] sum_i
);

  localparam logic [CombDepthWidth-1:0] DepthFull = CombDepthWidth'(CombMaxDepth);
  localparam logic signed [CombAccWidth:0] ScaleHigh = (CombAccWidth + 1)'(1) <<< (CombAccWidth - 2);

  logic [CombCauses-1:0][15:0] restart_last_q;
  logic [15:0] correct_last_q;
  logic [CombCauses-1:0] restart_counted;
  logic correction;

  // Keep the counters of the last cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_last_q <= '0;
      correct_last_q <= '0;
    end else begin
      restart_last_q <= status_i.restart_count;
      correct_last_q <= status_i.correct_count;
    end
  end

  // Note the counters that move
  for (genvar k = 0; k < CombCauses; k++) begin : g_cause
    assign restart_counted[k] = status_i.restart_count[k] != restart_last_q[k];
  end
  assign correction = status_i.correct_count != correct_last_q;

  // Restart causes
  c_comb_restart_frame :
  cover property (@(posedge clk_i) disable iff (!rst_ni) restart_counted[CombCauseFrame]);

  c_comb_restart_loop :
  cover property (@(posedge clk_i) disable iff (!rst_ni) restart_counted[CombCauseLoop]);

  c_comb_restart_config :
  cover property (@(posedge clk_i) disable iff (!rst_ni) restart_counted[CombCauseConfig]);

  c_comb_restart_lock :
  cover property (@(posedge clk_i) disable iff (!rst_ni) restart_counted[CombCauseLock]);

  c_comb_restart_passage :
  cover property (@(posedge clk_i) disable iff (!rst_ni) restart_counted[CombCausePassage]);

  c_comb_restart_content :
  cover property (@(posedge clk_i) disable iff (!rst_ni) restart_counted[CombCauseContent]);

  c_comb_restart_step :
  cover property (@(posedge clk_i) disable iff (!rst_ni) restart_counted[CombCauseStep]);

  c_comb_restart_depth :
  cover property (@(posedge clk_i) disable iff (!rst_ni) restart_counted[CombCauseDepth]);

  // Delivery paths
  c_comb_delivered :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ctl_i.finish && ctl_i.combined);

  c_comb_delivered_full_depth :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      ctl_i.finish && ctl_i.combined && comb_i.depth == DepthFull);

  c_comb_refused_voided :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      ctl_i.finish && comb_i.voided && comb_i.depth >= CombDepthWidth'(2));

  c_comb_content_trip :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ctl_i.finish && ctl_i.content);

  // Polarity and scale
  c_comb_correction :
  cover property (@(posedge clk_i) disable iff (!rst_ni) correction);

  c_comb_full_scale :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      decided_i && comb_i.depth == DepthFull && (sum_i >= ScaleHigh || sum_i <= -ScaleHigh));

endmodule

bind qf_combiner qf_cover_combiner u_cover_combiner (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .ctl_i    (ctl_i),
    .comb_i   (comb_o),
    .status_i (status_o),
    .decided_i(stage_q[4] && take_q),
    .sum_i    (sum_q)
);
