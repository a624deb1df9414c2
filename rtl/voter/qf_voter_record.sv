// Telegram record writer

module qf_voter_record #(
    parameter type odo_t = qf_pkg::qf_odo_t,
    parameter type rec_t = qf_pkg::qf_rec_word_t,
    parameter int unsigned DisagreeWidth = 11
) (
    input logic clk_i,
    input logic rst_ni,
    input logic start_i,
    input logic active_i,
    input qf_pkg::qf_rec_type_e rec_type_i,
    input logic outside_i,
    input logic stamp_untrusted_i,
    input qf_pkg::qf_chan_mask_t joined_i,
    input qf_pkg::qf_chan_mask_t member_i,
    input qf_pkg::qf_chan_mask_t outlier_i,
    input qf_pkg::qf_chan_mask_t crc_ok_i,
    input qf_pkg::qf_chan_mask_t agree_i,
    input qf_pkg::qf_chan_mask_t repeat_i,
    input qf_pkg::qf_chan_mask_t prelock_i,
    input qf_pkg::qf_chan_mask_t stamp_apart_i,
    input qf_pkg::qf_chan_mask_t combined_i,
    input logic [qf_pkg::NumChannels-1:0][qf_pkg::CombDepthWidth-1:0] depth_i,
    input logic [qf_pkg::NumChannels-1:0][1:0] sync_errors_i,
    input logic [qf_pkg::CrcBits-1:0] crc_i,
    input qf_pkg::qf_time_t fused_i,
    input qf_pkg::qf_time_t [qf_pkg::NumChannels-1:0] stamp_i,
    input logic [qf_pkg::NumChannels-1:0][15:0] quality_i,
    input logic [qf_pkg::NumChannels-1:0][DisagreeWidth-1:0] disagree_i,
    input odo_t odo_i,
    input logic [qf_pkg::WordWidth-1:0] payload_i,
    output logic read_o,
    output logic [qf_pkg::BankWordAddrWidth-1:0] read_word_o,
    output rec_t rec_o,
    input logic rec_ready_i,
    output logic end_o
);

  import qf_pkg::*;

  localparam int unsigned RecIndexWidth = 5;
  localparam int unsigned MetaWords = TelegramRecordWords - PayloadWords;
  localparam int unsigned LastRecWord = TelegramRecordWords - 1;

  // Meta words of the telegram record
  localparam int unsigned WordHeader = 0;
  localparam int unsigned WordCrc = 1;
  localparam int unsigned WordFused = 2;
  localparam int unsigned WordStamp0 = 3;
  localparam int unsigned WordQuality = 6;
  localparam int unsigned WordDisagree = 7;
  localparam int unsigned WordOdoCount = 8;
  localparam int unsigned WordOdoStamp = 9;

  // W1 fields below the received CRC
  localparam int unsigned DepthLsb = 16;
  localparam int unsigned PrelockLsb = 8;
  localparam int unsigned SyncErrorsWidth = 2;

  logic           [RecIndexWidth-1:0] next_index_q;
  logic                               next_valid_q;
  logic           [    WordWidth-1:0] next_data_q;
  logic                               fetch_q;
  rec_t                               out_q;

  logic                               move;
  logic                               fetch_ready;
  logic                               fetch_read;
  logic           [    WordWidth-1:0] meta_word;
  qf_rec_header_t                     header;
  logic                               record_end;

  // Build the words ahead of the payload
  always_comb begin
    header = '0;
    header.rec_type = rec_type_i;
    header.length = 6'(TelegramRecordWords);
    header.flags[FlagSelfTestOutside] = outside_i;
    header.flags[FlagStampUntrusted] = stamp_untrusted_i;
    header.member = member_i;
    header.crc_ok = crc_ok_i & member_i;
    header.agree = agree_i;
    header.repeat_match = repeat_i & member_i;
    header.outlier = outlier_i;
    header.prelock = member_i & prelock_i;
    header.stamp_apart = stamp_apart_i;
    header.combined = member_i & combined_i;
  end

  always_comb begin
    meta_word = '0;
    unique case (next_index_q)
      RecIndexWidth'(WordHeader): meta_word = header;
      RecIndexWidth'(WordCrc): begin
        meta_word[WordWidth-1-:CrcBits] = crc_i;
        meta_word[PrelockLsb+:NumChannels] = prelock_i;
        for (int c = 0; c < NumChannels; c++) begin
          meta_word[DepthLsb+CombDepthWidth*c+:CombDepthWidth] = joined_i[c] ? depth_i[c] : '0;
          meta_word[SyncErrorsWidth*c+:SyncErrorsWidth] = joined_i[c] ? sync_errors_i[c] : '0;
        end
      end
      RecIndexWidth'(WordFused): meta_word = fused_i;
      RecIndexWidth'(WordStamp0), RecIndexWidth'(WordStamp0 + 1), RecIndexWidth'(WordStamp0 + 2): begin
        for (int c = 0; c < NumChannels; c++) begin
          if (next_index_q == RecIndexWidth'(WordStamp0 + c) && joined_i[c]) begin
            meta_word = stamp_i[c];
          end
        end
      end
      RecIndexWidth'(WordQuality): begin
        for (int c = 0; c < NumChannels; c++) begin
          meta_word[16*c+:16] = joined_i[c] ? quality_i[c] : 16'd0;
        end
      end
      RecIndexWidth'(WordDisagree): begin
        for (int c = 0; c < NumChannels; c++) begin
          meta_word[16*c+:16] = member_i[c] ? 16'(disagree_i[c]) : 16'd0;
        end
      end
      RecIndexWidth'(WordOdoCount): meta_word = {32'd0, odo_i.count};
      RecIndexWidth'(WordOdoStamp): meta_word = odo_i.stamp;
      default: meta_word = '0;
    endcase
  end

  // Read ahead one word while the output waits
  assign move = next_valid_q && (!out_q.valid || rec_ready_i);
  assign fetch_ready = active_i && (!next_valid_q || move) && !fetch_q &&
      (next_index_q <= RecIndexWidth'(LastRecWord));
  assign fetch_read = fetch_ready && (next_index_q >= RecIndexWidth'(MetaWords));
  assign record_end = out_q.valid && out_q.last && rec_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_index_q <= '0;
      next_valid_q <= 1'b0;
      fetch_q <= 1'b0;
      out_q <= '0;
    end else if (start_i) begin
      next_index_q <= '0;
      next_valid_q <= 1'b0;
      fetch_q <= 1'b0;
    end else if (active_i) begin
      if (out_q.valid && rec_ready_i && !move) begin
        out_q.valid <= 1'b0;
      end
      if (move) begin
        out_q.valid  <= 1'b1;
        out_q.data   <= next_data_q;
        out_q.last   <= (next_index_q == RecIndexWidth'(LastRecWord + 1));
        next_valid_q <= 1'b0;
      end
      if (fetch_ready) begin
        if (fetch_read) begin
          fetch_q <= 1'b1;
        end else begin
          next_valid_q <= 1'b1;
          next_index_q <= next_index_q + 1'b1;
        end
      end
      if (fetch_q) begin
        fetch_q <= 1'b0;
        next_valid_q <= 1'b1;
        next_index_q <= next_index_q + 1'b1;
      end
      if (record_end) begin
        out_q <= '0;
      end
    end
  end

  // Take a meta word, or the payload word in the cycle after its read
  always_ff @(posedge clk_i) begin
    if (active_i && fetch_q) begin
      next_data_q <= payload_i;
    end else if (active_i && fetch_ready && !fetch_read) begin
      next_data_q <= meta_word;
    end
  end

  assign read_o = fetch_read;
  assign read_word_o = BankWordAddrWidth'(next_index_q - RecIndexWidth'(MetaWords));
  assign rec_o = out_q;
  assign end_o = record_end;

  // Record words stay put until taken
  a_record_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rec_o.valid && !rec_ready_i |=> rec_o.valid && $stable(
      rec_o.data
  ) && $stable(
      rec_o.last
  ));

`ifndef SYNTHESIS
  // Track the outgoing word and the masks of the header already sent
  localparam int unsigned HeaderCombinedLsb = $bits(header.reserved);
  localparam int unsigned HeaderApartLsb = HeaderCombinedLsb + $bits(header.combined);
  localparam int unsigned HeaderPrelockLsb = HeaderApartLsb + $bits(header.stamp_apart);
  localparam int unsigned HeaderFlagsLsb = RecSequenceLsb - $bits(header.flags);

  logic          [RecIndexWidth-1:0]                     sent_index_q;
  qf_chan_mask_t                                         sent_header_prelock_q;
  qf_chan_mask_t                                         sent_header_combined_q;
  qf_chan_mask_t                                         sent_prelock;
  logic          [  NumChannels-1:0][CombDepthWidth-1:0] sent_depth;
  logic          [  NumChannels-1:0][CombDepthWidth-1:0] joined_depth;
  qf_chan_mask_t                                         sent_deep;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_index_q <= '0;
      sent_header_prelock_q <= '0;
      sent_header_combined_q <= '0;
    end else if (rec_o.valid && rec_ready_i) begin
      sent_index_q <= rec_o.last ? '0 : sent_index_q + 1'b1;
      if (sent_index_q == RecIndexWidth'(WordHeader)) begin
        sent_header_prelock_q  <= rec_o.data[HeaderPrelockLsb+:NumChannels];
        sent_header_combined_q <= rec_o.data[HeaderCombinedLsb+:NumChannels];
      end
    end
  end

  // Pick the prelock bits and depth fields of the outgoing W1
  assign sent_prelock = rec_o.data[PrelockLsb+:NumChannels];
  assign sent_depth   = rec_o.data[DepthLsb+:NumChannels*CombDepthWidth];

  always_comb begin
    for (int c = 0; c < NumChannels; c++) begin
      joined_depth[c] = joined_i[c] ? depth_i[c] : '0;
      sent_deep[c] = (sent_depth[c] >= CombDepthWidth'(2));
    end
  end

  // W1 flags only joined channels, and the header flags exactly the members among them
  a_prelock_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rec_o.valid && sent_index_q == RecIndexWidth'(WordCrc) |->
      (sent_prelock & ~joined_i) == '0 && sent_header_prelock_q == (sent_prelock & member_i));

  // W1 carries the depth of every joined channel, and the header's combined mask is the members
  // with a depth of two or more
  a_depth_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rec_o.valid && sent_index_q == RecIndexWidth'(WordCrc) |->
      sent_depth == joined_depth && sent_header_combined_q == (sent_deep & member_i));

  // The header carries the stamp marks of the decision
  a_header_marks :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rec_o.valid && sent_index_q == RecIndexWidth'(WordHeader) |->
      rec_o.data[HeaderApartLsb+:NumChannels] == stamp_apart_i &&
      rec_o.data[HeaderFlagsLsb+FlagStampUntrusted] == stamp_untrusted_i);
`endif

endmodule
