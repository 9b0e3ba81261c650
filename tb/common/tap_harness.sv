// herd_tam_tap between the pin-level tester (u_drv) that drives its pins and
// the reference model (u_ref) that checks its outputs at every clock, for the
// chip-level TAP benches. The WSC, pad register and control master ports are
// the testbench's.
module tap_harness
  import herd_tam_pkg::*;
#(
    parameter int          MAX_BITS     = 512,
    parameter int          IR_W         = 4,
    parameter logic [31:0] IDCODE_VALUE = 32'h1485_4001
) (
    input  logic        clk,
    input  logic        rst_n,
    // Wrapper serial control and data.
    output wsc_t        wsc_o,
    output logic        wsi_o,
    input  logic        wso_i,
    // The pad boundary-scan register's port.
    output logic        bsr_select_o,
    output logic        bsr_extest_o,
    output logic        bsr_capture_o,
    output logic        bsr_shift_o,
    output logic        bsr_update_o,
    output logic        bsr_si_o,
    input  logic        bsr_so_i,
    // Control-access master.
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

  logic tck;
  logic tms;
  logic tdi;
  logic trst_n;
  logic tdo;
  logic tdo_oe;

  herd_tam_tap #(
      .IR_W        (IR_W),
      .IDCODE_VALUE(IDCODE_VALUE)
  ) u_tap (
      .clk          (clk),
      .rst_n        (rst_n),
      .tck_i        (tck),
      .tms_i        (tms),
      .tdi_i        (tdi),
      .trst_n_i     (trst_n),
      .tdo_o        (tdo),
      .tdo_oe_o     (tdo_oe),
      .wsc_o        (wsc_o),
      .wsi_o        (wsi_o),
      .wso_i        (wso_i),
      .bsr_select_o (bsr_select_o),
      .bsr_extest_o (bsr_extest_o),
      .bsr_capture_o(bsr_capture_o),
      .bsr_shift_o  (bsr_shift_o),
      .bsr_update_o (bsr_update_o),
      .bsr_si_o     (bsr_si_o),
      .bsr_so_i     (bsr_so_i),
      .ctl_cyc_o    (ctl_cyc_o),
      .ctl_stb_o    (ctl_stb_o),
      .ctl_we_o     (ctl_we_o),
      .ctl_adr_o    (ctl_adr_o),
      .ctl_dat_o    (ctl_dat_o),
      .ctl_sel_o    (ctl_sel_o),
      .ctl_dat_i    (ctl_dat_i),
      .ctl_ack_i    (ctl_ack_i),
      .ctl_err_i    (ctl_err_i),
      .ctl_stall_i  (ctl_stall_i)
  );

  tap_pin_driver #(
      .MAX_BITS(MAX_BITS)
  ) u_drv (
      .clk     (clk),
      .tck_o   (tck),
      .tms_o   (tms),
      .tdi_o   (tdi),
      .trst_n_o(trst_n),
      .tdo_i   (tdo),
      .tdo_en_i(tdo_oe)
  );

  tap_ref_model #(
      .IR_W        (IR_W),
      .IDCODE_VALUE(IDCODE_VALUE)
  ) u_ref (
      .clk          (clk),
      .rst_n        (rst_n),
      .tck_i        (tck),
      .tms_i        (tms),
      .tdi_i        (tdi),
      .trst_n_i     (trst_n),
      .wso_i        (wso_i),
      .bsr_so_i     (bsr_so_i),
      .ctl_dat_i    (ctl_dat_i),
      .ctl_ack_i    (ctl_ack_i),
      .ctl_err_i    (ctl_err_i),
      .ctl_stall_i  (ctl_stall_i),
      .tdo_o        (tdo),
      .tdo_oe_o     (tdo_oe),
      .wsc_o        (wsc_o),
      .wsi_o        (wsi_o),
      .bsr_select_o (bsr_select_o),
      .bsr_extest_o (bsr_extest_o),
      .bsr_capture_o(bsr_capture_o),
      .bsr_shift_o  (bsr_shift_o),
      .bsr_update_o (bsr_update_o),
      .bsr_si_o     (bsr_si_o),
      .ctl_cyc_o    (ctl_cyc_o),
      .ctl_stb_o    (ctl_stb_o),
      .ctl_we_o     (ctl_we_o),
      .ctl_adr_o    (ctl_adr_o),
      .ctl_dat_o    (ctl_dat_o),
      .ctl_sel_o    (ctl_sel_o),
      // The state comparison is the unit test's; these benches check the pins.
      .dut_state_i  (4'h0)
  );

endmodule
