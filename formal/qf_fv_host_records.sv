// Host interface fed by two record sources

module qf_fv_host_records
  import qf_pkg::*;
#(
    parameter int unsigned IndexWidth = 6,
    parameter int unsigned OccupancyWidth = 5
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  qf_rec_word_t              vote_rec_i,
    input  qf_rec_word_t              pass_rec_i,
    input  logic                      tready_i,
    output logic                      vote_rec_ready_o,
    output logic                      pass_rec_ready_o,
    output logic                      tvalid_o,
    output logic [     WordWidth-1:0] tdata_o,
    output logic                      tlast_o,
    output logic                      accept_o,
    output qf_rec_word_t              accepted_o,
    output logic                      pop_o,
    output logic                      past_valid_o,
    output logic                      first_word_o,
    output logic                      complete_o,
    output logic [    IndexWidth-1:0] word_index_o,
    output logic [OccupancyWidth-1:0] occupancy_o
);

  logic                      vote_accept;
  logic                      pass_accept;
  logic                      keep;
  logic                      past_valid_q = 1'b0;
  logic                      in_record_q;
  logic                      keep_q;
  logic [    IndexWidth-1:0] word_index_q;
  logic [OccupancyWidth-1:0] occupancy_q;

  qf_host_if u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .psel_i           (1'b0),
      .penable_i        (1'b0),
      .pwrite_i         (1'b0),
      .paddr_i          ('0),
      .pwdata_i         ('0),
      .pstrb_i          ('0),
      .pprot_i          ('0),
      .pready_o         (),
      .prdata_o         (),
      .pslverr_o        (),
      .passage_active_i (1'b0),
      .selftest_active_i(1'b0),
      .time_i           ('0),
      .status_i         ('0),
      .vote_rec_i       (vote_rec_i),
      .vote_rec_ready_o (vote_rec_ready_o),
      .pass_rec_i       (pass_rec_i),
      .pass_rec_ready_o (pass_rec_ready_o),
      .tvalid_o         (tvalid_o),
      .tready_i         (tready_i),
      .tdata_o          (tdata_o),
      .tlast_o          (tlast_o),
      .irq_o            (),
      .cfg_o            ()
  );

  // Words taken by the builder and beats taken by the sink
  assign vote_accept = vote_rec_i.valid && vote_rec_ready_o;
  assign pass_accept = pass_rec_i.valid && pass_rec_ready_o;
  assign accept_o = vote_accept || pass_accept;
  assign accepted_o = vote_accept ? vote_rec_i : pass_rec_i;
  assign pop_o = tvalid_o && tready_i;
  assign past_valid_o = past_valid_q;
  assign first_word_o = accept_o && !in_record_q;
  assign word_index_o = word_index_q;
  assign occupancy_o = occupancy_q;

  // Keep a record when a slot is free as its first word is taken
  assign keep = first_word_o ? (occupancy_q != OccupancyWidth'(RecordSlots)) : keep_q;
  assign complete_o = accept_o && accepted_o.last && keep;

  always_ff @(posedge clk_i) begin
    past_valid_q <= 1'b1;
  end

  // Count the words of the record in progress and the kept records waiting in the buffer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_record_q <= 1'b0;
      keep_q <= 1'b0;
      word_index_q <= '0;
      occupancy_q <= '0;
    end else begin
      if (accept_o) begin
        in_record_q <= !accepted_o.last;
        keep_q <= keep;
        word_index_q <= accepted_o.last ? '0 : word_index_q + 1'b1;
      end
      occupancy_q <= occupancy_q + OccupancyWidth'(complete_o) - OccupancyWidth'(pop_o && tlast_o);
    end
  end

  // Start from reset
  always_comb begin
    if (!past_valid_q) begin
      assume (!rst_ni);
    end
  end

  // Sources hold a record until granted
  always @(posedge clk_i) begin
    if (past_valid_q && rst_ni && $past(rst_ni)) begin
      if ($past(vote_rec_i.valid && !vote_rec_ready_o)) begin
        assume (vote_rec_i == $past(vote_rec_i));
      end
      if ($past(pass_rec_i.valid && !pass_rec_ready_o)) begin
        assume (pass_rec_i == $past(pass_rec_i));
      end
    end
  end

endmodule
