// Chip-level testbench of herd_tam_misr (field self-test): one engine, the
// PRPG in series on the TAM's forward path (USE_PRPG), N_TILES wrappers around
// behavioural tiles with injectable stuck faults, TAM flops, a Wishbone pattern
// memory, one host for each control slave, and the MISR on the wrappers' WPC
// and, through MISR_LATENCY flops, their WPO. It runs the command stream the
// reference model wrote into +rundir and tallies the located faulty tiles.
module herd_tam_misr_chip_tb
  import herd_tam_pkg::*;
#(
    parameter int N_TILES      = 16,
    parameter int TAM_W        = 8,
    parameter int CHAIN_LEN    = 256,
    // Counts the PRPG's stage (when built in) and every other TAM flop.
    parameter int TAM_LATENCY  = 1,
    parameter int PRPG_W       = 32,
    parameter int SIG_W        = 32,
    parameter int MISR_LATENCY = 0,
    parameter int USE_PRPG     = 1
);

  localparam int IN_W = 8;
  localparam int OUT_W = 8;
  localparam int MemWords = 8192;
  localparam int ScriptCmds = 4096;
  localparam int MaxErrors = 30;
  localparam logic [7:0] MisrSigIndex = 8'h70;
  localparam logic [7:0] MisrSigValue = 8'h74;
  localparam logic [7:0] MisrFail0 = 8'h40;
  localparam logic [7:0] MisrFail1 = 8'h44;
  localparam logic [7:0] MisrOutlier0 = 8'h48;
  localparam logic [7:0] MisrOutlier1 = 8'h4C;
  localparam longint WatchdogEdges = 64'd20_000_000;

  // Script commands, numbered as in model/herd_tam_misr_model.py.
  typedef enum int {
    C_END       = 0,
    C_CONFIG    = 1,
    C_CHAIN     = 2,
    C_SPLIT     = 3,
    C_EWR       = 4,
    C_ERD       = 5,
    C_PWR       = 6,
    C_PRD       = 7,
    C_MWR       = 8,
    C_MRD       = 9,
    C_EWAITIDLE = 10,
    C_EWAITIRQ  = 11,
    C_PWAITIDLE = 12,
    C_MWAITIRQ  = 13,
    C_FAULTCLR  = 14,
    C_FAULT     = 15,
    C_MSIG      = 16,
    C_MAPS      = 17,
    C_TALLY     = 18,
    C_FIGURE    = 19,
    C_PRINT     = 20,
    C_WAIT      = 21
  } cmd_e;

  // ---------------------------------------------------------------------------
  // Chip nets
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;

  logic mctl_cyc;
  logic mctl_stb;
  logic mctl_we;
  logic mctl_ack;
  logic mctl_err;
  logic mctl_stall;
  logic [7:0] mctl_adr;
  logic [31:0] mctl_dat_w;
  logic [31:0] mctl_dat_r;
  logic [3:0] mctl_sel;

  logic [TAM_W-1:0] prpg_wpi;
  wpc_t [N_TILES-1:0] prpg_wpc;
  wpc_t [N_TILES-1:0] tile_wpc;
  logic [N_TILES-1:0][TAM_W-1:0] tile_wpo;
  logic [N_TILES-1:0][TAM_W-1:0] eng_wpo;
  logic [N_TILES-1:0][TAM_W-1:0] misr_wpo;
  logic prpg_busy;
  logic eng_irq;
  logic misr_irq;

  wsc_t eng_wsc;
  logic eng_wsi;
  logic eng_wso;

  logic [N_TILES-1:0][IN_W-1:0] chip_in;
  logic [TAM_W-1:0][15:0] chain_len;
  logic [1:0] tam_pre;
  logic [1:0] tam_post;
  logic [1:0] tam_ret;
  logic [1:0] misr_depth;

  assign misr_depth = 2'(MISR_LATENCY);

  // Reset is released first, in the clock's own process: a falling clock at
  // time 0 (from a random initial 1) must not meet a random reset value.
  initial begin
    rst_n = 1'b1;
    clk   = 1'b0;
    forever #5 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // The chip
  // ---------------------------------------------------------------------------
  // Engine, pattern memory, the TAM flops before the PRPG, the PRPG (or a
  // wire) and a host on each control slave, the third on the MISR's.
  chip_source #(
      .N_TILES    (N_TILES),
      .TAM_W      (TAM_W),
      .CHAIN_LEN  (CHAIN_LEN),
      .TAM_LATENCY(TAM_LATENCY),
      .PRPG_W     (PRPG_W),
      .USE_PRPG   (USE_PRPG),
      .MEM_WORDS  (MemWords),
      .AUX_NAME   ("MISR")
  ) u_src (
      .clk        (clk),
      .rst_n      (rst_n),
      .pre_depth_i(tam_pre),
      // Software starts the PRPG only after reading the engine idle.
      .eng_busy_i (1'b0),
      .wpi_o      (prpg_wpi),
      .wpc_o      (prpg_wpc),
      .wpo_i      (eng_wpo),
      .wsc_o      (eng_wsc),
      .wsi_o      (eng_wsi),
      .wso_i      (eng_wso),
      .eng_wpi_o  (),
      .eng_wpc_o  (),
      .eng_irq_o  (eng_irq),
      .prpg_busy_o(prpg_busy),
      .aux_cyc_o  (mctl_cyc),
      .aux_stb_o  (mctl_stb),
      .aux_we_o   (mctl_we),
      .aux_adr_o  (mctl_adr),
      .aux_dat_o  (mctl_dat_w),
      .aux_sel_o  (mctl_sel),
      .aux_dat_i  (mctl_dat_r),
      .aux_ack_i  (mctl_ack),
      .aux_err_i  (mctl_err),
      .aux_stall_i(mctl_stall)
  );

  // The tiles; forward TAM flops after the PRPG, the rest on the WPO return.
  // The cascade ring is unused: the chip inputs are held constant.
  chip_tiles #(
      .N_TILES(N_TILES),
      .TAM_W  (TAM_W),
      .IN_W   (IN_W),
      .OUT_W  (OUT_W)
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
      .tile_wpi_o    (),
      .tile_wpc_o    (tile_wpc),
      .tile_wpo_o    (tile_wpo),
      .chip_out_o    (),
      .core_in_o     (),
      .core_out_o    (),
      .core_clk_en_o (),
      .core_scan_en_o(),
      .cells_o       ()
  );

  // The MISR's own return flops: it taps WPC at the wrappers, so its
  // MISR_LATENCY is the number of flops between the wrappers' WPO and it.
  tam_pipe #(
      .WIDTH(TAM_W * N_TILES)
  ) u_misr_return (
      .clk    (clk),
      .rst_n  (rst_n),
      .depth_i(misr_depth),
      .data_i (tile_wpo),
      .data_o (misr_wpo)
  );

  herd_tam_misr #(
      .N_TILES     (N_TILES),
      .TAM_W       (TAM_W),
      .SIG_W       (SIG_W),
      .MISR_LATENCY(MISR_LATENCY)
  ) u_misr (
      .clk        (clk),
      .rst_n      (rst_n),
      .ctl_cyc_i  (mctl_cyc),
      .ctl_stb_i  (mctl_stb),
      .ctl_we_i   (mctl_we),
      .ctl_adr_i  (mctl_adr),
      .ctl_dat_i  (mctl_dat_w),
      .ctl_sel_i  (mctl_sel),
      .ctl_dat_o  (mctl_dat_r),
      .ctl_ack_o  (mctl_ack),
      .ctl_err_o  (mctl_err),
      .ctl_stall_o(mctl_stall),
      .wpc_i      (tile_wpc),
      .wpo_i      (misr_wpo),
      .irq_o      (misr_irq)
  );

  // ---------------------------------------------------------------------------
  // Command interpreter
  // ---------------------------------------------------------------------------
  longint edge_count = 0;
  int errors = 0;
  int cmd_index = 0;
  logic [31:0] script[5*ScriptCmds];
  string rundir;
  logic [63:0] misr_fail_map;
  logic [63:0] misr_outlier_map;
  // Tallies per source (0 PRPG, 1 engine): faulty tiles the model says are
  // observed, of them located (outlier and golden fail), faulty tiles the
  // model says are not observed, fault-free tiles flagged, tiles checked.
  int observed_count[2];
  int located_count[2];
  int unobserved_count[2];
  int false_flag_count[2];
  int good_count[2];
  int sigs_checked = 0;
  int figures = 0;

  task automatic error(input string what);
    errors++;
    if (errors <= MaxErrors) $display("TEST FAILED: cmd %0d: %s", cmd_index, what);
  endtask

  always @(posedge clk) begin
    edge_count <= edge_count + 1;
    if (edge_count > WatchdogEdges) begin
      $display("TEST FAILED: watchdog after %0d clocks (cmd %0d)", edge_count, cmd_index);
      $fatal(1, "watchdog");
    end
  end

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

  task automatic wait_clocks_until_irq(input logic which_misr, input int limit, input string what);
    int waited;
    waited = 0;
    while ((which_misr ? misr_irq : eng_irq) !== 1'b1 && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    if ((which_misr ? misr_irq : eng_irq) !== 1'b1) begin
      $display("TEST FAILED: cmd %0d: no %s interrupt within %0d clocks", cmd_index, what, limit);
      $fatal(1, "no interrupt");
    end
    @(posedge clk);
  endtask

  task automatic tally(input int tile, input int cls, input int source);
    bit failed;
    bit outlier;
    failed  = misr_fail_map[tile];
    outlier = misr_outlier_map[tile];
    case (cls)
      0: begin
        good_count[source]++;
        if (failed || outlier) begin
          false_flag_count[source]++;
          error($sformatf("fault-free tile %0d flagged (fail %b, outlier %b)", tile, failed, outlier
                ));
        end
      end
      1: begin
        observed_count[source]++;
        if (failed && outlier) located_count[source]++;
        else
          error($sformatf(
                "faulty tile %0d, observed by the model, not located (fail %b, outlier %b)",
                tile,
                failed,
                outlier
                ));
      end
      default: begin
        unobserved_count[source]++;
        if (failed || outlier)
          error($sformatf(
                "faulty tile %0d, unobservable by the model, flagged (fail %b, outlier %b)",
                tile,
                failed,
                outlier
                ));
      end
    endcase
  endtask

  task automatic figure(input int source);
    string name;
    real   share;
    name = (source == 0) ? "prpg" : "engine";
    share = (observed_count[source] == 0) ? 0.0 :
        100.0 * real'(located_count[source]) / real'(observed_count[source]);
    // One stuck fault per faulty tile: faults and faulty tiles count alike.
    $display(
        "FIGURE: misr_%s_faults_located_n%0d = %0.1f%% (%0d of %0d seeded faults the model observes, one per faulty tile, are outliers and fail the golden compare; %0d seeded faults unobservable by the model; %0d of %0d fault-free tiles flagged)",
        name, N_TILES, share, located_count[source], observed_count[source],
        unobserved_count[source], false_flag_count[source], good_count[source]);
    figures++;
    if (observed_count[source] == 0) error("no observable fault in the figure");
  endtask

  task automatic run_script();
    cmd_e op;
    logic [31:0] arg[4];
    logic [31:0] data;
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
          found_end = 1'b1;
          break;
        end
        C_CONFIG: begin
          if (arg[0] != N_TILES || arg[1] != TAM_W || arg[2] != CHAIN_LEN ||
              arg[3][7:0] != TAM_LATENCY || arg[3][15:8] != PRPG_W ||
              arg[3][23:16] != MISR_LATENCY || arg[3][29:24] != SIG_W ||
              arg[3][31] != (USE_PRPG != 0)) begin
            $display("TEST FAILED: the script is for other parameters");
            $fatal(1, "parameter mismatch");
          end
        end
        C_CHAIN: chain_len[arg[0]] = arg[1][15:0];
        C_SPLIT: begin
          if (int'(arg[0]) + (USE_PRPG != 0 ? 1 : 0) + int'(arg[1]) + int'(arg[2]) != TAM_LATENCY)
          begin
            $display("TEST FAILED: TAM flops do not add up to TAM_LATENCY");
            $fatal(1, "TAM split");
          end
          tam_pre  = arg[0][1:0];
          tam_post = arg[1][1:0];
          tam_ret  = arg[2][1:0];
        end
        C_EWR: host_write(0, arg[0][7:0], arg[1]);
        C_ERD: check_read(0, arg[0], arg[1], arg[2]);
        C_PWR: host_write(1, arg[0][7:0], arg[1]);
        C_PRD: check_read(1, arg[0], arg[1], arg[2]);
        C_MWR: host_write(2, arg[0][7:0], arg[1]);
        C_MRD: check_read(2, arg[0], arg[1], arg[2]);
        C_EWAITIDLE: begin
          logic busy;
          u_src.wait_engine_idle(int'(arg[0]), busy, problem);
          if (problem != "") error(problem);
          if (busy) begin
            $display("TEST FAILED: cmd %0d: engine still busy", cmd_index);
            $fatal(1, "engine busy");
          end
        end
        C_EWAITIRQ: wait_clocks_until_irq(1'b0, int'(arg[0]), "engine");
        C_MWAITIRQ: wait_clocks_until_irq(1'b1, int'(arg[0]), "MISR");
        C_PWAITIDLE: begin
          int waited;
          waited = 0;
          while (prpg_busy !== 1'b0 && waited < int'(arg[0])) begin
            @(negedge clk);
            waited++;
          end
          if (prpg_busy !== 1'b0) begin
            $display("TEST FAILED: cmd %0d: the PRPG run did not end", cmd_index);
            $fatal(1, "PRPG busy");
          end
          @(posedge clk);
        end
        C_FAULTCLR: u_tiles.clear_faults();
        C_FAULT: begin
          u_tiles.add_fault(int'(arg[0]), int'(arg[1]), int'(arg[2]), arg[3][0], problem);
          if (problem != "") error(problem);
        end
        C_MSIG: begin
          host_write(2, MisrSigIndex, arg[0]);
          host_read(2, MisrSigValue, data);
          sigs_checked++;
          if (data !== arg[1])
            error($sformatf("tile %0d signature 0x%08h, model 0x%08h", arg[0], data, arg[1]));
        end
        C_MAPS: begin
          host_read(2, MisrFail0, data);
          misr_fail_map[31:0] = data;
          host_read(2, MisrFail1, data);
          misr_fail_map[63:32] = data;
          host_read(2, MisrOutlier0, data);
          misr_outlier_map[31:0] = data;
          host_read(2, MisrOutlier1, data);
          misr_outlier_map[63:32] = data;
        end
        C_TALLY: tally(int'(arg[0]), int'(arg[1]), int'(arg[2]));
        C_FIGURE: figure(int'(arg[0]));
        C_PRINT: $display("cmd %0d: script step %0d at clock %0d", cmd_index, arg[0], edge_count);
        C_WAIT: repeat (int'(arg[0])) @(posedge clk);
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
    u_tiles.clear_faults();
    for (int source = 0; source < 2; source++) begin
      observed_count[source] = 0;
      located_count[source] = 0;
      unobserved_count[source] = 0;
      false_flag_count[source] = 0;
      good_count[source] = 0;
    end
    for (int tile = 0; tile < N_TILES; tile++) chip_in[tile] = IN_W'(32'hC3 + 7 * tile);
    if (!$value$plusargs("rundir=%s", rundir)) begin
      $display("TEST FAILED: no +rundir");
      $fatal(1, "no rundir");
    end
    for (int i = 0; i < 5 * ScriptCmds; i++) script[i] = 'x;
    $readmemh({rundir, "/script.hex"}, script);
    if ($isunknown(script[0])) begin
      $display("TEST FAILED: script.hex missing in %s", rundir);
      $fatal(1, "no input files");
    end
    u_src.u_chip_engine.load_image({rundir, "/mem.hex"});
    // The script's first commands set the chains and the TAM split before
    // reset is released.
    for (cmd_index = 0; cmd_index < 3 + TAM_W; cmd_index++) begin
      if (script[5*cmd_index] == C_CHAIN)
        chain_len[script[5*cmd_index+1]] = script[5*cmd_index+2][15:0];
      if (script[5*cmd_index] == C_SPLIT) begin
        tam_pre  = script[5*cmd_index+1][1:0];
        tam_post = script[5*cmd_index+2][1:0];
        tam_ret  = script[5*cmd_index+3][1:0];
      end
    end
    repeat (4) @(posedge clk);
    #2;
    rst_n = 1'b1;
    repeat (4) @(posedge clk);
    run_script();
    repeat (5) @(posedge clk);
    $display("%0d signatures checked, %0d figures", sigs_checked, figures);
    if (errors == 0 && sigs_checked > 0 && figures > 0) $display("TEST PASSED");
    else if (errors == 0) $display("TEST FAILED: nothing was checked");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
