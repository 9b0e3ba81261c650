// herd-tam P1500 core test wrapper around one tile: WIR, WBY, WBR, the serial
// port WSI/WSO with its WSC, and the parallel port WPI/WPO with its WPC.
// Every mux on a functional path, on WPO and on the core controls is selected by
// flops of the WIR update stage, which change break-before-make.
module herd_tam_wrapper
  import herd_tam_pkg::*;
#(
    parameter int unsigned             TAM_W       = 8,
    parameter int unsigned             IN_W        = 8,
    parameter int unsigned             OUT_W       = 8,
    parameter logic        [ IN_W-1:0] IN_EXCLUDE  = '0,
    parameter logic        [OUT_W-1:0] OUT_EXCLUDE = '0,
    parameter logic        [ IN_W-1:0] IN_SAFE     = '0,
    parameter logic        [OUT_W-1:0] OUT_SAFE    = '0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  wsc_t             wsc_i,
    input  logic             wsi_i,
    output logic             wso_o,
    input  wpc_t             wpc_i,
    input  logic [TAM_W-1:0] wpi_i,
    output logic [TAM_W-1:0] wpo_o,
    input  logic [ IN_W-1:0] chip_wrp_func_i,
    output logic [OUT_W-1:0] wrp_chip_func_o,
    output logic [ IN_W-1:0] wrp_core_func_o,
    input  logic [OUT_W-1:0] core_wrp_func_i,
    output logic             wrp_core_clk_en_o,
    output logic             wrp_core_scan_en_o,
    output logic [TAM_W-1:0] wrp_core_scan_o,
    input  logic [TAM_W-1:0] core_wrp_scan_i
);

  logic                  rst_sync_n;
  // Only the BYPASS, INTEST, EXTEST and transit bits gate strobes here; NORMAL
  // and ISOLATE act through wir_ctrl alone (the bound checker reads all six).
  // In transit every data-register strobe is ignored.
  wir_mode_t             wir_mode;
  wrp_ctrl_t             wir_ctrl;
  logic                  wir_wso;
  logic                  wby_wso;
  logic                  wbr_wso;
  logic      [TAM_W-1:0] wbr_wpo;
  logic      [TAM_W-1:0] bypass_wpo;

  herd_tam_rst_sync u_rst_sync (
      .clk    (clk),
      .rst_n_i(rst_n),
      .rst_n_o(rst_sync_n)
  );

  herd_tam_wir u_wir (
      .clk       (clk),
      .rst_n     (rst_sync_n),
      .wsc_i     (wsc_i),
      .wsi_i     (wsi_i),
      .wir_wso_o (wir_wso),
      .wir_mode_o(wir_mode),
      .wir_ctrl_o(wir_ctrl)
  );

  // ---------------------------------------------------------------------------
  // Data-register strobes. With SelectWIR low the WSC acts on the selected data
  // register under the WIR's priority: WRSTN, capture, shift, update. The WPC
  // keeps the same capture, shift, update order. These terms feed flop enables
  // only; the one-hot mode says which register a strobe reaches.
  // ---------------------------------------------------------------------------
  logic wsc_dr_capture;
  logic wsc_dr_shift;
  logic wsc_dr_update;
  logic wpc_capture;
  logic wpc_shift;
  logic wpc_update;

  assign wsc_dr_capture = wsc_i.wrstn & ~wsc_i.select_wir & wsc_i.capture_wr;
  assign wsc_dr_shift = wsc_i.wrstn & ~wsc_i.select_wir & ~wsc_i.capture_wr & wsc_i.shift_wr;
  assign wsc_dr_update  = wsc_i.wrstn & ~wsc_i.select_wir & ~wsc_i.capture_wr & ~wsc_i.shift_wr
                        & wsc_i.update_wr;
  assign wpc_capture = wpc_i.capture;
  assign wpc_shift = ~wpc_i.capture & wpc_i.shift;
  assign wpc_update = ~wpc_i.capture & ~wpc_i.shift & wpc_i.update;

  // WBY is the serial data register in every instruction but EXTEST, and
  // takes no strobe in the intermediate clock of a mode change.
  logic wby_selected;
  logic wby_capture_en;
  logic wby_shift_en;

  assign wby_selected   = ~wir_ctrl.dr_wbr & ~wir_mode.transit;
  assign wby_capture_en = wsc_dr_capture & wby_selected;
  assign wby_shift_en   = wsc_dr_shift & wby_selected;

  herd_tam_wby u_wby (
      .clk         (clk),
      .rst_n       (rst_sync_n),
      .capture_en_i(wby_capture_en),
      .shift_en_i  (wby_shift_en),
      .wsi_i       (wsi_i),
      .wby_wso_o   (wby_wso)
  );

  // The WBR takes the serial strobes in EXTEST and the parallel strobes in
  // INTEST and EXTEST. Both ports never strobe together in a legal sequence;
  // if they do, the strobes merge under the same priority and a serial shift
  // takes the serial path. In transit the WPP select and the mode bits are
  // clear, so no strobe reaches the WBR.
  logic wbr_par_selected;
  logic wbr_ser_capture;
  logic wbr_ser_shift;
  logic wbr_ser_update;
  logic wbr_capture;
  logic wbr_shift;
  logic wbr_update;
  logic wbr_in_capture_en;
  logic wbr_out_capture_en;
  logic wbr_update_en;

  assign wbr_par_selected = wir_ctrl.wpp_wbr;
  assign wbr_ser_capture = wsc_dr_capture & wir_mode.extest;
  assign wbr_ser_shift = wsc_dr_shift & wir_mode.extest;
  assign wbr_ser_update = wsc_dr_update & wir_mode.extest;
  assign wbr_capture = wbr_ser_capture | (wpc_capture & wbr_par_selected);
  assign wbr_shift = ~wbr_capture & (wbr_ser_shift | (wpc_shift & wbr_par_selected));
  assign wbr_update = ~wbr_capture & ~wbr_shift & (wbr_ser_update | (wpc_update & wbr_par_selected));
  // INTEST capture is the core's functional clock: the output cells take the
  // core outputs, the input cells hold the stimulus they apply. Update stages
  // drive the tile outputs only in EXTEST.
  assign wbr_in_capture_en = wbr_capture & wir_mode.extest;
  assign wbr_out_capture_en = wbr_capture & wir_mode.intest;
  assign wbr_update_en = wbr_update & wir_mode.extest;

  herd_tam_wbr #(
      .TAM_W      (TAM_W),
      .IN_W       (IN_W),
      .OUT_W      (OUT_W),
      .IN_EXCLUDE (IN_EXCLUDE),
      .OUT_EXCLUDE(OUT_EXCLUDE),
      .IN_SAFE    (IN_SAFE),
      .OUT_SAFE   (OUT_SAFE)
  ) u_wbr (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .update_rst_n_i  (wsc_i.wrstn),
      .shift_en_i      (wbr_shift),
      .ser_shift_i     (wbr_ser_shift),
      .in_capture_en_i (wbr_in_capture_en),
      .out_capture_en_i(wbr_out_capture_en),
      .update_en_i     (wbr_update_en),
      .core_chain_i    (wir_ctrl.core_test),
      .in_safe_i       (wir_ctrl.in_safe),
      .in_cell_i       (wir_ctrl.in_cell),
      .out_safe_i      (wir_ctrl.out_safe),
      .out_update_i    (wir_ctrl.out_update),
      .wsi_i           (wsi_i),
      .wbr_wso_o       (wbr_wso),
      .wpi_i           (wpi_i),
      .wbr_wpo_o       (wbr_wpo),
      .chip_wrp_func_i (chip_wrp_func_i),
      .wbr_core_func_o (wrp_core_func_o),
      .core_wrp_func_i (core_wrp_func_i),
      .wbr_chip_func_o (wrp_chip_func_o),
      .wbr_core_scan_o (wrp_core_scan_o),
      .core_wrp_scan_i (core_wrp_scan_i)
  );

  logic bypass_shift_en;
  assign bypass_shift_en = wpc_i.shift & wir_mode.bypass;

  herd_tam_wpp_bypass #(
      .TAM_W(TAM_W)
  ) u_wpp_bypass (
      .clk         (clk),
      .rst_n       (rst_sync_n),
      .shift_en_i  (bypass_shift_en),
      .wpi_i       (wpi_i),
      .bypass_wpo_o(bypass_wpo)
  );

  // ---------------------------------------------------------------------------
  // Port muxes. SelectWIR comes from an engine flop; the data-register and WPP
  // selects are WIR update-stage flops, so WSO and WPO are muxes of flop
  // outputs (WPO adds the core chain's scan-out where a segment ends in it).
  // WPO is 0 in NORMAL, ISOLATE and transit, where neither WPP select is set.
  // ---------------------------------------------------------------------------
  assign wso_o = wsc_i.select_wir ? wir_wso : (wir_ctrl.dr_wbr ? wbr_wso : wby_wso);
  assign wpo_o = ({TAM_W{wir_ctrl.wpp_wbr}} & wbr_wpo) | ({TAM_W{wir_ctrl.wpp_bypass}} & bypass_wpo);

  // Core clock and scan enables, synchronous on clk: in INTEST the core clocks
  // only on this tile's WPC shift (scan) and capture (one functional clock).
  assign wrp_core_clk_en_o = wir_ctrl.clk_free | (wir_ctrl.core_test & (wpc_i.shift | wpc_i.capture));
  assign wrp_core_scan_en_o = wir_ctrl.core_test & ~wpc_i.capture;

  logic unused_mode_bits;
  assign unused_mode_bits = ^{wir_mode.normal, wir_mode.isolate};

endmodule
