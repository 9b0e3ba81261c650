// The engine side of the chip-level testbenches: herd_tam_engine with the
// Wishbone pattern memory on its fetch master. The control slave, the TAM and
// the serial ports are the testbench's; the memory's configuration is set
// hierarchically (u_mem), its image by load_image.
module chip_engine
  import herd_tam_pkg::*;
#(
    parameter int N_TILES     = 16,
    parameter int TAM_W       = 8,
    parameter int CHAIN_LEN   = 256,
    parameter int TAM_LATENCY = 0,
    parameter int MEM_WORDS   = 8192
) (
    input  logic                          clk,
    input  logic                          rst_n,
    // Control slave, from the host or the TAP's master.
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
    // TAM, serial daisy chain and the external WSC source.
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

  logic pat_cyc;
  logic pat_stb;
  logic pat_we;
  logic pat_ack;
  logic pat_err;
  logic pat_stall;
  logic [31:0] pat_adr;
  logic [31:0] pat_dat_w;
  logic [31:0] pat_dat_r;
  logic [3:0] pat_sel;

  herd_tam_engine #(
      .N_TILES    (N_TILES),
      .TAM_W      (TAM_W),
      .CHAIN_LEN  (CHAIN_LEN),
      .TAM_LATENCY(TAM_LATENCY)
  ) u_engine (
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
      .pat_cyc_o  (pat_cyc),
      .pat_stb_o  (pat_stb),
      .pat_we_o   (pat_we),
      .pat_adr_o  (pat_adr),
      .pat_sel_o  (pat_sel),
      .pat_dat_o  (pat_dat_w),
      .pat_dat_i  (pat_dat_r),
      .pat_ack_i  (pat_ack),
      .pat_err_i  (pat_err),
      .pat_stall_i(pat_stall),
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

  wb_pattern_mem #(
      .WORDS(MEM_WORDS)
  ) u_mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .cyc_i  (pat_cyc),
      .stb_i  (pat_stb),
      .we_i   (pat_we),
      .adr_i  (pat_adr),
      .sel_i  (pat_sel),
      .dat_i  (pat_dat_w),
      .dat_o  (pat_dat_r),
      .ack_o  (pat_ack),
      .err_o  (pat_err),
      .stall_o(pat_stall)
  );

  // The model's memory image, based at address 0. $readmemh of a missing
  // file only warns in Icarus, so the file is opened first.
  task automatic load_image(input string path);
    int fd;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("TEST FAILED: pattern memory image %s missing", path);
      $fatal(1, "no memory image");
    end
    $fclose(fd);
    u_mem.base = 32'h0;
    u_mem.load(path);
  endtask

endmodule
