// Passage fusion and records

module qf_passage_fusion
  import qf_pkg::*;
#(
    parameter type cfg_t = qf_pkg::qf_pass_cfg_t,
    parameter type event_t = qf_pkg::qf_pass_event_t,
    parameter type odo_t = qf_pkg::qf_odo_t,
    parameter type rec_t = qf_pkg::qf_rec_word_t,
    parameter type status_t = qf_pkg::qf_pass_status_t
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // The stop rule follows the channels' own stop events, so no field is read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                            cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  qf_chan_mask_t                   chan_enable_i,
    input  qf_chan_mask_t                   chan_open_i,
    input  event_t        [NumChannels-1:0] event_i,
    input  odo_t                            odo_i,
    output logic                            passage_active_o,
    output rec_t                            rec_o,
    input  logic                            rec_ready_i,
    output status_t                         status_o
);

  localparam int unsigned QueueDepth = 2;
  localparam int unsigned WordIndexWidth = $clog2(PassageRecordWords);

  typedef enum logic [1:0] {
    PassageIdle = 2'd0,
    PassageOpen = 2'd1,
    PassageStoppedWait = 2'd2
  } passage_state_e;

  typedef logic [PassageRecordWords-1:0][WordWidth-1:0] record_t;

  // Channel events and channel state
  event_t         [   NumChannels-1:0]       event_q;
  event_t         [   NumChannels-1:0]       event_late_q;
  logic           [   NumChannels-1:0][32:0] centre_low_q;
  qf_chan_mask_t                             entered_q;
  qf_chan_mask_t                             left_q;
  qf_chan_mask_t                             stopped_q;
  qf_chan_mask_t                             complete_q;
  qf_time_t       [   NumChannels-1:0]       entry_time_q;
  qf_time_t       [   NumChannels-1:0]       exit_time_q;
  qf_time_t       [   NumChannels-1:0]       centre_time_q;

  // Passage state
  passage_state_e                            state_q;
  logic                                      stop_reported_q;
  logic           [              15:0]       passage_count_q;
  qf_chan_mask_t                             chan_open_q;

  // Record build
  logic                                      building_q;
  qf_rec_type_e                              build_type_q;
  qf_chan_mask_t                             build_member_q;
  qf_chan_mask_t                             build_agree_q;
  qf_time_t       [   NumChannels-1:0]       build_chan_q;
  odo_t                                      build_odo_q;
  logic                                      fuse_start;
  qf_chan_mask_t                             event_mask;
  qf_time_t       [   NumChannels-1:0]       event_times;
  qf_chan_mask_t                             centre_mask;
  logic                                      event_done;
  logic                                      centre_done;
  qf_time_t                                  event_time;
  qf_time_t                                  centre_time;

  // Record queue
  record_t                                   slot_q          [QueueDepth];
  logic                                      head_q;
  logic                                      tail_q;
  logic           [               1:0]       fill_q;
  logic           [WordIndexWidth-1:0]       word_q;
  logic                                      ev_passage_q;
  logic           [              15:0]       drop_count_q;

  logic           [               1:0]       enabled_count;
  logic           [               1:0]       entered_count;
  logic           [               1:0]       needed;
  logic                                      members_done;
  logic                                      members_left;
  logic                                      any_stopped;
  logic                                      request_entry;
  logic                                      request_stopped;
  logic                                      request_exit;
  logic                                      request;
  logic                                      push;
  logic                                      drop;
  logic                                      pop;
  qf_rec_header_t                            header;
  record_t                                   record;


  // Count the channels for the majority
  assign enabled_count = 2'(chan_enable_i[0]) + 2'(chan_enable_i[1]) + 2'(chan_enable_i[2]);
  assign entered_count = 2'(entered_q[0]) + 2'(entered_q[1]) + 2'(entered_q[2]);
  assign needed = (enabled_count >= 2'd2) ? 2'd2 : 2'd1;

  assign members_done = (entered_q & ~(left_q | stopped_q)) == '0;
  assign members_left = (entered_q & ~left_q) == '0;
  assign any_stopped = |(entered_q & stopped_q);

  // Decide the next record, one at a time
  assign request_entry = !building_q && (state_q == PassageIdle) && (enabled_count != '0) &&
      (entered_count >= needed);
  assign request_stopped = !building_q && (state_q == PassageOpen) && any_stopped &&
      !stop_reported_q;
  assign request_exit = !building_q && (((state_q == PassageOpen) && !any_stopped && members_done) ||
      ((state_q == PassageStoppedWait) && members_left));
  assign request = request_entry || request_stopped || request_exit;

  // Register the channel events, and subtract the centre offset in two halves
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q <= '0;
      event_late_q <= '0;
      centre_low_q <= '0;
      chan_open_q <= '0;
    end else begin
      event_q <= event_i;
      event_late_q <= event_q;
      chan_open_q <= chan_open_i;
      for (int unsigned c = 0; c < NumChannels; c++) begin
        centre_low_q[c] <= {1'b0, event_q[c].stamp[31:0]} - {1'b0, event_q[c].centre_before};
      end
    end
  end

  // Track each channel's part in the passage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entered_q <= '0;
      left_q <= '0;
      stopped_q <= '0;
      complete_q <= '0;
      entry_time_q <= '0;
      exit_time_q <= '0;
      centre_time_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NumChannels; c++) begin
        logic entered;
        logic left;
        logic stopped;
        logic complete;
        logic live;

        entered = entered_q[c] && !request_exit && (chan_enable_i[c] || state_q != PassageIdle);
        left = left_q[c] && !request_exit;
        stopped = stopped_q[c] && !request_exit;
        complete = complete_q[c] && !request_exit;
        live = (state_q != PassageIdle) || request_entry;

        if (event_late_q[c].valid) begin
          case (event_late_q[c].kind)
            PassEntry: begin
              if (chan_enable_i[c]) begin
                entered = 1'b1;
                left = 1'b0;
                stopped = 1'b0;
                complete = 1'b0;
                entry_time_q[c] <= event_late_q[c].stamp;
              end
            end
            PassExit: begin
              if (entered && !live) begin
                entered = 1'b0;
                stopped = 1'b0;
              end else if (entered) begin
                left = 1'b1;
                complete = event_late_q[c].centre_valid;
                exit_time_q[c] <= event_late_q[c].stamp;
                centre_time_q[c] <= {
                  event_late_q[c].stamp[63:32] - 32'(centre_low_q[c][32]), centre_low_q[c][31:0]
                };
              end
            end
            PassStopped: begin
              if (entered) begin
                stopped = 1'b1;
              end
            end
            default: ;
          endcase
        end

        entered_q[c] <= entered;
        left_q[c] <= left;
        stopped_q[c] <= stopped;
        complete_q[c] <= complete;
      end
    end
  end

  // Open, stop and close the passage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= PassageIdle;
      stop_reported_q <= 1'b0;
      passage_count_q <= '0;
    end else begin
      if (request_entry) begin
        state_q <= PassageOpen;
        stop_reported_q <= 1'b0;
        passage_count_q <= passage_count_q + 1'b1;
      end else if (request_stopped) begin
        stop_reported_q <= 1'b1;
      end else if (request_exit) begin
        state_q <= PassageIdle;
        stop_reported_q <= 1'b0;
      end else if (!building_q && (state_q == PassageOpen) && stop_reported_q && members_done) begin
        state_q <= PassageStoppedWait;
      end
    end
  end

  // Choose the times to fuse
  assign fuse_start  = request;
  assign event_mask  = entered_q;
  assign event_times = request_exit ? exit_time_q : entry_time_q;
  assign centre_mask = (request_exit && (state_q == PassageOpen)) ? (complete_q & entered_q) : '0;

  qf_passage_fuse_time u_fuse_event (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(fuse_start),
      .mask_i (event_mask),
      .time_i (event_times),
      .done_o (event_done),
      .time_o (event_time)
  );

  qf_passage_fuse_time u_fuse_centre (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(fuse_start),
      .mask_i (centre_mask),
      .time_i (centre_time_q),
      .done_o (centre_done),
      .time_o (centre_time)
  );

  // Latch the record fields and the odometer at the event
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      building_q <= 1'b0;
      build_type_q <= RecPassEntry;
      build_member_q <= '0;
      build_agree_q <= '0;
      build_chan_q <= '0;
      build_odo_q <= '0;
    end else begin
      if (request) begin
        building_q <= 1'b1;
        build_member_q <= entered_q;
        build_agree_q <= centre_mask;
        build_odo_q <= odo_i;
        if (request_entry) begin
          build_type_q <= RecPassEntry;
        end else if (request_stopped) begin
          build_type_q <= RecPassStopped;
        end else begin
          build_type_q <= RecPassExit;
        end
        for (int unsigned c = 0; c < NumChannels; c++) begin
          if (request_exit) begin
            build_chan_q[c] <= centre_mask[c] ? centre_time_q[c] : '0;
          end else begin
            build_chan_q[c] <= entered_q[c] ? entry_time_q[c] : '0;
          end
        end
      end else if (event_done) begin
        building_q <= 1'b0;
      end
    end
  end

  // Assemble the record words
  always_comb begin
    header = '0;
    header.rec_type = build_type_q;
    header.length = 6'(PassageRecordWords);
    header.flags[FlagCentreValid] = (build_type_q == RecPassExit) && (build_agree_q != '0);
    header.member = build_member_q;
    header.agree = build_agree_q;
    record[0] = header;
    record[1] = event_time;
    record[2] = centre_time;
    for (int unsigned c = 0; c < NumChannels; c++) begin
      record[3+c] = build_chan_q[c];
    end
    record[6] = {32'b0, build_odo_q.count};
    record[7] = build_odo_q.stamp;
  end

  // Queue the record, or drop it when both slots are taken
  assign push = event_done && (fill_q != 2'(QueueDepth));
  assign drop = event_done && (fill_q == 2'(QueueDepth));
  assign pop  = rec_o.valid && rec_ready_i && (word_q == WordIndexWidth'(PassageRecordWords - 1));

  always_ff @(posedge clk_i) begin
    if (push) begin
      slot_q[tail_q] <= record;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= 1'b0;
      tail_q <= 1'b0;
      fill_q <= '0;
      word_q <= '0;
      ev_passage_q <= 1'b0;
      drop_count_q <= '0;
    end else begin
      ev_passage_q <= push;
      if (drop && drop_count_q != '1) begin
        drop_count_q <= drop_count_q + 1'b1;
      end
      if (push) begin
        tail_q <= ~tail_q;
      end
      if (rec_o.valid && rec_ready_i) begin
        word_q <= pop ? '0 : word_q + 1'b1;
      end
      if (pop) begin
        head_q <= ~head_q;
      end
      fill_q <= fill_q + 2'(push) - 2'(pop);
    end
  end

  // Send the head record word by word
  always_comb begin
    rec_o = '0;
    rec_o.valid = fill_q != '0;
    rec_o.last = word_q == WordIndexWidth'(PassageRecordWords - 1);
    rec_o.data = slot_q[head_q][word_q];
  end

  assign passage_active_o = state_q == PassageOpen;

  always_comb begin
    status_o = '0;
    status_o.active = state_q == PassageOpen;
    status_o.chan_open = chan_open_q;
    status_o.stopped = stop_reported_q;
    status_o.passage_count = passage_count_q;
    status_o.drop_count = drop_count_q;
    status_o.ev_passage = ev_passage_q;
  end

  // Stream handshake holds its word
  a_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rec_o.valid && !rec_ready_i |=> rec_o.valid && $stable(
      rec_o.data
  ) && $stable(
      rec_o.last
  ));

  // Queue bounds
  a_fill :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_q <= 2'(QueueDepth));

  a_no_pop_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> fill_q != '0);

  // Fusion invariants
  a_active_has_members :
  assert property (@(posedge clk_i) disable iff (!rst_ni) passage_active_o |-> entered_q != '0);

  a_one_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {request_entry, request_stopped, request_exit}
  ));

  a_fuse_together :
  assert property (@(posedge clk_i) disable iff (!rst_ni) event_done == centre_done);

  a_exit_all_left :
  assert property (@(posedge clk_i) disable iff (!rst_ni) request_exit |-> members_left);

endmodule
