// Chip-level testbench of herd_tam_prpg: engine, the PRPG in series on the TAM's
// forward path, N_TILES wrappers around behavioural tiles, TAM flops, pattern
// memory and a host per control slave. It runs the model's command stream from
// +rundir and checks the wrappers' WPI and WPC every clock: the model's slot in
// a PRPG run, else the engine's TAM delayed by the forward flops.
module herd_tam_prpg_chip_tb
  import herd_tam_pkg::*;
#(
    parameter int N_TILES     = 16,
    parameter int TAM_W       = 8,
    parameter int CHAIN_LEN   = 256,
    // Counts the PRPG's stage and every other TAM flop (TAM_SPLIT below).
    parameter int TAM_LATENCY = 1,
    parameter int PRPG_W      = 32,
    parameter int TRACE_WORDS = 65536
);

  localparam int IN_W = 8;
  localparam int OUT_W = 8;
  localparam int MaxCells = 512;
  localparam int MemWords = 8192;
  localparam int ScriptCmds = 4096;
  localparam int MaxSnapshots = 4;
  localparam int MaxErrors = 30;
  localparam int History = 8;
  localparam logic [7:0] CtrlAdr = 8'h08;
  localparam longint WatchdogEdges = 64'd10_000_000;

  // Script commands, numbered as in model/herd_tam_prpg_model.py.
  typedef enum int {
    C_END       = 0,
    C_CONFIG    = 1,
    C_CHAIN     = 2,
    C_SPLIT     = 3,
    C_EWR       = 4,
    C_ERD       = 5,
    C_PWR       = 6,
    C_PRD       = 7,
    C_EWAITIDLE = 8,
    C_EARM      = 9,
    C_EWAITIRQ  = 10,
    C_ERUNTIME  = 11,
    C_PARM      = 12,
    C_PWAITEND  = 13,
    C_PRUNTIME  = 14,
    C_DIAGCHK   = 15,
    C_CELLCHK   = 16,
    C_PRINT     = 17,
    C_WAIT      = 18,
    C_EBUSY     = 19,
    C_NOPRPG    = 20
  } cmd_e;

  // ---------------------------------------------------------------------------
  // Chip nets
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  logic [TAM_W-1:0] eng_wpi;
  logic [3*N_TILES-1:0] eng_wpc_bits;
  logic [TAM_W-1:0] prpg_wpi;
  wpc_t [N_TILES-1:0] prpg_wpc;
  logic [TAM_W-1:0] tile_wpi;
  logic [3*N_TILES-1:0] tile_wpc_bits;
  logic [N_TILES-1:0][TAM_W-1:0] eng_wpo;
  logic prpg_busy;
  logic eng_irq;
  logic eng_busy_flag;
  bit eng_busy_on = 1'b0;
  bit eng_busy_enable = 1'b0;

  wsc_t eng_wsc;
  logic eng_wsi;
  logic eng_wso;

  logic [N_TILES-1:0][IN_W-1:0] chip_in;
  logic [TAM_W-1:0][15:0] chain_len;
  logic [1:0] tam_pre;
  logic [1:0] tam_post;
  logic [1:0] tam_ret;
  logic [N_TILES-1:0][MaxCells-1:0] tile_cells;

  // Clock and reset start from declared values, not random ones: the first
  // clock edge is the rising one at time 5, after reset fell at time 1.
  initial forever #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // The chip
  // ---------------------------------------------------------------------------
  // Engine, pattern memory, the TAM flops before the PRPG, the PRPG and a host
  // on each control slave (no third slave here).
  chip_source #(
      .N_TILES    (N_TILES),
      .TAM_W      (TAM_W),
      .CHAIN_LEN  (CHAIN_LEN),
      .TAM_LATENCY(TAM_LATENCY),
      .PRPG_W     (PRPG_W),
      .MEM_WORDS  (MemWords)
  ) u_src (
      .clk        (clk),
      .rst_n      (rst_n),
      .pre_depth_i(tam_pre),
      .eng_busy_i (eng_busy_flag),
      .wpi_o      (prpg_wpi),
      .wpc_o      (prpg_wpc),
      .wpo_i      (eng_wpo),
      .wsc_o      (eng_wsc),
      .wsi_o      (eng_wsi),
      .wso_i      (eng_wso),
      .eng_wpi_o  (eng_wpi),
      .eng_wpc_o  (eng_wpc_bits),
      .eng_irq_o  (eng_irq),
      .prpg_busy_o(prpg_busy),
      .aux_cyc_o  (),
      .aux_stb_o  (),
      .aux_we_o   (),
      .aux_adr_o  (),
      .aux_dat_o  (),
      .aux_sel_o  (),
      .aux_dat_i  (32'h0),
      .aux_ack_i  (1'b0),
      .aux_err_i  (1'b0),
      .aux_stall_i(1'b0)
  );

  // The tiles; forward TAM flops after the PRPG, the rest on the WPO return.
  // The cascade ring is unused: the chip inputs are held constant.
  chip_tiles #(
      .N_TILES  (N_TILES),
      .TAM_W    (TAM_W),
      .IN_W     (IN_W),
      .OUT_W    (OUT_W),
      .MAX_CELLS(MaxCells)
  ) u_tiles (
      .clk           (clk),
      .rst_n         (rst_n),
      .fwd_depth_i   (tam_post),
      .ret_depth_i   (tam_ret),
      .wpi_i         (prpg_wpi),
      .wpc_i         (prpg_wpc),
      .wpo_o         (eng_wpo),
      .wsc_i         (eng_wsc),
      .wsi_i         (eng_wsi),
      .wso_o         (eng_wso),
      .chain_len_i   (chain_len),
      .chip_in_i     (chip_in),
      .casc_in_o     (),
      .tile_wpi_o    (tile_wpi),
      .tile_wpc_o    (tile_wpc_bits),
      .tile_wpo_o    (),
      .chip_out_o    (),
      .core_in_o     (),
      .core_out_o    (),
      .core_clk_en_o (),
      .core_scan_en_o(),
      .cells_o       (tile_cells)
  );

  // ---------------------------------------------------------------------------
  // Monitors, at the falling edge: values settled after the rising edge
  // ---------------------------------------------------------------------------
  longint edge_count = 0;
  int errors = 0;
  int cmd_index = 0;
  longint release_edge = 0;
  logic [TAM_W-1:0] hist_wpi[History];
  logic [3*N_TILES-1:0] hist_wpc[History];
  int fwd_delay = 1;
  // PRPG run
  bit parmed = 1'b0;
  bit prun_active = 1'b0;
  bit prun_done = 1'b0;
  longint prun_e0 = 0;
  longint prun_end_edge = 0;
  int parm_base = 0;
  int parm_count = 0;
  int own_checked = 0;
  int fwd_checked = 0;
  int fwd_strobes = 0;
  // Engine run
  bit earmed = 1'b0;
  longint erun_e0 = 0;
  longint eirq_rise_edge = 0;
  logic eirq_prev = 1'b0;
  logic [31:0] trace[TRACE_WORDS];

  task automatic error(input string what);
    errors++;
    if (errors <= MaxErrors) $display("TEST FAILED: cmd %0d: %s", cmd_index, what);
  endtask

  always @(posedge clk) edge_count = edge_count + 1;

  // eng_busy_i: high from the engine's START accept to its end edge (the rise
  // of its DONE interrupt), as the PRPG chapter's hand-over asks.
  assign eng_busy_flag = eng_busy_enable & eng_busy_on;

  always @(negedge clk) begin : monitor
    if (edge_count > WatchdogEdges) begin
      $display("TEST FAILED: watchdog after %0d clocks (cmd %0d)", edge_count, cmd_index);
      $fatal(1, "watchdog");
    end
    if (rst_n === 1'b1) begin
      // Engine START and end.
      if (u_src.ectl_cyc && u_src.ectl_stb && !u_src.ectl_stall && u_src.ectl_we &&
          u_src.ectl_adr[7:2] == CtrlAdr[7:2] && u_src.ectl_sel[0] &&
          u_src.ectl_dat_w[CTRL_START]) begin
        if (earmed) begin
          earmed  = 1'b0;
          erun_e0 = edge_count + 1;
        end
        eng_busy_on = 1'b1;
      end
      if (eng_irq === 1'b1 && eirq_prev !== 1'b1) begin
        eirq_rise_edge = edge_count;
        eng_busy_on = 1'b0;
      end
      // PRPG START.
      if (parmed && u_src.pctl_cyc && u_src.pctl_stb && !u_src.pctl_stall && u_src.pctl_we &&
          u_src.pctl_adr[7:2] == CtrlAdr[7:2] && u_src.pctl_sel[0] && u_src.pctl_dat_w[0] &&
          !u_src.pctl_dat_w[1]) begin
        parmed = 1'b0;
        prun_active = 1'b1;
        prun_done = 1'b0;
        prun_e0 = edge_count + 1;
      end
      if (edge_count > release_edge + History + 2) begin
        bit own;
        bit busy_expected;
        int post;
        post = int'(tam_post);
        own = prun_active && edge_count >= prun_e0 + 2 + post &&
            edge_count <= prun_e0 + 1 + parm_count + post;
        busy_expected = prun_active && edge_count >= prun_e0 &&
            edge_count <= prun_e0 + 1 + parm_count;
        if (own) begin
          logic [31:0] word;
          logic [3*N_TILES-1:0] wpc_expected;
          int slot;
          int tile;
          slot = int'(edge_count - prun_e0 - 2 - post);
          word = trace[parm_base+slot];
          tile = int'(word[13:8]);
          wpc_expected = '0;
          if (word[15:14] == 2'd1) wpc_expected[3*tile+2] = 1'b1;
          if (word[15:14] == 2'd2) wpc_expected[3*tile+1] = 1'b1;
          own_checked++;
          if (tile_wpc_bits !== wpc_expected || tile_wpi !== word[TAM_W-1:0])
            error($sformatf(
                  "wrapper pins, PRPG slot %0d (tile %0d, beat j %0d): wpc 0x%0h wpi 0x%0h, model 0x%0h 0x%0h",
                  slot,
                  tile,
                  word[31:16],
                  tile_wpc_bits,
                  tile_wpi,
                  wpc_expected,
                  word[TAM_W-1:0]
                  ));
        end else begin
          logic [TAM_W-1:0] want_wpi;
          logic [3*N_TILES-1:0] want_wpc;
          want_wpi = hist_wpi[(edge_count-fwd_delay)%History];
          want_wpc = hist_wpc[(edge_count-fwd_delay)%History];
          fwd_checked++;
          if (want_wpc != '0) fwd_strobes++;
          if (tile_wpc_bits !== want_wpc || tile_wpi !== want_wpi)
            error($sformatf(
                  "edge %0d: wrapper pins wpc 0x%0h wpi 0x%0h, engine TAM %0d clocks before 0x%0h 0x%0h",
                  edge_count,
                  tile_wpc_bits,
                  tile_wpi,
                  fwd_delay,
                  want_wpc,
                  want_wpi
                  ));
        end
        if (prpg_busy !== busy_expected)
          error($sformatf(
                "edge %0d: PRPG run_busy_o %b, expected %b", edge_count, prpg_busy, busy_expected));
        if (prun_active && !prun_done && edge_count > prun_e0 && prpg_busy === 1'b0) begin
          prun_done = 1'b1;
          prun_end_edge = edge_count;
        end
        if (prun_active && edge_count > prun_e0 + 1 + parm_count + post) prun_active = 1'b0;
      end
    end
    eirq_prev = eng_irq;
    hist_wpi[edge_count%History] = eng_wpi;
    hist_wpc[edge_count%History] = eng_wpc_bits;
  end

  // ---------------------------------------------------------------------------
  // Command interpreter
  // ---------------------------------------------------------------------------
  logic [31:0] script[5*ScriptCmds];
  logic [MaxCells-1:0] cells_expected[MaxSnapshots*N_TILES];
  string rundir;
  int total_cells = 0;
  int cells_ok = 0;

  task automatic host_write(input int which, input logic [7:0] adr, input logic [31:0] data);
    string problem;
    u_src.write(which, adr, data, problem);
    if (problem != "") error(problem);
  endtask

  task automatic host_read(input int which, input logic [7:0] adr, output logic [31:0] data);
    string problem;
    u_src.read(which, adr, data, problem);
    if (problem != "") error(problem);
  endtask

  task automatic check_read(input int which, input logic [31:0] adr, input logic [31:0] want,
                            input logic [31:0] mask);
    logic [31:0] data;
    string problem;
    u_src.check_read(which, adr[7:0], want, mask, data, problem);
    if (problem != "") error(problem);
  endtask

  task automatic run_script();
    cmd_e op;
    logic [31:0] arg[4];
    logic [31:0] data;
    logic [31:0] data1;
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
          found_end = 1'b1;
          break;
        end
        C_CONFIG: begin
          if (arg[0] != N_TILES || arg[1] != TAM_W || arg[2] != CHAIN_LEN ||
              arg[3][7:0] != TAM_LATENCY || arg[3][15:8] != PRPG_W) begin
            $display("TEST FAILED: the script is for other parameters");
            $fatal(1, "parameter mismatch");
          end
        end
        C_CHAIN: begin
          chain_len[arg[0]] = arg[1][15:0];
          total_cells = 0;
          for (int seg = 0; seg < TAM_W; seg++) total_cells += int'(chain_len[seg]);
        end
        C_SPLIT: begin
          if (int'(arg[0]) + 1 + int'(arg[1]) + int'(arg[2]) != TAM_LATENCY) begin
            $display("TEST FAILED: TAM flops do not add up to TAM_LATENCY");
            $fatal(1, "TAM split");
          end
          tam_pre   = arg[0][1:0];
          tam_post  = arg[1][1:0];
          tam_ret   = arg[2][1:0];
          fwd_delay = int'(arg[0]) + 1 + int'(arg[1]);
        end
        C_EWR:   host_write(0, arg[0][7:0], arg[1]);
        C_ERD:   check_read(0, arg[0], arg[1], arg[2]);
        C_PWR:   host_write(1, arg[0][7:0], arg[1]);
        C_PRD:   check_read(1, arg[0], arg[1], arg[2]);
        C_EWAITIDLE: begin
          logic  busy;
          string problem;
          u_src.wait_engine_idle(int'(arg[0]), busy, problem);
          if (problem != "") error(problem);
          if (busy) begin
            $display("TEST FAILED: cmd %0d: engine still busy", cmd_index);
            $fatal(1, "engine busy");
          end
        end
        C_EARM:  earmed = 1'b1;
        C_EWAITIRQ: begin
          int waited;
          waited = 0;
          while (eng_irq !== 1'b1 && waited < int'(arg[0])) begin
            @(negedge clk);
            waited++;
          end
          if (eng_irq !== 1'b1) begin
            $display("TEST FAILED: cmd %0d: no engine interrupt", cmd_index);
            $fatal(1, "engine run did not end");
          end
          @(posedge clk);
        end
        C_ERUNTIME: begin
          longint measured;
          host_read(0, REG_RUN_CYCLES, data);
          measured = eirq_rise_edge - erun_e0;
          if (measured != longint'(arg[0]) || data != arg[0])
            error($sformatf(
                  "engine run time %0d clocks, RUN_CYCLES %0d, model %0d", measured, data, arg[0]));
          $display(
              "FIGURE: chip_engine_run_time_n%0d = %0d clocks through the PRPG stage (N_TILES x P x (L + 1) + N_TILES + TAM_LATENCY + 3 = %0d, TAM_LATENCY %0d counting the stage)",
              N_TILES, measured, arg[0], TAM_LATENCY);
        end
        C_PARM: begin
          parm_base = int'(arg[0]);
          parm_count = int'(arg[1]);
          parmed = 1'b1;
          prun_done = 1'b0;
        end
        C_PWAITEND: begin
          int waited;
          waited = 0;
          while (!prun_done && waited < int'(arg[0])) begin
            @(negedge clk);
            waited++;
          end
          if (!prun_done) error("the PRPG run did not end");
          repeat (int'(tam_post) + 2) @(negedge clk);
        end
        C_PRUNTIME: begin
          longint measured;
          measured = prun_end_edge - prun_e0;
          if (!prun_done || measured != longint'(arg[0]))
            error($sformatf("PRPG run time %0d clocks, model %0d", measured, arg[0]));
          $display(
              "FIGURE: chip_prpg_run_time_n%0d = %0d clocks (chapter N_TILES x P x (L + 1) + 2 = %0d)",
              N_TILES, measured, arg[0]);
        end
        C_DIAGCHK: begin
          host_write(0, REG_DIAG_INDEX, arg[0]);
          host_read(0, REG_DIAG_CTX0, data);
          host_read(0, REG_DIAG_CTX1, data1);
          if (data !== arg[1] || data1 !== arg[2])
            error($sformatf(
                  "tile %0d engine context 0x%08h 0x%08h, model 0x%08h 0x%08h",
                  arg[0],
                  data,
                  data1,
                  arg[1],
                  arg[2]
                  ));
        end
        C_CELLCHK: begin
          logic [MaxCells-1:0] used;
          int matched;
          used = (MaxCells'(1) << total_cells) - MaxCells'(1);
          matched = 0;
          for (int tile = 0; tile < N_TILES; tile++) begin
            if (((tile_cells[tile] ^ cells_expected[int'(arg[0])*N_TILES+tile]) & used) != '0 ||
                $isunknown(
                    tile_cells[tile] & used
                ))
              error($sformatf(
                    "tile %0d: core scan cells differ from the model (snapshot %0d)", tile, arg[0]
                    ));
            else matched++;
          end
          cells_ok += matched;
          $display(
              "FIGURE: chip_prpg_end_state_%0d = %0d of %0d tiles' core scan cells equal to the model",
              arg[0], matched, N_TILES);
        end
        C_PRINT: $display("cmd %0d: script step %0d at edge %0d", cmd_index, arg[0], edge_count);
        C_WAIT:  repeat (int'(arg[0])) @(posedge clk);
        C_EBUSY: eng_busy_enable = arg[0][0];
        C_NOPRPG: begin
          if (prpg_busy !== 1'b0 || prun_active) error("a PRPG run started");
        end
        default: error($sformatf("unknown command %0d", op));
      endcase
    end
    if (!found_end) error("no END command");
  endtask

  initial begin
    // Reset falls just after time 0, so that it acts on the random initial
    // state before the first clock edge.
    #1 rst_n = 1'b0;
    tam_pre   = 2'd0;
    tam_post  = 2'd0;
    tam_ret   = 2'd0;
    chain_len = '0;
    for (int tile = 0; tile < N_TILES; tile++) chip_in[tile] = IN_W'(32'hC3 + 7 * tile);
    if (!$value$plusargs("rundir=%s", rundir)) begin
      $display("TEST FAILED: no +rundir");
      $fatal(1, "no rundir");
    end
    for (int i = 0; i < 5 * ScriptCmds; i++) script[i] = 'x;
    $readmemh({rundir, "/script.hex"}, script);
    $readmemh({rundir, "/trace.hex"}, trace);
    $readmemh({rundir, "/cells.hex"}, cells_expected);
    if ($isunknown(script[0]) || $isunknown(trace[0]) || $isunknown(cells_expected[0])) begin
      $display("TEST FAILED: script.hex, trace.hex or cells.hex missing in %s", rundir);
      $fatal(1, "no input files");
    end
    u_src.u_chip_engine.load_image({rundir, "/mem.hex"});
    // The script's first commands set the chains and the TAM split before
    // reset is released.
    for (cmd_index = 0; cmd_index < 3 + TAM_W; cmd_index++) begin
      if (script[5*cmd_index] == C_CHAIN) begin
        chain_len[script[5*cmd_index+1]] = script[5*cmd_index+2][15:0];
      end
    end
    repeat (4) @(posedge clk);
    #2;
    rst_n = 1'b1;
    release_edge = edge_count;
    repeat (4) @(posedge clk);
    run_script();
    repeat (5) @(posedge clk);
    $display(
        "wrapper pins: %0d PRPG slots and %0d forwarded clocks (%0d with an engine strobe) checked",
        own_checked, fwd_checked, fwd_strobes);
    if (errors == 0 && own_checked > 0 && fwd_strobes > 0 && cells_ok > 0) $display("TEST PASSED");
    else if (errors == 0) $display("TEST FAILED: nothing was checked");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
