// Pin-level IEEE 1149.1 tester for the TAP benches: drives TCK, TMS, TDI and
// TRST_N from the system clock with programmable TCK phases, follows the
// standard's state diagram and returns the TDO bits of IR and DR scans. One
// process of its own runs every command; the benches' tasks post a command
// and wait for it, so that a simulator that inlines tasks copies a few lines
// per call, not the pin sequence.
module tap_pin_driver #(
    parameter int MAX_BITS = 512
) (
    input  logic clk,
    output logic tck_o,
    output logic tms_o,
    output logic tdi_o,
    output logic trst_n_o,
    input  logic tdo_i,
    input  logic tdo_en_i
);
  import tap_tb_pkg::*;

  // TCK phases in clk periods: each phase lasts phase_min clocks, or a
  // number drawn in [phase_min, phase_max] when phase_max is larger.
  int phase_min = 2;
  int phase_max = 2;
  // Fixed low and high phases (clocks) when nonzero, for an asymmetric TCK.
  int low_fixed = 0;
  int high_fixed = 0;
  // TDO strobed just before the rising TCK edge, as the next device of a
  // board chain or a probe that samples at the rising edge takes it, instead
  // of at the end of the high phase.
  bit strobe_at_rise = 1'b0;
  // Pins change this many time units after a clk rising edge, away from it.
  int pin_skew = 1;
  // The chapter's pin timing guarantees TMS and TDI only from the rising TCK
  // edge to one clk period after it. With hold_noise they take random values
  // from then until the falling edge; with setup_noise they are random from
  // the falling edge and take their values with the rising edge itself.
  bit hold_noise = 1'b0;
  bit setup_noise = 1'b0;

  tap_model_state_e state = TAP_TEST_LOGIC_RESET;
  longint tck_rise_count = 0;
  longint tck_fall_count = 0;
  // Pin edges in clk edges, for the benches' timing checks.
  longint clk_edges = 0;
  longint last_rise_edge = 0;
  longint last_fall_edge = 0;
  logic last_tdo = 1'b0;
  logic last_tdo_en = 1'b0;
  logic [MAX_BITS-1:0] scan_tdo;

  always @(posedge clk) clk_edges <= clk_edges + 1;

  initial begin
    tck_o = 1'b0;
    tms_o = 1'b1;
    tdi_o = 1'b0;
    trst_n_o = 1'b1;
    scan_tdo = '0;
  end

  typedef enum int {
    OP_CYCLE,
    OP_GOTO,
    OP_TMS_RESET,
    OP_TRST,
    OP_SCAN,
    OP_IDLE
  } drv_op_e;

  drv_op_e cmd_op = OP_IDLE;
  int cmd_seq = 0;
  int done_seq = 0;
  logic cmd_tms = 1'b0;
  logic cmd_tdi = 1'b0;
  int cmd_clocks = 0;
  tap_model_state_e cmd_target = TAP_TEST_LOGIC_RESET;
  bit cmd_ir = 1'b0;
  int cmd_length = 0;
  logic [MAX_BITS-1:0] cmd_data = '0;
  int cmd_pause_after = 0;
  int cmd_pause_tcks = 0;
  logic rsp_tdo = 1'b0;

  function automatic int draw_phase();
    if (phase_max > phase_min) return int'($urandom_range(phase_max, phase_min));
    return phase_min;
  endfunction

  task automatic after_edge();
    @(posedge clk);
    #(pin_skew);
  endtask

  // One TCK period: the falling edge with the new TMS and TDI, the low phase,
  // the rising edge (where the TAP samples TMS and TDI), the high phase. The
  // model state advances at the rising edge. TDO is strobed at the end of the
  // high phase, just before the next falling edge: the TAP updates TDO 2 to 3
  // clocks after a falling edge, so at clk / 4 the bit is not yet valid at
  // the rising edge that follows it.
  task automatic do_cycle(input logic tms, input logic tdi, output logic tdo);
    int low;
    int high;
    low  = (low_fixed > 0) ? low_fixed : draw_phase();
    high = (high_fixed > 0) ? high_fixed : draw_phase();
    after_edge();
    tck_o = 1'b0;
    tms_o = setup_noise ? 1'($urandom) : tms;
    tdi_o = setup_noise ? 1'($urandom) : tdi;
    tck_fall_count++;
    last_fall_edge = clk_edges;
    for (int clock = 1; clock < low; clock++) after_edge();
    if (strobe_at_rise) begin
      @(negedge clk);
      tdo = tdo_i;
    end
    after_edge();
    tck_o = 1'b1;
    tms_o = tms;
    tdi_o = tdi;
    tck_rise_count++;
    last_rise_edge = clk_edges;
    state = tap_next(state, tms);
    for (int clock = 1; clock < high; clock++) begin
      after_edge();
      if (hold_noise) begin
        tms_o = 1'($urandom);
        tdi_o = 1'($urandom);
      end
    end
    // Strobe TDO in the last clock of the high phase.
    @(negedge clk);
    if (!strobe_at_rise) tdo = tdo_i;
    last_tdo = tdo;
    last_tdo_en = tdo_en_i;
  endtask

  task automatic do_goto(input tap_model_state_e target);
    int   steps;
    logic tdo;
    steps = 0;
    while (state != target && steps < 16) begin
      do_cycle(tap_step_towards(state, target), 1'b0, tdo);
      steps++;
    end
    if (state != target) $display("TEST FAILED: tap_pin_driver: no path to %s", target.name());
  endtask

  // Shift cmd_length bits in Shift-IR or Shift-DR from the current state:
  // TDI takes cmd_data[i] in shift i, scan_tdo[i] is TDO strobed in that
  // shift's TCK cycle, TMS rises with the last bit. With cmd_pause_after > 0
  // the scan goes through Pause-xR for cmd_pause_tcks TCKs after that many
  // bits. It ends in cmd_target.
  task automatic do_scan();
    logic tdo;
    tap_model_state_e shift_state;
    tap_model_state_e pause_state;
    shift_state = cmd_ir ? TAP_SHIFT_IR : TAP_SHIFT_DR;
    pause_state = cmd_ir ? TAP_PAUSE_IR : TAP_PAUSE_DR;
    scan_tdo = '0;
    if (cmd_length < 1 || cmd_length > MAX_BITS)
      $display("TEST FAILED: tap_pin_driver: scan of %0d bits", cmd_length);
    // Through Capture-xR into Shift-xR.
    if (state == TAP_TEST_LOGIC_RESET || state == TAP_UPDATE_DR || state == TAP_UPDATE_IR ||
        state == TAP_RUN_TEST_IDLE) begin
      if (state == TAP_TEST_LOGIC_RESET) do_cycle(1'b0, 1'b0, tdo);
      do_cycle(1'b1, 1'b0, tdo);
      if (cmd_ir) do_cycle(1'b1, 1'b0, tdo);
      do_cycle(1'b0, 1'b0, tdo);
      do_cycle(1'b0, 1'b0, tdo);
    end else begin
      do_goto(shift_state);
    end
    for (int shift = 0; shift < cmd_length; shift++) begin
      bit pause_here;
      // Every rising edge in Shift-xR shifts, the one that leaves it too: the
      // last bit before a pause goes with TMS high.
      pause_here = (cmd_pause_after > 0 && shift == cmd_pause_after - 1 && shift != cmd_length - 1);
      do_cycle((shift == cmd_length - 1 || pause_here) ? 1'b1 : 1'b0, cmd_data[shift], tdo);
      scan_tdo[shift] = tdo;
      if (pause_here) begin
        // Exit1 -> Pause (held) -> Exit2 -> Shift
        for (int tck = 0; tck < cmd_pause_tcks; tck++) do_cycle(1'b0, 1'b0, tdo);
        do_cycle(1'b1, 1'b0, tdo);
        do_cycle(1'b0, 1'b0, tdo);
        if (state != shift_state) $display("TEST FAILED: tap_pin_driver: pause route");
      end
    end
    if (cmd_target == pause_state) do_cycle(1'b0, 1'b0, tdo);
    else do_goto(cmd_target);
  endtask

  initial begin : executor
    logic tdo;
    forever begin
      wait (cmd_seq != done_seq);
      case (cmd_op)
        OP_CYCLE: begin
          do_cycle(cmd_tms, cmd_tdi, tdo);
          rsp_tdo = tdo;
        end
        OP_GOTO: do_goto(cmd_target);
        OP_TMS_RESET: begin
          for (int tck = 0; tck < 5; tck++) do_cycle(1'b1, 1'b0, tdo);
          if (state != TAP_TEST_LOGIC_RESET) $display("TEST FAILED: tap_pin_driver: TMS reset");
        end
        OP_TRST: begin
          after_edge();
          trst_n_o = 1'b0;
          state = TAP_TEST_LOGIC_RESET;
          for (int clock = 0; clock < cmd_clocks; clock++) after_edge();
          trst_n_o = 1'b1;
        end
        OP_SCAN: do_scan();
        default: for (int clock = 0; clock < cmd_clocks; clock++) after_edge();
      endcase
      done_seq = cmd_seq;
    end
  end

  // ---------------------------------------------------------------------------
  // The benches' tasks: post a command, wait until it is done
  // ---------------------------------------------------------------------------
  task automatic post(input drv_op_e op);
    cmd_op  = op;
    cmd_seq = cmd_seq + 1;
    wait (done_seq == cmd_seq);
  endtask

  task automatic idle_clocks(input int clocks);
    cmd_clocks = clocks;
    post(OP_IDLE);
  endtask

  task automatic tck_cycle(input logic tms, input logic tdi, output logic tdo);
    cmd_tms = tms;
    cmd_tdi = tdi;
    post(OP_CYCLE);
    tdo = rsp_tdo;
  endtask

  task automatic tck_tms(input logic tms);
    cmd_tms = tms;
    cmd_tdi = 1'b0;
    post(OP_CYCLE);
  endtask

  // Shortest TMS path to a state.
  task automatic goto_state(input tap_model_state_e target);
    cmd_target = target;
    post(OP_GOTO);
  endtask

  // Five TCKs with TMS high: Test-Logic-Reset from any state.
  task automatic reset_by_tms();
    post(OP_TMS_RESET);
  endtask

  task automatic pulse_trst(input int clocks);
    cmd_clocks = clocks;
    post(OP_TRST);
  endtask

  task automatic scan(input bit ir, input int length, input logic [MAX_BITS-1:0] data_in,
                      input int pause_after, input int pause_tcks,
                      input tap_model_state_e end_state);
    cmd_ir = ir;
    cmd_length = length;
    cmd_data = data_in;
    cmd_pause_after = pause_after;
    cmd_pause_tcks = pause_tcks;
    cmd_target = end_state;
    post(OP_SCAN);
  endtask

  task automatic scan_ir(input int length, input logic [MAX_BITS-1:0] data_in);
    scan(1'b1, length, data_in, 0, 0, TAP_RUN_TEST_IDLE);
  endtask

  task automatic scan_dr(input int length, input logic [MAX_BITS-1:0] data_in);
    scan(1'b0, length, data_in, 0, 0, TAP_RUN_TEST_IDLE);
  endtask

endmodule
