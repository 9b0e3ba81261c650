// herd-tam IEEE 1149.1 TAP top: pins oversampled on clk, the TAP controller and
// IR, BYPASS and IDCODE, the wrappers' WSC hand-over, the pad boundary-scan
// register port and the CTL_ACCESS Wishbone bridge to the engine.
module herd_tam_tap
  import herd_tam_pkg::*;
  import herd_tam_tap_pkg::*;
#(
    parameter int unsigned        IR_W         = 4,
    parameter logic        [31:0] IDCODE_VALUE = 32'h1485_4001
) (
    input  logic        clk,
    input  logic        rst_n,
    // 1149.1 pins, asynchronous to clk
    input  logic        tck_i,
    input  logic        tms_i,
    input  logic        tdi_i,
    input  logic        trst_n_i,
    output logic        tdo_o,
    output logic        tdo_oe_o,
    // Wrapper serial port: to the engine's external WSC port or a wrapper chain
    output wsc_t        wsc_o,
    output logic        wsi_o,
    input  logic        wso_i,
    // Pad boundary-scan register, outside this block
    output logic        bsr_select_o,
    output logic        bsr_extest_o,
    output logic        bsr_capture_o,
    output logic        bsr_shift_o,
    output logic        bsr_update_o,
    output logic        bsr_si_o,
    input  logic        bsr_so_i,
    // CTL_ACCESS master, Wishbone B4 pipelined, the engine's control width
    output logic        ctl_cyc_o,
    output logic        ctl_stb_o,
    output logic        ctl_we_o,
    output logic [ 7:0] ctl_adr_o,
    output logic [31:0] ctl_dat_o,
    output logic [ 3:0] ctl_sel_o,
    input  logic [31:0] ctl_dat_i,
    input  logic        ctl_ack_i,
    input  logic        ctl_err_i,
    input  logic        ctl_stall_i
);

  // ---------------------------------------------------------------------------
  // Parameter ranges of the specification, checked at elaboration
  // ---------------------------------------------------------------------------
  if ((IR_W < TAP_IR_W_MIN) || (IR_W > TAP_IR_W_MAX)) begin : g_bad_ir_w
    $fatal(1, "herd_tam_tap: IR_W must be 3 to 8");
  end
  if (!IDCODE_VALUE[0]) begin : g_bad_idcode
    $fatal(1, "herd_tam_tap: IDCODE_VALUE bit 0 must be 1");
  end

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int unsigned PIN_TCK = 0;
  localparam int unsigned PIN_TMS = 1;
  localparam int unsigned PIN_TDI = 2;
  localparam int unsigned PIN_TRST_N = 3;
  localparam int unsigned PIN_W = 4;
  // TMS and TDI idle high (the pins' pull-ups), TRST_N asserted, TCK low.
  localparam logic [PIN_W-1:0] PIN_RESET = 4'b0110;

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------
  logic                   rst_sync_n;
  logic       [PIN_W-1:0] pin_sync_async;
  logic       [PIN_W-1:0] pin_sync;
  logic                   sync_tck;
  logic                   sync_tms;
  logic                   sync_tdi;
  logic                   sync_trst_n;

  tap_state_e             ctrl_state;
  logic                   ctrl_reset;
  logic                   ctrl_fall;
  logic                   ctrl_capture_ir;
  logic                   ctrl_shift_ir;
  logic                   ctrl_update_ir;
  logic                   ctrl_capture_dr;
  logic                   ctrl_shift_dr;
  logic                   ctrl_update_dr;
  logic                   ctrl_wrstn;

  logic                   ir_tdo;
  tap_sel_t               ir_sel;

  logic                   bridge_tdo;

  logic                   bypass_q;
  logic                   bypass_en;
  logic       [     31:0] idcode_q;
  logic       [     31:0] idcode_d;
  logic                   idcode_en;

  logic                   dr_tdo;
  logic                   tdo_shift;
  logic                   tdo_bit;
  logic                   tdo_q;
  logic                   tdo_oe_q;
  logic                   tdo_en;

  logic                   wsc_capture_q;
  logic                   wsc_shift_q;
  logic                   wsc_update_q;
  logic                   wsi_q;
  logic                   wsi_en;
  logic                   bsr_capture_q;
  logic                   bsr_shift_q;
  logic                   bsr_update_q;
  logic                   bsr_si_q;
  logic                   bsr_si_en;

  // ---------------------------------------------------------------------------
  // Reset and pin synchronisers
  // ---------------------------------------------------------------------------
  herd_tam_rst_sync u_rst_sync (
      .clk    (clk),
      .rst_n_i(rst_n),
      .rst_n_o(rst_sync_n)
  );

  // All four pins pass one synchroniser, so TMS and TDI are sampled at the
  // edge that first sees a new TCK level.
  always_comb begin
    pin_sync_async             = '0;
    pin_sync_async[PIN_TCK]    = tck_i;
    pin_sync_async[PIN_TMS]    = tms_i;
    pin_sync_async[PIN_TDI]    = tdi_i;
    pin_sync_async[PIN_TRST_N] = trst_n_i;
  end

  herd_tam_sync #(
      .WIDTH      (PIN_W),
      .RESET_VALUE(PIN_RESET)
  ) u_pin_sync (
      .clk    (clk),
      .rst_n  (rst_sync_n),
      .async_i(pin_sync_async),
      .sync_o (pin_sync)
  );

  assign sync_tck    = pin_sync[PIN_TCK];
  assign sync_tms    = pin_sync[PIN_TMS];
  assign sync_tdi    = pin_sync[PIN_TDI];
  assign sync_trst_n = pin_sync[PIN_TRST_N];

  // ---------------------------------------------------------------------------
  // Controller, instruction register, CTL_ACCESS bridge
  // ---------------------------------------------------------------------------
  herd_tam_tap_ctrl u_ctrl (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .sync_ctrl_tck_i   (sync_tck),
      .sync_ctrl_tms_i   (sync_tms),
      .sync_ctrl_trst_n_i(sync_trst_n),
      .ctrl_state_o      (ctrl_state),
      .ctrl_reset_o      (ctrl_reset),
      .ctrl_fall_o       (ctrl_fall),
      .ctrl_capture_ir_o (ctrl_capture_ir),
      .ctrl_shift_ir_o   (ctrl_shift_ir),
      .ctrl_update_ir_o  (ctrl_update_ir),
      .ctrl_capture_dr_o (ctrl_capture_dr),
      .ctrl_shift_dr_o   (ctrl_shift_dr),
      .ctrl_update_dr_o  (ctrl_update_dr),
      .ctrl_wrstn_o      (ctrl_wrstn)
  );

  herd_tam_tap_ir #(
      .IR_W(IR_W)
  ) u_ir (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .ctrl_state_i     (ctrl_state),
      .ctrl_capture_ir_i(ctrl_capture_ir),
      .ctrl_shift_ir_i  (ctrl_shift_ir),
      .ctrl_update_ir_i (ctrl_update_ir),
      .sync_ir_tdi_i    (sync_tdi),
      .ir_tdo_o         (ir_tdo),
      .ir_sel_o         (ir_sel)
  );

  herd_tam_tap_bridge u_bridge (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .tap_bridge_capture_i(ctrl_capture_dr & ir_sel.ctl),
      .tap_bridge_shift_i  (ctrl_shift_dr & ir_sel.ctl),
      .tap_bridge_update_i (ctrl_update_dr & ir_sel.ctl),
      .sync_bridge_tdi_i   (sync_tdi),
      .bridge_tdo_o        (bridge_tdo),
      .ctl_cyc_o           (ctl_cyc_o),
      .ctl_stb_o           (ctl_stb_o),
      .ctl_we_o            (ctl_we_o),
      .ctl_adr_o           (ctl_adr_o),
      .ctl_dat_o           (ctl_dat_o),
      .ctl_sel_o           (ctl_sel_o),
      .ctl_dat_i           (ctl_dat_i),
      .ctl_ack_i           (ctl_ack_i),
      .ctl_err_i           (ctl_err_i),
      .ctl_stall_i         (ctl_stall_i)
  );

  // ---------------------------------------------------------------------------
  // BYPASS and IDCODE registers
  // ---------------------------------------------------------------------------
  assign bypass_en = (ctrl_capture_dr | ctrl_shift_dr) & ir_sel.bypass;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      bypass_q <= 1'b0;
    end else if (bypass_en) begin
      bypass_q <= ctrl_shift_dr & sync_tdi;
    end
  end

  assign idcode_en = (ctrl_capture_dr | ctrl_shift_dr) & ir_sel.idcode;
  assign idcode_d  = ctrl_capture_dr ? IDCODE_VALUE : {sync_tdi, idcode_q[31:1]};

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      idcode_q <= IDCODE_VALUE;
    end else if (idcode_en) begin
      idcode_q <= idcode_d;
    end
  end

  // ---------------------------------------------------------------------------
  // TDO: loaded at the falling-edge step. An external chain shifted at the
  // edge after the rising step and its tail settled in the clock after that,
  // which the TCK limit puts before this edge.
  // ---------------------------------------------------------------------------
  // The data-register selects are one-hot flops, so an AND-OR picks the tail.
  assign dr_tdo = (ir_sel.bypass & bypass_q) | (ir_sel.idcode & idcode_q[0]) |
      (ir_sel.bsr & bsr_so_i) | (ir_sel.wsp & wso_i) | (ir_sel.ctl & bridge_tdo);

  assign tdo_shift = (ctrl_state == TAP_SHIFT_IR) | (ctrl_state == TAP_SHIFT_DR);
  assign tdo_bit = (ctrl_state == TAP_SHIFT_IR) ? ir_tdo : dr_tdo;
  assign tdo_en = ctrl_fall | ctrl_reset;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      tdo_q    <= 1'b0;
      tdo_oe_q <= 1'b0;
    end else if (tdo_en) begin
      tdo_q    <= ~ctrl_reset & tdo_shift & tdo_bit;
      tdo_oe_q <= ~ctrl_reset & tdo_shift;
    end
  end

  // ---------------------------------------------------------------------------
  // Enables to the wrappers and the pad register: flops loaded at the step
  // edge, high for the one clock after it, in which the receiver samples them
  // together with the serial input loaded at the same edge.
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      wsc_capture_q <= 1'b0;
      wsc_shift_q   <= 1'b0;
      wsc_update_q  <= 1'b0;
      bsr_capture_q <= 1'b0;
      bsr_shift_q   <= 1'b0;
      bsr_update_q  <= 1'b0;
    end else begin
      wsc_capture_q <= ctrl_capture_dr & ir_sel.wsp;
      wsc_shift_q   <= ctrl_shift_dr & ir_sel.wsp;
      wsc_update_q  <= ctrl_update_dr & ir_sel.wsp;
      bsr_capture_q <= ctrl_capture_dr & ir_sel.bsr;
      bsr_shift_q   <= ctrl_shift_dr & ir_sel.bsr;
      bsr_update_q  <= ctrl_update_dr & ir_sel.bsr;
    end
  end

  assign wsi_en    = ctrl_shift_dr & ir_sel.wsp;
  assign bsr_si_en = ctrl_shift_dr & ir_sel.bsr;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      wsi_q <= 1'b0;
    end else if (wsi_en) begin
      wsi_q <= sync_tdi;
    end
  end

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      bsr_si_q <= 1'b0;
    end else if (bsr_si_en) begin
      bsr_si_q <= sync_tdi;
    end
  end

  always_comb begin
    wsc_o            = WSC_IDLE;
    wsc_o.select_wir = ir_sel.select_wir;
    wsc_o.shift_wr   = wsc_shift_q;
    wsc_o.capture_wr = wsc_capture_q;
    wsc_o.update_wr  = wsc_update_q;
    wsc_o.wrstn      = ctrl_wrstn;
  end

  assign wsi_o         = wsi_q;
  assign tdo_o         = tdo_q;
  assign tdo_oe_o      = tdo_oe_q;
  assign bsr_select_o  = ir_sel.bsr;
  assign bsr_extest_o  = ir_sel.extest;
  assign bsr_capture_o = bsr_capture_q;
  assign bsr_shift_o   = bsr_shift_q;
  assign bsr_update_o  = bsr_update_q;
  assign bsr_si_o      = bsr_si_q;

endmodule
