// Leaky event count

module qf_mon_count #(
    parameter int unsigned Width = 8
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [Width-1:0] limit_i,
    input  logic             event_i,
    input  logic             leak_i,
    input  logic             clear_i,
    input  logic             latched_i,
    output logic             fire_o,
    output logic [Width-1:0] level_o
);

  logic [Width-1:0] level_q;
  logic [Width-1:0] base;
  logic [Width-1:0] judged;
  logic [Width-1:0] level_d;

  // Judge the limit on the level before a clear
  assign judged = step(level_q, event_i, leak_i);
  assign fire_o = event_i && (limit_i != '0) && (judged >= limit_i);

  // Restart from this cycle's event when a latched fault bit is cleared
  assign base = (clear_i && latched_i) ? '0 : level_q;
  assign level_d = step(base, event_i, leak_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q <= '0;
    end else begin
      level_q <= level_d;
    end
  end

  assign level_o = level_q;

  function automatic logic [Width-1:0] step(logic [Width-1:0] level, logic add, logic leak);
    logic [Width:0] sum;
    sum = {1'b0, level} + (Width + 1)'(add) - (Width + 1)'(leak && level != '0);
    return sum[Width] ? '1 : sum[Width-1:0];
  endfunction

  // Without a clear the level moves by one at most
  a_level_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (clear_i && latched_i) || level_d == level_q || level_d == level_q + 1'b1 ||
      level_d == level_q - 1'b1);

endmodule
