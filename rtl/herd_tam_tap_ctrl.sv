// herd_tam_tap controller: TCK edge detection on clk, the reset condition, the
// 16-state IEEE 1149.1 state graph, its capture/shift/update strobes and WRSTN.
module herd_tam_tap_ctrl
  import herd_tam_tap_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    // Synchronised pins
    input  logic       sync_ctrl_tck_i,
    input  logic       sync_ctrl_tms_i,
    input  logic       sync_ctrl_trst_n_i,
    // Controller state and step strobes (high in the clock before the step
    // edge, so every unit acts at that edge)
    output tap_state_e ctrl_state_o,
    output logic       ctrl_reset_o,
    output logic       ctrl_fall_o,
    output logic       ctrl_capture_ir_o,
    output logic       ctrl_shift_ir_o,
    output logic       ctrl_update_ir_o,
    output logic       ctrl_capture_dr_o,
    output logic       ctrl_shift_dr_o,
    output logic       ctrl_update_dr_o,
    // Wrapper reset: low exactly while the state is Test-Logic-Reset
    output logic       ctrl_wrstn_o
);

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------
  logic       tck_prev_q;
  logic       trst_n_prev_q;
  logic       tap_reset;
  logic       tck_rise;
  logic       tck_fall;
  tap_state_e tap_state_q;
  tap_state_e tap_state_d;
  tap_state_e tap_next_tms0;
  tap_state_e tap_next_tms1;
  tap_state_e tap_state_next;
  logic       tap_wrstn_q;

  // ---------------------------------------------------------------------------
  // Edge detection and reset condition
  // ---------------------------------------------------------------------------
  // The reset condition holds one clock past the synchronised TRST_N release,
  // the clock in which tck_prev_q catches up with a TCK that was high during
  // reset, so a TCK pin high at reset release gives no rising strobe.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tck_prev_q    <= 1'b0;
      trst_n_prev_q <= 1'b0;
    end else begin
      tck_prev_q    <= sync_ctrl_tck_i;
      trst_n_prev_q <= sync_ctrl_trst_n_i;
    end
  end

  assign tap_reset = ~(sync_ctrl_trst_n_i & trst_n_prev_q);
  assign tck_rise  = sync_ctrl_tck_i & ~tck_prev_q & ~tap_reset;
  assign tck_fall  = ~sync_ctrl_tck_i & tck_prev_q & ~tap_reset;

  // ---------------------------------------------------------------------------
  // State graph
  // ---------------------------------------------------------------------------
  // Two tables: the successor for TMS low and the successor for TMS high.
  always_comb begin
    unique case (tap_state_q)
      TAP_RESET:      tap_next_tms0 = TAP_IDLE;
      TAP_IDLE:       tap_next_tms0 = TAP_IDLE;
      TAP_SELECT_DR:  tap_next_tms0 = TAP_CAPTURE_DR;
      TAP_CAPTURE_DR: tap_next_tms0 = TAP_SHIFT_DR;
      TAP_SHIFT_DR:   tap_next_tms0 = TAP_SHIFT_DR;
      TAP_EXIT1_DR:   tap_next_tms0 = TAP_PAUSE_DR;
      TAP_PAUSE_DR:   tap_next_tms0 = TAP_PAUSE_DR;
      TAP_EXIT2_DR:   tap_next_tms0 = TAP_SHIFT_DR;
      TAP_UPDATE_DR:  tap_next_tms0 = TAP_IDLE;
      TAP_SELECT_IR:  tap_next_tms0 = TAP_CAPTURE_IR;
      TAP_CAPTURE_IR: tap_next_tms0 = TAP_SHIFT_IR;
      TAP_SHIFT_IR:   tap_next_tms0 = TAP_SHIFT_IR;
      TAP_EXIT1_IR:   tap_next_tms0 = TAP_PAUSE_IR;
      TAP_PAUSE_IR:   tap_next_tms0 = TAP_PAUSE_IR;
      TAP_EXIT2_IR:   tap_next_tms0 = TAP_SHIFT_IR;
      TAP_UPDATE_IR:  tap_next_tms0 = TAP_IDLE;
      default:        tap_next_tms0 = TAP_RESET;
    endcase
  end

  always_comb begin
    unique case (tap_state_q)
      TAP_RESET:      tap_next_tms1 = TAP_RESET;
      TAP_IDLE:       tap_next_tms1 = TAP_SELECT_DR;
      TAP_SELECT_DR:  tap_next_tms1 = TAP_SELECT_IR;
      TAP_CAPTURE_DR: tap_next_tms1 = TAP_EXIT1_DR;
      TAP_SHIFT_DR:   tap_next_tms1 = TAP_EXIT1_DR;
      TAP_EXIT1_DR:   tap_next_tms1 = TAP_UPDATE_DR;
      TAP_PAUSE_DR:   tap_next_tms1 = TAP_EXIT2_DR;
      TAP_EXIT2_DR:   tap_next_tms1 = TAP_UPDATE_DR;
      TAP_UPDATE_DR:  tap_next_tms1 = TAP_SELECT_DR;
      TAP_SELECT_IR:  tap_next_tms1 = TAP_RESET;
      TAP_CAPTURE_IR: tap_next_tms1 = TAP_EXIT1_IR;
      TAP_SHIFT_IR:   tap_next_tms1 = TAP_EXIT1_IR;
      TAP_EXIT1_IR:   tap_next_tms1 = TAP_UPDATE_IR;
      TAP_PAUSE_IR:   tap_next_tms1 = TAP_EXIT2_IR;
      TAP_EXIT2_IR:   tap_next_tms1 = TAP_UPDATE_IR;
      TAP_UPDATE_IR:  tap_next_tms1 = TAP_SELECT_DR;
      default:        tap_next_tms1 = TAP_RESET;
    endcase
  end

  always_comb begin
    if (sync_ctrl_tms_i) begin
      tap_state_next = tap_next_tms1;
    end else begin
      tap_state_next = tap_next_tms0;
    end
  end

  always_comb begin
    if (tap_reset) begin
      tap_state_d = TAP_RESET;
    end else if (tck_rise) begin
      tap_state_d = tap_state_next;
    end else begin
      tap_state_d = tap_state_q;
    end
  end

  // WRSTN is loaded from the next state, so it is low in exactly the clocks
  // in which the state register holds Test-Logic-Reset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_state_q <= TAP_RESET;
      tap_wrstn_q <= 1'b0;
    end else begin
      tap_state_q <= tap_state_d;
      tap_wrstn_q <= (tap_state_d != TAP_RESET);
    end
  end

  // ---------------------------------------------------------------------------
  // Step strobes: capture and shift act on the state left at a rising edge,
  // update on the state held at a falling edge.
  // ---------------------------------------------------------------------------
  assign ctrl_capture_ir_o = tck_rise & (tap_state_q == TAP_CAPTURE_IR);
  assign ctrl_shift_ir_o   = tck_rise & (tap_state_q == TAP_SHIFT_IR);
  assign ctrl_update_ir_o  = tck_fall & (tap_state_q == TAP_UPDATE_IR);
  assign ctrl_capture_dr_o = tck_rise & (tap_state_q == TAP_CAPTURE_DR);
  assign ctrl_shift_dr_o   = tck_rise & (tap_state_q == TAP_SHIFT_DR);
  assign ctrl_update_dr_o  = tck_fall & (tap_state_q == TAP_UPDATE_DR);

  assign ctrl_state_o      = tap_state_q;
  assign ctrl_reset_o      = tap_reset;
  assign ctrl_fall_o       = tck_fall;
  assign ctrl_wrstn_o      = tap_wrstn_q;

endmodule
