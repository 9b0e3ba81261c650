// Unit test of herd_tam_wrapper: reset (rst_n or WRSTN) returns the WBR update
// stages to their safe values. The update stages are loaded over the serial
// port in EXTEST, a reset returns the wrapper to NORMAL, and EXTEST is loaded
// again with no data-register access: the tile outputs must be the safe values.
module tb_mut_wrapper
  import herd_tam_pkg::*;
#(
    parameter int unsigned             TAM_W       = 2,
    parameter int unsigned             IN_W        = 3,
    parameter int unsigned             OUT_W       = 4,
    parameter logic        [ IN_W-1:0] IN_EXCLUDE  = 3'b100,
    parameter logic        [OUT_W-1:0] OUT_EXCLUDE = 4'b0100,
    parameter logic        [ IN_W-1:0] IN_SAFE     = 3'b011,
    parameter logic        [OUT_W-1:0] OUT_SAFE    = 4'b1010
);

  localparam int Cells = 5;  // non-excluded bits of both sides
  localparam int WrstnClocks = 2;  // as the engine drives it
  localparam int Watchdog = 5000;

  logic clk;
  // Falls at time 1, so the asynchronous reset takes effect from a known edge.
  logic rst_n = 1'b1;
  wsc_t wsc;
  logic wsi;
  logic wso;
  logic [TAM_W-1:0] wpi;
  logic [TAM_W-1:0] wpo;
  logic [IN_W-1:0] chip_in;
  logic [OUT_W-1:0] chip_out;
  logic [IN_W-1:0] core_in;
  logic [OUT_W-1:0] core_out;
  logic core_clk_en;
  logic core_scan_en;
  logic [TAM_W-1:0] core_scan_in;
  int errors = 0;
  int clocks = 0;

  herd_tam_wrapper #(
      .TAM_W      (TAM_W),
      .IN_W       (IN_W),
      .OUT_W      (OUT_W),
      .IN_EXCLUDE (IN_EXCLUDE),
      .OUT_EXCLUDE(OUT_EXCLUDE),
      .IN_SAFE    (IN_SAFE),
      .OUT_SAFE   (OUT_SAFE)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .wsc_i             (wsc),
      .wsi_i             (wsi),
      .wso_o             (wso),
      .wpc_i             (3'b000),
      .wpi_i             (wpi),
      .wpo_o             (wpo),
      .chip_wrp_func_i   (chip_in),
      .wrp_chip_func_o   (chip_out),
      .wrp_core_func_o   (core_in),
      .core_wrp_func_i   (core_out),
      .wrp_core_clk_en_o (core_clk_en),
      .wrp_core_scan_en_o(core_scan_en),
      .wrp_core_scan_o   (core_scan_in),
      .core_wrp_scan_i   (core_scan_in)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Functional inputs change every clock, so a stuck path shows.
  always @(posedge clk) begin
    clocks <= clocks + 1;
    chip_in <= IN_W'($urandom);
    core_out <= OUT_W'($urandom);
    wpi <= TAM_W'($urandom);
    if (clocks > Watchdog) begin
      $display("TEST FAILED: watchdog after %0d clocks", clocks);
      $fatal(1, "watchdog");
    end
  end

  task automatic error(input string what);
    errors++;
    $display("TEST FAILED: clock %0d: %s", clocks, what);
  endtask

  // One WSC action, presented after a falling edge and taken at the next
  // rising edge.
  task automatic wsc_action(input logic select_wir, input logic shift, input logic update,
                            input logic wrstn, input logic data);
    @(negedge clk);
    wsc.select_wir = select_wir;
    wsc.shift_wr = shift;
    wsc.capture_wr = 1'b0;
    wsc.update_wr = update;
    wsc.wrstn = wrstn;
    wsi = data;
  endtask

  task automatic wsc_idle(input int count);
    for (int i = 0; i < count; i++) wsc_action(1'b0, 1'b0, 1'b0, 1'b1, 1'b0);
  endtask

  // WIR load: four shifts, least significant bit first, then UpdateWR.
  task automatic wir_load(input logic [WIR_W-1:0] opcode);
    for (int bit_idx = 0; bit_idx < WIR_W; bit_idx++)
      wsc_action(1'b1, 1'b1, 1'b0, 1'b1, opcode[bit_idx]);
    wsc_action(1'b1, 1'b0, 1'b1, 1'b1, 1'b0);
    wsc_idle(3);
  endtask

  // EXTEST (specification, Instructions): tile outputs are the update
  // stages, core inputs the safe values; excluded bits pass straight through.
  task automatic check_extest(input logic [OUT_W-1:0] update_value, input string what);
    logic [OUT_W-1:0] expected;
    @(negedge clk);
    expected = (update_value & ~OUT_EXCLUDE) | (core_out & OUT_EXCLUDE);
    if (chip_out !== expected)
      error($sformatf("%s: tile outputs %b, expected %b", what, chip_out, expected));
    if (core_in !== ((IN_SAFE & ~IN_EXCLUDE) | (chip_in & IN_EXCLUDE)))
      error($sformatf("%s: core inputs %b, expected the safe values", what, core_in));
  endtask

  initial begin
    logic data;
    wsc = WSC_IDLE;
    wsi = 1'b0;
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    wsc_idle(4);

    wir_load(OP_EXTEST);
    check_extest(OUT_SAFE, "EXTEST after the first reset");
    for (int i = 0; i < WrstnClocks; i++) wsc_action(1'b0, 1'b0, 1'b0, 1'b0, 1'b0);
    wsc_idle(3);

    // Pass 0 and 1 reset by WRSTN, pass 2 by rst_n; the update stages hold all
    // ones or all zeros before it, each differing from the safe value in some
    // cell.
    for (int pass = 0; pass < 3; pass++) begin
      data = (pass != 1);
      wir_load(OP_EXTEST);
      for (int shift = 0; shift < Cells + 2; shift++) wsc_action(1'b0, 1'b1, 1'b0, 1'b1, data);
      wsc_action(1'b0, 1'b0, 1'b1, 1'b1, 1'b0);
      wsc_idle(2);
      check_extest({OUT_W{data}}, $sformatf("pass %0d after UpdateWR", pass));

      if (pass < 2) begin
        for (int i = 0; i < WrstnClocks; i++) wsc_action(1'b0, 1'b0, 1'b0, 1'b0, 1'b0);
      end else begin
        @(negedge clk);
        rst_n = 1'b0;
        repeat (2) @(negedge clk);
        rst_n = 1'b1;
      end
      wsc_idle(3);
      @(negedge clk);
      if (chip_out !== core_out || core_in !== chip_in)
        error($sformatf("pass %0d: not NORMAL after the reset", pass));

      // Back to EXTEST without touching the boundary register.
      wir_load(OP_EXTEST);
      check_extest(OUT_SAFE, $sformatf("pass %0d: EXTEST after the reset", pass));
      wsc_idle(2);
      for (int i = 0; i < WrstnClocks; i++) wsc_action(1'b0, 1'b0, 1'b0, 1'b0, 1'b0);
      wsc_idle(3);
    end

    if (errors == 0) $display("TEST PASSED: resets return the update stages to safe values");
    $finish;
  end

  logic unused_outputs;
  assign unused_outputs = ^{wso, wpo, core_clk_en, core_scan_en};

endmodule
