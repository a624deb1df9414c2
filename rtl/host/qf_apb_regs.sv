// APB4 register block

module qf_apb_regs #(
    parameter type cfg_t = qf_pkg::qf_cfg_t,
    parameter type status_t = qf_pkg::qf_status_t,
    parameter type ctrl_t = qf_pkg::qf_host_ctrl_t
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    // APB4 target
    input  logic                    psel_i,
    input  logic                    penable_i,
    input  logic                    pwrite_i,
    input  logic             [11:0] paddr_i,
    input  logic             [31:0] pwdata_i,
    input  logic             [ 3:0] pstrb_i,
    input  logic             [ 2:0] pprot_i,
    output logic                    pready_o,
    output logic             [31:0] prdata_o,
    output logic                    pslverr_o,
    // Apply gate
    input  logic                    passage_active_i,
    input  logic                    selftest_active_i,
    // Observed state
    input  qf_pkg::qf_time_t        time_i,
    input  status_t                 status_i,
    input  logic             [ 3:0] slots_used_i,
    input  logic             [15:0] seq_next_i,
    input  logic                    ev_record_i,
    input  logic                    ev_drop_i,
    // Results
    output logic                    irq_o,
    output cfg_t                    cfg_o,
    output logic                    cfg_load_o,
    output ctrl_t                   ctrl_o
);

  import qf_pkg::*;

  localparam logic [31:0] IdValue = 32'h5146_4254;
  localparam logic [31:0] VersionValue = 32'h0001_0000;

  // Host registers
  localparam logic [11:0] AddrId = 12'h000;
  localparam logic [11:0] AddrVersion = 12'h004;
  localparam logic [11:0] AddrCtrl = 12'h008;
  localparam logic [11:0] AddrCfgStatus = 12'h00C;
  localparam logic [11:0] AddrIrqStatus = 12'h010;
  localparam logic [11:0] AddrIrqEnable = 12'h014;
  localparam logic [11:0] AddrBufStatus = 12'h020;
  localparam logic [11:0] AddrRecSeq = 12'h024;
  localparam logic [11:0] AddrTimeLo = 12'h030;
  localparam logic [11:0] AddrTimeHi = 12'h034;

  localparam logic [11:0] AddrFault = 12'h040;

  localparam int unsigned BufOverflowBit = 8;
  localparam int unsigned CtrlSelfTestBit = 1;

  cfg_t shadow_q;
  cfg_t shadow_d;
  cfg_t applied;
  cfg_t active_q;
  logic pending_q;
  logic load_q;
  logic pready_q;
  logic [31:0] prdata_q;
  logic pslverr_q;
  logic [31:0] time_high_q;
  logic [IrqCauses-1:0] irq_status_q;
  logic [IrqCauses-1:0] irq_enable_q;
  logic irq_q;
  logic overflow_q;
  logic [15:0] lost_q;

  logic [11:0] addr;
  logic capture;
  logic access;
  logic write;
  logic [31:0] strobe_mask;
  logic [31:0] write_ones;

  logic cfg_hit;
  logic [31:0] cfg_image;
  logic status_hit;
  logic [31:0] status_image;
  logic host_hit;
  logic host_writable;
  logic [31:0] host_image;
  logic mapped;
  logic writable;
  logic error;

  logic apply_write;
  logic apply_take;
  logic cfg_match;
  logic [IrqCauses-1:0] irq_set;
  logic [IrqCauses-1:0] irq_clear;
  logic irq_enable_write;
  logic overflow_clear;
  ctrl_t ctrl_q;

  assign addr = paddr_i;

  // Protection attributes carry no meaning here
  logic unused_prot;
  assign unused_prot = ^pprot_i;

  // Capture read data in the setup phase, and again in a wait state after reset
  assign capture = psel_i && !(penable_i && pready_q);
  assign access = psel_i && penable_i && pready_q;
  assign write = access && pwrite_i && !pslverr_q;

  assign strobe_mask = {{8{pstrb_i[3]}}, {8{pstrb_i[2]}}, {8{pstrb_i[1]}}, {8{pstrb_i[0]}}};
  assign write_ones = pwdata_i & strobe_mask;

  // Shadow configuration and status images
  qf_reg_config #(
      .cfg_t(cfg_t)
  ) u_config (
      .addr_i       (addr),
      .shadow_i     (shadow_q),
      .write_i      (write),
      .strobe_mask_i(strobe_mask),
      .write_ones_i (write_ones),
      .hit_o        (cfg_hit),
      .image_o      (cfg_image),
      .shadow_o     (shadow_d)
  );

  qf_reg_status #(
      .status_t(status_t)
  ) u_status (
      .addr_i  (addr),
      .status_i(status_i),
      .hit_o   (status_hit),
      .image_o (status_image)
  );

  // Load the abort hold no higher than the entry hold
  always_comb begin
    applied = shadow_q;
    if (shadow_q.inj.abort_hold > shadow_q.pass.entry_hold) begin
      applied.inj.abort_hold = shadow_q.pass.entry_hold;
    end
  end

  // Read image of the host registers
  assign cfg_match = (applied == active_q);

  always_comb begin
    host_hit      = 1'b1;
    host_writable = 1'b0;
    host_image    = '0;
    case (addr)
      AddrId: host_image = IdValue;
      AddrVersion: host_image = VersionValue;
      AddrCtrl: begin
        host_writable = 1'b1;
        host_image[0] = pending_q;
      end
      AddrCfgStatus: begin
        host_image[0] = pending_q;
        host_image[1] = cfg_match;
      end
      AddrIrqStatus: begin
        host_writable = 1'b1;
        host_image[IrqCauses-1:0] = irq_status_q;
      end
      AddrIrqEnable: begin
        host_writable = 1'b1;
        host_image[IrqCauses-1:0] = irq_enable_q;
      end
      AddrBufStatus: begin
        host_writable = 1'b1;
        host_image[3:0] = slots_used_i;
        host_image[BufOverflowBit] = overflow_q;
        host_image[31:16] = lost_q;
      end
      AddrRecSeq: host_image[15:0] = seq_next_i;
      AddrTimeLo: host_image = time_i[31:0];
      AddrTimeHi: host_image = time_high_q;
      AddrFault: begin
        host_writable = 1'b1;
        host_image = status_i.mon.fault;
      end
      default: host_hit = 1'b0;
    endcase
  end

  // Decode errors in the setup phase
  assign mapped = (cfg_hit || status_hit || host_hit) && (paddr_i[1:0] == 2'b00);
  assign writable = cfg_hit || host_writable;
  assign error = !mapped || (pwrite_i && !writable);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q  <= 1'b0;
      prdata_q  <= '0;
      pslverr_q <= 1'b0;
    end else begin
      pready_q <= 1'b1;
      if (capture) begin
        prdata_q  <= (pwrite_i || error) ? '0 : (cfg_image | status_image | host_image);
        pslverr_q <= error;
      end else if (access) begin
        prdata_q  <= '0;
        pslverr_q <= 1'b0;
      end
    end
  end

  assign pready_o  = pready_q;
  assign prdata_o  = prdata_q;
  assign pslverr_o = pslverr_q;

  // Latch the high word of the time on a read of the low word
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_high_q <= '0;
    end else if (capture && !pwrite_i && addr == AddrTimeLo) begin
      time_high_q <= time_i[63:32];
    end
  end

  // Hold the apply request until no passage or self-test runs
  assign apply_write = write && addr == AddrCtrl && write_ones[0];
  assign apply_take  = pending_q && !passage_active_i && !selftest_active_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q  <= CfgReset;
      active_q  <= CfgReset;
      pending_q <= 1'b0;
      load_q    <= 1'b0;
    end else begin
      shadow_q <= shadow_d;
      load_q   <= apply_take;
      if (apply_take) begin
        active_q <= applied;
      end
      if (apply_write) begin
        pending_q <= 1'b1;
      end else if (apply_take) begin
        pending_q <= 1'b0;
      end
    end
  end

  assign cfg_o = active_q;
  assign cfg_load_o = load_q;

  // Latch interrupt causes, a new event wins over a clear
  always_comb begin
    irq_set = '0;
    irq_set[IrqRecord] = ev_record_i;
    irq_set[IrqOverflow] = ev_drop_i;
    irq_set[IrqReject] = status_i.vote.ev_reject;
    irq_set[IrqPps] = status_i.tb.ev_pps_fault;
    irq_set[IrqSelfTestOutside] = status_i.vote.ev_selftest_outside;
    irq_set[IrqPassage] = status_i.pass.ev_passage;
    irq_set[IrqFault] = status_i.mon.ev_fault;
    irq_set[IrqSelfTest] = status_i.inj.ev_done | status_i.inj.ev_abort;
    for (int unsigned c = 0; c < NumChannels; c++) begin
      irq_set[IrqAdcFault] |= status_i.fe[c].ev_fault;
      irq_set[IrqLockLoss] |= status_i.cr[c].ev_lock_loss | status_i.st[c].ev_lock_loss;
    end
  end

  assign irq_clear = (write && addr == AddrIrqStatus) ? write_ones[IrqCauses-1:0] : '0;
  assign overflow_clear = write && addr == AddrBufStatus && write_ones[BufOverflowBit];

  // Keep the interrupt mask outside the shadow, so a write acts at once even while a long
  // passage holds the apply back
  assign irq_enable_write = write && addr == AddrIrqEnable;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q        <= 1'b0;
      overflow_q   <= 1'b0;
      lost_q       <= '0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      if (irq_enable_write) begin
        irq_enable_q <= (irq_enable_q & ~strobe_mask[IrqCauses-1:0]) | write_ones[IrqCauses-1:0];
      end
      irq_q      <= |(irq_status_q & irq_enable_q);
      overflow_q <= (overflow_q && !overflow_clear) || ev_drop_i;
      if (ev_drop_i && lost_q != '1) begin
        lost_q <= lost_q + 1'b1;
      end
    end
  end

  assign irq_o = irq_q;

  // Pass self-test requests and fault clears on as one-cycle pulses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q <= '0;
    end else begin
      ctrl_q.selftest_request <= write && addr == AddrCtrl && write_ones[CtrlSelfTestBit];
      ctrl_q.fault_clear <= (write && addr == AddrFault) ? write_ones : '0;
    end
  end

  assign ctrl_o = ctrl_q;

  // APB4 protocol
  a_penable_after_setup :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      psel_i && !penable_i |=> psel_i && penable_i);

  a_addr_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      psel_i && !(penable_i && pready_q) |=> $stable(
      paddr_i
  ) && $stable(
      pwrite_i
  ));

  a_no_error_without_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pslverr_o |-> psel_i && penable_i);

  // The active abort hold never exceeds the active entry hold
  a_abort_within_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      active_q.inj.abort_hold <= active_q.pass.entry_hold);

  // One load pulse per load, and no change of the active configuration without it
  a_load_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apply_take |=> cfg_load_o);

  a_load_only_after_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !apply_take |=> !cfg_load_o);

  a_active_with_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$stable(active_q) |-> cfg_load_o);

  // Configuration changes only outside a passage or self-test
  a_active_gated :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      passage_active_i || selftest_active_i |=> $stable(
      active_q
  ));

endmodule
