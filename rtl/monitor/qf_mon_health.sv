// Health rules of one channel

module qf_mon_health #(
    parameter type level_t = qf_pkg::qf_mon_level_t
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic   [                      7:0] adc_limit_i,
    input  logic   [                      7:0] lock_limit_i,
    input  logic   [                      7:0] crc_limit_i,
    input  logic   [                      7:0] missing_limit_i,
    input  logic   [                      7:0] stamp_limit_i,
    input  logic                               leak_i,
    input  logic                               adc_i,
    input  logic                               lock_i,
    input  logic                               crc_i,
    input  logic                               missing_i,
    input  logic                               stamp_i,
    input  logic                               content_i,
    input  logic                               selftest_pass_i,
    input  logic                               selftest_fail_i,
    input  logic   [qf_pkg::FaultChanBits-1:0] clear_i,
    input  logic   [qf_pkg::FaultChanBits-1:0] latched_i,
    output logic   [qf_pkg::FaultChanBits-1:0] fire_o,
    output level_t                             level_o
);

  import qf_pkg::*;

  logic [7:0] adc_level;
  logic [7:0] lock_level;
  logic [7:0] crc_level;
  logic [7:0] missing_level;
  logic [7:0] stamp_level;
  logic       adc_fire;
  logic       lock_fire;
  logic       crc_fire;
  logic       missing_fire;
  logic       stamp_fire;
  logic       run_q;

  // Counted events
  qf_mon_count u_adc (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .limit_i(adc_limit_i),
      .event_i(adc_i),
      .leak_i(leak_i),
      .clear_i(clear_i[FaultAdc]),
      .latched_i(latched_i[FaultAdc]),
      .fire_o(adc_fire),
      .level_o(adc_level)
  );

  qf_mon_count u_lock (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .limit_i(lock_limit_i),
      .event_i(lock_i),
      .leak_i(leak_i),
      .clear_i(clear_i[FaultLock]),
      .latched_i(latched_i[FaultLock]),
      .fire_o(lock_fire),
      .level_o(lock_level)
  );

  qf_mon_count u_crc (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .limit_i(crc_limit_i),
      .event_i(crc_i),
      .leak_i(leak_i),
      .clear_i(clear_i[FaultCrc]),
      .latched_i(latched_i[FaultCrc]),
      .fire_o(crc_fire),
      .level_o(crc_level)
  );

  qf_mon_count u_missing (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .limit_i(missing_limit_i),
      .event_i(missing_i),
      .leak_i(leak_i),
      .clear_i(clear_i[FaultMissing]),
      .latched_i(latched_i[FaultMissing]),
      .fire_o(missing_fire),
      .level_o(missing_level)
  );

  qf_mon_count u_stamp (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .limit_i(stamp_limit_i),
      .event_i(stamp_i),
      .leak_i(leak_i),
      .clear_i(clear_i[FaultStamp]),
      .latched_i(latched_i[FaultStamp]),
      .fire_o(stamp_fire),
      .level_o(stamp_level)
  );

  // Track two failed self-tests in a row
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else if (selftest_fail_i) begin
      run_q <= 1'b1;
    end else if (selftest_pass_i || (clear_i[FaultSelfTest] && latched_i[FaultSelfTest])) begin
      run_q <= 1'b0;
    end
  end

  always_comb begin
    fire_o = '0;
    fire_o[FaultAdc] = adc_fire;
    fire_o[FaultLock] = lock_fire;
    fire_o[FaultCrc] = crc_fire;
    fire_o[FaultMissing] = missing_fire;
    fire_o[FaultContent] = content_i;
    fire_o[FaultSelfTest] = selftest_fail_i && run_q;
    fire_o[FaultStamp] = stamp_fire;
  end

  always_comb begin
    level_o = '0;
    level_o.adc = adc_level;
    level_o.lock = lock_level;
    level_o.crc = crc_level;
    level_o.missing = missing_level;
    level_o.stamp = stamp_level;
  end

  // Fire the stamp rule only on an event that reaches a limit that is on
  a_stamp_fire_at_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stamp_fire |-> stamp_i && stamp_limit_i != '0 &&
      {1'b0, stamp_level} + 9'd1 - 9'(leak_i && stamp_level != '0) >= {1'b0, stamp_limit_i});

  // Fire it on every such event, also while the bit is already set
  a_stamp_fire_complete :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stamp_i && stamp_limit_i != '0 &&
      {1'b0, stamp_level} + 9'd1 - 9'(leak_i && stamp_level != '0) >= {1'b0, stamp_limit_i}
      |-> stamp_fire);

  // Hold a full stamp level through further events
  a_stamp_saturates :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stamp_level == 8'hFF && stamp_i && !(clear_i[FaultStamp] && latched_i[FaultStamp]) |=>
      stamp_level == 8'hFF);

  // Restart the stamp level from the event alone when a set bit is cleared
  a_stamp_clear_restart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      clear_i[FaultStamp] && latched_i[FaultStamp] |=> stamp_level == 8'($past(
      stamp_i
  )));

  a_pass_or_fail :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(selftest_pass_i && selftest_fail_i));

endmodule
