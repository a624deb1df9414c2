// Timeout in bit periods

module qf_mon_timer #(
    parameter int unsigned Width = 32,
    parameter bit CompareAhead = 1'b0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [Width-1:0] limit_i,
    input  logic             run_i,
    input  logic             hold_i,
    input  logic             restart_i,
    output logic             expire_o
);

  import qf_pkg::*;

  localparam int unsigned PhaseWidth = $clog2(CyclesPerBit);
  localparam logic [PhaseWidth-1:0] LastPhase = PhaseWidth'(CyclesPerBit - 1);

  logic [PhaseWidth-1:0] phase_q;
  logic [     Width-1:0] bits_q;
  logic [PhaseWidth-1:0] phase_d;
  logic [     Width-1:0] bits_d;
  logic                  reached;

  // Compare the limit of the expiry cycle
  // With CompareAhead the expiry is judged one cycle before expire_o, so the next count is compared
  // and registered, and a limit changed in the firing cycle leaves that expiry alone. Otherwise the
  // limit is compared as it arrives. The greater-or-equal test lets a limit lowered below the
  // elapsed time expire at the next bit period instead of never.
  if (CompareAhead) begin : g_ahead
    logic reached_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        reached_q <= 1'b0;
      end else begin
        reached_q <= (limit_i != '0) && (bits_d >= limit_i);
      end
    end

    assign reached = reached_q;
  end else begin : g_live
    assign reached = (limit_i != '0) && (bits_q >= limit_i);
  end

  // Expire on a whole bit period once the limit is reached
  assign expire_o = run_i && !hold_i && (phase_q == '0) && reached && !restart_i;

  always_comb begin
    phase_d = phase_q;
    bits_d  = bits_q;
    if (!run_i || limit_i == '0) begin
      phase_d = '0;
      bits_d  = '0;
    end else if (restart_i || expire_o) begin
      phase_d = hold_i ? '0 : PhaseWidth'(1);
      bits_d  = '0;
    end else if (hold_i) begin
      phase_d = phase_q;
    end else if (phase_q == LastPhase) begin
      phase_d = '0;
      bits_d  = bits_q + 1'b1;
    end else begin
      phase_d = phase_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
      bits_q  <= '0;
    end else begin
      phase_q <= phase_d;
      bits_q  <= bits_d;
    end
  end

  // A restart never expires
  a_no_expire_on_restart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(restart_i && expire_o));

endmodule
