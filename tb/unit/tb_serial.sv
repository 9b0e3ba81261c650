// Unit test of herd_tam_serial with a behavioural daisy chain of N_TILES
// wrapper stages (WIR shift and update stage, WBY) built from the
// specification's WIR rules: broadcast WIR load, raw WIR and WBY scans with
// capture and update, wrapper reset, soft and pin reset mid-command, and the
// external WSC source.
module tb_serial #(
    parameter int N_TILES = 16
);
  import herd_tam_pkg::*;

  localparam int CLK_HALF = 10;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam int CHAIN_BITS = N_TILES * WIR_W;
  localparam int LOG_MAX = 1024;

  logic clk = 1'b0;
  logic rst_n = 1'b1;  // falls at time 1: the asynchronous reset takes effect at once
  always #CLK_HALF clk = ~clk;

  logic ser_start = 1'b0;
  ser_cmd_t ser_cmd = '0;
  logic [31:0] ser_din = 32'h0;
  logic soft_reset = 1'b0;
  logic wsc_ext = 1'b0;
  logic ser_busy;
  logic [31:0] ser_dout;
  wsc_t wsc;
  logic wsi, wso;
  wsc_t ext_wsc = WSC_IDLE;
  logic ext_wsi = 1'b0;
  logic ext_wso;

  herd_tam_serial #(
      .N_TILES(N_TILES)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .regs_ser_start_i (ser_start),
      .regs_ser_cmd_i   (ser_cmd),
      .regs_ser_din_i   (ser_din),
      .regs_soft_reset_i(soft_reset),
      .regs_wsc_ext_i   (wsc_ext),
      .ser_busy_o       (ser_busy),
      .ser_dout_o       (ser_dout),
      .wsc_o            (wsc),
      .wsi_o            (wsi),
      .wso_i            (wso),
      .ext_wsc_i        (ext_wsc),
      .ext_wsi_i        (ext_wsi),
      .ext_wso_o        (ext_wso)
  );

  // ---------------------------------------------------------------------------
  // Behavioural daisy chain: stage k's WSI is stage k-1's WSO; WSO is a mux of
  // flop outputs (WIR shift bit 0 while SelectWIR, else WBY).
  // ---------------------------------------------------------------------------
  logic [WIR_W-1:0] wir_shift[N_TILES];
  logic [WIR_W-1:0] wir_update[N_TILES];
  logic wby[N_TILES];
  logic [N_TILES-1:0] stage_wso;

  always_comb begin
    for (int k = 0; k < N_TILES; k++) stage_wso[k] = wsc.select_wir ? wir_shift[k][0] : wby[k];
  end
  assign wso = stage_wso[N_TILES-1];

  always @(posedge clk or negedge rst_n) begin
    logic stage_wsi;
    if (!rst_n) begin
      for (int k = 0; k < N_TILES; k++) begin
        wir_shift[k]  <= OP_NORMAL;
        wir_update[k] <= OP_NORMAL;
        wby[k]        <= 1'b0;
      end
    end else begin
      for (int k = 0; k < N_TILES; k++) begin
        stage_wsi = (k == 0) ? wsi : stage_wso[k-1];
        if (!wsc.wrstn) begin
          wir_shift[k]  <= OP_NORMAL;
          wir_update[k] <= OP_NORMAL;
        end else if (wsc.select_wir) begin
          if (wsc.capture_wr) wir_shift[k] <= wir_update[k];
          else if (wsc.shift_wr) wir_shift[k] <= {stage_wsi, wir_shift[k][WIR_W-1:1]};
          else if (wsc.update_wr) wir_update[k] <= wir_shift[k];
        end else begin
          if (wir_update[k] == OP_EXTEST && (wsc.capture_wr || wsc.shift_wr))
            fail_now("data-register access in EXTEST: the chain model has no WBR");
          if (wsc.capture_wr) wby[k] <= 1'b0;
          else if (wsc.shift_wr) wby[k] <= stage_wsi;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  int errors = 0;
  int checks = 0;
  longint edge_no = 0;
  always @(posedge clk) edge_no <= edge_no + 1;

  function automatic void fail_now(input string msg);
    errors++;
    $display("TEST FAILED: %s (edge %0d)", msg, edge_no + 1);
    if (errors >= 30) $fatal(1, "too many failures");
  endfunction

  task automatic clocks(input int count);
    repeat (count) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Monitor: every clock with a WSC action (wsc_o not idle) is logged with the
  // WSI driven and the WSO the engine sees; busy edges are recorded.
  // ---------------------------------------------------------------------------
  int log_count = 0;
  wsc_t log_wsc[LOG_MAX];
  logic log_wsi[LOG_MAX];
  logic log_wso[LOG_MAX];
  longint log_edge[LOG_MAX];
  logic log_busy[LOG_MAX];
  longint busy_rise_edge = -1, busy_fall_edge = -1;
  logic busy_prev = 1'b0;
  bit   ext_checking = 1'b0;
  always @(posedge clk) begin
    if (rst_n) begin
      if (!wsc_ext && wsc !== WSC_IDLE) begin
        if (log_count < LOG_MAX) begin
          log_wsc[log_count]  = wsc;
          log_wsi[log_count]  = wsi;
          log_wso[log_count]  = wso;
          log_edge[log_count] = edge_no + 1;
          log_busy[log_count] = ser_busy;
        end
        log_count++;
      end
      if (ser_busy && !busy_prev) busy_rise_edge = edge_no + 1;
      if (!ser_busy && busy_prev) busy_fall_edge = edge_no + 1;
      busy_prev <= ser_busy;
      if (ext_wso !== wso) fail_now("ext_wso_o differs from wso_i");
      if ((^{wsc, wsi, ser_busy}) === 1'bx) fail_now("WSC, WSI or busy unknown");
    end else begin
      busy_prev <= 1'b0;
      if (edge_no > 1 && wsc.wrstn !== 1'b0) fail_now("WRSTN not low while in reset");
    end
  end

  // With the external source selected, the wrappers' WSC and WSI follow it
  // (WRSTN is the AND of both sources).
  always @(negedge clk) begin
    if (rst_n && wsc_ext && ext_checking) begin
      checks++;
      if (wsc.select_wir !== ext_wsc.select_wir || wsc.shift_wr !== ext_wsc.shift_wr ||
          wsc.capture_wr !== ext_wsc.capture_wr || wsc.update_wr !== ext_wsc.update_wr ||
          (ext_wsc.wrstn == 1'b0 && wsc.wrstn !== 1'b0) || wsi !== ext_wsi)
        fail_now($sformatf("external WSC not passed on: wsc_o %b ext %b", wsc, ext_wsc));
    end
    if (rst_n && !wsc_ext && ext_checking) begin
      if (ser_busy == 1'b0 && (wsc.shift_wr || wsc.capture_wr || wsc.update_wr))
        fail_now("WSC shift, capture or update while not busy");
    end
  end

  // ---------------------------------------------------------------------------
  // Expected WSC sequence of a command, from the serial-command table.
  // ---------------------------------------------------------------------------
  int exp_count;
  wsc_t exp_wsc[LOG_MAX];
  logic exp_wsi[LOG_MAX];
  logic exp_is_shift[LOG_MAX];

  function automatic wsc_t make_wsc(input bit sel, input bit shift, input bit capture,
                                    input bit update, input bit wrstn);
    wsc_t value;
    value.select_wir = sel;
    value.shift_wr = shift;
    value.capture_wr = capture;
    value.update_wr = update;
    value.wrstn = wrstn;
    return value;
  endfunction

  task automatic build_expected(input ser_cmd_t cmd, input logic [31:0] din);
    logic [WIR_W-1:0] opcode;
    opcode = cmd.opcode;
    exp_count = 0;
    case (cmd.op)
      SER_WIR_BCAST: begin
        for (int i = 0; i < CHAIN_BITS; i++) begin
          exp_wsc[exp_count] = make_wsc(1, 1, 0, 0, 1);
          exp_wsi[exp_count] = opcode[i%WIR_W];
          exp_is_shift[exp_count] = 1'b1;
          exp_count++;
        end
        exp_wsc[exp_count] = make_wsc(1, 0, 0, 1, 1);
        exp_is_shift[exp_count] = 1'b0;
        exp_count++;
      end
      SER_SCAN: begin
        if (cmd.capture) begin
          exp_wsc[exp_count] = make_wsc(!cmd.target_dr, 0, 1, 0, 1);
          exp_is_shift[exp_count] = 1'b0;
          exp_count++;
        end
        for (int i = 0; i <= int'(cmd.length_m1); i++) begin
          exp_wsc[exp_count] = make_wsc(!cmd.target_dr, 1, 0, 0, 1);
          exp_wsi[exp_count] = din[i];
          exp_is_shift[exp_count] = 1'b1;
          exp_count++;
        end
        if (cmd.update) begin
          exp_wsc[exp_count] = make_wsc(!cmd.target_dr, 0, 0, 1, 1);
          exp_is_shift[exp_count] = 1'b0;
          exp_count++;
        end
      end
      default: begin
        for (int i = 0; i < WRSTN_CLOCKS; i++) begin
          exp_wsc[exp_count] = make_wsc(0, 0, 0, 0, 0);
          exp_is_shift[exp_count] = 1'b0;
          exp_count++;
        end
      end
    endcase
  endtask

  // Compare the logged actions with the expected sequence (select_wir is a
  // don't care in a WRSTN clock); returns the bits WSO showed in the shifts.
  task automatic compare_log(input string name, output logic [31:0] wso_bits,
                             input longint start_edge);
    int shifts;
    wso_bits = 32'h0;
    shifts   = 0;
    checks++;
    if (log_count != exp_count) begin
      fail_now($sformatf("%s: %0d WSC action clocks, expected %0d", name, log_count, exp_count));
      return;
    end
    for (int i = 0; i < exp_count; i++) begin
      wsc_t got, exp;
      got = log_wsc[i];
      exp = exp_wsc[i];
      if (!exp.wrstn) got.select_wir = 1'b0;
      if (got !== exp_wsc[i])
        fail_now($sformatf("%s: action %0d is WSC %b, expected %b", name, i, log_wsc[i], exp_wsc[i]
                 ));
      if (exp_is_shift[i] && log_wsi[i] !== exp_wsi[i])
        fail_now($sformatf(
                 "%s: shift %0d drives WSI %b, expected %b", name, shifts, log_wsi[i], exp_wsi[i]));
      if (i > 0 && log_edge[i] != log_edge[i-1] + 1)
        fail_now($sformatf("%s: gap before action %0d", name, i));
      if (!log_busy[i]) fail_now($sformatf("%s: busy low during action %0d", name, i));
      if (exp_is_shift[i]) begin
        if (shifts < 32) wso_bits[shifts] = log_wso[i];
        shifts++;
      end
    end
    if (log_edge[0] < start_edge + 1 || log_edge[0] > start_edge + 2)
      fail_now($sformatf(
               "%s: first action %0d clocks after the start pulse", name, log_edge[0] - start_edge
               ));
    if (busy_rise_edge != start_edge + 1)
      fail_now(
          $sformatf(
          "%s: busy rose at edge %0d, start pulse sampled at %0d", name, busy_rise_edge, start_edge
          ));
    if (busy_fall_edge != log_edge[exp_count-1] + 1)
      fail_now($sformatf(
               "%s: busy fell at edge %0d, last action at edge %0d",
               name,
               busy_fall_edge,
               log_edge[exp_count-1]
               ));
  endtask

  // Start a command with a one-clock pulse; returns the edge sampling it.
  task automatic start_cmd(input ser_cmd_t cmd, input logic [31:0] din, output longint s_edge);
    @(posedge clk);
    ser_cmd   <= cmd;
    ser_din   <= din;
    ser_start <= 1'b1;
    log_count = 0;
    busy_rise_edge = -1;
    busy_fall_edge = -1;
    @(posedge clk);
    s_edge = edge_no + 1;
    ser_start <= 1'b0;
    ser_cmd   <= ser_cmd_t'($urandom);  // later changes must not matter
    ser_din   <= $urandom;
  endtask

  task automatic wait_idle(input string name);
    int limit;
    limit = 0;
    @(posedge clk);
    while (ser_busy !== 1'b0 && limit < 5000) begin
      @(posedge clk);
      limit++;
    end
    clocks(3);
    if (ser_busy !== 1'b0) fail_now($sformatf("%s: busy never fell", name));
  endtask

  // Run one command and check its WSC sequence; returns SER_DOUT.
  task automatic run_cmd(input string name, input ser_cmd_t cmd, input logic [31:0] din,
                         output logic [31:0] dout);
    longint s_edge;
    logic [31:0] wso_bits;
    build_expected(cmd, din);
    start_cmd(cmd, din, s_edge);
    wait_idle(name);
    compare_log(name, wso_bits, s_edge);
    dout = ser_dout;
    if (cmd.op == SER_SCAN) begin
      logic [31:0] exp;
      exp = wso_bits;
      for (int i = 0; i < 32; i++) if (i > int'(cmd.length_m1)) exp[i] = 1'b0;
      checks++;
      if (dout !== exp)
        fail_now($sformatf("%s: SER_DOUT 0x%08h, expected 0x%08h", name, dout, exp));
    end
  endtask

  function automatic ser_cmd_t make_cmd(input ser_op_e op, input bit target_dr, input bit capture,
                                        input bit update, input int length, input int opcode);
    ser_cmd_t cmd;
    cmd.op = op;
    cmd.target_dr = target_dr;
    cmd.capture = capture;
    cmd.update = update;
    cmd.length_m1 = SCAN_LEN_W'(length - 1);
    cmd.opcode = WIR_W'(opcode);
    return cmd;
  endfunction

  task automatic check_all_modes(input string name, input logic [WIR_W-1:0] opcode);
    checks++;
    for (int k = 0; k < N_TILES; k++)
      if (wir_update[k] !== opcode)
        fail_now($sformatf("%s: tile %0d holds 0x%h, expected 0x%h", name, k, wir_update[k], opcode
                 ));
  endtask

  // Chain-long per-tile load through raw scans of up to 32 bits, capture on
  // the first and update on the last; returns the captured (previous) chain.
  task automatic scan_wir_chain(input string name, input logic [N_TILES-1:0][WIR_W-1:0] opcodes,
                                output logic [N_TILES-1:0][WIR_W-1:0] captured);
    logic [CHAIN_BITS-1:0] bits_in, bits_out;
    logic [31:0] dout;
    int done, length;
    // Bit j of the scan ends in tile N-1-j/4, bit j mod 4.
    logic [CHAIN_BITS-1:0] flat_in, flat_out;
    flat_in = opcodes;
    for (int j = 0; j < CHAIN_BITS; j++) bits_in[j] = flat_in[(N_TILES-1-j/WIR_W)*WIR_W+j%WIR_W];
    done = 0;
    while (done < CHAIN_BITS) begin
      length = (CHAIN_BITS - done > 32) ? 32 : CHAIN_BITS - done;
      run_cmd($sformatf("%s bits %0d..%0d", name, done, done + length - 1), make_cmd(
              SER_SCAN, 0, done == 0, done + length == CHAIN_BITS, length, 0), 32'(bits_in >> done),
              dout);
      for (int i = 0; i < length; i++) bits_out[done+i] = dout[i];
      done += length;
    end
    // The bit received at shift j comes from the same place.
    for (int k = 0; k < N_TILES; k++)
      for (int b = 0; b < WIR_W; b++) flat_out[k*WIR_W+b] = bits_out[(N_TILES-1-k)*WIR_W+b];
    captured = flat_out;
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  initial begin : watchdog
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", WATCHDOG_CYCLES);
    $fatal(1, "watchdog");
  end

  initial begin : main
    int unsigned seed;
    logic [31:0] dout, din;
    logic [N_TILES-1:0][WIR_W-1:0] opcodes, captured, previous;
    longint s_edge, p_edge;
    int wrstn_clocks, late_actions;
    logic [WIR_W-1:0] op_intest;
    op_intest = OP_INTEST;
    #1 rst_n = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    repeat (4) @(posedge clk);
    #1;
    if (wsc.wrstn !== 1'b0) fail_now("WRSTN not low while in reset");
    @(negedge clk);
    rst_n = 1'b1;
    clocks(3);
    if (wsc !== WSC_IDLE || ser_busy !== 1'b0) fail_now("not idle out of reset");
    ext_checking = 1'b1;

    // 1. Broadcast WIR load of every defined and some undefined opcodes.
    for (int op = 0; op < 16; op++) begin
      if (op > 3 && op != 5 && op != 9 && op != 15) continue;
      run_cmd($sformatf("broadcast 0x%h", op), make_cmd(
              SER_WIR_BCAST, $urandom, $urandom, $urandom, 1 + $urandom_range(31), op), $urandom,
              dout);
      check_all_modes($sformatf("broadcast 0x%h", op), WIR_W'(op));
    end

    // 2. Raw WIR scans: per-tile opcodes in, previous opcodes captured out.
    for (int k = 0; k < N_TILES; k++) previous[k] = OP_BYPASS;
    for (int pass = 0; pass < 3; pass++) begin
      for (int k = 0; k < N_TILES; k++) opcodes[k] = WIR_W'($urandom);
      scan_wir_chain($sformatf("WIR scan %0d", pass), opcodes, captured);
      for (int k = 0; k < N_TILES; k++) begin
        checks++;
        if (wir_update[k] !== opcodes[k])
          fail_now(
              $sformatf(
              "WIR scan %0d: tile %0d holds 0x%h, expected 0x%h", pass, k, wir_update[k], opcodes[k]
              ));
        if (captured[k] !== previous[k])
          fail_now($sformatf(
                   "WIR scan %0d: tile %0d captured 0x%h, expected 0x%h",
                   pass,
                   k,
                   captured[k],
                   previous[k]
                   ));
      end
      for (int k = 0; k < N_TILES; k++) previous[k] = opcodes[k];
    end
    // A scan without UPDATE leaves every mode alone; without CAPTURE it reads
    // what the shift stages held.
    run_cmd("WIR scan without update", make_cmd(SER_SCAN, 0, 1, 0, 32, 0), 32'hA5A5_5A5A, dout);
    for (int k = 0; k < N_TILES; k++)
    if (wir_update[k] !== previous[k]) fail_now("WIR scan without UPDATE changed a mode");
    run_cmd("WIR scan without capture", make_cmd(SER_SCAN, 0, 0, 0, 7, 0), 32'h0000_0055, dout);

    // 3. Data-register (WBY) scans in NORMAL and BYPASS.
    run_cmd("broadcast NORMAL", make_cmd(SER_WIR_BCAST, 0, 0, 0, 1, OP_NORMAL), 0, dout);
    for (int pass = 0; pass < 6; pass++) begin
      int length;
      bit capture;
      length  = (pass == 0) ? 32 : (pass == 1) ? 1 : 1 + $urandom_range(31);
      capture = (pass != 3);
      if (pass == 4)
        run_cmd("broadcast BYPASS", make_cmd(SER_WIR_BCAST, 0, 0, 0, 1, OP_BYPASS), 0, dout);
      din = $urandom;
      run_cmd($sformatf("WBY scan %0d", pass), make_cmd(SER_SCAN, 1, capture, pass[0], length, 0),
              din, dout);
      // With capture, the first N_TILES bits out are the captured zeros and
      // the rest is SER_DIN delayed by the N_TILES WBY flops.
      if (capture) begin
        for (int i = 0; i < length; i++) begin
          checks++;
          if (dout[i] !== ((i < N_TILES) ? 1'b0 : din[i-N_TILES]))
            fail_now($sformatf("WBY scan %0d: bit %0d is %b", pass, i, dout[i]));
        end
      end
    end

    // 4. Wrapper reset command.
    for (int k = 0; k < N_TILES; k++) opcodes[k] = WIR_W'(1 + (k % 15));
    scan_wir_chain("WIR scan before wrapper reset", opcodes, captured);
    run_cmd("wrapper reset", make_cmd(SER_RESET, 0, 0, 0, 1, 0), 0, dout);
    check_all_modes("after wrapper reset", OP_NORMAL);

    // 5. Soft reset in the middle of commands: the command stops at once,
    //    WRSTN low for WRSTN_CLOCKS clocks, every wrapper NORMAL.
    for (int pass = 0; pass < 4; pass++) begin
      ser_cmd_t cmd;
      int delay;
      run_cmd("broadcast ISOLATE", make_cmd(SER_WIR_BCAST, 0, 0, 0, 1, OP_ISOLATE), 0, dout);
      cmd = (pass < 2) ? make_cmd(SER_WIR_BCAST, 0, 0, 0, 1, OP_INTEST) : (pass == 2) ?
          make_cmd(SER_SCAN, 0, 1, 1, 32, 0) : make_cmd(SER_RESET, 0, 0, 0, 1, 0);
      delay = (pass == 0) ?
          0 : (pass == 3) ? 1 : 1 + $urandom_range(CHAIN_BITS - 2 > 28 ? 28 : CHAIN_BITS - 2);
      start_cmd(cmd, $urandom, s_edge);
      clocks(delay);
      soft_reset <= 1'b1;
      @(posedge clk);
      p_edge = edge_no + 1;
      soft_reset <= 1'b0;
      log_count = 0;
      wait_idle($sformatf("soft reset %0d", pass));
      clocks(4);
      wrstn_clocks = 0;
      late_actions = 0;
      for (int i = 0; i < log_count && i < LOG_MAX; i++) begin
        wsc_t got;
        got = log_wsc[i];
        if (log_edge[i] <= p_edge) continue;  // the pulse's own clock
        if (!got.wrstn) begin
          wrstn_clocks++;
          if (log_edge[i] < p_edge + 1 || log_edge[i] > p_edge + 2)
            fail_now(
                $sformatf(
                "soft reset %0d: WRSTN low %0d clocks after the pulse", pass, log_edge[i] - p_edge
                ));
        end
        if (got.shift_wr || got.capture_wr || got.update_wr) late_actions++;
      end
      checks++;
      if (late_actions != 0)
        fail_now($sformatf("soft reset %0d: %0d WSC actions after the pulse", pass, late_actions));
      if (wrstn_clocks != WRSTN_CLOCKS)
        fail_now($sformatf(
                 "soft reset %0d: WRSTN low for %0d clocks, expected %0d",
                 pass,
                 wrstn_clocks,
                 WRSTN_CLOCKS
                 ));
      check_all_modes($sformatf("soft reset %0d", pass), OP_NORMAL);
      // The next command is correct.
      run_cmd("broadcast after soft reset", make_cmd(SER_WIR_BCAST, 0, 0, 0, 1, OP_EXTEST), 0,
              dout);
      check_all_modes("broadcast after soft reset", OP_EXTEST);
    end
    // Soft reset while idle also resets the wrappers.
    @(posedge clk);
    soft_reset <= 1'b1;
    log_count = 0;
    @(posedge clk);
    soft_reset <= 1'b0;
    wait_idle("soft reset while idle");
    clocks(4);
    wrstn_clocks = 0;
    for (int i = 0; i < log_count && i < LOG_MAX; i++) begin
      wsc_t got;
      got = log_wsc[i];
      if (!got.wrstn) wrstn_clocks++;
    end
    if (wrstn_clocks != WRSTN_CLOCKS)
      fail_now($sformatf("soft reset while idle: WRSTN low %0d clocks", wrstn_clocks));
    check_all_modes("soft reset while idle", OP_NORMAL);

    // 6. Pin reset in the middle of a broadcast.
    run_cmd("broadcast INTEST", make_cmd(SER_WIR_BCAST, 0, 0, 0, 1, OP_INTEST), 0, dout);
    start_cmd(make_cmd(SER_WIR_BCAST, 0, 0, 0, 1, OP_BYPASS), 0, s_edge);
    clocks(5);
    @(negedge clk);
    rst_n = 1'b0;
    #1;
    if (wsc.wrstn !== 1'b0) fail_now("WRSTN not low in pin reset");
    if (ser_busy !== 1'b0) fail_now("busy in pin reset");
    clocks(2);
    @(negedge clk);
    rst_n = 1'b1;
    clocks(2);
    if (wsc !== WSC_IDLE || ser_busy !== 1'b0) fail_now("not idle after pin reset");
    check_all_modes("after pin reset", OP_NORMAL);
    run_cmd("broadcast after pin reset", make_cmd(SER_WIR_BCAST, 0, 0, 0, 1, OP_ISOLATE), 0, dout);
    check_all_modes("broadcast after pin reset", OP_ISOLATE);

    // 7. External WSC source: a TAP-like driver loads the chain and reads it
    //    back through ext_wso_o; the engine's own sequencer stays silent.
    @(posedge clk);
    wsc_ext <= 1'b1;
    clocks(2);
    for (int i = 0; i < CHAIN_BITS; i++) begin
      @(posedge clk);
      ext_wsc <= make_wsc(1, 1, 0, 0, 1);
      ext_wsi <= 1'(OP_INTEST >> (i % WIR_W));
    end
    @(posedge clk);
    ext_wsc <= make_wsc(1, 0, 0, 1, 1);
    @(posedge clk);
    ext_wsc <= make_wsc(1, 0, 1, 0, 1);
    @(posedge clk);
    ext_wsc <= WSC_IDLE;
    clocks(2);
    check_all_modes("external broadcast", OP_INTEST);
    // Read back: shift the captured chain out through ext_wso_o.
    for (int j = 0; j < CHAIN_BITS; j++) begin
      @(posedge clk);
      ext_wsc <= make_wsc(1, 1, 0, 0, 1);
      ext_wsi <= 1'b0;
      @(negedge clk);
      checks++;
      if (ext_wso !== op_intest[j%WIR_W])
        fail_now($sformatf("external read-back bit %0d is %b", j, ext_wso));
    end
    @(posedge clk);
    ext_wsc <= make_wsc(0, 0, 0, 0, 0);
    @(posedge clk);
    ext_wsc <= WSC_IDLE;
    clocks(2);
    check_all_modes("external WRSTN", OP_NORMAL);
    // A soft reset while external drives WRSTN low (the AND of both sources).
    for (int i = 0; i < CHAIN_BITS; i++) begin
      @(posedge clk);
      ext_wsc <= make_wsc(1, 1, 0, 0, 1);
      ext_wsi <= 1'(OP_EXTEST >> (i % WIR_W));
    end
    @(posedge clk);
    ext_wsc <= make_wsc(1, 0, 0, 1, 1);
    @(posedge clk);
    ext_wsc <= WSC_IDLE;
    clocks(2);
    check_all_modes("external load before soft reset", OP_EXTEST);
    @(posedge clk);
    soft_reset <= 1'b1;
    @(posedge clk);
    soft_reset <= 1'b0;
    clocks(6);
    check_all_modes("soft reset with the external source", OP_NORMAL);
    @(posedge clk);
    wsc_ext <= 1'b0;
    ext_wsc <= make_wsc(1, 1, 1, 1, 0);  // ignored while internal
    ext_wsi <= 1'b1;
    clocks(4);
    check_all_modes("external source ignored while internal", OP_NORMAL);
    run_cmd("broadcast after external", make_cmd(SER_WIR_BCAST, 0, 0, 0, 1, OP_INTEST), 0, dout);
    check_all_modes("broadcast after external", OP_INTEST);
    ext_wsc <= WSC_IDLE;

    if (errors == 0) $display("TEST PASSED (%0d checks)", checks);
    else $fatal(1, "%0d failures", errors);
    $finish;
  end

endmodule
