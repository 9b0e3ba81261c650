// Gate-level stand-in for herd_tam_wrapper: the netlist synthesized at the chip
// bench's parameters, renamed herd_tam_wrapper_gates, behind the RTL top's
// parameters and ports.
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

  if ((TAM_W != 8) || (IN_W != 8) || (OUT_W != 8) || (IN_EXCLUDE != 8'h80) ||
      (OUT_EXCLUDE != 8'h80) || (IN_SAFE != 8'hA5) || (OUT_SAFE != 8'hC3))
  begin : g_not_synthesized
    $fatal(1, "netlist herd_tam_wrapper: synthesized at the chip bench's parameters only");
  end

  herd_tam_wrapper_gates u_gates (
      .clk               (clk),
      .rst_n             (rst_n),
      .wsc_i             (wsc_i),
      .wsi_i             (wsi_i),
      .wso_o             (wso_o),
      .wpc_i             (wpc_i),
      .wpi_i             (wpi_i),
      .wpo_o             (wpo_o),
      .chip_wrp_func_i   (chip_wrp_func_i),
      .wrp_chip_func_o   (wrp_chip_func_o),
      .wrp_core_func_o   (wrp_core_func_o),
      .core_wrp_func_i   (core_wrp_func_i),
      .wrp_core_clk_en_o (wrp_core_clk_en_o),
      .wrp_core_scan_en_o(wrp_core_scan_en_o),
      .wrp_core_scan_o   (wrp_core_scan_o),
      .core_wrp_scan_i   (core_wrp_scan_i)
  );

endmodule
