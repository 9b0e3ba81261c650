// Testbench model of the IEEE 1149.1 TAP controller: the standard's 16 states
// and their next state for each TMS value, shared by the pin driver and the
// TAP benches.
package tap_tb_pkg;

  typedef enum logic [3:0] {
    TAP_TEST_LOGIC_RESET = 4'd0,
    TAP_RUN_TEST_IDLE    = 4'd1,
    TAP_SELECT_DR_SCAN   = 4'd2,
    TAP_CAPTURE_DR       = 4'd3,
    TAP_SHIFT_DR         = 4'd4,
    TAP_EXIT1_DR         = 4'd5,
    TAP_PAUSE_DR         = 4'd6,
    TAP_EXIT2_DR         = 4'd7,
    TAP_UPDATE_DR        = 4'd8,
    TAP_SELECT_IR_SCAN   = 4'd9,
    TAP_CAPTURE_IR       = 4'd10,
    TAP_SHIFT_IR         = 4'd11,
    TAP_EXIT1_IR         = 4'd12,
    TAP_PAUSE_IR         = 4'd13,
    TAP_EXIT2_IR         = 4'd14,
    TAP_UPDATE_IR        = 4'd15
  } tap_model_state_e;

  // The state diagram: the state after a TCK rising edge with this TMS, as
  // {next state with TMS 1, next state with TMS 0}.
  function automatic tap_model_state_e tap_next(input tap_model_state_e state, input logic tms);
    logic [7:0] pair;
    case (state)
      TAP_TEST_LOGIC_RESET: pair = {TAP_TEST_LOGIC_RESET, TAP_RUN_TEST_IDLE};
      TAP_RUN_TEST_IDLE: pair = {TAP_SELECT_DR_SCAN, TAP_RUN_TEST_IDLE};
      TAP_SELECT_DR_SCAN: pair = {TAP_SELECT_IR_SCAN, TAP_CAPTURE_DR};
      TAP_CAPTURE_DR: pair = {TAP_EXIT1_DR, TAP_SHIFT_DR};
      TAP_SHIFT_DR: pair = {TAP_EXIT1_DR, TAP_SHIFT_DR};
      TAP_EXIT1_DR: pair = {TAP_UPDATE_DR, TAP_PAUSE_DR};
      TAP_PAUSE_DR: pair = {TAP_EXIT2_DR, TAP_PAUSE_DR};
      TAP_EXIT2_DR: pair = {TAP_UPDATE_DR, TAP_SHIFT_DR};
      TAP_UPDATE_DR: pair = {TAP_SELECT_DR_SCAN, TAP_RUN_TEST_IDLE};
      TAP_SELECT_IR_SCAN: pair = {TAP_TEST_LOGIC_RESET, TAP_CAPTURE_IR};
      TAP_CAPTURE_IR: pair = {TAP_EXIT1_IR, TAP_SHIFT_IR};
      TAP_SHIFT_IR: pair = {TAP_EXIT1_IR, TAP_SHIFT_IR};
      TAP_EXIT1_IR: pair = {TAP_UPDATE_IR, TAP_PAUSE_IR};
      TAP_PAUSE_IR: pair = {TAP_EXIT2_IR, TAP_PAUSE_IR};
      TAP_EXIT2_IR: pair = {TAP_UPDATE_IR, TAP_SHIFT_IR};
      default: pair = {TAP_SELECT_DR_SCAN, TAP_RUN_TEST_IDLE};  // Update-IR
    endcase
    return tap_model_state_e'(tms ? pair[7:4] : pair[3:0]);
  endfunction

  // First TMS bit of a shortest path from state to target (distances to the
  // target relaxed over the 16 states; 0 when they are equal).
  function automatic logic tap_step_towards(input tap_model_state_e state,
                                            input tap_model_state_e target);
    int distance[16];
    tap_model_state_e cur;
    tap_model_state_e nxt;
    if (state == target) return 1'b0;
    // Distances to the target, searched backwards: a state's distance is one
    // more than the smaller distance of its two successors.
    for (int i = 0; i < 16; i++) distance[i] = 99;
    distance[target] = 0;
    for (int round = 0; round < 16; round++) begin
      for (int i = 0; i < 16; i++) begin
        cur = tap_model_state_e'(i);
        for (int tms = 0; tms < 2; tms++) begin
          nxt = tap_next(cur, 1'(tms));
          if (distance[nxt] + 1 < distance[i]) distance[i] = distance[nxt] + 1;
        end
      end
    end
    return (distance[tap_next(state, 1'b1)] < distance[tap_next(state, 1'b0)]) ? 1'b1 : 1'b0;
  endfunction

  // The state register's code for each state, from the controller table of
  // the TAP chapter, so that a bench can compare the design's state with the
  // model's at every clock.
  function automatic logic [3:0] tap_state_code(input tap_model_state_e state);
    case (state)
      TAP_TEST_LOGIC_RESET: return 4'hF;
      TAP_RUN_TEST_IDLE: return 4'hC;
      TAP_SELECT_DR_SCAN: return 4'h7;
      TAP_CAPTURE_DR: return 4'h6;
      TAP_SHIFT_DR: return 4'h2;
      TAP_EXIT1_DR: return 4'h1;
      TAP_PAUSE_DR: return 4'h3;
      TAP_EXIT2_DR: return 4'h0;
      TAP_UPDATE_DR: return 4'h5;
      TAP_SELECT_IR_SCAN: return 4'h4;
      TAP_CAPTURE_IR: return 4'hE;
      TAP_SHIFT_IR: return 4'hA;
      TAP_EXIT1_IR: return 4'h9;
      TAP_PAUSE_IR: return 4'hB;
      TAP_EXIT2_IR: return 4'h8;
      default: return 4'hD;  // Update-IR
    endcase
  endfunction

  function automatic string tap_state_name(input tap_model_state_e state);
    return state.name();
  endfunction

endpackage
