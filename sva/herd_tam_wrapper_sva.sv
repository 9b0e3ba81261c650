// Bound checker for herd_tam_wrapper: one-hot WIR mode, path selects that
// match the instruction table, mode changes only at UpdateWR, WRSTN or after an
// intermediate clock, safe values, transparency, idle WPO, core clock control
// and no data-register strobe in an intermediate clock. Verilator only.
module herd_tam_wrapper_sva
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
    input logic                  clk,
    input logic                  rst_n,
    input logic                  rst_sync_n,
    input wsc_t                  wsc_i,
    input wpc_t                  wpc_i,
    input logic      [TAM_W-1:0] wpo_o,
    input logic      [ IN_W-1:0] chip_wrp_func_i,
    input logic      [ IN_W-1:0] wrp_core_func_o,
    input logic      [OUT_W-1:0] core_wrp_func_i,
    input logic      [OUT_W-1:0] wrp_chip_func_o,
    input logic                  wrp_core_clk_en_o,
    input logic                  wrp_core_scan_en_o,
    input wir_mode_t             wir_mode,
    input wrp_ctrl_t             wir_ctrl,
    // Flop enables of the data registers
    input logic                  wby_capture_en,
    input logic                  wby_shift_en,
    input logic                  wbr_shift,
    input logic                  wbr_in_capture_en,
    input logic                  wbr_out_capture_en,
    input logic                  wbr_update_en,
    input logic                  bypass_shift_en
);

  // Path selects of each instruction, row by row from the instruction table.
  function automatic wrp_ctrl_t table_ctrl(wir_mode_t mode);
    wrp_ctrl_t ctrl;
    ctrl = '0;
    if (mode.normal) begin
      ctrl.clk_free = 1'b1;
    end
    if (mode.bypass) begin
      ctrl.clk_free   = 1'b1;
      ctrl.wpp_bypass = 1'b1;
    end
    if (mode.intest) begin
      ctrl.out_safe  = 1'b1;
      ctrl.in_cell   = 1'b1;
      ctrl.core_test = 1'b1;
      ctrl.wpp_wbr   = 1'b1;
    end
    if (mode.extest) begin
      ctrl.out_update = 1'b1;
      ctrl.in_safe    = 1'b1;
      ctrl.dr_wbr     = 1'b1;
      ctrl.wpp_wbr    = 1'b1;
    end
    if (mode.isolate) begin
      ctrl.out_safe = 1'b1;
      ctrl.in_safe  = 1'b1;
      ctrl.clk_free = 1'b1;
    end
    return ctrl;
  endfunction

  // Only bits with a cell are isolated; excluded bits always pass straight.
  localparam logic [IN_W-1:0] IN_CELL = ~IN_EXCLUDE;
  localparam logic [OUT_W-1:0] OUT_CELL = ~OUT_EXCLUDE;

  // The whole update stage seen by the functional paths, and the WSC events
  // that may and may not change it.
  logic [$bits(wir_mode_t)+$bits(wrp_ctrl_t)-1:0] wir_state;
  logic                                           wir_update_or_reset;
  logic                                           wir_shift_or_capture;
  assign wir_state = {wir_mode, wir_ctrl};
  assign wir_update_or_reset = (wsc_i.select_wir && wsc_i.update_wr) || !wsc_i.wrstn;
  logic data_reg_enabled;
  assign data_reg_enabled = wby_capture_en || wby_shift_en || wbr_shift || wbr_in_capture_en ||
      wbr_out_capture_en || wbr_update_en || bypass_shift_en;
  assign wir_shift_or_capture = wsc_i.wrstn && (wsc_i.shift_wr || wsc_i.capture_wr);

  default clocking cb @(posedge clk);
  endclocking
  // The pin term covers the first clock, when a reset held from time 0 has not
  // yet reached flops that start from a random state.
  default disable iff (!rst_n || !rst_sync_n);

  // ---------------------------------------------------------------------------
  // WIR
  // ---------------------------------------------------------------------------
  a_mode_onehot :
  assert property ($onehot(wir_mode))
  else $error("herd_tam_wrapper_sva: WIR mode %b is not one-hot", wir_mode);

  // In an intermediate clock the selects are checked by herd_tam_wir_sva.
  a_ctrl_matches_mode :
  assert property (!wir_mode.transit |-> (wir_ctrl == table_ctrl(wir_mode)))
  else $error("herd_tam_wrapper_sva: path selects %b do not match mode %b", wir_ctrl, wir_mode);

  a_mode_changes_at_update :
  assert property (!$stable(wir_state) |-> $past(wir_update_or_reset || wir_mode.transit))
  else $error("herd_tam_wrapper_sva: mode or selects changed without UpdateWR, WRSTN or transit");

  a_mode_stable_on_shift :
  assert property (wir_shift_or_capture && !wir_mode.transit |=> $stable(wir_state))
  else $error("herd_tam_wrapper_sva: WIR shift or capture touched the mode");

  a_wrstn_normal_or_transit :
  assert property (!wsc_i.wrstn |=> (wir_mode.normal || wir_mode.transit))
  else $error("herd_tam_wrapper_sva: WRSTN did not start the return to NORMAL");

  a_wrstn_settled_normal :
  assert property (!wsc_i.wrstn && !wir_mode.transit |=> wir_mode.normal)
  else $error("herd_tam_wrapper_sva: WRSTN outside a mode change did not give NORMAL at once");

  a_wrstn_two_clocks_normal :
  assert property (!wsc_i.wrstn ##1 !wsc_i.wrstn |=> wir_mode.normal)
  else $error("herd_tam_wrapper_sva: two WRSTN clocks did not give NORMAL");

  // ---------------------------------------------------------------------------
  // Functional paths
  // ---------------------------------------------------------------------------
  a_tile_out_safe :
  assert property ((wir_mode.intest || wir_mode.isolate) |->
                   ((wrp_chip_func_o & OUT_CELL) == (OUT_SAFE & OUT_CELL)))
  else $error("herd_tam_wrapper_sva: tile outputs %h are not the safe values", wrp_chip_func_o);

  a_core_in_safe :
  assert property ((wir_mode.extest || wir_mode.isolate) |->
                   ((wrp_core_func_o & IN_CELL) == (IN_SAFE & IN_CELL)))
  else $error("herd_tam_wrapper_sva: core inputs %h are not the safe values", wrp_core_func_o);

  a_transparent :
  assert property ((wir_mode.normal || wir_mode.bypass) |->
                   (wrp_chip_func_o == core_wrp_func_i) && (wrp_core_func_o == chip_wrp_func_i))
  else $error("herd_tam_wrapper_sva: wrapper not transparent in NORMAL or BYPASS");

  // The same from the select flops, in an intermediate clock too.
  a_tile_out_safe_sel :
  assert property (wir_ctrl.out_safe |-> ((wrp_chip_func_o & OUT_CELL) == (OUT_SAFE & OUT_CELL)))
  else $error("herd_tam_wrapper_sva: tile outputs %h not safe with out_safe set", wrp_chip_func_o);

  a_core_in_safe_sel :
  assert property (wir_ctrl.in_safe |-> ((wrp_core_func_o & IN_CELL) == (IN_SAFE & IN_CELL)))
  else $error("herd_tam_wrapper_sva: core inputs %h not safe with in_safe set", wrp_core_func_o);

  a_tile_out_direct_sel :
  assert property (!wir_ctrl.out_safe && !wir_ctrl.out_update |->
                   (wrp_chip_func_o == core_wrp_func_i))
  else $error("herd_tam_wrapper_sva: tile outputs not the core outputs with both selects clear");

  a_core_in_direct_sel :
  assert property (!wir_ctrl.in_safe && !wir_ctrl.in_cell |-> (wrp_core_func_o == chip_wrp_func_i))
  else $error("herd_tam_wrapper_sva: core inputs not the tile inputs with both selects clear");

  a_excluded_pass :
  assert property (((wrp_core_func_o & IN_EXCLUDE) == (chip_wrp_func_i & IN_EXCLUDE)) &&
                   ((wrp_chip_func_o & OUT_EXCLUDE) == (core_wrp_func_i & OUT_EXCLUDE)))
  else $error("herd_tam_wrapper_sva: an excluded bit does not pass straight through");

  // ---------------------------------------------------------------------------
  // Parallel port and core controls
  // ---------------------------------------------------------------------------
  a_wpo_idle :
  assert property ((wir_mode.normal || wir_mode.isolate || wir_mode.transit) |-> (wpo_o == '0))
  else $error("herd_tam_wrapper_sva: WPO %h is not 0 in NORMAL, ISOLATE or transit", wpo_o);

  a_transit_core_held :
  assert property (wir_mode.transit |-> (!wrp_core_clk_en_o && !wrp_core_scan_en_o))
  else $error("herd_tam_wrapper_sva: core clock or scan enable in an intermediate clock");

  a_transit_no_strobe :
  assert property (wir_mode.transit |-> !data_reg_enabled)
  else $error("herd_tam_wrapper_sva: a strobe reached a data register in an intermediate clock");

  a_core_clk_held_extest :
  assert property (wir_mode.extest |-> !wrp_core_clk_en_o)
  else $error("herd_tam_wrapper_sva: core clock enabled in EXTEST");

  a_core_clk_free :
  assert property ((wir_mode.normal || wir_mode.bypass || wir_mode.isolate) |-> wrp_core_clk_en_o)
  else $error("herd_tam_wrapper_sva: core clock not free in NORMAL, BYPASS or ISOLATE");

  a_core_clk_intest :
  assert property (wir_mode.intest |-> (wrp_core_clk_en_o == (wpc_i.shift || wpc_i.capture)))
  else $error("herd_tam_wrapper_sva: INTEST core clock enable does not follow WPC");

  a_core_clk_not_on_update :
  assert property ((wpc_i.update && !wpc_i.shift && !wpc_i.capture) |->
                   (wrp_core_clk_en_o == wir_ctrl.clk_free))
  else $error("herd_tam_wrapper_sva: a WPC update strobe clocked the core");

  a_core_scan_en :
  assert property (wrp_core_scan_en_o == (wir_mode.intest && !wpc_i.capture))
  else $error("herd_tam_wrapper_sva: core scan enable %b outside INTEST shift", wrp_core_scan_en_o);

endmodule

bind herd_tam_wrapper herd_tam_wrapper_sva #(
    .TAM_W      (TAM_W),
    .IN_W       (IN_W),
    .OUT_W      (OUT_W),
    .IN_EXCLUDE (IN_EXCLUDE),
    .OUT_EXCLUDE(OUT_EXCLUDE),
    .IN_SAFE    (IN_SAFE),
    .OUT_SAFE   (OUT_SAFE)
) u_herd_tam_wrapper_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .rst_sync_n        (rst_sync_n),
    .wsc_i             (wsc_i),
    .wpc_i             (wpc_i),
    .wpo_o             (wpo_o),
    .chip_wrp_func_i   (chip_wrp_func_i),
    .wrp_core_func_o   (wrp_core_func_o),
    .core_wrp_func_i   (core_wrp_func_i),
    .wrp_chip_func_o   (wrp_chip_func_o),
    .wrp_core_clk_en_o (wrp_core_clk_en_o),
    .wrp_core_scan_en_o(wrp_core_scan_en_o),
    .wir_mode          (wir_mode),
    .wir_ctrl          (wir_ctrl),
    .wby_capture_en    (wby_capture_en),
    .wby_shift_en      (wby_shift_en),
    .wbr_shift         (wbr_shift),
    .wbr_in_capture_en (wbr_in_capture_en),
    .wbr_out_capture_en(wbr_out_capture_en),
    .wbr_update_en     (wbr_update_en),
    .bypass_shift_en   (bypass_shift_en)
);
