// Gate-level stand-in for herd_tam_engine: the synthesized netlist, renamed
// herd_tam_engine_gates, behind the RTL top's parameters and ports, so the chip
// bench runs on it unchanged. Only the synthesized parameter set is accepted.
module herd_tam_engine
  import herd_tam_pkg::*;
#(
    parameter int unsigned N_TILES     = 16,
    parameter int unsigned TAM_W       = 8,
    parameter int unsigned CHAIN_LEN   = 256,
    parameter int unsigned TAM_LATENCY = 0
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          ctl_cyc_i,
    input  logic                          ctl_stb_i,
    input  logic                          ctl_we_i,
    input  logic [        7:0]            ctl_adr_i,
    input  logic [       31:0]            ctl_dat_i,
    input  logic [        3:0]            ctl_sel_i,
    output logic [       31:0]            ctl_dat_o,
    output logic                          ctl_ack_o,
    output logic                          ctl_err_o,
    output logic                          ctl_stall_o,
    output logic                          pat_cyc_o,
    output logic                          pat_stb_o,
    output logic                          pat_we_o,
    output logic [       31:0]            pat_adr_o,
    output logic [        3:0]            pat_sel_o,
    output logic [       31:0]            pat_dat_o,
    input  logic [       31:0]            pat_dat_i,
    input  logic                          pat_ack_i,
    input  logic                          pat_err_i,
    input  logic                          pat_stall_i,
    output logic [  TAM_W-1:0]            wpi_o,
    output wpc_t [N_TILES-1:0]            wpc_o,
    input  logic [N_TILES-1:0][TAM_W-1:0] wpo_i,
    output wsc_t                          wsc_o,
    output logic                          wsi_o,
    input  logic                          wso_i,
    input  wsc_t                          ext_wsc_i,
    input  logic                          ext_wsi_i,
    output logic                          ext_wso_o,
    output logic                          irq_o
);

  // The netlist is synthesized at the engine's default parameters.
  if ((N_TILES != 16) || (TAM_W != 8) || (CHAIN_LEN != 256) || (TAM_LATENCY != 0))
  begin : g_not_synthesized
    $fatal(1, "netlist herd_tam_engine: synthesized at the default parameters only");
  end

  herd_tam_engine_gates u_gates (
      .clk        (clk),
      .rst_n      (rst_n),
      .ctl_cyc_i  (ctl_cyc_i),
      .ctl_stb_i  (ctl_stb_i),
      .ctl_we_i   (ctl_we_i),
      .ctl_adr_i  (ctl_adr_i),
      .ctl_dat_i  (ctl_dat_i),
      .ctl_sel_i  (ctl_sel_i),
      .ctl_dat_o  (ctl_dat_o),
      .ctl_ack_o  (ctl_ack_o),
      .ctl_err_o  (ctl_err_o),
      .ctl_stall_o(ctl_stall_o),
      .pat_cyc_o  (pat_cyc_o),
      .pat_stb_o  (pat_stb_o),
      .pat_we_o   (pat_we_o),
      .pat_adr_o  (pat_adr_o),
      .pat_sel_o  (pat_sel_o),
      .pat_dat_o  (pat_dat_o),
      .pat_dat_i  (pat_dat_i),
      .pat_ack_i  (pat_ack_i),
      .pat_err_i  (pat_err_i),
      .pat_stall_i(pat_stall_i),
      .wpi_o      (wpi_o),
      .wpc_o      (wpc_o),
      .wpo_i      (wpo_i),
      .wsc_o      (wsc_o),
      .wsi_o      (wsi_o),
      .wso_i      (wso_i),
      .ext_wsc_i  (ext_wsc_i),
      .ext_wsi_i  (ext_wsi_i),
      .ext_wso_o  (ext_wso_o),
      .irq_o      (irq_o)
  );

endmodule
