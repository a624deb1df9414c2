// Record stream egress

module qf_axis_egress (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // Buffer read side
    input  logic                         read_ready_i,
    output logic                         read_o,
    input  logic                         read_valid_i,
    input  logic                         read_last_i,
    input  logic [qf_pkg::WordWidth-1:0] read_data_i,
    output logic                         release_o,
    // AXI4-Stream master
    output logic                         tvalid_o,
    input  logic                         tready_i,
    output logic [qf_pkg::WordWidth-1:0] tdata_o,
    output logic                         tlast_o
);

  import qf_pkg::*;

  // Three entries cover the word in flight from the RAM and one cycle of TREADY low
  localparam int unsigned Depth = 3;
  localparam int unsigned CountWidth = $clog2(Depth + 1);

  logic [Depth-1:0][WordWidth-1:0] data_q;
  logic [Depth-1:0] last_q;
  logic [CountWidth-1:0] count_q;

  logic pop;
  logic push;
  logic [CountWidth-1:0] remain;

  // Issue a read while the words held and in flight leave room
  assign read_o = read_ready_i && (32'(count_q) + 32'(read_valid_i) < Depth);

  assign pop = tvalid_o && tready_i;
  assign push = read_valid_i;
  assign remain = count_q - CountWidth'(pop);

  // Shift towards the head on a pop, append behind the remaining words
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_q  <= '0;
      last_q  <= '0;
      count_q <= '0;
    end else begin
      for (int unsigned e = 0; e < Depth; e++) begin
        if (push && 32'(remain) == e) begin
          data_q[e] <= read_data_i;
          last_q[e] <= read_last_i;
        end else if (pop && e + 1 < Depth) begin
          data_q[e] <= data_q[e+1];
          last_q[e] <= last_q[e+1];
        end
      end
      count_q <= remain + CountWidth'(push);
    end
  end

  assign tvalid_o  = (count_q != '0);
  assign tdata_o   = data_q[0];
  assign tlast_o   = last_q[0];
  assign release_o = pop && tlast_o;

  // Hold the beat while the sink stalls
  a_tdata_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tvalid_o && !tready_i |=> tvalid_o && $stable(
      tdata_o
  ) && $stable(
      tlast_o
  ));

  a_no_overrun :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> remain < CountWidth'(Depth));

endmodule
