// Engine test against the specification's register table and run rules: reset
// value of every register, byte-lane writes to every read-write register, and
// inward, outward, slow-fetch and aborted runs that must end within the stated
// run time with the stated results. Tile responses come from a TAM responder.
module tb_mut_engine
  import herd_tam_pkg::*;
#(
    parameter int N_TILES     = 4,
    parameter int TAM_W       = 3,
    parameter int CHAIN_LEN   = 20,
    parameter int TAM_LATENCY = 1
);

  localparam int Beats = 3;
  localparam int Patterns = 3;
  localparam int Shifts = Beats * Patterns;
  localparam logic [31:0] TileMask = 32'h0000_000D;
  localparam logic [7:0] Lanes = 8'((9'd1 << TAM_W) - 9'd1);
  localparam int Overhead = N_TILES + TAM_LATENCY + 3;
  // A run still busy this many clocks after its stated end is a hang.
  localparam int HangMargin = 64;
  localparam int Watchdog = 200000;
  localparam int LanePasses = 24;
  // The longest serial command is the WIR broadcast, N_TILES * 4 shifts.
  localparam int SerialBound = N_TILES * WIR_W + 64;

  logic clk;
  // Falls at time 1, so the asynchronous reset takes effect from a known edge.
  logic rst_n = 1'b1;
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
  logic [TAM_W-1:0] eng_wpi;
  wpc_t [N_TILES-1:0] eng_wpc;
  logic [TAM_W-1:0] tile_wpi;
  wpc_t [N_TILES-1:0] tile_wpc;
  logic [N_TILES-1:0][TAM_W-1:0] wpo;
  wsc_t wsc;
  wsc_t ext_wsc;
  logic wsi;
  logic ext_wso;
  logic irq;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    clocks <= clocks + 1;
    if (clocks > Watchdog) begin
      $display("TEST FAILED: watchdog after %0d clocks", clocks);
      $fatal(1, "watchdog");
    end
  end

  task automatic error(input string what);
    errors++;
    if (errors <= 30) $display("TEST FAILED: clock %0d: %s", clocks, what);
  endtask

  herd_tam_engine #(
      .N_TILES    (N_TILES),
      .TAM_W      (TAM_W),
      .CHAIN_LEN  (CHAIN_LEN),
      .TAM_LATENCY(TAM_LATENCY)
  ) u_dut (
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
      .wpi_o      (eng_wpi),
      .wpc_o      (eng_wpc),
      .wpo_i      (wpo),
      .wsc_o      (wsc),
      .wsi_o      (wsi),
      .wso_i      (1'b0),
      .ext_wsc_i  (ext_wsc),
      .ext_wsi_i  (1'b0),
      .ext_wso_o  (ext_wso),
      .irq_o      (irq)
  );

  assign ext_wsc = WSC_IDLE;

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

  // The TAM's latency flops, all on the forward path.
  tam_pipe #(
      .WIDTH(TAM_W + 3 * N_TILES)
  ) u_tam_forward (
      .clk    (clk),
      .rst_n  (rst_n),
      .depth_i(2'(TAM_LATENCY)),
      .data_i ({eng_wpi, eng_wpc}),
      .data_o ({tile_wpi, tile_wpc})
  );

  // Accept edges of the last START and the last ABORT written to CTRL (the
  // edge after the falling edge that sees the request).
  longint start_accept = 0;
  longint abort_accept = 0;

  always @(negedge clk) begin
    if (ctl_cyc && ctl_stb && !ctl_stall && ctl_we && ctl_adr == REG_CTRL && ctl_sel[0]) begin
      if (ctl_dat_w[CTRL_START]) start_accept = clocks + 1;
      if (ctl_dat_w[CTRL_ABORT]) abort_accept = clocks + 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Responder: tile t returns the beat's stimulus in its shift clocks, with
  // fault_bits[t] flipped in its shift number fault_shift[t] of the run.
  // ---------------------------------------------------------------------------
  // shift_count is the bench's own; each run's count starts at shift_base.
  int shift_count[N_TILES];
  int shift_base[N_TILES];
  int fault_shift[N_TILES];
  logic [7:0] fault_bits[N_TILES];

  always_comb begin
    for (int tile = 0; tile < N_TILES; tile++) begin
      wpo[tile] = tile_wpi;
      if (tile_wpc[tile].shift === 1'b1 &&
          shift_count[tile] - shift_base[tile] == fault_shift[tile])
        wpo[tile] = tile_wpi ^ fault_bits[tile][TAM_W-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    for (int tile = 0; tile < N_TILES; tile++) begin
      if (!rst_n) shift_count[tile] <= 0;
      else if (tile_wpc[tile].shift === 1'b1) shift_count[tile] <= shift_count[tile] + 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Host helpers
  // ---------------------------------------------------------------------------
  task automatic host_wr_sel(input logic [7:0] adr, input logic [31:0] data, input logic [3:0] sel);
    bit err;
    u_host.write_sel(adr, data, sel, err);
    if (err) error($sformatf("write 0x%02h got ERR", adr));
  endtask

  task automatic host_wr(input logic [7:0] adr, input logic [31:0] data);
    host_wr_sel(adr, data, 4'hF);
  endtask

  task automatic host_rd(input logic [7:0] adr, output logic [31:0] data);
    bit err;
    u_host.read(adr, data, err);
    if (err) error($sformatf("read 0x%02h got ERR", adr));
  endtask

  task automatic host_check(input logic [7:0] adr, input logic [31:0] expected, input string what);
    logic [31:0] data;
    host_rd(adr, data);
    if (data !== expected)
      error($sformatf("%s (0x%02h) = 0x%08h, expected 0x%08h", what, adr, data, expected));
  endtask

  // ---------------------------------------------------------------------------
  // Register table (specification, Registers)
  // ---------------------------------------------------------------------------
  localparam int NumRegs = 36;
  // Offsets, the first in the low byte.
  localparam logic [8*NumRegs-1:0] RegAdrs = {
    8'h94,
    8'h90,
    8'h8C,
    8'h88,
    8'h84,
    8'h80,
    8'h7C,
    8'h78,
    8'h74,
    8'h70,
    8'h68,
    8'h64,
    8'h60,
    8'h5C,
    8'h58,
    8'h54,
    8'h50,
    8'h4C,
    8'h48,
    8'h44,
    8'h40,
    8'h3C,
    8'h38,
    8'h34,
    8'h30,
    8'h2C,
    8'h28,
    8'h24,
    8'h20,
    8'h18,
    8'h14,
    8'h10,
    8'h0C,
    8'h08,
    8'h04,
    8'h00
  };

  function automatic logic [31:0] reset_value(input logic [7:0] adr);
    case (adr)
      8'h00:   return 32'h4854_0100;
      8'h04:   return {16'(CHAIN_LEN), 2'b00, 2'(TAM_LATENCY), 4'(TAM_W), 8'(N_TILES)};
      8'h28:   return 32'((CHAIN_LEN + TAM_W - 1) / TAM_W);
      default: return 32'h0;
    endcase
  endfunction

  // Stored bits of each read-write register; the others read 0.
  function automatic logic [31:0] rw_bits(input logic [7:0] adr);
    case (adr)
      8'h14:   return 32'h0000_0003;
      8'h20:   return 32'hFFFF_FFFC;
      8'h24:   return 32'h0000_FFFF;
      8'h28:   return 32'h0000_0FFF;
      8'h2C:   return 32'h0000_0003;
      8'h30:   return (N_TILES >= 32) ? 32'hFFFF_FFFF : ((32'h1 << N_TILES) - 1);
      8'h34:   return (N_TILES > 32) ? ((32'h1 << (N_TILES - 32)) - 1) : 32'h0;
      8'h38:   return 32'h0000_FFFF;
      8'h3C:   return 32'h0000_FFFF;
      8'h70:   return 32'h0000_003F;
      8'h80:   return 32'h000F_1F1F;
      8'h84:   return 32'hFFFF_FFFF;
      default: return 32'h0;
    endcase
  endfunction

  localparam int NumRw = 12;
  localparam logic [8*NumRw-1:0] RwAdrs = {
    8'h84, 8'h80, 8'h70, 8'h3C, 8'h38, 8'h34, 8'h30, 8'h2C, 8'h28, 8'h24, 8'h20, 8'h14
  };

  task automatic check_reset_values(input string when);
    for (int index = 0; index < NumRegs; index++)
      host_check(RegAdrs[8*index+:8], reset_value(RegAdrs[8*index+:8]), $sformatf(
                 "%s: reset value", when));
  endtask

  // Writes under random byte enables: enabled lanes take the data, the others
  // keep their value.
  task automatic check_byte_lanes();
    logic [31:0] model  [NumRw];
    logic [31:0] data;
    logic [31:0] lanes;
    logic [ 3:0] sel;
    logic [31:0] status;
    for (int index = 0; index < NumRw; index++)
      model[index] = reset_value(RwAdrs[8*index+:8]) & rw_bits(RwAdrs[8*index+:8]);
    for (int pass = 0; pass < LanePasses; pass++) begin
      for (int index = 0; index < NumRw; index++) begin
        data  = $urandom;
        sel   = 4'($urandom);
        lanes = {{8{sel[3]}}, {8{sel[2]}}, {8{sel[1]}}, {8{sel[0]}}};
        host_wr_sel(RwAdrs[8*index+:8], data, sel);
        model[index] = ((model[index] & ~lanes) | (data & lanes)) & rw_bits(RwAdrs[8*index+:8]);
      end
      for (int index = 0; index < NumRw; index++)
      host_check(RwAdrs[8*index+:8], model[index], $sformatf("byte lanes pass %0d", pass));
    end
    // Serial commands started by the SER_CMD writes end; their errors clear
    // (write one to clear).
    wait_serial_idle("byte lanes");
    host_wr(REG_ERROR, 32'h3F);
    host_check(REG_ERROR, 32'h0, "ERROR after write one to clear");
  endtask

  task automatic wait_serial_idle(input string name);
    logic [31:0] status;
    longint deadline;
    deadline = clocks + SerialBound;
    do begin
      host_rd(REG_STATUS, status);
      if (clocks > deadline) begin
        error($sformatf("%s: serial command still busy after %0d clocks", name, SerialBound));
        $fatal(1, "serial hang");
      end
    end while (status[STATUS_SER_BUSY]);
  endtask

  // ---------------------------------------------------------------------------
  // Runs
  // ---------------------------------------------------------------------------
  logic [31:0] record[Shifts];

  // A run; with abort_after > 0 CTRL.ABORT is written that many clocks after
  // START, with latency the pattern slave's fixed read latency.
  task automatic run_once(input bit outward, input int latency, input int abort_after,
                          input string name);
    logic [31:0] status;
    logic [7:0] bits;
    logic [7:0] exp_first_mask;
    logic [7:0] exp_union;
    logic [31:0] exp_fail_map;
    int exp_count;
    int exp_first;
    int run_clocks;
    int stall_clocks;
    longint deadline;
    logic [31:0] end_status;
    logic [31:0] stall_word;
    longint slot;
    logic [31:0] done_map;
    logic [31:0] abort_map;
    for (int shift = 0; shift < Shifts; shift++) begin
      record[shift][7:0] = 8'($urandom);
      record[shift][15:8] = record[shift][7:0];
      record[shift][23:16] = 8'($urandom) | 8'h01;
      record[shift][31:24] = 8'($urandom);
      u_mem.mem[shift] = record[shift];
    end
    // About one tile in four has no fault.
    for (int tile = 0; tile < N_TILES; tile++) begin
      shift_base[tile]  = shift_count[tile];
      fault_shift[tile] = int'($urandom_range(Shifts - 1, 0));
      if ($urandom_range(3, 0) == 0) fault_shift[tile] = -1;
      fault_bits[tile] = 8'($urandom) | 8'h01;
    end
    host_wr(REG_PAT_BASE, 32'h0);
    host_wr(REG_PAT_COUNT, Patterns);
    host_wr(REG_SHIFT_BEATS, Beats);
    host_wr(REG_TILE_MASK0, TileMask);
    host_wr(REG_TILE_MASK1, 32'h0);
    host_wr(REG_FAIL_SKIP, 32'h0);
    host_wr(REG_FETCH_TIMEOUT, 32'h0);
    host_wr(REG_RUN_MODE, 32'(outward) << RUN_MODE_OUTWARD);
    u_mem.latency_min = latency;
    u_mem.latency_max = latency;
    host_wr(REG_CTRL, 32'h1 << CTRL_START);
    if (abort_after > 0) begin
      while (clocks < start_accept + abort_after) @(negedge clk);
      host_wr(REG_CTRL, 32'h1 << CTRL_ABORT);
    end

    // Run time (specification, Timing), counted from the START accept edge.
    run_clocks = N_TILES * Patterns * (Beats + (outward ? 2 : 1)) + Overhead;
    deadline   = clocks + run_clocks + HangMargin;
    do begin
      host_rd(REG_STATUS, status);
      if (clocks > deadline) begin
        error($sformatf(
              "%s: run still busy %0d clocks after START (run time %0d)",
              name,
              clocks - deadline + run_clocks + HangMargin,
              run_clocks
              ));
        $fatal(1, "run hang");
      end
    end while (status[STATUS_RUN_BUSY]);

    // A slow fetch adds its stall clocks to the run time; an abort ends the
    // run TAM_LATENCY + 2 edges after the edge that takes it, the edge after
    // the ABORT accept (specification, Timing).
    host_rd(REG_STALL_CYCLES, stall_word);
    stall_clocks = int'(stall_word);
    if (latency <= N_TILES - 2 && stall_clocks != 0)
      error($sformatf("%s: %0d lost slots at read latency %0d", name, stall_clocks, latency));
    if (abort_after > 0) run_clocks = int'(abort_accept + 1 + TAM_LATENCY + 2 - start_accept);
    else run_clocks += stall_clocks;
    host_check(REG_RUN_CYCLES, run_clocks, {name, ": RUN_CYCLES"});
    host_check(REG_ACTIVE_MAP0, TileMask, {name, ": ACTIVE_MAP0"});
    done_map  = (abort_after > 0) ? 32'h0 : TileMask;
    abort_map = (abort_after > 0) ? TileMask : 32'h0;
    host_check(REG_DONE_MAP0, done_map, {name, ": DONE_MAP0"});
    host_check(REG_ABORT_MAP0, abort_map, {name, ": ABORT_MAP0"});
    host_check(REG_ERROR, 32'h0, {name, ": ERROR"});
    end_status = (32'h1 << STATUS_RUN_END);
    if (abort_after > 0)
      end_status |= (32'h1 << STATUS_ABORTED) | (32'(CAUSE_SOFTWARE) << STATUS_CAUSE_LSB);
    exp_fail_map = '0;
    for (int tile = 0; tile < N_TILES; tile++) begin
      // The checker's rules (specification, The checker).
      bits = (fault_shift[tile] < 0) ? '0 : fault_bits[tile] & record[fault_shift[tile]][23:16] & Lanes;
      // After an abort only slots issued before the edge that takes it are
      // compared; slot k issues at START accept + N_TILES + 1 + k.
      if (abort_after > 0 && fault_shift[tile] >= 0) begin
        slot = N_TILES * ((Beats + (outward ? 2 : 1)) * (fault_shift[tile] / Beats) +
                          fault_shift[tile] % Beats) + tile;
        if (start_accept + N_TILES + 1 + slot >= abort_accept + 1) bits = '0;
      end
      exp_count = (TileMask[tile] && bits != '0) ? 1 : 0;
      exp_first = (exp_count > 0) ? fault_shift[tile] : 0;
      exp_first_mask = (exp_count > 0) ? bits : '0;
      exp_union = exp_first_mask;
      exp_fail_map[tile] = (exp_count > 0);
      host_wr(REG_DIAG_INDEX, tile);
      host_check(REG_DIAG_CTX0, {
                 1'(exp_count), 3'b000, 12'(exp_first % Beats), 16'(exp_first / Beats)}, $sformatf(
                 "%s: tile %0d DIAG_CTX0", name, tile));
      host_check(REG_DIAG_CTX1, {16'(exp_count), exp_union, exp_first_mask}, $sformatf(
                 "%s: tile %0d DIAG_CTX1", name, tile));
      host_check(REG_DIAG_CTX2, 32'(exp_count > 0), $sformatf("%s: tile %0d DIAG_CTX2", name, tile
                 ));
    end
    host_check(REG_FAIL_MAP0, exp_fail_map, {name, ": FAIL_MAP0"});
    $display("INFO: %s: %0d clocks, %0d lost slots, fail map 0x%0h", name, run_clocks,
             stall_clocks, exp_fail_map);
    host_check(REG_STATUS, end_status | (32'(exp_fail_map != '0) << STATUS_ANY_FAIL), {
               name, ": STATUS"});
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    u_mem.latency_min = 1;
    u_mem.latency_max = 2;
    #1 rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    check_reset_values("after reset");
    check_byte_lanes();
    for (int run = 0; run < 4; run++) run_once(run % 2 == 1, 1, 0, $sformatf("run %0d", run));
    // Read latency beyond N_TILES - 2: record 0 comes late and slots are lost.
    run_once(1'b0, N_TILES + 1, 0, "slow fetch");
    run_once(1'b1, N_TILES + 3, 0, "slow fetch outward");
    // Software aborts in the middle of a run.
    for (int run = 0; run < 4; run++)
    run_once(run % 2 == 1, 1, N_TILES * (Beats + 1) * Patterns / 2 + N_TILES + run, $sformatf(
             "abort %0d", run));

    // A second reset in between returns every register to its reset value.
    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);
    check_reset_values("after the second reset");

    if (errors == 0) $display("TEST PASSED: register table and run rules");
    $finish;
  end

  logic unused_outputs;
  assign unused_outputs = ^{wsc, wsi, ext_wso, irq};

endmodule
