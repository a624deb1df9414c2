// Netlist reset check

`timescale 1ns / 1ps

module tb_gate;

  localparam realtime Period = 3.125;
  localparam int ResetCycles = 8;
  localparam int ReleaseCycles = 2;
  localparam int IdleCycles = 64;
  localparam int StrobeCycles = 2000;
  localparam int CyclesPerStrobe = 10;
  localparam int WaitLimit = 16;

  localparam logic [11:0] IdAddress = 12'h000;
  localparam logic [31:0] IdValue = 32'h5146_4254;
  localparam logic [11:0] UnmappedAddress = 12'hFFC;

  // Control outputs, one bit each in the masks below
  localparam int NumControls = 8;
  localparam string ControlNames[NumControls] = '{
      "pready_o",
      "pslverr_o",
      "tvalid_o",
      "tlast_o",
      "irq_o",
      "dac_en_o",
      "dac_unit_o",
      "safe_state_o"
  };

  logic        clk = 1'b0;
  logic        rst_n;
  logic        adc_strobe = 1'b0;
  logic [35:0] adc_data = '0;
  logic        pps = 1'b0;
  logic        odo_pulse = 1'b0;
  logic        psel = 1'b0;
  logic        penable = 1'b0;
  logic        pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [ 3:0] pstrb = '0;
  logic [ 2:0] pprot = '0;
  logic        tready = 1'b1;

  wire         pready;
  wire  [31:0] prdata;
  wire         pslverr;
  wire         tvalid;
  wire  [63:0] tdata;
  wire         tlast;
  wire         irq;
  wire         dac_en;
  wire  [14:0] dac_unit;
  wire         safe_state;

  int          passed = 0;
  int          failed = 0;
  int          cycle = 0;

  qf_top u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .adc_strobe_i(adc_strobe),
      .adc_data_i  (adc_data),
      .pps_i       (pps),
      .odo_pulse_i (odo_pulse),
      .psel_i      (psel),
      .penable_i   (penable),
      .pwrite_i    (pwrite),
      .paddr_i     (paddr),
      .pwdata_i    (pwdata),
      .pstrb_i     (pstrb),
      .pprot_i     (pprot),
      .pready_o    (pready),
      .prdata_o    (prdata),
      .pslverr_o   (pslverr),
      .tvalid_o    (tvalid),
      .tready_i    (tready),
      .tdata_o     (tdata),
      .tlast_o     (tlast),
      .irq_o       (irq),
      .dac_en_o    (dac_en),
      .dac_unit_o  (dac_unit),
      .safe_state_o(safe_state)
  );

  always #(Period / 2) clk = ~clk;

  function automatic void check(bit condition, string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("gate: FAIL: %s", message);
    end
  endfunction

  // Mask of the control outputs that hold an X or Z now
  function automatic logic [NumControls-1:0] unknown_controls();
    return {
      $isunknown(safe_state),
      $isunknown(dac_unit),
      $isunknown(dac_en),
      $isunknown(irq),
      $isunknown(tlast),
      $isunknown(tvalid),
      $isunknown(pslverr),
      $isunknown(pready)
    };
  endfunction

  function automatic string control_values();
    return $sformatf(
        "pready %b pslverr %b tvalid %b tlast %b irq %b dac_en %b dac_unit %b safe_state %b",
        pready,
        pslverr,
        tvalid,
        tlast,
        irq,
        dac_en,
        dac_unit,
        safe_state
    );
  endfunction

  function automatic string state_name(logic [63:0] value);
    return $isunknown(value) ? "unknown" : "known";
  endfunction

  // Step to the next falling edge, where the inputs change
  task automatic next_cycle();
    @(posedge clk);
    @(negedge clk);
    cycle++;
  endtask

  // Collect the control outputs that were unknown in the current phase
  logic [NumControls-1:0] seen_unknown = '0;
  int first_unknown[NumControls];
  int phase_cycles = 0;
  bit stream_unknown = 1'b0;
  logic [NumControls-1:0] first_cycle_unknown = '1;

  // Sample a quarter period after the inputs change, once the zero-delay cells have settled
  always @(negedge clk) begin
    logic [NumControls-1:0] unknown;
    #(Period / 4);
    if (rst_n !== 1'bx) begin
      unknown = unknown_controls();
      for (int bit_index = 0; bit_index < NumControls; bit_index++) begin
        if (unknown[bit_index] && !seen_unknown[bit_index]) first_unknown[bit_index] = cycle;
      end
      seen_unknown |= unknown;
      if (cycle == 0) first_cycle_unknown = unknown;
      if (tvalid === 1'b1 && $isunknown(tdata)) stream_unknown = 1'b1;
      phase_cycles++;
    end
  end

  // Judge the phase that ends here, one check per control output
  task automatic close_phase(string phase);
    for (int bit_index = 0; bit_index < NumControls; bit_index++) begin
      string message;
      message = $sformatf("%s: %s unknown from cycle %0d", phase, ControlNames[bit_index],
                          first_unknown[bit_index]);
      check(!seen_unknown[bit_index], message);
    end
    check(!stream_unknown, $sformatf("%s: tdata unknown while tvalid is high", phase));
    $display("gate: %s, %0d cycles, now %s", phase, phase_cycles, control_values());
    seen_unknown   = '0;
    stream_unknown = 1'b0;
    phase_cycles   = 0;
  endtask

  // Read one register, checking the handshake for X on the way
  task automatic apb_read(input logic [11:0] address, output logic [31:0] data, output logic error,
                          output bit answered);
    answered = 1'b0;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = address;
    next_cycle();
    penable = 1'b1;
    for (int wait_index = 0; wait_index < WaitLimit; wait_index++) begin
      if ($isunknown(pready)) begin
        check(1'b0, $sformatf("read of 0x%03h: pready unknown in cycle %0d", address, cycle));
        break;
      end
      if (pready) begin
        data = prdata;
        error = pslverr;
        answered = 1'b1;
        break;
      end
      next_cycle();
    end
    next_cycle();
    psel = 1'b0;
    penable = 1'b0;
    if (!answered) check(1'b0, $sformatf("read of 0x%03h not answered", address));
  endtask

  initial begin
    logic [31:0] data;
    logic error;
    bit answered;

    // Confirm the run starts from X, then pull the reset pin low before the first edge
    $display("gate: netlist from X, clock period %.3f ns", Period);
    #(Period / 8);
    $display("gate: before reset, %s", control_values());
    check(unknown_controls() != '0,
          "control outputs known before reset, so the run did not start from X");
    #(Period / 8);
    rst_n = 1'b0;
    cycle = -ResetCycles - ReleaseCycles;
    @(negedge clk);

    // Hold the pin low with the clock running
    repeat (ResetCycles - 1) next_cycle();
    #(Period * 3 / 8);
    close_phase("reset pin low");
    check(pready === 1'b0 && tvalid === 1'b0 && irq === 1'b0, $sformatf(
          "outputs active in reset: %s", control_values()));
    check(safe_state === 1'b1, "safe state not high in reset");
    check(dac_en === 1'b0 && dac_unit === '0, "self-test DAC driven in reset");

    // Release the pin between edges and let the synchronizer run
    next_cycle();
    rst_n = 1'b1;
    repeat (ReleaseCycles - 1) next_cycle();
    #(Period * 3 / 8);
    close_phase("release cycles");

    // Start a read of the identity register in the first cycle out of reset
    next_cycle();
    $display("gate: cycle %0d, the first after reset: %s", cycle, control_values());
    $display("gate: prdata %s, tdata %s in the first cycle after reset", state_name(prdata),
             state_name(tdata));
    apb_read(IdAddress, data, error, answered);
    $display("gate: ID reads %h, pslverr %b", data, error);
    if (answered) begin
      check(!$isunknown(data) && !$isunknown(error), $sformatf(
            "ID read: prdata %h pslverr %b", data, error));
      check(data === IdValue && error === 1'b0, $sformatf(
            "ID reads %h pslverr %b, expected %h", data, error, IdValue));
    end

    // Check that an unmapped address answers with a known error
    apb_read(UnmappedAddress, data, error, answered);
    $display("gate: 0x%03h reads %h, pslverr %b", UnmappedAddress, data, error);
    if (answered) begin
      check(error === 1'b1 && data === '0, $sformatf(
            "read of 0x%03h: prdata %h pslverr %b", UnmappedAddress, data, error));
    end
    #(Period * 3 / 8);
    close_phase("reads after reset");
    for (int bit_index = 0; bit_index < NumControls; bit_index++) begin
      check(!first_cycle_unknown[bit_index], $sformatf(
            "first cycle after reset: %s unknown", ControlNames[bit_index]));
    end

    // Stay idle and watch the outputs
    repeat (IdleCycles) next_cycle();
    #(Period * 3 / 8);
    close_phase("idle");

    // Run the ADC strobe on zero samples, so that the sample path is clocked as well
    for (int i = 0; i < StrobeCycles; i++) begin
      next_cycle();
      adc_strobe = (i % CyclesPerStrobe) == 0;
    end
    next_cycle();
    adc_strobe = 1'b0;
    #(Period * 3 / 8);
    close_phase("ADC strobes on zero samples");

    if (failed != 0) $error("gate: %0d checks failed", failed);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
