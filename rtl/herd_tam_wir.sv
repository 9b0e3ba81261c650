// Wrapper instruction register (WIR): 4-bit shift stage and an update stage
// that holds the target opcode, the one-hot mode and the path selects. The
// selects step toward the target break-before-make, so no functional mux ever
// sees both of its select flops change at one edge.
module herd_tam_wir
  import herd_tam_pkg::*;
(
    input  logic      clk,
    input  logic      rst_n,
    input  wsc_t      wsc_i,
    input  logic      wsi_i,
    output logic      wir_wso_o,   // shift-stage bit 0
    output wir_mode_t wir_mode_o,  // one-hot instruction, or transit
    output wrp_ctrl_t wir_ctrl_o   // path selects, one flop each
);

  localparam wir_mode_t MODE_NORMAL = 6'b100000;
  localparam wir_mode_t MODE_BYPASS = 6'b010000;
  localparam wir_mode_t MODE_INTEST = 6'b001000;
  localparam wir_mode_t MODE_EXTEST = 6'b000100;
  localparam wir_mode_t MODE_ISOLATE = 6'b000010;
  localparam wir_mode_t MODE_TRANSIT = 6'b000001;

  // Every opcode without an instruction of its own, including those held for
  // the later companions, acts as BYPASS.
  function automatic wir_mode_t op_mode(logic [WIR_W-1:0] op);
    unique case (wir_op_e'(op))
      OP_NORMAL:  op_mode = MODE_NORMAL;
      OP_INTEST:  op_mode = MODE_INTEST;
      OP_EXTEST:  op_mode = MODE_EXTEST;
      OP_ISOLATE: op_mode = MODE_ISOLATE;
      OP_BYPASS:  op_mode = MODE_BYPASS;
      default:    op_mode = MODE_BYPASS;
    endcase
  endfunction

  // Path selects per instruction, from the specification's instruction table.
  // Transit has no selects of its own: its functional pairs are stepped apart.
  function automatic wrp_ctrl_t mode_ctrl(wir_mode_t mode);
    mode_ctrl = '0;
    unique case (1'b1)
      mode.normal: begin
        mode_ctrl.clk_free = 1'b1;
      end
      mode.bypass: begin
        mode_ctrl.clk_free   = 1'b1;
        mode_ctrl.wpp_bypass = 1'b1;
      end
      mode.intest: begin
        mode_ctrl.out_safe  = 1'b1;
        mode_ctrl.in_cell   = 1'b1;
        mode_ctrl.core_test = 1'b1;
        mode_ctrl.wpp_wbr   = 1'b1;
      end
      mode.extest: begin
        mode_ctrl.out_update = 1'b1;
        mode_ctrl.in_safe    = 1'b1;
        mode_ctrl.dr_wbr     = 1'b1;
        mode_ctrl.wpp_wbr    = 1'b1;
      end
      mode.isolate: begin
        mode_ctrl.out_safe = 1'b1;
        mode_ctrl.in_safe  = 1'b1;
        mode_ctrl.clk_free = 1'b1;
      end
      mode.transit: begin
        mode_ctrl = '0;
      end
      default: begin
        mode_ctrl = '0;
      end
    endcase
  endfunction

  // One step of a functional mux's select pair {safe, source} toward its
  // target. Where both selects would flip, the safe select is set first or
  // cleared last, so the mux passes its old source, the safe value or its new
  // source, never the third input.
  function automatic logic [1:0] sel_step(logic [1:0] sel_now, logic [1:0] sel_target);
    if ((sel_now ^ sel_target) != 2'b11) begin
      sel_step = sel_target;
    end else if (sel_now[1]) begin
      sel_step = {1'b1, sel_target[0]};
    end else begin
      sel_step = {1'b1, sel_now[0]};
    end
  endfunction

  logic      [WIR_W-1:0] wir_shift_q;
  logic      [WIR_W-1:0] wir_shift_d;
  logic                  wir_shift_en;
  logic      [WIR_W-1:0] wir_op_q;
  logic      [WIR_W-1:0] wir_op_d;
  logic                  wir_op_en;
  wir_mode_t             wir_mode_q;
  wir_mode_t             wir_mode_d;
  wrp_ctrl_t             wir_ctrl_q;
  wrp_ctrl_t             wir_ctrl_d;
  logic                  wir_sel_en;
  logic      [WIR_W-1:0] wir_target_op;
  wir_mode_t             wir_target_mode;
  wrp_ctrl_t             wir_target_ctrl;
  logic      [      1:0] wir_out_sel_q;  // {out_safe, out_update}
  logic      [      1:0] wir_out_sel_target;
  logic      [      1:0] wir_out_sel_d;
  logic      [      1:0] wir_in_sel_q;  // {in_safe, in_cell}
  logic      [      1:0] wir_in_sel_target;
  logic      [      1:0] wir_in_sel_d;
  logic                  wir_settled_d;
  logic                  wir_capture;
  logic                  wir_shift;
  logic                  wir_update;

  // WSC priority, first match wins: WRSTN, CaptureWR, ShiftWR, UpdateWR.
  assign wir_capture = wsc_i.wrstn & wsc_i.select_wir & wsc_i.capture_wr;
  assign wir_shift = wsc_i.wrstn & wsc_i.select_wir & ~wsc_i.capture_wr & wsc_i.shift_wr;
  assign wir_update = wsc_i.wrstn & wsc_i.select_wir & ~wsc_i.capture_wr & ~wsc_i.shift_wr
                    & wsc_i.update_wr;

  // CaptureWR reads back the target opcode, undefined opcodes as written. A
  // shift is least significant bit first: wsi enters bit 3, bit 0 leaves on
  // WSO.
  assign wir_shift_en = ~wsc_i.wrstn | wir_capture | wir_shift;
  assign wir_shift_d = !wsc_i.wrstn ? OP_NORMAL : (wir_capture ? wir_op_q :
                                                   {wsi_i, wir_shift_q[WIR_W-1:1]});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wir_shift_q <= OP_NORMAL;
    end else if (wir_shift_en) begin
      wir_shift_q <= wir_shift_d;
    end
  end

  // The opcode register holds the target instruction from the UpdateWR (or
  // WRSTN) edge on; WRSTN wins over UpdateWR.
  assign wir_op_en = ~wsc_i.wrstn | wir_update;
  assign wir_op_d  = !wsc_i.wrstn ? OP_NORMAL : wir_shift_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wir_op_q <= OP_NORMAL;
    end else if (wir_op_en) begin
      wir_op_q <= wir_op_d;
    end
  end

  // The decode sits on the D side: the mode and the selects are flop outputs.
  // Each edge moves both functional pairs one step toward the target; the mode
  // and the other selects take the target only once both pairs have reached
  // it, and are transit and 0 in between.
  assign wir_target_op = wir_op_en ? wir_op_d : wir_op_q;
  assign wir_target_mode = op_mode(wir_target_op);
  assign wir_target_ctrl = mode_ctrl(wir_target_mode);
  assign wir_out_sel_q = {wir_ctrl_q.out_safe, wir_ctrl_q.out_update};
  assign wir_out_sel_target = {wir_target_ctrl.out_safe, wir_target_ctrl.out_update};
  assign wir_out_sel_d = sel_step(wir_out_sel_q, wir_out_sel_target);
  assign wir_in_sel_q = {wir_ctrl_q.in_safe, wir_ctrl_q.in_cell};
  assign wir_in_sel_target = {wir_target_ctrl.in_safe, wir_target_ctrl.in_cell};
  assign wir_in_sel_d = sel_step(wir_in_sel_q, wir_in_sel_target);
  assign wir_settled_d = (wir_out_sel_d == wir_out_sel_target) &&
                         (wir_in_sel_d == wir_in_sel_target);

  always_comb begin
    if (wir_settled_d) begin
      wir_mode_d = wir_target_mode;
      wir_ctrl_d = wir_target_ctrl;
    end else begin
      wir_mode_d = MODE_TRANSIT;
      wir_ctrl_d = '0;
      {wir_ctrl_d.out_safe, wir_ctrl_d.out_update} = wir_out_sel_d;
      {wir_ctrl_d.in_safe, wir_ctrl_d.in_cell} = wir_in_sel_d;
    end
  end

  // Settled and without a new target, the step leaves every flop as it is.
  assign wir_sel_en = wir_op_en | wir_mode_q.transit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wir_mode_q <= MODE_NORMAL;
      wir_ctrl_q <= mode_ctrl(MODE_NORMAL);
    end else if (wir_sel_en) begin
      wir_mode_q <= wir_mode_d;
      wir_ctrl_q <= wir_ctrl_d;
    end
  end

  assign wir_wso_o  = wir_shift_q[0];
  assign wir_mode_o = wir_mode_q;
  assign wir_ctrl_o = wir_ctrl_q;

endmodule
