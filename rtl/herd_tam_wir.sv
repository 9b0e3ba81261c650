// Wrapper instruction register (WIR): 4-bit shift stage and an update stage
// that holds the raw opcode, the one-hot mode and the decoded path selects,
// all flops loaded at the one UpdateWR edge, so every wrapper mux changes once.
module herd_tam_wir
  import herd_tam_pkg::*;
(
    input  logic      clk,
    input  logic      rst_n,
    input  wsc_t      wsc_i,
    input  logic      wsi_i,
    output logic      wir_wso_o,   // shift-stage bit 0
    output wir_mode_t wir_mode_o,  // one-hot instruction
    output wrp_ctrl_t wir_ctrl_o   // path selects, one flop each
);

  localparam wir_mode_t MODE_NORMAL = 5'b10000;
  localparam wir_mode_t MODE_BYPASS = 5'b01000;
  localparam wir_mode_t MODE_INTEST = 5'b00100;
  localparam wir_mode_t MODE_EXTEST = 5'b00010;
  localparam wir_mode_t MODE_ISOLATE = 5'b00001;

  // Every opcode without an instruction of its own, including those held for
  // the later companions, acts as BYPASS.
  function automatic wir_mode_t op_mode(logic [WIR_W-1:0] op);
    case (wir_op_e'(op))
      OP_NORMAL:  op_mode = MODE_NORMAL;
      OP_INTEST:  op_mode = MODE_INTEST;
      OP_EXTEST:  op_mode = MODE_EXTEST;
      OP_ISOLATE: op_mode = MODE_ISOLATE;
      OP_BYPASS:  op_mode = MODE_BYPASS;
      default:    op_mode = MODE_BYPASS;
    endcase
  endfunction

  // Path selects per instruction, from the specification's instruction table.
  function automatic wrp_ctrl_t mode_ctrl(wir_mode_t mode);
    mode_ctrl            = '0;
    mode_ctrl.out_safe   = mode.intest | mode.isolate;
    mode_ctrl.out_update = mode.extest;
    mode_ctrl.in_safe    = mode.extest | mode.isolate;
    mode_ctrl.in_cell    = mode.intest;
    mode_ctrl.clk_free   = mode.normal | mode.bypass | mode.isolate;
    mode_ctrl.core_test  = mode.intest;
    mode_ctrl.dr_wbr     = mode.extest;
    mode_ctrl.wpp_wbr    = mode.intest | mode.extest;
    mode_ctrl.wpp_bypass = mode.bypass;
  endfunction

  logic      [WIR_W-1:0] wir_shift_q;
  logic      [WIR_W-1:0] wir_shift_d;
  logic                  wir_shift_en;
  logic      [WIR_W-1:0] wir_op_q;
  logic      [WIR_W-1:0] wir_op_d;
  wir_mode_t             wir_mode_q;
  wrp_ctrl_t             wir_ctrl_q;
  logic                  wir_capture;
  logic                  wir_shift;
  logic                  wir_update;
  logic                  wir_update_en;

  // WSC priority, first match wins: WRSTN, CaptureWR, ShiftWR, UpdateWR.
  assign wir_capture = wsc_i.wrstn & wsc_i.select_wir & wsc_i.capture_wr;
  assign wir_shift = wsc_i.wrstn & wsc_i.select_wir & ~wsc_i.capture_wr & wsc_i.shift_wr;
  assign wir_update = wsc_i.wrstn & wsc_i.select_wir & ~wsc_i.capture_wr & ~wsc_i.shift_wr
                    & wsc_i.update_wr;

  // CaptureWR reads back the current instruction, undefined opcodes as written.
  // A shift is least significant bit first: wsi enters bit 3, bit 0 leaves on
  // WSO.
  assign wir_shift_en = ~wsc_i.wrstn | wir_capture | wir_shift;
  assign wir_shift_d = !wsc_i.wrstn ? OP_NORMAL : (wir_capture ? wir_op_q :
                                                   {wsi_i, wir_shift_q[WIR_W-1:1]});
  assign wir_update_en = ~wsc_i.wrstn | wir_update;
  assign wir_op_d = !wsc_i.wrstn ? OP_NORMAL : wir_shift_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wir_shift_q <= OP_NORMAL;
    end else if (wir_shift_en) begin
      wir_shift_q <= wir_shift_d;
    end
  end

  // The decode sits on the D side of the update stage: the mode and the selects
  // are flop outputs that switch together with the opcode at the update edge.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wir_op_q   <= OP_NORMAL;
      wir_mode_q <= MODE_NORMAL;
      wir_ctrl_q <= mode_ctrl(MODE_NORMAL);
    end else if (wir_update_en) begin
      wir_op_q   <= wir_op_d;
      wir_mode_q <= op_mode(wir_op_d);
      wir_ctrl_q <= mode_ctrl(op_mode(wir_op_d));
    end
  end

  assign wir_wso_o  = wir_shift_q[0];
  assign wir_mode_o = wir_mode_q;
  assign wir_ctrl_o = wir_ctrl_q;

endmodule
