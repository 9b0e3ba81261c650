// Start-from-X check of both tops for gate-level runs: every output of the
// engine and of one wrapper is known from the clock after reset is released,
// and the engine's first inward run is correct. Tile responses come from a
// responder on WPO; expected results from the specification's checker rules.
module herd_tam_netlist_tb
  import herd_tam_pkg::*;
#(
    parameter int N_TILES     = 16,
    parameter int TAM_W       = 8,
    parameter int CHAIN_LEN   = 256,
    parameter int TAM_LATENCY = 0,
    parameter int IN_W        = 8,
    parameter int OUT_W       = 8
);

  // The run: a few short patterns, two tiles out of the mask.
  localparam int Beats = 3;
  localparam int Patterns = 3;
  localparam int Shifts = Beats * Patterns;
  localparam logic [31:0] TileMask = 32'h0000_BFFD;
  localparam longint WatchdogClocks = 20000;
  localparam int ResetClocks = 5;
  localparam int MaxErrors = 30;
  // Chip bench parameters of the wrapper netlist.
  localparam logic [IN_W-1:0] InExclude = 8'h80;
  localparam logic [OUT_W-1:0] OutExclude = 8'h80;
  localparam logic [IN_W-1:0] InSafe = 8'hA5;
  localparam logic [OUT_W-1:0] OutSafe = 8'hC3;

  logic clk;
  logic rst_n;
  bit released = 1'b0;
  longint clocks = 0;
  int errors = 0;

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
  logic [TAM_W-1:0] wpi;
  wpc_t [N_TILES-1:0] wpc;
  logic [N_TILES-1:0][TAM_W-1:0] wpo;
  wsc_t wsc;
  wsc_t ext_wsc;
  logic wsi;
  logic wso;
  logic ext_wso;
  logic irq;

  logic wrp_wso;
  logic [TAM_W-1:0] wrp_wpo;
  logic [IN_W-1:0] chip_in;
  logic [OUT_W-1:0] chip_out;
  logic [IN_W-1:0] core_in;
  logic [OUT_W-1:0] core_out;
  logic core_clk_en;
  logic core_scan_en;
  logic [TAM_W-1:0] core_scan_in;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) clocks <= clocks + 1;

  task automatic error(input string what);
    errors++;
    if (errors <= MaxErrors) $display("TEST FAILED: clock %0d: %s", clocks, what);
  endtask

  herd_tam_engine #(
      .N_TILES    (N_TILES),
      .TAM_W      (TAM_W),
      .CHAIN_LEN  (CHAIN_LEN),
      .TAM_LATENCY(TAM_LATENCY)
  ) u_engine (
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
      .wpi_o      (wpi),
      .wpc_o      (wpc),
      .wpo_i      (wpo),
      .wsc_o      (wsc),
      .wsi_o      (wsi),
      .wso_i      (wso),
      .ext_wsc_i  (ext_wsc),
      .ext_wsi_i  (1'b0),
      .ext_wso_o  (ext_wso),
      .irq_o      (irq)
  );

  wb_host u_host (
      .clk    (clk),
      .rst_n  (rst_n),
      .cyc_o  (ctl_cyc),
      .stb_o  (ctl_stb),
      .we_o   (ctl_we),
      .adr_o  (ctl_adr),
      .dat_o  (ctl_dat_w),
      .sel_o  (ctl_sel),
      .dat_i  (ctl_dat_r),
      .ack_i  (ctl_ack),
      .err_i  (ctl_err),
      .stall_i(ctl_stall)
  );

  wb_pattern_mem #(
      .WORDS(64)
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

  // One wrapper on the serial chain, its tile a fixed function of the core
  // inputs with scan chains of length zero; it stays in NORMAL.
  herd_tam_wrapper #(
      .TAM_W      (TAM_W),
      .IN_W       (IN_W),
      .OUT_W      (OUT_W),
      .IN_EXCLUDE (InExclude),
      .OUT_EXCLUDE(OutExclude),
      .IN_SAFE    (InSafe),
      .OUT_SAFE   (OutSafe)
  ) u_wrapper (
      .clk               (clk),
      .rst_n             (rst_n),
      .wsc_i             (wsc),
      .wsi_i             (wsi),
      .wso_o             (wrp_wso),
      .wpc_i             (3'b000),
      .wpi_i             (wpi),
      .wpo_o             (wrp_wpo),
      .chip_wrp_func_i   (chip_in),
      .wrp_chip_func_o   (chip_out),
      .wrp_core_func_o   (core_in),
      .core_wrp_func_i   (core_out),
      .wrp_core_clk_en_o (core_clk_en),
      .wrp_core_scan_en_o(core_scan_en),
      .wrp_core_scan_o   (core_scan_in),
      .core_wrp_scan_i   (core_scan_in)
  );

  assign wso = wrp_wso;
  assign ext_wsc = WSC_IDLE;
  assign core_out = ~core_in;
  always @(posedge clk) chip_in <= IN_W'($urandom);

  // ---------------------------------------------------------------------------
  // Responder: tile t returns the beat's stimulus, with fault_bits[t] flipped
  // in its shift number fault_shift[t] (counted from 0 over the run).
  // ---------------------------------------------------------------------------
  int shift_count[N_TILES];
  int fault_shift[N_TILES];
  logic [7:0] fault_bits[N_TILES];
  int fault2_shift[N_TILES];
  logic [7:0] fault2_bits[N_TILES];

  always_comb begin
    for (int tile = 0; tile < N_TILES; tile++) begin
      wpo[tile] = wpi;
      if (wpc[tile].shift === 1'b1 && shift_count[tile] == fault_shift[tile])
        wpo[tile] = wpi ^ fault_bits[tile][TAM_W-1:0];
      if (wpc[tile].shift === 1'b1 && shift_count[tile] == fault2_shift[tile])
        wpo[tile] = wpi ^ fault2_bits[tile][TAM_W-1:0];
    end
  end

  always @(posedge clk) begin
    for (int tile = 0; tile < N_TILES; tile++) begin
      if (wpc[tile].shift === 1'b1) shift_count[tile] <= shift_count[tile] + 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Known outputs: every output of both tops, at each falling edge from the
  // first one after the release of rst_n
  // ---------------------------------------------------------------------------
  // An unknown or floating bit makes the reduction XOR unknown.
  task automatic known(input string what, input logic [63:0] value);
    if ((^value) === 1'bx) error({what, " unknown"});
  endtask

  always @(negedge clk) begin
    if (clocks > WatchdogClocks) begin
      $display("TEST FAILED: watchdog after %0d clocks", clocks);
      $fatal(1, "watchdog");
    end
    if (released) begin
      known("ctl_ack_o", 64'(ctl_ack));
      known("ctl_err_o", 64'(ctl_err));
      known("ctl_stall_o", 64'(ctl_stall));
      known("ctl_dat_o", 64'(ctl_dat_r));
      known("pat_cyc_o", 64'(pat_cyc));
      known("pat_stb_o", 64'(pat_stb));
      known("pat_we_o", 64'(pat_we));
      known("pat_sel_o", 64'(pat_sel));
      known("pat_adr_o", 64'(pat_adr));
      known("pat_dat_o", 64'(pat_dat_w));
      known("wpi_o", 64'(wpi));
      known("wpc_o", 64'(wpc));
      known("wsc_o", 64'(wsc));
      known("wsi_o", 64'(wsi));
      known("ext_wso_o", 64'(ext_wso));
      known("irq_o", 64'(irq));
      known("wrapper wso_o", 64'(wrp_wso));
      known("wrapper wpo_o", 64'(wrp_wpo));
      known("wrapper wrp_chip_func_o", 64'(chip_out));
      known("wrapper wrp_core_func_o", 64'(core_in));
      known("wrapper wrp_core_clk_en_o", 64'(core_clk_en));
      known("wrapper wrp_core_scan_en_o", 64'(core_scan_en));
      known("wrapper wrp_core_scan_o", 64'(core_scan_in));
      // NORMAL after reset (specification, Instructions).
      if (chip_out !== core_out || core_in !== chip_in)
        error("wrapper not transparent in NORMAL after reset");
      if (wrp_wpo !== '0 || core_clk_en !== 1'b1 || core_scan_en !== 1'b0)
        error("wrapper WPO or core enables not those of NORMAL after reset");
    end
  end

  // ---------------------------------------------------------------------------
  // Host helpers
  // ---------------------------------------------------------------------------
  task automatic host_wr(input logic [7:0] adr, input logic [31:0] data);
    bit err;
    u_host.write(adr, data, err);
    if (err) error($sformatf("write 0x%02h got ERR", adr));
  endtask

  task automatic host_check(input logic [7:0] adr, input logic [31:0] expected, input string what);
    bit err;
    logic [31:0] data;
    u_host.read(adr, data, err);
    if (err) error($sformatf("read 0x%02h got ERR", adr));
    else if (data !== expected)
      error($sformatf("%s (0x%02h) = 0x%08h, expected 0x%08h", what, adr, data, expected));
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus and expected results
  // ---------------------------------------------------------------------------
  logic [31:0] record[Shifts];
  logic [7:0] exp_first_mask[N_TILES];
  logic [7:0] exp_union[N_TILES];
  int exp_count[N_TILES];
  int exp_first_shift[N_TILES];
  logic [31:0] exp_fail_map;

  // The checker's rules (specification, The checker): fail bits are the
  // flipped bits under the record's mask; the first failing shift is recorded.
  task automatic expect_tile(input int tile);
    logic [7:0] bits;
    exp_count[tile] = 0;
    exp_union[tile] = '0;
    exp_first_mask[tile] = '0;
    exp_first_shift[tile] = -1;
    if (!TileMask[tile]) return;
    for (int shift = 0; shift < Shifts; shift++) begin
      bits = '0;
      if (shift == fault_shift[tile]) bits = fault_bits[tile];
      if (shift == fault2_shift[tile]) bits = fault2_bits[tile];
      bits = bits & record[shift][23:16] & 8'((9'd1 << TAM_W) - 9'd1);
      if (bits != '0) begin
        if (exp_count[tile] == 0) begin
          exp_first_shift[tile] = shift;
          exp_first_mask[tile]  = bits;
        end
        exp_count[tile]++;
        exp_union[tile] = exp_union[tile] | bits;
      end
    end
  endtask

  initial begin
    int seed;
    int run_clocks;
    int first_pattern;
    int first_beat;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int shift = 0; shift < Shifts; shift++) begin
      record[shift][7:0] = 8'($urandom);
      record[shift][15:8] = record[shift][7:0];
      // Every other record leaves two lanes out of the compare.
      record[shift][23:16] = (shift % 2 == 1) ? 8'hF3 : 8'hFF;
      record[shift][31:24] = 8'($urandom);
      u_mem.mem[shift] = record[shift];
    end
    for (int tile = 0; tile < N_TILES; tile++) begin
      shift_count[tile]  = 0;
      fault_shift[tile]  = -1;
      fault_bits[tile]   = '0;
      fault2_shift[tile] = -1;
      fault2_bits[tile]  = '0;
    end
    // Faults: a single bit, a masked one, two fails on one tile, one in the
    // last shift beat, one on an inactive tile.
    fault_shift[0] = 0;
    fault_bits[0] = 8'h01;
    fault_shift[3] = 1;
    fault_bits[3] = 8'h0C;
    fault_shift[5] = 4;
    fault_bits[5] = 8'h81;
    fault2_shift[5] = 7;
    fault2_bits[5] = 8'h30;
    fault_shift[9] = Shifts - 1;
    fault_bits[9] = 8'hFF;
    fault_shift[14] = 2;
    fault_bits[14] = 8'h10;
    exp_fail_map = '0;
    for (int tile = 0; tile < N_TILES; tile++) begin
      expect_tile(tile);
      if (exp_count[tile] > 0) exp_fail_map[tile] = 1'b1;
    end
    u_mem.latency_min = 1;
    u_mem.latency_max = 3;

    // Every flop of both tops starts unknown; rst_n goes low at time 0 and
    // is released just after a falling edge.
    rst_n = 1'b0;
    repeat (ResetClocks) @(negedge clk);
    #1 rst_n = 1'b1;
    @(negedge clk);
    released = 1'b1;
    repeat (10) @(negedge clk);

    host_check(REG_ID, ID_VALUE, "ID");
    host_check(REG_STATUS, 32'h0, "STATUS after reset");
    host_wr(REG_PAT_BASE, 32'h0);
    host_wr(REG_PAT_COUNT, Patterns);
    host_wr(REG_SHIFT_BEATS, Beats);
    host_wr(REG_TILE_MASK0, TileMask);
    host_wr(REG_IRQ_EN, 32'h1 << IRQ_DONE);
    host_wr(REG_CTRL, 32'h1 << CTRL_START);
    wait (irq === 1'b1);
    repeat (2) @(negedge clk);

    // Inward run time (specification, Timing).
    run_clocks = N_TILES * Patterns * (Beats + 1) + N_TILES + TAM_LATENCY + 3;
    host_check(REG_STATUS, 32'h1 << STATUS_RUN_END | (32'(exp_fail_map != 0) << STATUS_ANY_FAIL),
               "STATUS after the run");
    host_check(REG_ERROR, 32'h0, "ERROR");
    host_check(REG_RUN_CYCLES, run_clocks, "RUN_CYCLES");
    host_check(REG_STALL_CYCLES, 32'h0, "STALL_CYCLES");
    host_check(REG_ACTIVE_MAP0, TileMask, "ACTIVE_MAP0");
    host_check(REG_DONE_MAP0, TileMask, "DONE_MAP0");
    host_check(REG_FAIL_MAP0, exp_fail_map, "FAIL_MAP0");
    host_check(REG_ABORT_MAP0, 32'h0, "ABORT_MAP0");
    for (int tile = 0; tile < N_TILES; tile++) begin
      first_pattern = (exp_first_shift[tile] < 0) ? 0 : exp_first_shift[tile] / Beats;
      first_beat = (exp_first_shift[tile] < 0) ? 0 : exp_first_shift[tile] % Beats;
      host_wr(REG_DIAG_INDEX, tile);
      host_check(REG_DIAG_CTX0, {(exp_count[tile] > 0), 3'b000, 12'(first_beat), 16'(first_pattern)
                 }, $sformatf("tile %0d DIAG_CTX0", tile));
      host_check(REG_DIAG_CTX1, {16'(exp_count[tile]), exp_union[tile], exp_first_mask[tile]},
                 $sformatf("tile %0d DIAG_CTX1", tile));
      host_check(REG_DIAG_CTX2, 32'(exp_count[tile] > 0), $sformatf("tile %0d DIAG_CTX2", tile));
    end
    host_wr(REG_IRQ_STATUS, 32'h1 << IRQ_DONE);
    repeat (2) @(negedge clk);
    if (irq !== 1'b0) error("irq still high after the DONE status is cleared");

    if (errors == 0) $display("TEST PASSED: outputs known after reset, first run correct");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
