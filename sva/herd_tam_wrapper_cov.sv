// Cover points of herd_tam_wrapper for make coverage (Verilator only):
// instruction changes and opcodes loaded, every strobe and strobe vector in
// every instruction, intermediate clocks of a two-edge change, WRSTN and pin
// reset in operation.
module herd_tam_wrapper_cov
  import herd_tam_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  rst_sync_n,
    input wsc_t                  wsc_i,
    input wpc_t                  wpc_i,
    input wir_mode_t             wir_mode,
    input wir_mode_t             wir_mode_d,
    input logic                  wir_sel_en,
    input logic      [WIR_W-1:0] wir_shift_q,
    input logic      [WIR_W-1:0] wir_op_q,
    input logic                  wir_update,
    input logic                  wir_capture,
    input logic                  wir_shift,
    input logic                  wsc_dr_capture,
    input logic                  wsc_dr_shift,
    input logic                  wsc_dr_update,
    input logic                  wby_capture_en,
    input logic                  wby_shift_en,
    input logic                  wbr_ser_capture,
    input logic                  wbr_ser_shift,
    input logic                  wbr_ser_update,
    input logic                  wbr_in_capture_en,
    input logic                  wbr_out_capture_en,
    input logic                  wbr_update_en,
    input logic                  bypass_shift_en
);

  // Instruction index: 0 NORMAL, 1 BYPASS, 2 INTEST, 3 EXTEST, 4 ISOLATE,
  // 5 the intermediate clock of a two-edge change.
  localparam logic [2:0] IDX_NORMAL = 3'd0;
  localparam logic [2:0] IDX_BYPASS = 3'd1;
  localparam logic [2:0] IDX_INTEST = 3'd2;
  localparam logic [2:0] IDX_EXTEST = 3'd3;
  localparam logic [2:0] IDX_ISOLATE = 3'd4;
  localparam logic [2:0] IDX_TRANSIT = 3'd5;

  function automatic logic [2:0] mode_index(wir_mode_t mode);
    mode_index = IDX_TRANSIT;
    if (mode.normal) mode_index = IDX_NORMAL;
    if (mode.bypass) mode_index = IDX_BYPASS;
    if (mode.intest) mode_index = IDX_INTEST;
    if (mode.extest) mode_index = IDX_EXTEST;
    if (mode.isolate) mode_index = IDX_ISOLATE;
  endfunction

  // The specification's opcode table; every other opcode acts as BYPASS.
  function automatic logic [2:0] op_index(logic [WIR_W-1:0] opcode);
    case (opcode)
      OP_NORMAL:  op_index = IDX_NORMAL;
      OP_INTEST:  op_index = IDX_INTEST;
      OP_EXTEST:  op_index = IDX_EXTEST;
      OP_ISOLATE: op_index = IDX_ISOLATE;
      default:    op_index = IDX_BYPASS;
    endcase
  endfunction

  logic [2:0] cov_mode;
  logic [2:0] cov_target;
  logic [2:0] cov_wpc;
  logic [2:0] cov_dr;
  logic       cov_wpc_any;
  logic       cov_dr_any;
  logic       cov_in_transit;
  logic [2:0] cov_wsc;
  logic       cov_wsc_any;
  logic       cov_op_undefined;
  logic       cov_target_undefined;

  assign cov_mode             = mode_index(wir_mode);
  assign cov_target           = op_index(wir_shift_q);
  assign cov_wpc              = wpc_i;
  assign cov_dr               = {wsc_dr_shift, wsc_dr_capture, wsc_dr_update};
  assign cov_wpc_any          = (wpc_i != '0);
  assign cov_dr_any           = (cov_dr != '0);
  assign cov_in_transit       = wir_mode.transit;
  // Raw WSC strobes {shift, capture, update}, before the first-match priority.
  assign cov_wsc              = {wsc_i.shift_wr, wsc_i.capture_wr, wsc_i.update_wr};
  assign cov_wsc_any          = (cov_wsc != '0);
  // An opcode outside the specification's table (it acts as BYPASS).
  assign cov_op_undefined     = (op_index(wir_op_q) == IDX_BYPASS) && (wir_op_q != OP_BYPASS);
  assign cov_target_undefined = (cov_target == IDX_BYPASS) && (wir_shift_q != OP_BYPASS);

  // Every change between two of the five instructions, same to same
  // included, at the UpdateWR edge that starts it.
  covergroup cg_wrp_change;
    cp_from: coverpoint cov_mode {
      bins normal = {IDX_NORMAL};
      bins bypass = {IDX_BYPASS};
      bins intest = {IDX_INTEST};
      bins extest = {IDX_EXTEST};
      bins isolate = {IDX_ISOLATE};
    }
    cp_to: coverpoint cov_target {
      bins normal = {IDX_NORMAL};
      bins bypass = {IDX_BYPASS};
      bins intest = {IDX_INTEST};
      bins extest = {IDX_EXTEST};
      bins isolate = {IDX_ISOLATE};
    }
    x_from_to: cross cp_from, cp_to;
  endgroup

  // Every opcode 0x0 to 0xF loaded by UpdateWR.
  covergroup cg_wrp_opcode;
    cp_opcode: coverpoint wir_shift_q {bins opcode[] = {[0 : 15]};}
  endgroup

  // Every WPC strobe, alone, in every instruction.
  covergroup cg_wrp_wpc;
    cp_mode: coverpoint cov_mode {
      bins normal = {IDX_NORMAL};
      bins bypass = {IDX_BYPASS};
      bins intest = {IDX_INTEST};
      bins extest = {IDX_EXTEST};
      bins isolate = {IDX_ISOLATE};
    }
    cp_strobe: coverpoint cov_wpc {
      bins shift = {3'b100}; bins capture = {3'b010}; bins update = {3'b001};
    }
    x_mode_strobe: cross cp_mode, cp_strobe;
  endgroup

  // Every data-register WSC strobe, after the first-match priority, in every
  // instruction (WBR in EXTEST, WBY otherwise).
  covergroup cg_wrp_dr;
    cp_mode: coverpoint cov_mode {
      bins normal = {IDX_NORMAL};
      bins bypass = {IDX_BYPASS};
      bins intest = {IDX_INTEST};
      bins extest = {IDX_EXTEST};
      bins isolate = {IDX_ISOLATE};
    }
    cp_strobe: coverpoint cov_dr {
      bins shift = {3'b100}; bins capture = {3'b010}; bins update = {3'b001};
    }
    x_mode_strobe: cross cp_mode, cp_strobe;
  endgroup

  // In every instruction, every one of the 64 vectors of the three WPC strobes
  // and the three data-register WSC strobes (SelectWIR low), WRSTN high.
  covergroup cg_wrp_vector;
    cp_mode: coverpoint cov_mode {
      bins normal = {IDX_NORMAL};
      bins bypass = {IDX_BYPASS};
      bins intest = {IDX_INTEST};
      bins extest = {IDX_EXTEST};
      bins isolate = {IDX_ISOLATE};
    }
    cp_wpc: coverpoint cov_wpc {bins wpc[] = {[0 : 7]};}
    cp_wsc: coverpoint cov_wsc {bins wsc[] = {[0 : 7]};}
    x_mode_wpc_wsc: cross cp_mode, cp_wpc, cp_wsc;
  endgroup

  // In every instruction, every one of the 8 WPC vectors with WRSTN low.
  covergroup cg_wrp_vector_wrstn;
    cp_mode: coverpoint cov_mode {
      bins normal = {IDX_NORMAL};
      bins bypass = {IDX_BYPASS};
      bins intest = {IDX_INTEST};
      bins extest = {IDX_EXTEST};
      bins isolate = {IDX_ISOLATE};
    }
    cp_wpc: coverpoint cov_wpc {bins wpc[] = {[0 : 7]};}
    x_mode_wpc: cross cp_mode, cp_wpc;
  endgroup

  cg_wrp_change cg_wrp_change_i = new();
  cg_wrp_opcode cg_wrp_opcode_i = new();
  cg_wrp_wpc cg_wrp_wpc_i = new();
  cg_wrp_dr cg_wrp_dr_i = new();
  cg_wrp_vector cg_wrp_vector_i = new();
  cg_wrp_vector_wrstn cg_wrp_vector_wrstn_i = new();

  always @(posedge clk) begin
    if (rst_sync_n) begin
      if (wir_update && !cov_in_transit) cg_wrp_change_i.sample();
      if (wir_update) cg_wrp_opcode_i.sample();
      if (cov_wpc_any && !cov_in_transit) cg_wrp_wpc_i.sample();
      if (cov_dr_any && !cov_in_transit) cg_wrp_dr_i.sample();
      if (wsc_i.wrstn && !wsc_i.select_wir && !cov_in_transit) cg_wrp_vector_i.sample();
      if (!wsc_i.wrstn && !cov_in_transit) cg_wrp_vector_wrstn_i.sample();
    end
  end

  // Pin reset in operation: the state of the clock before the reset edge.
  // The flags are written only from the first clock out of reset on, so the
  // random initial state cannot count.
  logic cov_armed_q = 1'b0;
  logic cov_test_mode_q;
  logic cov_ser_shift_q;
  logic cov_par_shift_q;
  logic cov_transit_next_q;

  always @(posedge clk) begin
    if (rst_sync_n) cov_armed_q <= 1'b1;
    cov_test_mode_q <= rst_sync_n && !wir_mode.normal;
    cov_ser_shift_q <= rst_sync_n && wsc_i.shift_wr;
    cov_par_shift_q <= rst_sync_n && wpc_i.shift;
    // An intermediate clock lasts one clock: take the mode the edge loads,
    // so that a reset inside that clock is seen at the next edge.
    cov_transit_next_q <= rst_sync_n && (wir_sel_en ? wir_mode_d.transit : cov_in_transit);
  end

  c_transit :
  cover property (@(posedge clk) disable iff (!rst_sync_n) cov_in_transit);
  c_transit_update :
  cover property (@(posedge clk) disable iff (!rst_sync_n) cov_in_transit && wir_update);
  c_transit_wir_capture :
  cover property (@(posedge clk) disable iff (!rst_sync_n) cov_in_transit && wir_capture);
  c_transit_wir_shift :
  cover property (@(posedge clk) disable iff (!rst_sync_n) cov_in_transit && wir_shift);
  c_transit_wrstn :
  cover property (@(posedge clk) disable iff (!rst_sync_n) cov_in_transit && !wsc_i.wrstn);
  c_transit_wpc :
  cover property (@(posedge clk) disable iff (!rst_sync_n) cov_in_transit && cov_wpc_any);
  c_transit_dr_strobe :
  cover property (@(posedge clk) disable iff (!rst_sync_n) cov_in_transit && cov_dr_any);
  c_wir_capture :
  cover property (@(posedge clk) disable iff (!rst_sync_n) wir_capture);
  c_wby_capture :
  cover property (@(posedge clk) disable iff (!rst_sync_n) wby_capture_en);
  c_wby_shift :
  cover property (@(posedge clk) disable iff (!rst_sync_n) wby_shift_en);
  c_wbr_serial_capture :
  cover property (@(posedge clk) disable iff (!rst_sync_n) wbr_ser_capture);
  c_wbr_serial_shift :
  cover property (@(posedge clk) disable iff (!rst_sync_n) wbr_ser_shift);
  c_wbr_serial_update :
  cover property (@(posedge clk) disable iff (!rst_sync_n) wbr_ser_update);
  c_wbr_in_capture :
  cover property (@(posedge clk) disable iff (!rst_sync_n) wbr_in_capture_en);
  c_wbr_out_capture :
  cover property (@(posedge clk) disable iff (!rst_sync_n) wbr_out_capture_en);
  c_wbr_update :
  cover property (@(posedge clk) disable iff (!rst_sync_n) wbr_update_en);
  c_bypass_shift :
  cover property (@(posedge clk) disable iff (!rst_sync_n) bypass_shift_en);
  c_wpc_ignored :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
    cov_wpc_any && (wir_mode.normal || wir_mode.isolate));
  c_wsc_multi_strobe :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
    (32'(wsc_i.shift_wr) + 32'(wsc_i.capture_wr) + 32'(wsc_i.update_wr)) > 1);
  c_wrstn_from_test_mode :
  cover property (@(posedge clk) disable iff (!rst_sync_n) !wsc_i.wrstn && !wir_mode.normal);
  c_wrstn_with_strobe :
  cover property (@(posedge clk) disable iff (!rst_sync_n) !wsc_i.wrstn && cov_wsc_any);
  c_wrstn_in_serial_shift :
  cover property (@(posedge clk) disable iff (!rst_sync_n) !wsc_i.wrstn && wsc_i.shift_wr);
  c_wrstn_in_parallel_shift :
  cover property (@(posedge clk) disable iff (!rst_sync_n) !wsc_i.wrstn && wpc_i.shift);
  c_change_to_undefined :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
    wir_update && cov_target_undefined && (wir_shift_q != wir_op_q));
  c_change_from_undefined :
  cover property (@(posedge clk) disable iff (!rst_sync_n)
    wir_update && cov_op_undefined && (wir_shift_q != wir_op_q));
  c_pin_reset_in_test_mode :
  cover property (@(posedge clk) cov_armed_q && !rst_n && cov_test_mode_q);
  c_pin_reset_in_serial_shift :
  cover property (@(posedge clk) cov_armed_q && !rst_n && cov_ser_shift_q);
  c_pin_reset_in_parallel_shift :
  cover property (@(posedge clk) cov_armed_q && !rst_n && cov_par_shift_q);
  c_pin_reset_in_transit :
  cover property (@(posedge clk) cov_armed_q && !rst_n && cov_transit_next_q);

endmodule

bind herd_tam_wrapper herd_tam_wrapper_cov u_herd_tam_wrapper_cov (
    .clk               (clk),
    .rst_n             (rst_n),
    .rst_sync_n        (rst_sync_n),
    .wsc_i             (wsc_i),
    .wpc_i             (wpc_i),
    .wir_mode          (wir_mode),
    .wir_mode_d        (u_wir.wir_mode_d),
    .wir_sel_en        (u_wir.wir_sel_en),
    .wir_shift_q       (u_wir.wir_shift_q),
    .wir_op_q          (u_wir.wir_op_q),
    .wir_update        (u_wir.wir_update),
    .wir_capture       (u_wir.wir_capture),
    .wir_shift         (u_wir.wir_shift),
    .wsc_dr_capture    (wsc_dr_capture),
    .wsc_dr_shift      (wsc_dr_shift),
    .wsc_dr_update     (wsc_dr_update),
    .wby_capture_en    (wby_capture_en),
    .wby_shift_en      (wby_shift_en),
    .wbr_ser_capture   (wbr_ser_capture),
    .wbr_ser_shift     (wbr_ser_shift),
    .wbr_ser_update    (wbr_ser_update),
    .wbr_in_capture_en (wbr_in_capture_en),
    .wbr_out_capture_en(wbr_out_capture_en),
    .wbr_update_en     (wbr_update_en),
    .bypass_shift_en   (bypass_shift_en)
);
