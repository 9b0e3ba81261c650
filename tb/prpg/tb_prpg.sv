// Unit testbench of herd_tam_prpg: a Wishbone host, an engine-side driver of
// random or timed WPI, WPC and eng_busy_i, and a monitor that checks the TAM
// outputs at every clock: the model's slot in a run's own clocks, the engine's
// TAM of the clock before otherwise, zeros in reset. It runs the command
// stream the reference model wrote into +rundir.
module tb_prpg
  import herd_tam_pkg::*;
#(
    parameter int N_TILES     = 16,
    parameter int TAM_W       = 8,
    parameter int CHAIN_LEN   = 256,
    parameter int PRPG_W      = 32,
    // Slots of trace.hex; the model pads the file to this size.
    parameter int TRACE_WORDS = 65536
);

  localparam int ScriptCmds = 4096;
  localparam int MaxErrors = 30;
  localparam int MaxPulses = 16;
  localparam logic [7:0] CtrlAdr = 8'h08;
  localparam logic [7:0] ErrorAdr = 8'h10;
  localparam int ErrCollision = 6;
  localparam longint WatchdogEdges = 64'd20_000_000;

  // Script commands, numbered as in model/herd_tam_prpg_model.py.
  typedef enum int {
    C_END       = 0,
    C_CONFIG    = 1,
    C_WR        = 2,
    C_RD        = 3,
    C_WRERR     = 4,
    C_RDERR     = 5,
    C_WAIT      = 6,
    C_ENG       = 7,
    C_ARM       = 8,
    C_WAITEND   = 9,
    C_SYNC      = 10,
    C_ENGPULSE  = 11,
    C_ACCEPTCHK = 12,
    C_RESET     = 13,
    C_IRQ       = 14,
    C_RUNTIME   = 15,
    C_PRINT     = 16,
    C_BQ        = 17,
    C_BGO       = 18,
    C_FIGURE    = 19,
    C_COLLCHK   = 20,
    C_RESETAT   = 21,
    C_WRLOST    = 22,
    C_IRQAT     = 23,
    C_RAWBUS    = 24
  } cmd_e;

  typedef enum int {
    ENG_QUIET  = 0,
    ENG_WPI    = 1,
    ENG_SINGLE = 2,
    ENG_ANY    = 3
  } eng_mode_e;

  // ---------------------------------------------------------------------------
  // Nets
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;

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
  // The control slave's pins: the host's bus, or for one clock a request the
  // bench drives itself (CYC without STB, STB without CYC).
  logic bus_cyc;
  logic bus_stb;
  logic bus_we;
  logic [7:0] bus_adr;
  logic [31:0] bus_dat_w;
  logic [3:0] bus_sel;
  logic raw_on = 1'b0;
  logic raw_cyc = 1'b0;
  logic raw_stb = 1'b0;
  logic raw_we = 1'b0;
  logic [7:0] raw_adr = 8'h0;
  logic [31:0] raw_dat = 32'h0;
  logic [3:0] raw_sel = 4'h0;

  logic [TAM_W-1:0] eng_wpi;
  logic [3*N_TILES-1:0] eng_wpc_bits;
  logic eng_busy;
  logic [TAM_W-1:0] prpg_wpi;
  wpc_t [N_TILES-1:0] prpg_wpc;
  logic [3*N_TILES-1:0] prpg_wpc_bits;
  logic run_busy;
  logic irq;

  assign prpg_wpc_bits = prpg_wpc;
  assign bus_cyc = raw_on ? raw_cyc : ctl_cyc;
  assign bus_stb = raw_on ? raw_stb : ctl_stb;
  assign bus_we = raw_on ? raw_we : ctl_we;
  assign bus_adr = raw_on ? raw_adr : ctl_adr;
  assign bus_dat_w = raw_on ? raw_dat : ctl_dat_w;
  assign bus_sel = raw_on ? raw_sel : ctl_sel;

  // Clock and reset start from declared values, not random ones: the first
  // clock edge is the rising one at time 5, in reset.
  initial forever #5 clk = ~clk;

  herd_tam_prpg #(
      .N_TILES  (N_TILES),
      .TAM_W    (TAM_W),
      .CHAIN_LEN(CHAIN_LEN),
      .PRPG_W   (PRPG_W)
  ) u_prpg (
      .clk        (clk),
      .rst_n      (rst_n),
      .ctl_cyc_i  (bus_cyc),
      .ctl_stb_i  (bus_stb),
      .ctl_we_i   (bus_we),
      .ctl_adr_i  (bus_adr),
      .ctl_dat_i  (bus_dat_w),
      .ctl_sel_i  (bus_sel),
      .ctl_dat_o  (ctl_dat_r),
      .ctl_ack_o  (ctl_ack),
      .ctl_err_o  (ctl_err),
      .ctl_stall_o(ctl_stall),
      .eng_wpi_i  (eng_wpi),
      .eng_wpc_i  (eng_wpc_bits),
      .eng_busy_i (eng_busy),
      .wpi_o      (prpg_wpi),
      .wpc_o      (prpg_wpc),
      .run_busy_o (run_busy),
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

  // ---------------------------------------------------------------------------
  // Engine side: random traffic every clock plus timed pulses
  // ---------------------------------------------------------------------------
  longint edge_count = 0;
  int errors = 0;
  int cmd_index = 0;
  eng_mode_e eng_mode = ENG_QUIET;
  bit eng_busy_level = 1'b0;
  int eng_density = 0;
  logic [31:0] rng_state = 32'h1;
  // Timed pulses: the clock (by its ending edge) and what is driven in it.
  longint pulse_edge[MaxPulses];
  logic [3*N_TILES-1:0] pulse_wpc[MaxPulses];
  bit pulse_busy[MaxPulses];
  bit pulse_used[MaxPulses];

  function automatic logic [31:0] rand32();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  function automatic bit chance(input int percent);
    return (rand32() % 100) < percent;
  endfunction

  task automatic error(input string what);
    errors++;
    if (errors <= MaxErrors) $display("TEST FAILED: cmd %0d: %s", cmd_index, what);
  endtask

  initial begin
    for (int i = 0; i < MaxPulses; i++) pulse_used[i] = 1'b0;
    eng_wpi = '0;
    eng_wpc_bits = '0;
    eng_busy = 1'b0;
  end

  // Values driven at edge e are the inputs of the clock ending at e + 1.
  always @(posedge clk) begin : engine_side
    logic [TAM_W-1:0] next_wpi;
    logic [3*N_TILES-1:0] next_wpc;
    logic next_busy;
    edge_count = edge_count + 1;
    next_wpi   = '0;
    next_wpc   = '0;
    next_busy  = eng_busy_level;
    if (eng_mode != ENG_QUIET) next_wpi = TAM_W'(rand32());
    if (eng_mode == ENG_SINGLE && chance(eng_density)) begin
      next_wpc[3*(rand32()%N_TILES)+(rand32()%3)] = 1'b1;
    end
    if (eng_mode == ENG_ANY) begin
      for (int i = 0; i < 3 * N_TILES; i++) next_wpc[i] = chance(eng_density);
    end
    for (int i = 0; i < MaxPulses; i++) begin
      if (pulse_used[i] && pulse_edge[i] == edge_count + 1) begin
        next_wpc = next_wpc | pulse_wpc[i];
        next_busy = next_busy | pulse_busy[i];
        pulse_used[i] = 1'b0;
      end
    end
    eng_wpi <= next_wpi;
    eng_wpc_bits <= next_wpc;
    eng_busy <= next_busy;
  end

  // ---------------------------------------------------------------------------
  // Monitor, at the falling edge: outputs then reflect the last rising edge
  // ---------------------------------------------------------------------------
  logic [TAM_W-1:0] eng_wpi_prev = '0;
  logic [3*N_TILES-1:0] eng_wpc_prev = '0;
  logic eng_busy_prev = 1'b0;
  bit armed = 1'b0;
  bit run_active = 1'b0;
  bit run_done = 1'b0;
  longint run_e0 = 0;
  longint run_end_edge = 0;
  int arm_base = 0;
  int arm_count = 0;
  // An armed run's slots take over from the running one's at its START.
  int next_arm_base = 0;
  int next_arm_count = 0;
  int arm_skip = 0;
  longint release_edge = 0;
  longint last_accept_edge = -1;
  int own_clocks = 0;
  // ERROR.COLLISION as the chapter defines it, from what the bench drove: an
  // engine strobe or eng_busy_i in the clock ending at an issue edge; a
  // write-one-to-clear in the same clock loses.
  bit collision_seen = 1'b0;
  longint collision_clear_edge = -1;
  int collisions = 0;
  int fwd_clocks = 0;
  int fwd_strobes = 0;
  logic [31:0] trace[TRACE_WORDS];

  task automatic check_zero(input string where);
    if (prpg_wpc_bits !== '0 || prpg_wpi !== '0)
      error($sformatf(
            "edge %0d %s: wpc_o 0x%0h wpi_o 0x%0h, expected 0",
            edge_count,
            where,
            prpg_wpc_bits,
            prpg_wpi
            ));
    if (run_busy !== 1'b0) error($sformatf("edge %0d %s: run_busy_o not 0", edge_count, where));
  endtask

  always @(negedge clk) begin : monitor
    if (edge_count > WatchdogEdges) begin
      $display("TEST FAILED: watchdog after %0d clocks (cmd %0d)", edge_count, cmd_index);
      $fatal(1, "watchdog");
    end
    if (rst_n !== 1'b1) begin
      check_zero("in reset");
      armed = 1'b0;
      run_active = 1'b0;
      collision_seen = 1'b0;
    end else begin
      if (collision_clear_edge == edge_count) collision_seen = 1'b0;
      if (ctl_stall !== 1'b0) error("ctl_stall_o not 0");
      if (bus_cyc && bus_stb && !ctl_stall) last_accept_edge = edge_count + 1;
      if (bus_cyc && bus_stb && !ctl_stall && bus_we && bus_adr[7:2] == ErrorAdr[7:2] &&
          bus_sel[0] && bus_dat_w[ErrCollision])
        collision_clear_edge = edge_count + 1;
      // The armed run starts at the START write after arm_skip others (which
      // the model expects refused).
      if (armed && bus_cyc && bus_stb && !ctl_stall && bus_we && bus_adr[7:2] == CtrlAdr[7:2] &&
          bus_sel[0] && bus_dat_w[0] && !bus_dat_w[1]) begin
        if (arm_skip > 0) begin
          arm_skip--;
        end else begin
          armed = 1'b0;
          arm_base = next_arm_base;
          arm_count = next_arm_count;
          run_active = 1'b1;
          run_done = 1'b0;
          run_e0 = edge_count + 1;
        end
      end
      if (edge_count <= release_edge + 2) begin
        check_zero("after the reset release");
      end else begin
        bit own;
        bit busy_expected;
        own = run_active && edge_count >= run_e0 + 2 && edge_count <= run_e0 + 1 + arm_count;
        busy_expected = run_active && edge_count >= run_e0 && edge_count <= run_e0 + 1 + arm_count;
        if (own) begin
          logic [31:0] word;
          logic [3*N_TILES-1:0] wpc_expected;
          int slot;
          int tile;
          slot = int'(edge_count - run_e0 - 2);
          word = trace[arm_base+slot];
          tile = int'(word[13:8]);
          wpc_expected = '0;
          if (word[15:14] == 2'd1) wpc_expected[3*tile+2] = 1'b1;
          if (word[15:14] == 2'd2) wpc_expected[3*tile+1] = 1'b1;
          own_clocks++;
          if (eng_wpc_prev != '0 || eng_busy_prev) begin
            collision_seen = 1'b1;
            collisions++;
          end
          if (prpg_wpc_bits !== wpc_expected || prpg_wpi !== word[TAM_W-1:0])
            error($sformatf(
                  "E0 + %0d, slot %0d (tile %0d, beat j %0d): wpc_o 0x%0h wpi_o 0x%0h, model 0x%0h 0x%0h",
                  edge_count - run_e0,
                  slot,
                  tile,
                  word[31:16],
                  prpg_wpc_bits,
                  prpg_wpi,
                  wpc_expected,
                  word[TAM_W-1:0]
                  ));
        end else begin
          fwd_clocks++;
          if (eng_wpc_prev != '0) fwd_strobes++;
          if (prpg_wpc_bits !== eng_wpc_prev || prpg_wpi !== eng_wpi_prev)
            error($sformatf(
                  "edge %0d: not forwarded: wpc_o 0x%0h wpi_o 0x%0h, engine TAM before 0x%0h 0x%0h",
                  edge_count,
                  prpg_wpc_bits,
                  prpg_wpi,
                  eng_wpc_prev,
                  eng_wpi_prev
                  ));
        end
        if (run_busy !== busy_expected)
          error($sformatf(
                "edge %0d (E0 + %0d): run_busy_o %b, expected %b",
                edge_count,
                edge_count - run_e0,
                run_busy,
                busy_expected
                ));
        if (run_active && !run_done && edge_count > run_e0 && run_busy === 1'b0) begin
          run_done = 1'b1;
          run_end_edge = edge_count;
        end
        if (run_active && edge_count > run_e0 + 1 + arm_count) run_active = 1'b0;
      end
    end
    eng_wpi_prev  = eng_wpi;
    eng_wpc_prev  = eng_wpc_bits;
    eng_busy_prev = eng_busy;
  end

  // ---------------------------------------------------------------------------
  // Command interpreter
  // ---------------------------------------------------------------------------
  logic [31:0] script[5*ScriptCmds];
  string rundir;
  longint sync_ref = 0;
  int bq_count = 0;
  localparam int BurstMax = 64;  // wb_host's burst buffers
  bit bq_err[BurstMax];
  logic [31:0] bq_data[BurstMax];

  // A reset at a planned edge, while the script is in a host access: rst_n
  // falls 3 ns after edge reset_at_edge and rises again reset_at_hold edges
  // later.
  bit reset_pending = 1'b0;
  longint reset_at_edge = 0;
  int reset_at_hold = 0;

  task automatic scheduled_reset();
    if (edge_count >= reset_at_edge) begin
      error($sformatf("reset edge %0d already passed", reset_at_edge));
    end else begin
      while (edge_count < reset_at_edge) begin
        @(posedge clk);
        #1;
      end
      #2;
      rst_n = 1'b0;
      #1;
      check_zero("at the scheduled reset assertion");
      if (irq !== 1'b0) error("irq_o not 0 at the scheduled reset assertion");
      repeat (reset_at_hold) @(posedge clk);
      #2;
      rst_n = 1'b1;
      release_edge = edge_count;
    end
    reset_pending = 1'b0;
  endtask

  task automatic host_wr(input logic [7:0] adr, input logic [31:0] data, input logic [3:0] sel,
                         input bit err_expected);
    bit err;
    u_host.write_sel(adr, data, sel, err);
    if (err != err_expected)
      error($sformatf("write 0x%02h: %s", adr, err ? "got ERR" : "ACK where ERR was expected"));
  endtask

  task automatic host_rd(input logic [7:0] adr, input logic [31:0] expected,
                         input logic [31:0] mask, input bit err_expected);
    bit err;
    logic [31:0] data;
    u_host.read(adr, data, err);
    if (err != err_expected)
      error($sformatf("read 0x%02h: %s", adr, err ? "got ERR" : "ACK where ERR was expected"));
    else if (!err && (data & mask) !== (expected & mask))
      error($sformatf(
            "read 0x%02h = 0x%08h, model 0x%08h under mask 0x%08h", adr, data, expected, mask));
  endtask

  task automatic run_script();
    cmd_e op;
    logic [31:0] arg[4];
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
          if (arg[0] != N_TILES || arg[1] != TAM_W || arg[2] != CHAIN_LEN || arg[3] != PRPG_W) begin
            $display("TEST FAILED: script for N_TILES %0d TAM_W %0d CHAIN_LEN %0d PRPG_W %0d",
                     arg[0], arg[1], arg[2], arg[3]);
            $fatal(1, "parameter mismatch");
          end
        end
        // Byte enables 0 stand for all four unless arg[3] marks them literal.
        C_WR: host_wr(arg[0][7:0], arg[1], (arg[2] == 0 && !arg[3][0]) ? 4'hF : arg[2][3:0], 1'b0);
        C_RD: host_rd(arg[0][7:0], arg[1], arg[2], 1'b0);
        C_WRERR: host_wr(arg[0][7:0], arg[1], 4'hF, 1'b1);
        C_RDERR: host_rd(arg[0][7:0], 32'h0, 32'h0, 1'b1);
        C_WAIT: repeat (int'(arg[0])) @(posedge clk);
        C_ENG: begin
          eng_mode = eng_mode_e'(arg[0]);
          eng_busy_level = arg[1][0];
          eng_density = int'(arg[2]);
        end
        C_ARM: begin
          next_arm_base = int'(arg[0]);
          next_arm_count = int'(arg[1]);
          arm_skip = int'(arg[2]);
          if (next_arm_base + next_arm_count > TRACE_WORDS) begin
            $display("TEST FAILED: trace beyond TRACE_WORDS");
            $fatal(1, "trace size");
          end
          armed = 1'b1;
          run_done = 1'b0;
        end
        C_WAITEND: begin
          int waited;
          waited = 0;
          while (!run_done && waited < int'(arg[0])) begin
            @(negedge clk);
            waited++;
          end
          if (!run_done) error($sformatf("the run did not end within %0d clocks", arg[0]));
          @(negedge clk);
        end
        C_SYNC: begin
          @(negedge clk);
          if (arg[0] == 0) begin
            sync_ref = run_e0 + longint'(arg[1]);
            if (edge_count > sync_ref - 2)
              error($sformatf("E0 + %0d already passed: cannot time the access", arg[1]));
            while (edge_count < sync_ref - 2) @(negedge clk);
          end else begin
            sync_ref = edge_count + 2;
          end
        end
        C_ENGPULSE: begin
          bit placed;
          placed = 1'b0;
          for (int i = 0; i < MaxPulses; i++) begin
            if (!pulse_used[i] && !placed) begin
              pulse_edge[i] = sync_ref + longint'(signed'(arg[0]));
              pulse_wpc[i]  = '0;
              for (int b = 0; b < 3; b++) pulse_wpc[i][3*int'(arg[1])+b] = arg[2][b];
              pulse_busy[i] = arg[3][0];
              pulse_used[i] = 1'b1;
              placed = 1'b1;
            end
          end
          if (!placed) error("too many pending engine pulses");
        end
        C_ACCEPTCHK: begin
          if (last_accept_edge != sync_ref)
            error($sformatf(
                  "access accepted at edge %0d, intended %0d (E0 + %0d)",
                  last_accept_edge,
                  sync_ref,
                  sync_ref - run_e0
                  ));
        end
        C_RESET: begin
          if (arg[0] != 32'hFFFF_FFFF) begin
            longint target;
            target = run_e0 + longint'(arg[0]);
            if (!run_active || edge_count > target) error("reset point not ahead in a run");
            while (edge_count < target) begin
              @(posedge clk);
              #1;
            end
            #2;
          end else begin
            @(posedge clk);
            #3;
          end
          rst_n = 1'b0;
          #1;
          check_zero("at the reset assertion");
          if (irq !== 1'b0) error("irq_o not 0 at the reset assertion");
          repeat (int'(arg[1])) @(posedge clk);
          #2;
          rst_n = 1'b1;
          release_edge = edge_count;
          repeat (4) @(posedge clk);
        end
        C_IRQ: begin
          @(negedge clk);
          if (irq !== arg[0][0]) error($sformatf("irq_o %b, model %0d", irq, arg[0]));
        end
        C_RUNTIME: begin
          longint measured;
          measured = run_end_edge - run_e0;
          if (!run_done || measured != longint'(arg[0]))
            error($sformatf("run time %0d clocks (E0 to the end edge), model %0d", measured, arg[0]
                  ));
          if (arg[1][0])
            $display(
                "FIGURE: prpg_run_time_n%0d_w%0d = %0d clocks (chapter N_TILES x P x (L + 1) + 2 = %0d)",
                N_TILES,
                TAM_W,
                measured,
                arg[0]
            );
        end
        C_PRINT: $display("cmd %0d: script step %0d at edge %0d", cmd_index, arg[0], edge_count);
        C_BQ: begin
          u_host.burst_we[bq_count] = arg[0][0];
          u_host.burst_adr[bq_count] = arg[1][7:0];
          u_host.burst_wdata[bq_count] = arg[2];
          u_host.burst_sel[bq_count] = 4'hF;
          bq_err[bq_count] = arg[0][1];
          bq_data[bq_count] = arg[3];
          bq_count++;
        end
        C_BGO: begin
          if (int'(arg[0]) != bq_count) error("burst length differs from the queued requests");
          u_host.burst(bq_count);
          for (int i = 0; i < bq_count; i++) begin
            if (u_host.burst_err[i] != bq_err[i]) error($sformatf("burst request %0d: ERR", i));
            else if (!u_host.burst_we[i] && u_host.burst_rdata[i] !== bq_data[i])
              error($sformatf(
                    "burst read %0d of 0x%02h = 0x%08h, model 0x%08h",
                    i,
                    u_host.burst_adr[i],
                    u_host.burst_rdata[i],
                    bq_data[i]
                    ));
          end
          bq_count = 0;
        end
        C_FIGURE: begin
          if (arg[0] == 0) begin
            logic [31:0] state;
            bit err;
            u_host.read(8'h40, state, err);
            if (err || state !== arg[2]) error("LFSR not back at SEED after one period");
            else
              $display(
                  "FIGURE: prpg_lfsr%0d_period_sim = %0d shift beats: LFSR back at SEED, every beat equal to the model",
                  PRPG_W,
                  arg[1]
              );
          end else begin
            $display(
                "FIGURE: prpg_lfsr%0d_continued = %0d shift beats across SEED = LFSR equal to the model",
                PRPG_W, arg[1]);
          end
        end
        C_COLLCHK: begin
          logic [31:0] data;
          bit err;
          u_host.read(ErrorAdr, data, err);
          if (err || data[ErrCollision] !== collision_seen)
            error($sformatf(
                  "ERROR.COLLISION %b, the bench saw %0s engine strobe at an issue edge",
                  data[ErrCollision],
                  collision_seen ? "an" : "no"
                  ));
        end
        C_RESETAT: begin
          if (reset_pending) error("a scheduled reset is still pending");
          reset_at_edge = sync_ref + longint'(signed'(arg[0]));
          reset_at_hold = int'(arg[1]);
          reset_pending = 1'b1;
          fork
            scheduled_reset();
          join_none
        end
        C_WRLOST: begin
          bit err;
          int timeouts;
          timeouts = u_host.timeout_count;
          u_host.timeout_fatal = 1'b0;
          u_host.timeout_cycles = 12;
          u_host.write_sel(arg[0][7:0], arg[1], 4'hF, err);
          u_host.timeout_fatal  = 1'b1;
          u_host.timeout_cycles = 1000;
          if (u_host.timeout_count != timeouts + 1)
            error($sformatf("write 0x%02h terminated: the reset should have dropped it", arg[0][7:0]
                  ));
          if (reset_pending) error("the scheduled reset did not happen during the write");
        end
        C_IRQAT: begin
          longint target;
          target = run_e0 + longint'(arg[0]);
          @(negedge clk);
          if (edge_count > target - 1)
            error($sformatf("E0 + %0d already passed: cannot watch irq_o", arg[0]));
          while (edge_count < target - 1) @(negedge clk);
          if (irq !== arg[1][0])
            error($sformatf(
                  "irq_o %b in the clock ending at E0 + %0d, model %0d", irq, arg[0], arg[1][0]));
          @(negedge clk);
          if (irq !== arg[2][0])
            error($sformatf("irq_o %b after E0 + %0d, model %0d", irq, arg[0], arg[2][0]));
        end
        C_RAWBUS: begin
          @(posedge clk);
          raw_we  <= arg[0][0];
          raw_cyc <= arg[0][1];
          raw_stb <= arg[0][2];
          raw_adr <= arg[1][7:0];
          raw_dat <= arg[2];
          raw_sel <= arg[3][3:0];
          raw_on  <= 1'b1;
          @(posedge clk);
          raw_on <= 1'b0;
          repeat (2) begin
            @(negedge clk);
            if (ctl_ack !== 1'b0 || ctl_err !== 1'b0)
              error($sformatf(
                    "CYC %0d STB %0d at 0x%02h: ACK %b ERR %b, no request was accepted",
                    arg[0][1],
                    arg[0][2],
                    arg[1][7:0],
                    ctl_ack,
                    ctl_err
                    ));
          end
        end
        default: error($sformatf("unknown command %0d", op));
      endcase
    end
    if (!found_end) error("no END command");
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("rundir=%s", rundir)) begin
      $display("TEST FAILED: no +rundir");
      $fatal(1, "no rundir");
    end
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    rng_state = 32'h9E37_79B9 ^ 32'(seed);
    for (int i = 0; i < 5 * ScriptCmds; i++) script[i] = 'x;
    $readmemh({rundir, "/script.hex"}, script);
    $readmemh({rundir, "/trace.hex"}, trace);
    if ($isunknown(script[0]) || $isunknown(trace[0])) begin
      $display("TEST FAILED: script.hex or trace.hex missing in %s", rundir);
      $fatal(1, "no input files");
    end
    repeat (3) @(posedge clk);
    #2;
    rst_n = 1'b1;
    release_edge = edge_count;
    repeat (4) @(posedge clk);
    run_script();
    repeat (5) @(posedge clk);
    $display(
        "own clocks checked %0d (%0d with a dropped engine strobe), forwarded clocks checked %0d (%0d with an engine strobe)",
        own_clocks, collisions, fwd_clocks, fwd_strobes);
    if (errors == 0 && own_clocks > 0 && fwd_strobes > 0) $display("TEST PASSED");
    else if (errors == 0) $display("TEST FAILED: nothing was checked");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
