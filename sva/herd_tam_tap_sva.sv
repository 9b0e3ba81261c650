// Bound checker of herd_tam_tap: controller steps and state graph, one-clock
// enables, TDO enable, WRSTN in Test-Logic-Reset, the bridge's handshake, and
// the edges at which TDO, the selects, WSI, the pad serial input, CYC and the
// request fields may change, against steps decoded from the synchronised pins.
module herd_tam_tap_sva
  import herd_tam_pkg::*;
  import herd_tam_tap_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              rst_sync_n,
    input logic              sync_tck,
    input logic              sync_tms,
    input logic              sync_tdi,
    input logic              sync_trst_n,
    input tap_state_e        tap_state_q,
    input logic              tap_reset,
    input logic              tck_rise,
    input logic              tck_fall,
    input tap_sel_t          ir_sel,
    input logic              tdo_o,
    input logic              tdo_oe_o,
    input wsc_t              wsc_o,
    input logic              wsi_o,
    input logic              bsr_select_o,
    input logic              bsr_extest_o,
    input logic              bsr_capture_o,
    input logic              bsr_shift_o,
    input logic              bsr_update_o,
    input logic              bsr_si_o,
    input logic              ctl_cyc_o,
    input logic              ctl_stb_o,
    input logic              ctl_we_o,
    input logic       [ 7:0] ctl_adr_o,
    input logic       [31:0] ctl_dat_o,
    input logic       [ 3:0] ctl_sel_o,
    input logic              ctl_ack_i,
    input logic              ctl_err_i,
    input logic              ctl_stall_i,
    input logic              bridge_expire
);

  // ---------------------------------------------------------------------------
  // Reference state graph, written from the specification's state table
  // ---------------------------------------------------------------------------
  function automatic tap_state_e sva_next_state(tap_state_e state, logic tms);
    case (state)
      TAP_RESET:      return tms ? TAP_RESET : TAP_IDLE;
      TAP_IDLE:       return tms ? TAP_SELECT_DR : TAP_IDLE;
      TAP_SELECT_DR:  return tms ? TAP_SELECT_IR : TAP_CAPTURE_DR;
      TAP_CAPTURE_DR: return tms ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_SHIFT_DR:   return tms ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_EXIT1_DR:   return tms ? TAP_UPDATE_DR : TAP_PAUSE_DR;
      TAP_PAUSE_DR:   return tms ? TAP_EXIT2_DR : TAP_PAUSE_DR;
      TAP_EXIT2_DR:   return tms ? TAP_UPDATE_DR : TAP_SHIFT_DR;
      TAP_UPDATE_DR:  return tms ? TAP_SELECT_DR : TAP_IDLE;
      TAP_SELECT_IR:  return tms ? TAP_RESET : TAP_CAPTURE_IR;
      TAP_CAPTURE_IR: return tms ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_SHIFT_IR:   return tms ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_EXIT1_IR:   return tms ? TAP_UPDATE_IR : TAP_PAUSE_IR;
      TAP_PAUSE_IR:   return tms ? TAP_EXIT2_IR : TAP_PAUSE_IR;
      TAP_EXIT2_IR:   return tms ? TAP_UPDATE_IR : TAP_SHIFT_IR;
      default:        return tms ? TAP_SELECT_DR : TAP_IDLE;
    endcase
  endfunction

  logic sva_off;
  logic sva_in_shift;
  logic sva_tdo_window;

  // Off while either reset is low: the pin reset also covers the clocks before
  // the first edge has cleared the reset synchroniser's random initial value.
  assign sva_off = !rst_n || !rst_sync_n;

  assign sva_in_shift = (tap_state_q == TAP_SHIFT_IR) || (tap_state_q == TAP_SHIFT_DR);
  // TDO stays enabled from the falling edge in Shift-xR to the falling edge in
  // the Exit1-xR state that follows it.
  assign sva_tdo_window = sva_in_shift || (tap_state_q == TAP_EXIT1_IR) ||
      (tap_state_q == TAP_EXIT1_DR);

  // ---------------------------------------------------------------------------
  // Bridge shadow: a request accepted by the slave and not yet answered, and
  // the clocks CYC has been high
  // ---------------------------------------------------------------------------
  logic        sva_pending_q;
  logic [ 8:0] sva_cyc_clocks_q;
  logic [44:0] sva_request;

  assign sva_request = {ctl_we_o, ctl_adr_o, ctl_dat_o, ctl_sel_o};

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      sva_pending_q    <= 1'b0;
      sva_cyc_clocks_q <= '0;
    end else begin
      sva_pending_q <= ctl_cyc_o && !ctl_ack_i && !ctl_err_i && !bridge_expire &&
          (sva_pending_q || (ctl_stb_o && !ctl_stall_i));
      sva_cyc_clocks_q <= ctl_cyc_o ? (sva_cyc_clocks_q + 1'b1) : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Steps as the specification decodes them from the synchronised pins, apart
  // from the controller's own decode: a rising strobe is TCK high after low, a
  // falling one low after high, both ignored under the reset condition
  // (synchronised TRST_N low, or low in the clock before). The step count of
  // CTL_ACCESS: shifting steps since its Capture-DR, saturating at the
  // register's length.
  // ---------------------------------------------------------------------------
  localparam int unsigned SVA_STEPS_W = $clog2(CTL_DR_W + 1);
  localparam logic [SVA_STEPS_W-1:0] SVA_STEPS_FULL = SVA_STEPS_W'(CTL_DR_W);

  logic                   sva_tck_prev_q;
  logic                   sva_trst_n_prev_q;
  logic                   sva_reset_cond;
  logic                   sva_rise;
  logic                   sva_fall;
  logic [SVA_STEPS_W-1:0] sva_ctl_steps_q;
  logic                   sva_ctl_full;
  logic                   sva_issue_step;
  logic                   sva_ir_update_step;
  logic                   sva_wsi_step;
  logic                   sva_bsr_si_step;
  logic [            2:0] sva_sel_outputs;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      sva_tck_prev_q    <= 1'b0;
      sva_trst_n_prev_q <= 1'b0;
    end else begin
      sva_tck_prev_q    <= sync_tck;
      sva_trst_n_prev_q <= sync_trst_n;
    end
  end

  assign sva_reset_cond = !sync_trst_n || !sva_trst_n_prev_q;
  assign sva_rise = sync_tck && !sva_tck_prev_q && !sva_reset_cond;
  assign sva_fall = !sync_tck && sva_tck_prev_q && !sva_reset_cond;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      sva_ctl_steps_q <= '0;
    end else if (sva_rise && ir_sel.ctl && (tap_state_q == TAP_CAPTURE_DR)) begin
      sva_ctl_steps_q <= '0;
    end else if (sva_rise && ir_sel.ctl && (tap_state_q == TAP_SHIFT_DR) && !sva_ctl_full) begin
      sva_ctl_steps_q <= sva_ctl_steps_q + 1'b1;
    end
  end

  assign sva_ctl_full = (sva_ctl_steps_q == SVA_STEPS_FULL);
  // The only steps at which a transfer may issue: Update-DR under CTL_ACCESS
  // after a full register's worth of shifting steps.
  assign sva_issue_step = sva_fall && ir_sel.ctl && (tap_state_q == TAP_UPDATE_DR) && sva_ctl_full;
  assign sva_ir_update_step = sva_fall && (tap_state_q == TAP_UPDATE_IR);
  assign sva_wsi_step = sva_rise && (tap_state_q == TAP_SHIFT_DR) && ir_sel.wsp;
  assign sva_bsr_si_step = sva_rise && (tap_state_q == TAP_SHIFT_DR) && ir_sel.bsr;
  assign sva_sel_outputs = {wsc_o.select_wir, bsr_select_o, bsr_extest_o};

  // ---------------------------------------------------------------------------
  // Controller
  // ---------------------------------------------------------------------------
  a_one_strobe :
  assert property (@(posedge clk) disable iff (sva_off) !(tck_rise && tck_fall))
  else $error("tap: rising and falling strobes together");

  a_state_holds :
  assert property (@(posedge clk) disable iff (sva_off)
    (!tap_reset && !tck_rise) |=> (tap_state_q == $past(
      tap_state_q
  )))
  else $error("tap: controller state changed without a rising TCK edge");

  a_state_graph :
  assert property (@(posedge clk) disable iff (sva_off)
    (!tap_reset && tck_rise) |=> (tap_state_q == sva_next_state(
      $past(tap_state_q), $past(sync_tms)
  )))
  else $error("tap: controller step does not follow the state graph");

  a_reset_condition :
  assert property (@(posedge clk) disable iff (sva_off) tap_reset |=> (tap_state_q == TAP_RESET))
  else $error("tap: reset condition did not force Test-Logic-Reset");

  a_wrstn_in_reset_state :
  assert property (@(posedge clk) disable iff (sva_off) wsc_o.wrstn == (tap_state_q != TAP_RESET))
  else $error("tap: WRSTN not low exactly in Test-Logic-Reset");

  // ---------------------------------------------------------------------------
  // Instruction selects
  // ---------------------------------------------------------------------------
  a_sel_one_register :
  assert property (@(posedge clk) disable iff (sva_off) $onehot(
      {ir_sel.bypass, ir_sel.idcode, ir_sel.bsr, ir_sel.wsp, ir_sel.ctl}
  ))
  else $error("tap: not exactly one data register selected");

  a_sel_qualifiers :
  assert property (@(posedge clk) disable iff (sva_off)
    (!ir_sel.extest || ir_sel.bsr) && (!ir_sel.select_wir || ir_sel.wsp))
  else $error("tap: EXTEST or SelectWIR without its data register");

  a_sel_changes_at_update_ir :
  assert property (@(posedge clk) disable iff (sva_off)
    !(sva_ir_update_step || (tap_state_q == TAP_RESET)) |=> ($stable(
      ir_sel
  ) && $stable(
      sva_sel_outputs
  )))
  else $error("tap: an instruction select changed outside Update-IR and Test-Logic-Reset");

  a_idcode_in_reset :
  assert property (@(posedge clk) disable iff (sva_off)
    (tap_state_q == TAP_RESET) |=> ir_sel.idcode)
  else $error("tap: IR not IDCODE after a clock in Test-Logic-Reset");

  // ---------------------------------------------------------------------------
  // Enables: one clock each, one kind at a time, only under their instruction
  // ---------------------------------------------------------------------------
  a_wsc_one_clock :
  assert property (@(posedge clk) disable iff (sva_off)
    (wsc_o.capture_wr || wsc_o.shift_wr || wsc_o.update_wr) |=>
    !(wsc_o.capture_wr || wsc_o.shift_wr || wsc_o.update_wr))
  else $error("tap: WSC strobe longer than one clock");

  a_wsc_one_kind :
  assert property (@(posedge clk) disable iff (sva_off) $onehot0(
      {wsc_o.capture_wr, wsc_o.shift_wr, wsc_o.update_wr}
  ))
  else $error("tap: more than one WSC strobe in a clock");

  a_wsc_needs_instruction :
  assert property (@(posedge clk) disable iff (sva_off)
    (wsc_o.capture_wr || wsc_o.shift_wr || wsc_o.update_wr) |-> ir_sel.wsp)
  else $error("tap: WSC strobe without WIR_SCAN or WDR_SCAN");

  a_select_wir_only_wir_scan :
  assert property (@(posedge clk) disable iff (sva_off)
    wsc_o.select_wir |-> (ir_sel.wsp && ir_sel.select_wir))
  else $error("tap: SelectWIR high without WIR_SCAN");

  a_bsr_one_clock :
  assert property (@(posedge clk) disable iff (sva_off)
    (bsr_capture_o || bsr_shift_o || bsr_update_o) |=>
    !(bsr_capture_o || bsr_shift_o || bsr_update_o))
  else $error("tap: pad register enable longer than one clock");

  a_bsr_one_kind :
  assert property (@(posedge clk) disable iff (sva_off) $onehot0(
      {bsr_capture_o, bsr_shift_o, bsr_update_o}
  ))
  else $error("tap: more than one pad register enable in a clock");

  a_bsr_needs_instruction :
  assert property (@(posedge clk) disable iff (sva_off)
    (bsr_capture_o || bsr_shift_o || bsr_update_o || bsr_extest_o) |-> bsr_select_o)
  else $error("tap: pad register enable without SAMPLE/PRELOAD or EXTEST");

  // WSI and the pad serial input load the synchronised TDI at a shifting step
  // under their instructions and hold otherwise.
  a_wsi_changes_at_shift :
  assert property (@(posedge clk) disable iff (sva_off) !sva_wsi_step |=> $stable(wsi_o))
  else $error("tap: wsi_o changed without a shifting step under WIR_SCAN or WDR_SCAN");

  a_wsi_loads_tdi :
  assert property (@(posedge clk) disable iff (sva_off) sva_wsi_step |=> (wsi_o == $past(sync_tdi)))
  else $error("tap: wsi_o did not load TDI at a shifting step");

  a_bsr_si_changes_at_shift :
  assert property (@(posedge clk) disable iff (sva_off) !sva_bsr_si_step |=> $stable(bsr_si_o))
  else $error("tap: bsr_si_o changed without a shifting step under SAMPLE/PRELOAD or EXTEST");

  a_bsr_si_loads_tdi :
  assert property (@(posedge clk) disable iff (sva_off) sva_bsr_si_step |=> (bsr_si_o == $past(
      sync_tdi
  )))
  else $error("tap: bsr_si_o did not load TDI at a shifting step");

  // ---------------------------------------------------------------------------
  // TDO
  // ---------------------------------------------------------------------------
  a_tdo_oe_window :
  assert property (@(posedge clk) disable iff (sva_off) tdo_oe_o |-> sva_tdo_window)
  else $error("tap: TDO enabled outside Shift-xR and the Exit1-xR after it");

  a_tdo_oe_at_fall :
  assert property (@(posedge clk) disable iff (sva_off) tck_fall |=> (tdo_oe_o == $past(
      sva_in_shift
  )))
  else $error("tap: TDO enable not set by the state at the falling edge");

  a_tdo_zero_disabled :
  assert property (@(posedge clk) disable iff (sva_off) !tdo_oe_o |-> !tdo_o)
  else $error("tap: TDO not 0 while disabled");

  a_tdo_changes_at_fall :
  assert property (@(posedge clk) disable iff (sva_off) !(sva_fall || sva_reset_cond) |=> $stable(
      {tdo_o, tdo_oe_o}
  ))
  else $error("tap: TDO or its enable changed without a falling step or the reset condition");

  a_tdo_off_in_reset :
  assert property (@(posedge clk) disable iff (sva_off) tap_reset |=> !tdo_oe_o)
  else $error("tap: TDO enabled after the reset condition");

  // ---------------------------------------------------------------------------
  // Wishbone master
  // ---------------------------------------------------------------------------
  a_stb_needs_cyc :
  assert property (@(posedge clk) disable iff (sva_off) ctl_stb_o |-> ctl_cyc_o)
  else $error("tap bridge: STB without CYC");

  a_no_stb_while_pending :
  assert property (@(posedge clk) disable iff (sva_off) ctl_stb_o |-> !sva_pending_q)
  else $error("tap bridge: STB while an earlier request is pending");

  a_cyc_while_pending :
  assert property (@(posedge clk) disable iff (sva_off) sva_pending_q |-> ctl_cyc_o)
  else $error("tap bridge: CYC low while a request is pending");

  a_cyc_needs_request :
  assert property (@(posedge clk) disable iff (sva_off) ctl_cyc_o |-> (ctl_stb_o || sva_pending_q))
  else $error("tap bridge: CYC high with no request presented or pending");

  a_stb_held_stalled :
  assert property (@(posedge clk) disable iff (sva_off)
    (ctl_stb_o && ctl_stall_i && !ctl_ack_i && !ctl_err_i && !bridge_expire) |=> ctl_stb_o)
  else $error("tap bridge: STB dropped while stalled");

  // CYC high in this clock and the one before it, by the shadow count.
  a_request_stable :
  assert property (@(posedge clk) disable iff (sva_off)
    (ctl_cyc_o && (sva_cyc_clocks_q != '0)) |-> $stable(
      sva_request
  ))
  else $error("tap bridge: request changed during its cycle");

  // CYC rises only after an Update-DR step of a full CTL_ACCESS register.
  a_cyc_rises_at_issue :
  assert property (@(posedge clk) disable iff (sva_off)
    (!ctl_cyc_o && !sva_issue_step) |=> !ctl_cyc_o)
  else $error("tap bridge: CYC rose without an Update-DR step after 46 shifting steps");

  // The request fields load at an issue and hold until the next: they change
  // only with CYC rising, after such a step found the bridge idle.
  a_request_changes_at_issue :
  assert property (@(posedge clk) disable iff (sva_off) !(sva_issue_step && !ctl_cyc_o) |=> $stable(
      sva_request
  ))
  else $error("tap bridge: request fields changed outside an issue step");

  a_request_changes_with_cyc :
  assert property (@(posedge clk) disable iff (sva_off) $changed(sva_request) |-> $rose(ctl_cyc_o))
  else $error("tap bridge: request fields changed without CYC rising");

  a_cyc_bounded :
  assert property (@(posedge clk) disable iff (sva_off)
    ctl_cyc_o |-> (sva_cyc_clocks_q < 9'(CTL_TIMEOUT_CLOCKS)))
  else $error("tap bridge: CYC high longer than the no-response limit");

endmodule

bind herd_tam_tap herd_tam_tap_sva u_herd_tam_tap_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .rst_sync_n   (rst_sync_n),
    .sync_tck     (sync_tck),
    .sync_tms     (sync_tms),
    .sync_tdi     (sync_tdi),
    .sync_trst_n  (sync_trst_n),
    .tap_state_q  (ctrl_state),
    .tap_reset    (ctrl_reset),
    .tck_rise     (u_ctrl.tck_rise),
    .tck_fall     (ctrl_fall),
    .ir_sel       (ir_sel),
    .tdo_o        (tdo_o),
    .tdo_oe_o     (tdo_oe_o),
    .wsc_o        (wsc_o),
    .wsi_o        (wsi_o),
    .bsr_select_o (bsr_select_o),
    .bsr_extest_o (bsr_extest_o),
    .bsr_capture_o(bsr_capture_o),
    .bsr_shift_o  (bsr_shift_o),
    .bsr_update_o (bsr_update_o),
    .bsr_si_o     (bsr_si_o),
    .ctl_cyc_o    (ctl_cyc_o),
    .ctl_stb_o    (ctl_stb_o),
    .ctl_we_o     (ctl_we_o),
    .ctl_adr_o    (ctl_adr_o),
    .ctl_dat_o    (ctl_dat_o),
    .ctl_sel_o    (ctl_sel_o),
    .ctl_ack_i    (ctl_ack_i),
    .ctl_err_i    (ctl_err_i),
    .ctl_stall_i  (ctl_stall_i),
    .bridge_expire(u_bridge.bridge_expire)
);
