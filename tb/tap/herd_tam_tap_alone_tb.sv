// herd_tam_tap driving a chain of wrappers directly, with no engine: wsc_o to
// every wrapper, wsi_o to wrapper 0, the last wrapper's WSO back to wso_i.
// WIR load and readback, the WBY chain, a serial EXTEST scan of the boundary
// registers with the tile pins, and TRST_N. Expected values come from the
// wrapper chapter's cell placement and the TAP chapter's chain order,
// computed here; the TAP is compared with its reference model at every clock.
module herd_tam_tap_alone_tb
  import herd_tam_pkg::*;
  import tap_tb_pkg::*;
#(
    parameter int               N_WRAPPERS  = 3,
    parameter int               TAM_W       = 3,
    parameter int               IN_W        = 6,
    parameter int               OUT_W       = 5,
    parameter logic [ IN_W-1:0] IN_EXCLUDE  = 6'b00_0100,
    parameter logic [OUT_W-1:0] OUT_EXCLUDE = 5'b0_0010,
    parameter logic [ IN_W-1:0] IN_SAFE     = 6'b10_1001,
    parameter logic [OUT_W-1:0] OUT_SAFE    = 5'b1_0110
);

  localparam int MaxBits = 512;
  localparam int IrW = 4;
  localparam int MaxErrors = 30;
  localparam logic [31:0] IdcodeValue = 32'h1485_4001;
  localparam logic [IrW-1:0] OpIdcode = 4'h2;
  localparam logic [IrW-1:0] OpWirScan = 4'h4;
  localparam logic [IrW-1:0] OpWdrScan = 4'h5;
  localparam logic [IrW-1:0] OpBypass = 4'hF;
  localparam logic [3:0] WirNormal = 4'h0;
  localparam logic [3:0] WirIntest = 4'h1;
  localparam logic [3:0] WirExtest = 4'h2;
  localparam logic [3:0] WirIsolate = 4'h3;
  localparam logic [3:0] WirBypass = 4'hF;

  // Cell counts and the serial order of one wrapper's boundary register.
  function automatic int count_cells(input logic [63:0] exclude, input int width);
    int count;
    count = 0;
    for (int i = 0; i < width; i++) if (!exclude[i]) count++;
    return count;
  endfunction

  localparam int NIn = count_cells(64'(IN_EXCLUDE), IN_W);
  localparam int NOut = count_cells(64'(OUT_EXCLUDE), OUT_W);
  localparam int NCells = NIn + NOut;
  localparam int ChainBits = N_WRAPPERS * NCells;

  logic clk;
  logic rst_n;
  wsc_t wsc;
  logic wsi;
  logic wso;
  logic bsr_select;
  logic bsr_extest;
  logic bsr_capture;
  logic bsr_shift;
  logic bsr_update;
  logic bsr_si;
  logic ctl_cyc;
  logic ctl_stb;
  logic ctl_we;
  logic [7:0] ctl_adr;
  logic [31:0] ctl_dat_w;
  logic [3:0] ctl_sel;

  logic [N_WRAPPERS:0] serial_chain;
  logic [N_WRAPPERS-1:0][IN_W-1:0] chip_in;
  logic [N_WRAPPERS-1:0][IN_W-1:0] core_in;
  logic [N_WRAPPERS-1:0][OUT_W-1:0] chip_out;
  logic [N_WRAPPERS-1:0][OUT_W-1:0] core_out;
  logic [N_WRAPPERS-1:0] core_clk_en;
  logic [N_WRAPPERS-1:0] core_scan_en;
  logic [N_WRAPPERS-1:0][TAM_W-1:0] core_scan_in;
  logic [N_WRAPPERS-1:0][TAM_W-1:0] wpo;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // The TAP between the tester and its reference model; no control slave.
  tap_harness #(
      .MAX_BITS    (MaxBits),
      .IR_W        (IrW),
      .IDCODE_VALUE(IdcodeValue)
  ) u_pins (
      .clk          (clk),
      .rst_n        (rst_n),
      .wsc_o        (wsc),
      .wsi_o        (wsi),
      .wso_i        (wso),
      .bsr_select_o (bsr_select),
      .bsr_extest_o (bsr_extest),
      .bsr_capture_o(bsr_capture),
      .bsr_shift_o  (bsr_shift),
      .bsr_update_o (bsr_update),
      .bsr_si_o     (bsr_si),
      .bsr_so_i     (1'b0),
      .ctl_cyc_o    (ctl_cyc),
      .ctl_stb_o    (ctl_stb),
      .ctl_we_o     (ctl_we),
      .ctl_adr_o    (ctl_adr),
      .ctl_dat_o    (ctl_dat_w),
      .ctl_sel_o    (ctl_sel),
      .ctl_dat_i    (32'h0),
      .ctl_ack_i    (1'b0),
      .ctl_err_i    (1'b0),
      .ctl_stall_i  (1'b0)
  );

  assign serial_chain[0] = wsi;
  assign wso = serial_chain[N_WRAPPERS];

  for (genvar tile = 0; tile < N_WRAPPERS; tile++) begin : g_wrapper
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
        .wsc_i             (wsc),
        .wsi_i             (serial_chain[tile]),
        .wso_o             (serial_chain[tile+1]),
        .wpc_i             ('0),
        .wpi_i             ('0),
        .wpo_o             (wpo[tile]),
        .chip_wrp_func_i   (chip_in[tile]),
        .wrp_chip_func_o   (chip_out[tile]),
        .wrp_core_func_o   (core_in[tile]),
        .core_wrp_func_i   (core_out[tile]),
        .wrp_core_clk_en_o (core_clk_en[tile]),
        .wrp_core_scan_en_o(core_scan_en[tile]),
        .wrp_core_scan_o   (core_scan_in[tile]),
        .core_wrp_scan_i   ('0)
    );
  end

  // ---------------------------------------------------------------------------
  // Expected chain contents
  // ---------------------------------------------------------------------------
  int errors = 0;
  string phase_name = "reset";
  logic [N_WRAPPERS-1:0][3:0] opcode_now;
  // Serial boundary register of one wrapper from WSI: segment 0 head to
  // tail, then segment 1 ...; each entry is a cell: kind (0 input, 1 output)
  // and its index.
  bit cell_is_out[NCells];
  int cell_index[NCells];
  int in_port[NIn];
  int out_port[NOut];
  // Output cells' shift stages as the model knows them (unknown until a scan
  // has loaded them) and their update stages.
  logic [NOut-1:0] out_shift[N_WRAPPERS];
  bit out_shift_known = 1'b0;
  logic [NOut-1:0] out_update[N_WRAPPERS];

  task automatic error(input string what);
    errors++;
    if (errors <= MaxErrors) $display("TEST FAILED: %s: %s", phase_name, what);
  endtask

  task automatic build_order();
    int position;
    int count;
    count = 0;
    for (int i = 0; i < IN_W; i++) begin
      if (!IN_EXCLUDE[i]) begin
        in_port[count] = i;
        count++;
      end
    end
    count = 0;
    for (int i = 0; i < OUT_W; i++) begin
      if (!OUT_EXCLUDE[i]) begin
        out_port[count] = i;
        count++;
      end
    end
    position = 0;
    for (int seg = 0; seg < TAM_W; seg++) begin
      for (int j = 0; j < NIn; j++) begin
        if (j % TAM_W == seg) begin
          cell_is_out[position] = 1'b0;
          cell_index[position]  = j;
          position++;
        end
      end
      for (int k = 0; k < NOut; k++) begin
        if ((NIn + k) % TAM_W == seg) begin
          cell_is_out[position] = 1'b1;
          cell_index[position]  = k;
          position++;
        end
      end
    end
  endtask

  // Chain position p counted from the WSO end: wrapper N-1's last cell is 0.
  function automatic int pos_tile(input int position);
    return N_WRAPPERS - 1 - position / NCells;
  endfunction

  function automatic int pos_cell(input int position);
    return NCells - 1 - position % NCells;
  endfunction

  // WIR chain: the bit shifted in at shift j ends in tile N-1-floor(j/4),
  // opcode bit j mod 4, and the bit received at shift j comes from there.
  task automatic wir_scan(input logic [N_WRAPPERS-1:0][3:0] opcodes, input bit check);
    logic [MaxBits-1:0] data_in;
    logic [MaxBits-1:0] expected;
    logic [4*N_WRAPPERS-1:0] new_bits;
    logic [4*N_WRAPPERS-1:0] old_bits;
    // Flat copies: both simulators index them at run time.
    new_bits = opcodes;
    old_bits = opcode_now;
    data_in  = '0;
    expected = '0;
    for (int j = 0; j < 4 * N_WRAPPERS; j++) begin
      data_in[j]  = new_bits[4*(N_WRAPPERS-1-j/4)+j%4];
      expected[j] = old_bits[4*(N_WRAPPERS-1-j/4)+j%4];
    end
    u_pins.u_drv.scan_ir(IrW, MaxBits'(OpWirScan));
    u_pins.u_drv.scan_dr(4 * N_WRAPPERS, data_in);
    if (check && u_pins.u_drv.scan_tdo[4*N_WRAPPERS-1:0] !== expected[4*N_WRAPPERS-1:0])
      error($sformatf(
            "WIR readback 0x%0h, expected 0x%0h",
            u_pins.u_drv.scan_tdo[4*N_WRAPPERS-1:0],
            expected[4*N_WRAPPERS-1:0]
            ));
    opcode_now = opcodes;
  endtask

  task automatic check_ports(input string what);
    repeat (3) @(negedge clk);
    for (int tile = 0; tile < N_WRAPPERS; tile++) begin
      logic [ IN_W-1:0] want_core;
      logic [OUT_W-1:0] want_out;
      case (opcode_now[tile])
        WirExtest: begin
          want_core = (chip_in[tile] & IN_EXCLUDE) | (IN_SAFE & ~IN_EXCLUDE);
          want_out  = core_out[tile] & OUT_EXCLUDE;
          for (int k = 0; k < NOut; k++) want_out[out_port[k]] = out_update[tile][k];
        end
        WirIsolate: begin
          want_core = (chip_in[tile] & IN_EXCLUDE) | (IN_SAFE & ~IN_EXCLUDE);
          want_out  = (core_out[tile] & OUT_EXCLUDE) | (OUT_SAFE & ~OUT_EXCLUDE);
        end
        WirIntest: begin
          want_core = core_in[tile];
          want_out  = (core_out[tile] & OUT_EXCLUDE) | (OUT_SAFE & ~OUT_EXCLUDE);
        end
        default: begin
          want_core = chip_in[tile];
          want_out  = core_out[tile];
        end
      endcase
      if (core_in[tile] !== want_core || chip_out[tile] !== want_out)
        error($sformatf(
              "%s: wrapper %0d (opcode 0x%0h) core inputs 0x%0h tile outputs 0x%0h, expected 0x%0h 0x%0h",
              what,
              tile,
              opcode_now[tile],
              core_in[tile],
              chip_out[tile],
              want_core,
              want_out
              ));
    end
  endtask

  // One serial EXTEST scan through WDR_SCAN: Capture-DR (input cells take the
  // tile inputs, output cells hold), ChainBits shifts, Update-DR (output
  // update stages take their shift stages, the tile outputs show them).
  task automatic extest_scan();
    logic [MaxBits-1:0] data_in;
    logic [MaxBits-1:0] expected;
    logic [MaxBits-1:0] known;
    logic [N_WRAPPERS*IN_W-1:0] in_bits;
    for (int tile = 0; tile < N_WRAPPERS; tile++) begin
      chip_in[tile]  = IN_W'($urandom);
      core_out[tile] = OUT_W'($urandom);
    end
    in_bits  = chip_in;
    data_in  = MaxBits'({$urandom, $urandom, $urandom, $urandom});
    expected = '0;
    known    = '0;
    for (int p = 0; p < ChainBits; p++) begin
      int tile;
      int slot;
      tile = pos_tile(p);
      slot = pos_cell(p);
      if (!cell_is_out[slot]) begin
        expected[p] = in_bits[tile*IN_W+in_port[cell_index[slot]]];
        known[p] = 1'b1;
      end else if (out_shift_known) begin
        expected[p] = out_shift[tile][cell_index[slot]];
        known[p] = 1'b1;
      end
    end
    u_pins.u_drv.scan_ir(IrW, MaxBits'(OpWdrScan));
    u_pins.u_drv.scan(1'b0, ChainBits, data_in, ChainBits / 2, 2, TAP_RUN_TEST_IDLE);
    if (((u_pins.u_drv.scan_tdo ^ expected) & known) != 0)
      error($sformatf(
            "EXTEST scan read 0x%0h, expected 0x%0h under 0x%0h",
            u_pins.u_drv.scan_tdo[ChainBits-1:0],
            expected[ChainBits-1:0],
            known[ChainBits-1:0]
            ));
    for (int p = 0; p < ChainBits; p++) begin
      int tile;
      int slot;
      tile = pos_tile(p);
      slot = pos_cell(p);
      if (cell_is_out[slot]) begin
        out_shift[tile][cell_index[slot]]  = data_in[p];
        out_update[tile][cell_index[slot]] = data_in[p];
      end
    end
    out_shift_known = 1'b1;
    check_ports("after the EXTEST update");
  endtask

  initial begin
    int seed;
    logic [N_WRAPPERS-1:0][3:0] opcodes;
    rst_n = 1'b1;
    for (int tile = 0; tile < N_WRAPPERS; tile++) begin
      chip_in[tile] = '0;
      core_out[tile] = '0;
      opcode_now[tile] = WirNormal;
      out_shift[tile] = '0;
      out_update[tile] = safe_update_cells();
    end
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    build_order();
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    u_pins.u_ref.check_en = 1'b1;
    repeat (4) @(posedge clk);

    phase_name = "IDCODE";
    u_pins.u_drv.scan_dr(32, '0);
    if (u_pins.u_drv.scan_tdo[31:0] !== IdcodeValue) error("IDCODE");

    phase_name = "WIR load and readback";
    check_ports("out of reset");
    opcodes[0] = WirExtest;
    for (int tile = 1; tile < N_WRAPPERS; tile++)
    opcodes[tile] = (tile % 2) ? WirBypass : WirIsolate;
    wir_scan(opcodes, 1'b1);
    check_ports("per-wrapper opcodes");
    for (int tile = 0; tile < N_WRAPPERS; tile++) opcodes[tile] = 4'($urandom);
    wir_scan(opcodes, 1'b1);
    check_ports("random opcodes");
    wir_scan(opcodes, 1'b1);

    phase_name = "WBY chain";
    for (int tile = 0; tile < N_WRAPPERS; tile++) opcodes[tile] = WirNormal;
    wir_scan(opcodes, 1'b1);
    begin
      logic [MaxBits-1:0] data_in;
      data_in = MaxBits'($urandom);
      u_pins.u_drv.scan_ir(IrW, MaxBits'(OpWdrScan));
      u_pins.u_drv.scan_dr(N_WRAPPERS + 8, data_in);
      if (u_pins.u_drv.scan_tdo[N_WRAPPERS+7:0] !== {data_in[7:0], N_WRAPPERS'(0)})
        error($sformatf("WBY chain read 0x%0h", u_pins.u_drv.scan_tdo[N_WRAPPERS+7:0]));
    end

    phase_name = "serial EXTEST";
    for (int tile = 0; tile < N_WRAPPERS; tile++) opcodes[tile] = WirExtest;
    wir_scan(opcodes, 1'b1);
    check_ports("EXTEST, update stages at their safe values");
    repeat (3) extest_scan();
    wir_scan(opcodes, 1'b1);

    phase_name = "TRST_N";
    u_pins.u_drv.scan_ir(IrW, MaxBits'(OpWirScan));
    u_pins.u_drv.goto_state(TAP_SHIFT_DR);
    begin
      logic tdo_bit;
      repeat (5) u_pins.u_drv.tck_cycle(1'b0, 1'b1, tdo_bit);
    end
    u_pins.u_drv.pulse_trst(3);
    u_pins.u_drv.idle_clocks(6);
    for (int tile = 0; tile < N_WRAPPERS; tile++) opcode_now[tile] = WirNormal;
    check_ports("after TRST_N");
    u_pins.u_drv.scan_dr(32, '0);
    if (u_pins.u_drv.scan_tdo[31:0] !== IdcodeValue) error("IDCODE after TRST_N");
    for (int tile = 0; tile < N_WRAPPERS; tile++) opcodes[tile] = WirBypass;
    wir_scan(opcodes, 1'b1);
    wir_scan(opcodes, 1'b1);
    u_pins.u_drv.scan_ir(IrW, MaxBits'(OpBypass));
    u_pins.u_drv.idle_clocks(10);

    if (u_pins.u_ref.mismatches != 0)
      error($sformatf("%0d mismatches with the model", u_pins.u_ref.mismatches));
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "TAP-alone test failed");
    end
  end

  // Update stages leave reset at the ports' safe values.
  function automatic logic [NOut-1:0] safe_update_cells();
    logic [NOut-1:0] value;
    for (int k = 0; k < NOut; k++) value[k] = OUT_SAFE[out_port_of(k)];
    return value;
  endfunction

  function automatic int out_port_of(input int k);
    int count;
    count = 0;
    for (int i = 0; i < OUT_W; i++) begin
      if (!OUT_EXCLUDE[i]) begin
        if (count == k) return i;
        count++;
      end
    end
    return 0;
  endfunction

endmodule
