// Formal harness of herd_tam_wrapper: NORMAL is transparent, ISOLATE holds the
// safe values, and no functional mux sees two select flops change at one edge.
// PROPERTY picks the one proved: PROP_NORMAL, PROP_ISOLATE or PROP_BBM.
module herd_tam_wrapper_fv
  import herd_tam_pkg::*;
#(
    parameter int unsigned             PROPERTY    = 0,
    parameter int unsigned             TAM_W       = 8,
    parameter int unsigned             IN_W        = 8,
    parameter int unsigned             OUT_W       = 8,
    parameter logic        [ IN_W-1:0] IN_EXCLUDE  = '0,
    parameter logic        [OUT_W-1:0] OUT_EXCLUDE = '0,
    parameter logic        [ IN_W-1:0] IN_SAFE     = '0,
    parameter logic        [OUT_W-1:0] OUT_SAFE    = '0
) (
    input logic             clk,
    input logic             rst_n,
    input wsc_t             wsc_i,
    input logic             wsi_i,
    input wpc_t             wpc_i,
    input logic [TAM_W-1:0] wpi_i,
    input logic [ IN_W-1:0] chip_wrp_func_i,
    input logic [OUT_W-1:0] core_wrp_func_i,
    input logic [TAM_W-1:0] core_wrp_scan_i
);

  localparam int unsigned PROP_NORMAL = 0;
  localparam int unsigned PROP_ISOLATE = 1;
  localparam int unsigned PROP_BBM = 2;

  localparam logic [IN_W-1:0] IN_CELL = ~IN_EXCLUDE;
  localparam logic [OUT_W-1:0] OUT_CELL = ~OUT_EXCLUDE;

  // Every input is free in every clock: the WSC and WPC strobes in any
  // combination, the functional and scan inputs, and rst_n after the first
  // clock (reset in operation).
  logic             wso;
  logic [TAM_W-1:0] wpo;
  logic [OUT_W-1:0] wrp_chip_func;
  logic [ IN_W-1:0] wrp_core_func;
  logic             wrp_core_clk_en;
  logic             wrp_core_scan_en;
  logic             fv_init_q = 1'b1;

  always_ff @(posedge clk) begin
    fv_init_q <= 1'b0;
  end

  always_comb begin
    if (fv_init_q) begin
      assume (!rst_n);
    end
  end

  herd_tam_wrapper #(
      .TAM_W      (TAM_W),
      .IN_W       (IN_W),
      .OUT_W      (OUT_W),
      .IN_EXCLUDE (IN_EXCLUDE),
      .OUT_EXCLUDE(OUT_EXCLUDE),
      .IN_SAFE    (IN_SAFE),
      .OUT_SAFE   (OUT_SAFE)
  ) u_wrapper (
      .clk               (clk),
      .rst_n             (rst_n),
      .wsc_i             (wsc_i),
      .wsi_i             (wsi_i),
      .wso_o             (wso),
      .wpc_i             (wpc_i),
      .wpi_i             (wpi_i),
      .wpo_o             (wpo),
      .chip_wrp_func_i   (chip_wrp_func_i),
      .wrp_chip_func_o   (wrp_chip_func),
      .wrp_core_func_o   (wrp_core_func),
      .core_wrp_func_i   (core_wrp_func_i),
      .wrp_core_clk_en_o (wrp_core_clk_en),
      .wrp_core_scan_en_o(wrp_core_scan_en),
      .wrp_core_scan_o   (),
      .core_wrp_scan_i   (core_wrp_scan_i)
  );

  // The instruction in force, from the specification's WIR model.
  logic [WIR_W-1:0] model_op;
  logic             model_settled;
  logic [      1:0] model_out_pair;
  logic [      1:0] model_in_pair;
  logic             model_normal;
  logic             model_isolate;

  herd_tam_wir_model_fv u_model (
      .clk             (clk),
      .rst_n           (rst_n),
      .wsc_i           (wsc_i),
      .wsi_i           (wsi_i),
      .model_op_o      (model_op),
      .model_settled_o (model_settled),
      .model_out_pair_o(model_out_pair),
      .model_in_pair_o (model_in_pair)
  );

  assign model_normal  = model_settled && (model_op == OP_NORMAL);
  assign model_isolate = model_settled && (model_op == OP_ISOLATE);

  if (PROPERTY == PROP_NORMAL) begin : g_normal
    // In NORMAL, in the same clock: tile outputs are the core outputs, core
    // inputs the tile inputs, the core clock runs, no scan, WPO 0.
    always_comb begin
      if (rst_n && model_normal) begin
        a_normal_tile_out : assert (wrp_chip_func == core_wrp_func_i);
        a_normal_core_in : assert (wrp_core_func == chip_wrp_func_i);
        a_normal_clk_en : assert (wrp_core_clk_en);
        a_normal_scan_en : assert (!wrp_core_scan_en);
        a_normal_wpo : assert (wpo == '0);
      end
    end
  end else if (PROPERTY == PROP_ISOLATE) begin : g_isolate
    // In ISOLATE every cell-backed tile output and core input is its safe
    // value in every clock. Only a WIR update, WRSTN or rst_n ends ISOLATE
    // in the model, so every other WPC, WSC and functional input sequence
    // is covered.
    always_comb begin
      if (rst_n && model_isolate) begin
        a_isolate_tile_out : assert ((wrp_chip_func & OUT_CELL) == (OUT_SAFE & OUT_CELL));
        a_isolate_core_in : assert ((wrp_core_func & IN_CELL) == (IN_SAFE & IN_CELL));
      end
    end
  end else if (PROPERTY == PROP_BBM) begin : g_bbm
    // Break before make: at every edge each functional mux (tile output:
    // out_safe, out_update; core input: in_safe, in_cell) sees at most one of
    // its two select flops change. rst_n clears them asynchronously, which the
    // specification allows, so clocks in reset are not checked; the first
    // clock after the release compares against the reset values.
    logic [1:0] fv_out_sel;
    logic [1:0] fv_in_sel;
    logic [1:0] fv_out_sel_q;
    logic [1:0] fv_in_sel_q;

    assign fv_out_sel = {u_wrapper.wir_ctrl.out_safe, u_wrapper.wir_ctrl.out_update};
    assign fv_in_sel  = {u_wrapper.wir_ctrl.in_safe, u_wrapper.wir_ctrl.in_cell};

    always_ff @(posedge clk) begin
      fv_out_sel_q <= fv_out_sel;
      fv_in_sel_q  <= fv_in_sel;
    end

    always_comb begin
      if (rst_n && u_wrapper.rst_sync_n) begin
        a_bbm_tile_out : assert ((fv_out_sel ^ fv_out_sel_q) != 2'b11);
        a_bbm_core_in : assert ((fv_in_sel ^ fv_in_sel_q) != 2'b11);
      end
    end

    // The pairs also follow the specification's step rule, so each mux passes
    // the old instruction's source, the safe value or the new one's.
    always_comb begin
      if (rst_n) begin
        a_bbm_tile_out_step : assert (fv_out_sel == model_out_pair);
        a_bbm_core_in_step : assert (fv_in_sel == model_in_pair);
      end
    end
  end else begin : g_bad_property
    $fatal(1, "herd_tam_wrapper_fv: PROPERTY must be PROP_NORMAL, PROP_ISOLATE or PROP_BBM");
  end

  logic unused_fv;
  assign unused_fv = ^{wso, model_normal, model_isolate, model_out_pair, model_in_pair};

endmodule
