// herd_tam_tap instruction register: shift stage and an update stage held as
// decoded selects, loaded at Update-IR and held at IDCODE in reset.
module herd_tam_tap_ir
  import herd_tam_tap_pkg::*;
#(
    parameter int unsigned IR_W = 4
) (
    input  logic       clk,
    input  logic       rst_n,
    input  tap_state_e ctrl_state_i,
    input  logic       ctrl_capture_ir_i,
    input  logic       ctrl_shift_ir_i,
    input  logic       ctrl_update_ir_i,
    input  logic       sync_ir_tdi_i,
    output logic       ir_tdo_o,
    output tap_sel_t   ir_sel_o
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  // The capture value ends in binary 01, as IEEE 1149.1 requires, so a tester
  // can find the IR boundaries of a chain of devices.
  localparam logic [IR_W-1:0] IR_CAPTURE = IR_W'(2'b01);
  localparam logic [IR_W-1:0] OP_EXTEST = IR_W'(TAP_OP_EXTEST);
  localparam logic [IR_W-1:0] OP_SAMPLE = IR_W'(TAP_OP_SAMPLE);
  localparam logic [IR_W-1:0] OP_IDCODE = IR_W'(TAP_OP_IDCODE);
  localparam logic [IR_W-1:0] OP_WIR_SCAN = IR_W'(TAP_OP_WIR_SCAN);
  localparam logic [IR_W-1:0] OP_WDR_SCAN = IR_W'(TAP_OP_WDR_SCAN);
  localparam logic [IR_W-1:0] OP_CTL_ACCESS = IR_W'(TAP_OP_CTL_ACCESS);

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------
  logic     [IR_W-1:0] ir_shift_q;
  logic     [IR_W-1:0] ir_shift_d;
  logic                ir_shift_en;
  logic     [IR_W-1:0] ir_update_d;
  logic                ir_update_en;
  tap_sel_t            ir_sel_q;
  tap_sel_t            ir_sel_d;
  logic                ir_in_reset;

  // ---------------------------------------------------------------------------
  // Shift stage
  // ---------------------------------------------------------------------------
  assign ir_shift_en = ctrl_capture_ir_i | ctrl_shift_ir_i;
  assign ir_shift_d  = ctrl_capture_ir_i ? IR_CAPTURE : {sync_ir_tdi_i, ir_shift_q[IR_W-1:1]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ir_shift_q <= IR_CAPTURE;
    end else if (ir_shift_en) begin
      ir_shift_q <= ir_shift_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Update stage: the decoded selects, one flop each, loaded from the shift
  // stage at one edge, so every select output changes once per instruction
  // change and never while the IR shifts.
  // ---------------------------------------------------------------------------
  assign ir_in_reset  = (ctrl_state_i == TAP_RESET);
  assign ir_update_en = ir_in_reset | ctrl_update_ir_i;
  assign ir_update_d  = ir_in_reset ? OP_IDCODE : ir_shift_q;

  always_comb begin
    ir_sel_d = '0;
    unique case (ir_update_d)
      OP_EXTEST: begin
        ir_sel_d.bsr    = 1'b1;
        ir_sel_d.extest = 1'b1;
      end
      OP_SAMPLE:     ir_sel_d.bsr = 1'b1;
      OP_IDCODE:     ir_sel_d.idcode = 1'b1;
      OP_WIR_SCAN: begin
        ir_sel_d.wsp        = 1'b1;
        ir_sel_d.select_wir = 1'b1;
      end
      OP_WDR_SCAN:   ir_sel_d.wsp = 1'b1;
      OP_CTL_ACCESS: ir_sel_d.ctl = 1'b1;
      // BYPASS (all ones) and every undefined opcode
      default:       ir_sel_d.bypass = 1'b1;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ir_sel_q <= TAP_SEL_IDCODE;
    end else if (ir_update_en) begin
      ir_sel_q <= ir_sel_d;
    end
  end

  assign ir_tdo_o = ir_shift_q[0];
  assign ir_sel_o = ir_sel_q;

endmodule
