// Chip-level testbench of herd_tam_tap: the TAP's Wishbone master drives the
// engine's control slave (no host) and its WSC port the engine's external WSC
// input; N_TILES wrappers around behavioural tiles, the TAM, the cascade ring
// and a Wishbone pattern memory complete the chip. Everything is done from
// the pins, by the command stream the generator wrote into +rundir, and
// checked against the values it expects; the TAP is also compared with its
// reference model at every clock.
module herd_tam_tap_chip_tb
  import herd_tam_pkg::*;
  import tap_tb_pkg::*;
#(
    parameter int N_TILES     = 16,
    parameter int TAM_W       = 8,
    parameter int CHAIN_LEN   = 256,
    parameter int TAM_LATENCY = 0,
    parameter int IN_W        = 8,
    parameter int OUT_W       = 8,
    parameter int CASC_W      = 4
);

  localparam int MemWords = 8192;
  localparam int ScriptCmds = 2048;
  localparam int MaxBits = 512;
  localparam int CtlDrW = 46;
  localparam int IrW = 4;
  localparam int MaxErrors = 30;
  localparam int PiW = IN_W - 1 - CASC_W;
  localparam logic [IN_W-1:0] InExclude = IN_W'(1) << (IN_W - 1);
  localparam logic [OUT_W-1:0] OutExclude = OUT_W'(1) << (OUT_W - 1);
  localparam logic [IN_W-1:0] InSafe = IN_W'(32'h5A5A_A5A5);
  localparam logic [OUT_W-1:0] OutSafe = OUT_W'(32'h3C3C_C3C3);
  localparam logic [31:0] IdcodeValue = 32'h1485_4001;
  localparam logic [IrW-1:0] OpIdcode = 4'h2;
  localparam logic [IrW-1:0] OpWirScan = 4'h4;
  localparam logic [IrW-1:0] OpCtlAccess = 4'h6;
  localparam logic [IrW-1:0] IrCapture = 4'h1;

  // Script commands, numbered as in model/herd_tam_tap_gen.py.
  typedef enum int {
    C_END      = 0,
    C_CONFIG   = 1,
    C_CHAIN    = 2,
    C_PHASE    = 3,
    C_FAULTCLR = 4,
    C_FAULT    = 5,
    C_IDCODE   = 6,
    C_CTLWR    = 7,
    C_CTLRD    = 8,
    C_CTLPOLL  = 9,
    C_BITS     = 10,
    C_WIRSCAN  = 11,
    C_TRSTSCAN = 12,
    C_MODESET  = 13,
    C_MODECHK  = 14,
    C_WAIT     = 15,
    C_PRINT    = 16,
    C_FLUSH    = 17
  } cmd_e;

  typedef enum int {
    MODE_NORMAL  = 0,
    MODE_BYPASS  = 1,
    MODE_INTEST  = 2,
    MODE_EXTEST  = 3,
    MODE_ISOLATE = 4
  } tile_mode_e;

  // ---------------------------------------------------------------------------
  // Chip nets
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;

  wsc_t tap_wsc;
  logic tap_wsi;
  logic tap_wso;
  logic bsr_select;
  logic bsr_extest;
  logic bsr_capture;
  logic bsr_shift;
  logic bsr_update;
  logic bsr_si;

  logic ctl_cyc;
  logic ctl_stb;
  logic ctl_we;
  logic ctl_ack;
  logic ctl_err;
  logic ctl_stall;
  logic [7:0] ctl_adr;
  logic [31:0] ctl_dat_w;
  logic [31:0] ctl_dat_r;
  logic [3:0] ctl_sel;

  logic [TAM_W-1:0] eng_wpi;
  wpc_t [N_TILES-1:0] eng_wpc;
  logic [N_TILES-1:0][TAM_W-1:0] eng_wpo;
  logic [N_TILES-1:0][TAM_W-1:0] tile_wpo;

  wsc_t eng_wsc;
  logic eng_wsi;
  logic eng_wso;
  logic irq;

  logic [N_TILES-1:0][IN_W-1:0] chip_in;
  logic [N_TILES-1:0][IN_W-1:0] core_in;
  logic [N_TILES-1:0][OUT_W-1:0] chip_out;
  logic [N_TILES-1:0][OUT_W-1:0] core_out;
  logic [N_TILES-1:0] core_clk_en;
  logic [N_TILES-1:0] core_scan_en;
  logic [N_TILES-1:0][CASC_W-1:0] casc_in;

  logic [N_TILES-1:0] excl_in;
  logic [N_TILES-1:0][PiW-1:0] pi_val;
  logic [TAM_W-1:0][15:0] chain_len;
  // The pad register is the integrator's: here a one-flop stand-in.
  logic pad_q;

  // Flat copies, so that both simulators index them at run time.
  logic [N_TILES*OUT_W-1:0] chip_out_bits;
  logic [N_TILES*IN_W-1:0] core_in_bits;

  assign chip_out_bits = chip_out;
  assign core_in_bits  = core_in;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // The chip
  // ---------------------------------------------------------------------------
  // The TAP between the tester and its reference model; its master drives
  // the engine's control slave, its WSC port the engine's external WSC input.
  tap_harness #(
      .MAX_BITS    (MaxBits),
      .IR_W        (IrW),
      .IDCODE_VALUE(IdcodeValue)
  ) u_pins (
      .clk          (clk),
      .rst_n        (rst_n),
      .wsc_o        (tap_wsc),
      .wsi_o        (tap_wsi),
      .wso_i        (tap_wso),
      .bsr_select_o (bsr_select),
      .bsr_extest_o (bsr_extest),
      .bsr_capture_o(bsr_capture),
      .bsr_shift_o  (bsr_shift),
      .bsr_update_o (bsr_update),
      .bsr_si_o     (bsr_si),
      .bsr_so_i     (pad_q),
      .ctl_cyc_o    (ctl_cyc),
      .ctl_stb_o    (ctl_stb),
      .ctl_we_o     (ctl_we),
      .ctl_adr_o    (ctl_adr),
      .ctl_dat_o    (ctl_dat_w),
      .ctl_sel_o    (ctl_sel),
      .ctl_dat_i    (ctl_dat_r),
      .ctl_ack_i    (ctl_ack),
      .ctl_err_i    (ctl_err),
      .ctl_stall_i  (ctl_stall)
  );

  always @(posedge clk) begin
    if (bsr_capture) pad_q <= 1'b0;
    else if (bsr_shift) pad_q <= bsr_si;
  end

  // Engine and pattern memory; the TAP's master drives the control slave.
  chip_engine #(
      .N_TILES    (N_TILES),
      .TAM_W      (TAM_W),
      .CHAIN_LEN  (CHAIN_LEN),
      .TAM_LATENCY(TAM_LATENCY),
      .MEM_WORDS  (MemWords)
  ) u_chip_engine (
      .clk        (clk),
      .rst_n      (rst_n),
      .ctl_cyc_i  (ctl_cyc),
      .ctl_stb_i  (ctl_stb),
      .ctl_we_i   (ctl_we),
      .ctl_adr_i  (ctl_adr),
      .ctl_dat_i  (ctl_dat_w),
      .ctl_sel_i  (ctl_sel),
      .ctl_dat_o  (ctl_dat_r),
      .ctl_ack_o  (ctl_ack),
      .ctl_err_o  (ctl_err),
      .ctl_stall_o(ctl_stall),
      .wpi_o      (eng_wpi),
      .wpc_o      (eng_wpc),
      .wpo_i      (eng_wpo),
      .wsc_o      (eng_wsc),
      .wsi_o      (eng_wsi),
      .wso_i      (eng_wso),
      .ext_wsc_i  (tap_wsc),
      .ext_wsi_i  (tap_wsi),
      .ext_wso_o  (tap_wso),
      .irq_o      (irq)
  );

  // The tiles, with TAM latency flops on the return path only.
  chip_tiles #(
      .N_TILES    (N_TILES),
      .TAM_W      (TAM_W),
      .IN_W       (IN_W),
      .OUT_W      (OUT_W),
      .CASC_W     (CASC_W),
      .IN_EXCLUDE (InExclude),
      .OUT_EXCLUDE(OutExclude),
      .IN_SAFE    (InSafe),
      .OUT_SAFE   (OutSafe)
  ) u_tiles (
      .clk           (clk),
      .rst_n         (rst_n),
      .fwd_depth_i   (2'd0),
      .ret_depth_i   (2'(TAM_LATENCY)),
      .wpi_i         (eng_wpi),
      .wpc_i         (eng_wpc),
      .wpo_o         (eng_wpo),
      .wsc_i         (eng_wsc),
      .wsi_i         (eng_wsi),
      .wso_o         (eng_wso),
      .chain_len_i   (chain_len),
      .chip_in_i     (chip_in),
      .casc_in_o     (casc_in),
      .tile_wpi_o    (),
      .tile_wpc_o    (),
      .tile_wpo_o    (tile_wpo),
      .chip_out_o    (chip_out),
      .core_in_o     (core_in),
      .core_out_o    (core_out),
      .core_clk_en_o (core_clk_en),
      .core_scan_en_o(core_scan_en),
      .cells_o       ()
  );

  for (genvar tile = 0; tile < N_TILES; tile++) begin : g_chip_in
    assign chip_in[tile] = {excl_in[tile], pi_val[tile], casc_in[tile]};
  end

  // ---------------------------------------------------------------------------
  // Monitors
  // ---------------------------------------------------------------------------
  int errors = 0;
  int cmd_index = 0;
  longint clk_edges = 0;
  longint watchdog_edges = 3000000;
  int wrstn_low_clocks = 0;

  task automatic error(input string what);
    errors++;
    if (errors <= MaxErrors) $display("TEST FAILED: cmd %0d: %s", cmd_index, what);
  endtask

  always @(posedge clk) clk_edges <= clk_edges + 1;

  always @(negedge clk) begin
    if (clk_edges > watchdog_edges) begin
      $display("TEST FAILED: watchdog after %0d clocks (cmd %0d)", clk_edges, cmd_index);
      $fatal(1, "watchdog");
    end
    if (rst_n === 1'b1) begin
      // The engine passes the TAP's WSC to the wrappers without a flop once
      // WSC_SEL is set; the chain returns to the TAP unchanged.
      if (tap_wso !== eng_wso) error("ext_wso_o differs from the chain's return");
      if (eng_wsc.wrstn === 1'b0) wrstn_low_clocks++;
      for (int tile = 0; tile < N_TILES; tile++) begin
        if (chip_out_bits[tile*OUT_W+OUT_W-1] !== excl_in[tile] ||
            core_in_bits[tile*IN_W+IN_W-1] !== excl_in[tile])
          error($sformatf("tile %0d: excluded port not passed through", tile));
      end
    end
  end

  // Random excluded and primary inputs while a mode check runs.
  bit chip_in_toggle = 1'b0;
  always @(posedge clk) begin
    if (chip_in_toggle) begin
      for (int tile = 0; tile < N_TILES; tile++) begin
        excl_in[tile] <= 1'($urandom);
        pi_val[tile]  <= PiW'($urandom);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Control access through the TAP
  // ---------------------------------------------------------------------------
  // Each CTL_ACCESS scan captures the status of the transfer before it, so
  // a request's outcome is checked by the next scan.
  logic [IrW-1:0] ir_now = OpIdcode;
  bit pending = 1'b0;
  bit pending_read = 1'b0;
  logic [7:0] pending_adr;
  logic [31:0] pending_exp;
  logic [31:0] pending_mask;
  logic [31:0] last_rdata;
  int ctl_scans = 0;

  task automatic load_ir(input logic [IrW-1:0] opcode);
    if (ir_now != opcode) begin
      if (ir_now == OpCtlAccess && opcode != OpCtlAccess) ctl_flush();
      u_pins.u_drv.scan_ir(IrW, MaxBits'(opcode));
      if (u_pins.u_drv.scan_tdo[IrW-1:0] !== IrCapture)
        error($sformatf("IR captured 0x%0h", u_pins.u_drv.scan_tdo[IrW-1:0]));
      ir_now = opcode;
    end
  endtask

  task automatic ctl_scan(input bit req, input bit write, input logic [7:0] adr,
                          input logic [31:0] wdata);
    logic [CtlDrW-1:0] request;
    logic [CtlDrW-1:0] cap;
    load_ir(OpCtlAccess);
    request = {wdata, adr, 4'hF, write, req};
    u_pins.u_drv.scan_dr(CtlDrW, MaxBits'(request));
    cap = u_pins.u_drv.scan_tdo[CtlDrW-1:0];
    ctl_scans++;
    last_rdata = cap[45:14];
    if (pending) begin
      // Bits 13:7 (SHORT and the reserved bits) read 0 after a full scan.
      if (cap[13:0] !== 14'b0000000_000_0110)
        error($sformatf(
              "%s of 0x%02h through CTL_ACCESS: status 0x%04h (done, ack expected)",
              pending_read ? "read" : "write",
              pending_adr,
              cap[13:0]
              ));
      else if (pending_read && (cap[45:14] & pending_mask) !== (pending_exp & pending_mask))
        error($sformatf(
              "read 0x%02h = 0x%08h, expected 0x%08h under mask 0x%08h",
              pending_adr,
              cap[45:14],
              pending_exp,
              pending_mask
              ));
      else if (!pending_read && cap[45:14] !== 32'h0) error("read data not 0 after a write");
    end
    pending = req;
    pending_read = req && !write;
    pending_adr = adr;
  endtask

  task automatic ctl_flush();
    if (pending) ctl_scan(1'b0, 1'b0, 8'h00, 32'h0);
  endtask

  task automatic ctl_write(input logic [7:0] adr, input logic [31:0] data);
    ctl_scan(1'b1, 1'b1, adr, data);
  endtask

  task automatic ctl_read(input logic [7:0] adr, input logic [31:0] expected,
                          input logic [31:0] mask);
    ctl_scan(1'b1, 1'b0, adr, 32'h0);
    pending_exp  = expected;
    pending_mask = mask;
  endtask

  // ---------------------------------------------------------------------------
  // Wrapper chain scans through WIR_SCAN
  // ---------------------------------------------------------------------------
  logic [MaxBits-1:0] scan_din;
  logic [MaxBits-1:0] scan_exp;
  logic [MaxBits-1:0] scan_exp_mask;

  task automatic wir_scan(input int length, input bit check);
    load_ir(OpWirScan);
    u_pins.u_drv.scan_dr(length, scan_din);
    if (check && ((u_pins.u_drv.scan_tdo ^ scan_exp) & scan_exp_mask) != 0)
      error($sformatf(
            "WIR readback through the TAP: 0x%0h, expected 0x%0h (%0d bits)",
            u_pins.u_drv.scan_tdo[127:0],
            scan_exp[127:0],
            length
            ));
  endtask

  // A WIR scan cut by TRST_N after `at_bit` shifts: every wrapper must
  // return to NORMAL, the TAP to Test-Logic-Reset.
  task automatic trst_in_scan(input int at_bit);
    logic tdo_bit;
    load_ir(OpWirScan);
    u_pins.u_drv.goto_state(TAP_SHIFT_DR);
    for (int shift = 0; shift < at_bit; shift++)
      u_pins.u_drv.tck_cycle(1'b0, scan_din[shift], tdo_bit);
    wrstn_low_clocks = 0;
    u_pins.u_drv.pulse_trst(3);
    u_pins.u_drv.idle_clocks(6);
    ir_now = OpIdcode;
    if (wrstn_low_clocks < 2)
      error($sformatf("WRSTN low for %0d clocks at the wrappers after TRST_N", wrstn_low_clocks));
  endtask

  // ---------------------------------------------------------------------------
  // Port-level mode check of every wrapper
  // ---------------------------------------------------------------------------
  tile_mode_e mode_expected[N_TILES];

  task automatic check_modes(input int cycles);
    logic [ IN_W-1:0] in_cells;
    logic [OUT_W-1:0] out_cells;
    in_cells = ~InExclude;
    out_cells = ~OutExclude;
    chip_in_toggle = 1'b1;
    repeat (cycles) begin
      @(negedge clk);
      for (int tile = 0; tile < N_TILES; tile++) begin
        string where;
        where = $sformatf("tile %0d in mode %0d", tile, mode_expected[tile]);
        case (mode_expected[tile])
          MODE_NORMAL, MODE_BYPASS: begin
            if (chip_out[tile] !== core_out[tile]) error({where, ": tile outputs not transparent"});
            if (core_in[tile] !== chip_in[tile]) error({where, ": core inputs not transparent"});
            if (core_clk_en[tile] !== 1'b1) error({where, ": core clock enable not 1"});
            if (core_scan_en[tile] !== 1'b0) error({where, ": core scan enable not 0"});
            if (mode_expected[tile] == MODE_NORMAL && tile_wpo[tile] !== '0)
              error({where, ": WPO not 0"});
          end
          MODE_ISOLATE: begin
            if ((chip_out[tile] & out_cells) !== (OutSafe & out_cells))
              error({where, ": tile outputs not at their safe values"});
            if ((core_in[tile] & in_cells) !== (InSafe & in_cells))
              error({where, ": core inputs not at their safe values"});
          end
          MODE_INTEST: begin
            if ((chip_out[tile] & out_cells) !== (OutSafe & out_cells))
              error({where, ": tile outputs not at their safe values"});
            if (core_clk_en[tile] !== 1'b0) error({where, ": core clock enable not 0"});
            if (core_scan_en[tile] !== 1'b1) error({where, ": core scan enable not 1"});
          end
          default: begin
            if ((core_in[tile] & in_cells) !== (InSafe & in_cells))
              error({where, ": core inputs not at their safe values"});
            if (core_clk_en[tile] !== 1'b0) error({where, ": core clock enable not 0"});
          end
        endcase
      end
    end
    chip_in_toggle = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Command interpreter
  // ---------------------------------------------------------------------------
  logic [31:0] script[5*ScriptCmds];
  string rundir;

  task automatic run_script();
    cmd_e op;
    logic [31:0] arg[4];
    string problem;
    bit found_end;
    found_end = 1'b0;
    for (cmd_index = 0; cmd_index < ScriptCmds; cmd_index++) begin
      if ($isunknown(script[5*cmd_index])) begin
        error("script ends without END");
        break;
      end
      op = cmd_e'(script[5*cmd_index]);
      for (int i = 0; i < 4; i++) arg[i] = script[5*cmd_index+1+i];
      case (op)
        C_END: begin
          ctl_flush();
          found_end = 1'b1;
          break;
        end
        C_CONFIG: begin
          if (arg[0] != N_TILES || arg[1] != TAM_W || arg[2] != CHAIN_LEN ||
              arg[3] != (TAM_LATENCY | (IN_W << 8) | (OUT_W << 16) | (CASC_W << 24))) begin
            $display("TEST FAILED: case parameters differ from the testbench parameters");
            $fatal(1, "parameter mismatch");
          end
        end
        C_CHAIN: chain_len[arg[0]] = 16'(arg[1]);
        C_PHASE: begin
          u_pins.u_drv.phase_min = int'(arg[0]);
          u_pins.u_drv.phase_max = int'(arg[1]);
        end
        C_FAULTCLR: u_tiles.clear_faults();
        C_FAULT: begin
          u_tiles.add_fault(int'(arg[0]), int'(arg[1]), int'(arg[2]), arg[3][0], problem);
          if (problem != "") error(problem);
        end
        C_IDCODE: begin
          load_ir(OpIdcode);
          u_pins.u_drv.scan_dr(32, '0);
          if (u_pins.u_drv.scan_tdo[31:0] !== IdcodeValue)
            error($sformatf(
                  "IDCODE 0x%08h, expected 0x%08h", u_pins.u_drv.scan_tdo[31:0], IdcodeValue));
        end
        C_CTLWR: ctl_write(arg[0][7:0], arg[1]);
        C_CTLRD: ctl_read(arg[0][7:0], arg[1], arg[2]);
        C_CTLPOLL: begin
          int tries;
          tries = 0;
          do begin
            ctl_read(arg[0][7:0], 32'h0, 32'h0);
            ctl_flush();
            tries++;
          end while ((last_rdata & arg[1]) !== (arg[2] & arg[1]) && tries < int'(arg[3]));
          if ((last_rdata & arg[1]) !== (arg[2] & arg[1]))
            error($sformatf(
                  "0x%02h read 0x%08h after %0d polls, waiting for 0x%08h under 0x%08h",
                  arg[0][7:0],
                  last_rdata,
                  tries,
                  arg[2],
                  arg[1]
                  ));
        end
        C_BITS: begin
          scan_din[32*arg[0]+:32] = arg[1];
          scan_exp[32*arg[0]+:32] = arg[2];
          scan_exp_mask[32*arg[0]+:32] = arg[3];
        end
        C_WIRSCAN: wir_scan(int'(arg[0]), arg[1][0]);
        C_TRSTSCAN: trst_in_scan(int'(arg[0]));
        C_MODESET: mode_expected[arg[0]] = tile_mode_e'(arg[1]);
        C_MODECHK: check_modes(int'(arg[0]));
        C_WAIT: u_pins.u_drv.idle_clocks(int'(arg[0]));
        C_PRINT:
        $display(
            "INFO: cmd %0d at clock %0d, %0d CTL_ACCESS scans so far", arg[0], clk_edges, ctl_scans
        );
        C_FLUSH: ctl_flush();
        default: begin
          $display("TEST FAILED: cmd %0d: unknown command %0d", cmd_index, op);
          $fatal(1, "bad script");
        end
      endcase
    end
    if (!found_end) error("script has no END");
  endtask

  initial begin
    int seed;
    rst_n = 1'b1;
    chain_len = '0;
    excl_in = '0;
    pi_val = '0;
    pad_q = 1'b0;
    scan_din = '0;
    scan_exp = '0;
    scan_exp_mask = '0;
    u_tiles.clear_faults();
    for (int tile = 0; tile < N_TILES; tile++) mode_expected[tile] = MODE_NORMAL;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("rundir=%s", rundir)) begin
      $display("TEST FAILED: no +rundir=<folder> given");
      $fatal(1, "no rundir");
    end
    for (int i = 0; i < 5 * ScriptCmds; i++) script[i] = 'x;
    $readmemh({rundir, "/script.hex"}, script);
    u_chip_engine.load_image({rundir, "/mem.hex"});
    #1 rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    u_pins.u_ref.check_en = 1'b1;
    repeat (4) @(posedge clk);
    run_script();
    if (u_pins.u_ref.mismatches != 0)
      error($sformatf("%0d mismatches with the TAP model", u_pins.u_ref.mismatches));
    $display("INFO: %0d clocks, %0d TCK cycles, %0d CTL_ACCESS scans", clk_edges,
             u_pins.u_drv.tck_rise_count, ctl_scans);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "chip-level TAP test failed");
    end
  end

endmodule
