// The engine with a daisy chain of N_TILES wrappers: CTRL.SOFT_RESET in the
// middle of a WIR broadcast, a WIR scan, a data-register scan and a wrapper
// reset, and while idle, checked against the specification's serial command and
// reset rules: strobes stop, WRSTN low two clocks, SER_BUSY window, every
// wrapper NORMAL, registers kept, the next command correct.
module tb_cov_serial_reset #(
    parameter int N_TILES = 4
);
  import herd_tam_pkg::*;

  localparam int CLK_HALF = 10;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam int TAM_W = 8;
  localparam int FUNC_W = 8;
  localparam logic [FUNC_W-1:0] IN_SAFE = 8'h3C;
  localparam logic [FUNC_W-1:0] OUT_SAFE = 8'hA5;
  localparam int CHAIN_BITS = N_TILES * WIR_W;
  localparam int SCAN_MAX = 32;
  localparam int LOG_MAX = 8192;
  localparam int STATUS_READS = 8;
  // SER_CMD bits that read back: OP, TARGET_DR, CAPTURE, UPDATE, LENGTH - 1,
  // OPCODE.
  localparam logic [31:0] SER_CMD_FIELDS = 32'h000F_1F1F;
  // Instruction classes of the instruction table, for the port checks.
  localparam int CLASS_NONE = 0;
  localparam int CLASS_TRANSPARENT = 1;  // NORMAL, BYPASS, undefined opcodes
  localparam int CLASS_INTEST = 2;
  localparam int CLASS_EXTEST = 3;
  localparam int CLASS_ISOLATE = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b1;  // falls at time 1: the asynchronous reset takes effect at once
  always #CLK_HALF clk = ~clk;

  // ---------------------------------------------------------------------------
  // Engine, wrappers and control host
  // ---------------------------------------------------------------------------
  logic                           ctl_cyc;
  logic                           ctl_stb;
  logic                           ctl_we;
  logic [        7:0]             ctl_adr;
  logic [       31:0]             ctl_wdat;
  logic [        3:0]             ctl_sel;
  logic [       31:0]             ctl_rdat;
  logic                           ctl_ack;
  logic                           ctl_err;
  logic                           ctl_stall;
  logic                           pat_cyc;
  logic                           pat_stb;
  logic                           pat_we;
  logic [       31:0]             pat_adr;
  logic [        3:0]             pat_sel;
  logic [       31:0]             pat_wdat;
  logic [  TAM_W-1:0]             wpi;
  wpc_t [N_TILES-1:0]             wpc;
  logic [N_TILES-1:0][ TAM_W-1:0] wpo;
  wsc_t                           wsc;
  logic [  N_TILES:0]             chain;  // chain[k]: WSI of wrapper k
  logic                           ext_wso;
  logic                           irq;
  logic [N_TILES-1:0][FUNC_W-1:0] tile_in;
  logic [N_TILES-1:0][FUNC_W-1:0] core_out;
  logic [N_TILES-1:0][FUNC_W-1:0] tile_out;
  logic [N_TILES-1:0][FUNC_W-1:0] core_in;
  logic [N_TILES-1:0]             core_clk_en;
  logic [N_TILES-1:0]             core_scan_en;
  logic [N_TILES-1:0][ TAM_W-1:0] core_scan_in;

  herd_tam_engine #(
      .N_TILES(N_TILES),
      .TAM_W  (TAM_W)
  ) u_engine (
      .clk        (clk),
      .rst_n      (rst_n),
      .ctl_cyc_i  (ctl_cyc),
      .ctl_stb_i  (ctl_stb),
      .ctl_we_i   (ctl_we),
      .ctl_adr_i  (ctl_adr),
      .ctl_dat_i  (ctl_wdat),
      .ctl_sel_i  (ctl_sel),
      .ctl_dat_o  (ctl_rdat),
      .ctl_ack_o  (ctl_ack),
      .ctl_err_o  (ctl_err),
      .ctl_stall_o(ctl_stall),
      .pat_cyc_o  (pat_cyc),
      .pat_stb_o  (pat_stb),
      .pat_we_o   (pat_we),
      .pat_adr_o  (pat_adr),
      .pat_sel_o  (pat_sel),
      .pat_dat_o  (pat_wdat),
      .pat_dat_i  (32'h0),
      .pat_ack_i  (1'b0),
      .pat_err_i  (1'b0),
      .pat_stall_i(1'b0),
      .wpi_o      (wpi),
      .wpc_o      (wpc),
      .wpo_i      (wpo),
      .wsc_o      (wsc),
      .wsi_o      (chain[0]),
      .wso_i      (chain[N_TILES]),
      .ext_wsc_i  (WSC_IDLE),
      .ext_wsi_i  (1'b0),
      .ext_wso_o  (ext_wso),
      .irq_o      (irq)
  );

  for (genvar k = 0; k < N_TILES; k++) begin : g_tile
    herd_tam_wrapper #(
        .TAM_W   (TAM_W),
        .IN_W    (FUNC_W),
        .OUT_W   (FUNC_W),
        .IN_SAFE (IN_SAFE),
        .OUT_SAFE(OUT_SAFE)
    ) u_wrapper (
        .clk               (clk),
        .rst_n             (rst_n),
        .wsc_i             (wsc),
        .wsi_i             (chain[k]),
        .wso_o             (chain[k+1]),
        .wpc_i             (wpc[k]),
        .wpi_i             (wpi),
        .wpo_o             (wpo[k]),
        .chip_wrp_func_i   (tile_in[k]),
        .wrp_chip_func_o   (tile_out[k]),
        .wrp_core_func_o   (core_in[k]),
        .core_wrp_func_i   (core_out[k]),
        .wrp_core_clk_en_o (core_clk_en[k]),
        .wrp_core_scan_en_o(core_scan_en[k]),
        .wrp_core_scan_o   (core_scan_in[k]),
        .core_wrp_scan_i   (core_out[k])
    );
  end

  wb_host u_host (
      .clk    (clk),
      .rst_n  (rst_n),
      .cyc_o  (ctl_cyc),
      .stb_o  (ctl_stb),
      .we_o   (ctl_we),
      .adr_o  (ctl_adr),
      .dat_o  (ctl_wdat),
      .sel_o  (ctl_sel),
      .dat_i  (ctl_rdat),
      .ack_i  (ctl_ack),
      .err_i  (ctl_err),
      .stall_i(ctl_stall)
  );

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  int errors = 0;
  int checks = 0;
  logic [31:0] rng_state = 32'h1;

  function automatic void fail_now(input string msg);
    errors++;
    $display("TEST FAILED: %s (edge %0d)", msg, u_host.edge_count + 1);
    if (errors >= 30) $fatal(1, "too many failures");
  endfunction

  function automatic logic [31:0] next_rand();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  function automatic int op_class(input logic [WIR_W-1:0] opcode);
    case (opcode)
      OP_INTEST:  return CLASS_INTEST;
      OP_EXTEST:  return CLASS_EXTEST;
      OP_ISOLATE: return CLASS_ISOLATE;
      default:    return CLASS_TRANSPARENT;
    endcase
  endfunction

  function automatic logic [31:0] ser_word(input int op, input bit target_dr, input bit capture,
                                           input bit update, input int length, input int opcode);
    logic [31:0] word;
    word        = '0;
    word[1:0]   = 2'(op);
    word[2]     = target_dr;
    word[3]     = capture;
    word[4]     = update;
    word[12:8]  = 5'(length - 1);
    word[19:16] = 4'(opcode);
    return word;
  endfunction

  task automatic wr(input logic [7:0] adr, input logic [31:0] data);
    bit err;
    u_host.write(adr, data, err);
    checks++;
    if (err) fail_now($sformatf("write 0x%02h answered with ERR", adr));
  endtask

  task automatic rd(input logic [7:0] adr, output logic [31:0] data);
    bit err;
    u_host.read(adr, data, err);
    checks++;
    if (err) fail_now($sformatf("read 0x%02h answered with ERR", adr));
  endtask

  task automatic expect_rd(input logic [7:0] adr, input logic [31:0] expected, input string what);
    logic [31:0] data;
    rd(adr, data);
    if (data !== expected)
      fail_now($sformatf("%s: read 0x%08h, expected 0x%08h", what, data, expected));
  endtask

  task automatic wait_ser_idle(input string what);
    logic [31:0] status;
    int polls;
    polls = 0;
    do begin
      rd(REG_STATUS, status);
      polls++;
    end while (status[STATUS_SER_BUSY] === 1'b1 && polls < 200);
    if (status[STATUS_SER_BUSY] !== 1'b0) fail_now($sformatf("%s: SER_BUSY never cleared", what));
    // A two-edge mode change settles one clock after its UpdateWR.
    repeat (3) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Functional traffic and the instruction table on the tile ports: new random
  // tile inputs and core outputs 1 ns after each edge, checked at the falling
  // edge against the instruction every tile should hold.
  // ---------------------------------------------------------------------------
  int check_class = CLASS_NONE;
  bit check_wpo_zero = 1'b0;  // NORMAL and ISOLATE: the parallel port is idle
  bit check_tile_out_safe = 1'b0;  // EXTEST: the update stages hold their safe values
  always @(posedge clk) begin
    #1;
    for (int k = 0; k < N_TILES; k++) begin
      tile_in[k]  = FUNC_W'(next_rand());
      core_out[k] = FUNC_W'(next_rand());
    end
  end

  always @(negedge clk) begin
    if (rst_n && check_class != CLASS_NONE) begin
      for (int k = 0; k < N_TILES; k++) begin
        checks++;
        case (check_class)
          CLASS_TRANSPARENT: begin
            if (tile_out[k] !== core_out[k] || core_in[k] !== tile_in[k])
              fail_now($sformatf("tile %0d not transparent", k));
          end
          CLASS_INTEST: begin
            if (tile_out[k] !== OUT_SAFE)
              fail_now($sformatf("tile %0d: INTEST output not safe", k));
          end
          CLASS_EXTEST: begin
            if (core_in[k] !== IN_SAFE)
              fail_now($sformatf("tile %0d: EXTEST core input not safe", k));
            if (check_tile_out_safe && tile_out[k] !== OUT_SAFE)
              fail_now($sformatf("tile %0d: EXTEST update stage not at its safe value", k));
          end
          default: begin
            if (tile_out[k] !== OUT_SAFE || core_in[k] !== IN_SAFE)
              fail_now($sformatf("tile %0d: ISOLATE ports not safe", k));
          end
        endcase
        if (check_wpo_zero && wpo[k] !== '0)
          fail_now($sformatf("tile %0d: WPO not 0 with the parallel port idle", k));
      end
    end
  end

  task automatic check_ports(input string what, input logic [WIR_W-1:0] opcode);
    check_class = op_class(opcode);
    check_wpo_zero = (opcode == OP_NORMAL) || (opcode == OP_ISOLATE);
    repeat (16) @(posedge clk);
    check_class = CLASS_NONE;
    check_wpo_zero = 1'b0;
    if (errors != 0) $display("  after: %s", what);
  endtask

  // ---------------------------------------------------------------------------
  // WSC monitor: the bundle the wrappers see, per edge (the host's numbering).
  // ---------------------------------------------------------------------------
  int     log_count = 0;
  wsc_t   log_wsc       [LOG_MAX];
  longint log_edge      [LOG_MAX];
  always @(posedge clk) begin
    if (rst_n && log_count < LOG_MAX) begin
      log_wsc[log_count]  = wsc;
      log_edge[log_count] = u_host.edge_count + 1;
      log_count++;
    end
  end

  // ---------------------------------------------------------------------------
  // WIR readback: chain-long scans of up to 32 bits, capture on the first;
  // the bit received at shift j is tile N_TILES - 1 - j / 4, bit j mod 4.
  // ---------------------------------------------------------------------------
  task automatic expect_opcodes(input string what, input logic [WIR_W-1:0] opcode);
    logic [31:0] dout;
    int done, length, tile, bit_idx;
    done = 0;
    while (done < CHAIN_BITS) begin
      length = (CHAIN_BITS - done > SCAN_MAX) ? SCAN_MAX : CHAIN_BITS - done;
      wr(REG_SER_DIN, next_rand());
      wr(REG_SER_CMD, ser_word(SER_SCAN, 0, done == 0, 0, length, 0));
      wait_ser_idle(what);
      rd(REG_SER_DOUT, dout);
      for (int i = 0; i < SCAN_MAX; i++) begin
        checks++;
        if (i >= length) begin
          if (dout[i] !== 1'b0)
            fail_now($sformatf("%s: SER_DOUT bit %0d above LENGTH not 0", what, i));
        end else begin
          tile = N_TILES - 1 - (done + i) / WIR_W;
          bit_idx = (done + i) % WIR_W;
          if (dout[i] !== opcode[bit_idx])
            fail_now($sformatf(
                     "%s: tile %0d reads back bit %0d = %0b, expected opcode 0x%h",
                     what,
                     tile,
                     bit_idx,
                     dout[i],
                     opcode
                     ));
        end
      end
      done += length;
    end
  endtask

  task automatic broadcast(input string what, input logic [WIR_W-1:0] opcode);
    wr(REG_SER_CMD, ser_word(SER_WIR_BCAST, 0, 0, 0, 1, opcode));
    wait_ser_idle(what);
    expect_opcodes(what, opcode);
    check_ports(what, opcode);
  endtask

  // ---------------------------------------------------------------------------
  // Soft reset of a command after `delay` idle clocks (delay < 0: in the clock
  // right after the command's write, in one burst), or while idle when no
  // command is started, followed by STATUS reads in consecutive clocks. With
  // the SOFT_RESET accepted at edge A, its pulse is the clock ending at A + 1;
  // the serial unit stops there, so no strobe after it, and WRSTN is low in the
  // two clocks after it (ending at A + 2 and A + 3); SER_BUSY reads 1 from the
  // clock after the accept to the last clock with WRSTN low.
  // ---------------------------------------------------------------------------
  task automatic soft_reset_cut(input string what, input bit start_cmd, input logic [31:0] cmd_word,
                                input int delay, input bit wrstn_from_cmd);
    longint cmd_edge, accept, edge_no;
    int log_from, strobes, wrstn_low_first, first;
    bit cut_ok;
    logic [31:0] status;
    wsc_t entry;  // one log entry: a member of an array element is read through a copy
    cmd_edge = -1;
    wr(REG_SER_DIN, next_rand());
    log_from = log_count;
    first = 0;
    if (start_cmd && delay >= 0) begin
      wr(REG_SER_CMD, cmd_word);
      cmd_edge = u_host.last_accept_edge;
      u_host.idle(delay);
    end else if (start_cmd) begin
      u_host.burst_we[0]    = 1'b1;
      u_host.burst_adr[0]   = REG_SER_CMD;
      u_host.burst_wdata[0] = cmd_word;
      u_host.burst_sel[0]   = 4'hF;
      first = 1;
    end
    u_host.burst_we[first]    = 1'b1;
    u_host.burst_adr[first]   = REG_CTRL;
    u_host.burst_wdata[first] = 32'h1 << CTRL_SOFT_RESET;
    u_host.burst_sel[first]   = 4'hF;
    for (int i = first + 1; i <= first + STATUS_READS; i++) begin
      u_host.burst_we[i]    = 1'b0;
      u_host.burst_adr[i]   = REG_STATUS;
      u_host.burst_wdata[i] = 32'h0;
      u_host.burst_sel[i]   = 4'hF;
    end
    u_host.burst(first + STATUS_READS + 1);
    if (first == 1) cmd_edge = u_host.burst_accept_edge[0];
    accept = u_host.burst_accept_edge[first];
    for (int i = 0; i <= first + STATUS_READS; i++) begin
      checks++;
      if (u_host.burst_err[i]) fail_now($sformatf("%s: access %0d answered with ERR", what, i));
    end
    for (int i = first + 1; i <= first + STATUS_READS; i++) begin
      edge_no = u_host.burst_accept_edge[i];
      status  = u_host.burst_rdata[i];
      checks++;
      if (status[STATUS_SER_BUSY] !== ((edge_no >= accept + 1) && (edge_no <= accept + 3)))
        fail_now($sformatf(
                 "%s: SER_BUSY %0b in the clock ending at A + %0d",
                 what,
                 status[STATUS_SER_BUSY],
                 edge_no - accept
                 ));
      if (status[STATUS_RUN_BUSY] !== 1'b0) fail_now($sformatf("%s: RUN_BUSY set", what));
    end
    repeat (4) @(posedge clk);

    // The WSC sequence around the cut.
    strobes = 0;
    wrstn_low_first = -1;
    cut_ok = !start_cmd;
    for (int i = log_from; i < log_count; i++) begin
      edge_no = log_edge[i];
      entry   = log_wsc[i];
      if (edge_no <= cmd_edge && start_cmd) continue;
      if (entry.shift_wr || entry.capture_wr || entry.update_wr) begin
        strobes++;
        if (edge_no > accept + 1)
          fail_now($sformatf("%s: WSC strobe in the clock ending at A + %0d", what, edge_no - accept
                   ));
        if (entry.update_wr) fail_now($sformatf("%s: UpdateWR of the cut command", what));
      end
      if (!entry.wrstn && wrstn_low_first < 0) wrstn_low_first = i;
      if (edge_no == accept + 2 || edge_no == accept + 3) begin
        checks++;
        if (entry.wrstn !== 1'b0)
          fail_now($sformatf("%s: WRSTN high in the clock ending at A + %0d", what, edge_no - accept
                   ));
      end else if (edge_no > accept + 3 || (!wrstn_from_cmd && edge_no <= accept + 1)) begin
        checks++;
        if (entry.wrstn !== 1'b1)
          fail_now($sformatf("%s: WRSTN low in the clock ending at A + %0d", what, edge_no - accept
                   ));
      end
      if (edge_no == accept + 1 && (entry.shift_wr || !entry.wrstn)) cut_ok = 1'b1;
    end
    // A wrapper reset command holds WRSTN low from its start to the end of the
    // soft reset's two clocks, without a gap.
    if (wrstn_from_cmd) begin
      if (wrstn_low_first < 0) begin
        fail_now($sformatf("%s: the wrapper reset command drove no WRSTN", what));
      end else begin
        for (int i = wrstn_low_first; i < log_count && log_edge[i] <= accept + 3; i++) begin
          entry = log_wsc[i];
          checks++;
          if (entry.wrstn !== 1'b0)
            fail_now($sformatf(
                     "%s: WRSTN gap in the clock ending at A + %0d", what, log_edge[i] - accept));
        end
      end
    end
    // The bench must have cut the command while it was still running.
    checks++;
    if (!cut_ok) fail_now($sformatf("%s: the command was not running at the cut", what));
    if (start_cmd && !wrstn_from_cmd && strobes == 0)
      fail_now($sformatf("%s: the command drove no strobe before the cut", what));

    // Registers keep their values; nothing is refused or started.
    expect_rd(REG_ERROR, 32'h0, $sformatf("%s: ERROR", what));
    if (start_cmd)
      expect_rd(REG_SER_CMD, cmd_word & SER_CMD_FIELDS, $sformatf("%s: SER_CMD", what));
    expect_rd(REG_PAT_BASE, 32'h0000_1230, $sformatf("%s: PAT_BASE kept", what));
    wait_ser_idle(what);
    // Every wrapper NORMAL.
    check_ports($sformatf("%s: NORMAL", what), OP_NORMAL);
    expect_opcodes($sformatf("%s: readback", what), OP_NORMAL);
  endtask

  initial begin : watchdog
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", WATCHDOG_CYCLES);
    $fatal(1, "watchdog");
  end

  initial begin : main
    int unsigned seed;
    int delay;
    logic [WIR_W-1:0] opcode;
    #1 rst_n = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 32'h9E37_79B9 ^ seed;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(posedge clk);

    check_ports("out of reset", OP_NORMAL);
    wr(REG_PAT_BASE, 32'h0000_1230);
    broadcast("broadcast ISOLATE", OP_ISOLATE);

    for (int round = 0; round < 3; round++) begin
      // A WIR broadcast cut in its shift.
      opcode = (round == 1) ? OP_EXTEST : OP_INTEST;
      delay  = int'(next_rand() % (CHAIN_BITS - 8)) - 1;
      soft_reset_cut($sformatf(
                     "round %0d: broadcast 0x%h cut after %0d clocks", round, opcode, delay), 1'b1,
                     ser_word(SER_WIR_BCAST, 0, 0, 0, 1, opcode), delay, 1'b0);

      // A WIR scan with update, cut before the update.
      broadcast($sformatf("round %0d: broadcast ISOLATE", round), OP_ISOLATE);
      delay = int'(next_rand() % 16) - 1;
      soft_reset_cut($sformatf("round %0d: WIR scan cut after %0d clocks", round, delay), 1'b1,
                     ser_word(SER_SCAN, 0, (round % 2) == 1, 1, SCAN_MAX, 0), delay, 1'b0);

      // A data-register scan of the WBR in EXTEST, cut before its update.
      wr(REG_SER_CMD, ser_word(SER_WIR_BCAST, 0, 0, 0, 1, OP_EXTEST));
      wait_ser_idle($sformatf("round %0d: broadcast EXTEST", round));
      check_tile_out_safe = 1'b1;
      check_ports($sformatf("round %0d: EXTEST", round), OP_EXTEST);
      check_tile_out_safe = 1'b0;
      delay = int'(next_rand() % 16) - 1;
      soft_reset_cut($sformatf("round %0d: WBR scan cut after %0d clocks", round, delay), 1'b1,
                     ser_word(SER_SCAN, 1, 1, 1, SCAN_MAX, 0), delay, 1'b0);

      // A wrapper reset command, with the soft reset in its WRSTN clocks.
      broadcast($sformatf("round %0d: broadcast INTEST", round), OP_INTEST);
      soft_reset_cut($sformatf("round %0d: wrapper reset cut", round), 1'b1, ser_word(
                     SER_RESET, 0, 0, 0, 1, 0), -1, 1'b1);

      // While idle, from a test instruction.
      broadcast($sformatf("round %0d: broadcast EXTEST", round), OP_EXTEST);
      soft_reset_cut($sformatf("round %0d: soft reset while idle", round), 1'b0, 32'h0, 0, 1'b0);
    end

    // The next command after the soft resets is correct.
    broadcast("final broadcast INTEST", OP_INTEST);
    broadcast("final broadcast NORMAL", OP_NORMAL);

    if (errors == 0) $display("TEST PASSED (%0d checks)", checks);
    else $fatal(1, "%0d failures", errors);
    $finish;
  end

endmodule
