// Unit test of herd_tam_checker: slots and WPO samples are driven every clock
// as the TAM port would, round-robin over the tiles with stalls at beat
// boundaries; a scoreboard of the specification's merge rule checks the fail
// map every clock and every context through the diagnosis port after a run.
module tb_checker #(
    parameter int N_TILES = 16,
    parameter int TAM_W   = 8
);
  import herd_tam_pkg::*;

  localparam int CLK_HALF = 10;
  localparam int WATCHDOG_CYCLES = 2000000;
  localparam logic [7:0] LANES = 8'((9'd1 << TAM_W) - 9'd1);

  logic clk = 1'b0;
  logic rst_n = 1'b1;  // falls at time 1: the asynchronous reset takes effect at once
  always #CLK_HALF clk = ~clk;

  run_cfg_t cfg;
  logic run_start = 1'b0;
  slot_t chk_slot;
  logic [7:0] chk_wpo = 8'h0;
  logic run_busy = 1'b0, run_end = 1'b0, run_aborted = 1'b0;
  logic [5:0] diag_index = 6'h0;
  ctx_t diag_ctx;
  logic [N_TILES-1:0] active_map, fail_map, abort_map, done_map;

  herd_tam_checker #(
      .N_TILES(N_TILES),
      .TAM_W  (TAM_W)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .regs_cfg_i       (cfg),
      .regs_run_start_i (run_start),
      .tam_chk_slot_i   (chk_slot),
      .tam_chk_wpo_i    (chk_wpo),
      .seq_run_busy_i   (run_busy),
      .seq_run_end_i    (run_end),
      .seq_run_aborted_i(run_aborted),
      .regs_diag_index_i(diag_index),
      .chk_diag_ctx_o   (diag_ctx),
      .chk_active_map_o (active_map),
      .chk_fail_map_o   (fail_map),
      .chk_abort_map_o  (abort_map),
      .chk_done_map_o   (done_map)
  );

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
  // Scoreboard. A slot loaded into tam_chk_slot_i at edge P is compared at
  // P+1 and merged into its tile's context at P+2 (the fail map at the same
  // edge); START clears at the edge that samples the pulse; the end edge sets
  // the done or abort map to the active map.
  // ---------------------------------------------------------------------------
  ctx_t model_ctx[N_TILES];
  logic [N_TILES-1:0] model_valid = '0;
  logic [N_TILES-1:0] model_active = '0, model_fail = '0, model_abort = '0, model_done = '0;
  slot_t model_slot_s1;
  logic [7:0] model_wpo_s1;
  logic model_s1 = 1'b0;
  int compares = 0, failing_compares = 0;

  function automatic void model_merge(input slot_t slot, input logic [7:0] wpo);
    logic [7:0] fail_bits;
    ctx_t ctx;
    int tile;
    if (!(slot.valid && slot.active && slot.kind == BEAT_SHIFT)) return;
    tile = int'(slot.tile);
    fail_bits = (wpo ^ slot.expected) & slot.mask & LANES;
    ctx = model_valid[tile] ? model_ctx[tile] : '0;
    compares++;
    if (fail_bits != 8'h0) begin
      failing_compares++;
      if (ctx.fail_count != 16'hFFFF) ctx.fail_count = ctx.fail_count + 16'd1;
      ctx.fail_union = ctx.fail_union | fail_bits;
      if (!ctx.fail) begin
        ctx.fail = 1'b1;
        ctx.first_pattern = slot.pattern;
        ctx.first_beat = slot.beat;
        ctx.first_mask = fail_bits;
      end
      model_fail[tile] = 1'b1;
    end
    model_ctx[tile]   = ctx;
    model_valid[tile] = 1'b1;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_s1 = 1'b0;
      model_valid = '0;
      model_active = '0;
      model_fail = '0;
      model_abort = '0;
      model_done = '0;
    end else begin
      if (model_s1) model_merge(model_slot_s1, model_wpo_s1);
      model_slot_s1 = chk_slot;
      model_wpo_s1 = chk_wpo;
      model_s1 = 1'b1;
      if (run_start) begin
        model_valid  = '0;
        model_fail   = '0;
        model_abort  = '0;
        model_done   = '0;
        model_active = cfg.tile_mask[N_TILES-1:0];
      end
      if (run_end) begin
        if (run_aborted) model_abort = model_active;
        else model_done = model_active;
      end
    end
  end

  // Maps checked every clock, after the edge's updates.
  bit map_checking = 1'b0;
  always @(negedge clk) begin
    if (rst_n && map_checking) begin
      checks++;
      if (fail_map !== model_fail)
        fail_now($sformatf("fail map 0x%h, expected 0x%h", fail_map, model_fail));
      if (active_map !== model_active)
        fail_now($sformatf("active map 0x%h, expected 0x%h", active_map, model_active));
      if (abort_map !== model_abort)
        fail_now($sformatf("abort map 0x%h, expected 0x%h", abort_map, model_abort));
      if (done_map !== model_done)
        fail_now($sformatf("done map 0x%h, expected 0x%h", done_map, model_done));
    end
  end

  // ---------------------------------------------------------------------------
  // Slot driver (the TAM port's s1 flops) and run control (the sequencer)
  // ---------------------------------------------------------------------------
  slot_t idle_slot;

  task automatic drive_slot(input slot_t slot, input logic [7:0] wpo);
    @(posedge clk);
    chk_slot <= slot;
    chk_wpo  <= wpo;
  endtask

  task automatic drive_idle(input int count);
    slot_t junk;
    for (int i = 0; i < count; i++) begin
      // An invalid slot carries junk: it must never compare.
      junk = slot_t'({$urandom, $urandom});
      junk.valid = 1'b0;
      drive_slot(junk, 8'($urandom));
    end
  endtask

  task automatic start_run(input logic [N_TILES-1:0] mask);
    run_cfg_t next_cfg;
    next_cfg = '0;
    next_cfg.tile_mask = 64'(mask);
    next_cfg.pat_count = 16'h1;
    next_cfg.shift_beats = 12'h1;
    cfg <= next_cfg;
    @(posedge clk);
    run_start <= 1'b1;
    @(posedge clk);
    run_start <= 1'b0;
    run_busy  <= 1'b1;
    next_cfg.tile_mask = ~next_cfg.tile_mask;  // later changes must not matter
    cfg <= next_cfg;
  endtask

  // End pulse in the clock ending at the end edge, two edges after the last
  // slot was loaded (the edge that writes its result).
  task automatic end_run(input bit aborted);
    drive_idle(1);
    run_end <= 1'b1;
    run_aborted <= aborted;
    @(posedge clk);
    run_end <= 1'b0;
    run_aborted <= 1'b0;
    run_busy <= 1'b0;
    chk_slot <= idle_slot;
  endtask

  // One run: patterns x (beats shift + capture [+ update]) beats of N_TILES
  // slots, fail_pct of compares disturbed, stall_pct of beat boundaries with
  // 1..5 idle clocks.
  task automatic drive_run(input logic [N_TILES-1:0] mask, input int patterns, input int beats,
                           input bit outward, input int fail_pct, input int stall_pct,
                           input bit aborted);
    slot_t slot;
    logic [7:0] wpo;
    int beats_per_pattern;
    start_run(mask);
    drive_idle(N_TILES + 1);
    beats_per_pattern = beats + (outward ? 2 : 1);
    for (int p = 0; p < patterns; p++) begin
      for (int b = 0; b < beats_per_pattern; b++) begin
        if (int'($urandom_range(99)) < stall_pct) drive_idle(1 + $urandom_range(4));
        for (int t = 0; t < N_TILES; t++) begin
          slot = slot_t'({$urandom, $urandom});
          slot.valid = 1'b1;
          slot.tile = 6'(t);
          slot.active = mask[t];
          slot.pattern = 16'(p);
          slot.beat = 12'((b < beats) ? b : beats);
          slot.kind = (b < beats) ? BEAT_SHIFT : (outward && b == beats) ? BEAT_UPDATE :
              BEAT_CAPTURE;
          wpo = slot.expected;
          if (int'($urandom_range(99)) < fail_pct) wpo = wpo ^ 8'($urandom);
          // Lanes at or above TAM_W carry junk and never fail.
          wpo = (wpo & LANES) | (8'($urandom) & ~LANES);
          drive_slot(slot, wpo);
        end
      end
    end
    end_run(aborted);
  endtask

  // Read every tile's context through the diagnosis port after a run.
  task automatic check_contexts(input string name);
    ctx_t exp;
    int   early;
    early = 0;
    for (int t = 0; t < N_TILES; t++) begin
      @(posedge clk);
      diag_index <= 6'(t);
      exp = model_valid[t] ? model_ctx[t] : '0;
      // Two edges after the index changes (the edge above) the port shows it.
      @(posedge clk);
      @(negedge clk);
      if (diag_ctx === exp) early++;
      @(posedge clk);
      @(negedge clk);
      checks++;
      if (diag_ctx !== exp)
        fail_now($sformatf(
                 "%s: tile %0d context %h, expected %h (fail %b pattern %0d beat %0d mask %h union %h count %0d)",
                 name,
                 t,
                 diag_ctx,
                 exp,
                 exp.fail,
                 exp.first_pattern,
                 exp.first_beat,
                 exp.first_mask,
                 exp.fail_union,
                 exp.fail_count
                 ));
    end
    if (early != N_TILES && early != 0)
      $display(
          "NOTE: %s: %0d of %0d contexts already shown one edge after the index change",
          name,
          early,
          N_TILES
      );
  endtask

  initial begin : watchdog
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", WATCHDOG_CYCLES);
    $fatal(1, "watchdog");
  end

  initial begin : main
    int unsigned seed;
    logic [N_TILES-1:0] mask;
    ctx_t exp;
    #1 rst_n = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    idle_slot = '0;
    chk_slot  = idle_slot;
    cfg <= '0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    clocks(2);
    map_checking = 1'b1;
    check_contexts("reset");

    // 1. Random runs: masks, fail rates, stalls, inward and outward.
    for (int run = 0; run < 8; run++) begin
      mask = N_TILES'({$urandom, $urandom});
      if (run == 0) mask = '1;
      if (run == 1) mask = N_TILES'(1);
      if (mask == '0) mask[N_TILES-1] = 1'b1;
      drive_run(mask, 1 + $urandom_range(4), 1 + $urandom_range(6), run[0],
                (run == 2) ? 0 : (run == 3) ? 100 : 20, (run < 2) ? 0 : 30, run == 5);
      clocks(3);
      check_contexts($sformatf("run %0d", run));
    end

    // 2. The diagnosis window follows DIAG_INDEX held over a run.
    diag_index <= 6'(N_TILES - 1);
    drive_run('1, 2, 3, 1'b0, 50, 0, 1'b0);
    clocks(3);
    @(negedge clk);
    exp = model_valid[N_TILES-1] ? model_ctx[N_TILES-1] : '0;
    checks++;
    if (diag_ctx !== exp) fail_now("diagnosis window stale after a run with DIAG_INDEX held");

    // 3. START clears every context and map in one clock: a run with no slot.
    start_run('1);
    drive_idle(3);
    end_run(1'b1);
    clocks(3);
    check_contexts("cleared by START");
    if (fail_map !== '0) fail_now("fail map not cleared by START");

    // 4. Fail-count saturation (N_TILES = 4 only: 65,536 and more failing
    //    visits of one tile). Tile 0 fails on every visit, tile 1 on a few.
    if (N_TILES == 4) begin
      slot_t slot;
      logic [7:0] wpo;
      int visits;
      start_run(4'b0011);
      drive_idle(N_TILES + 1);
      visits = 0;
      for (int p = 0; p < 17; p++) begin
        for (int b = 0; b < 4000; b++) begin
          for (int t = 0; t < N_TILES; t++) begin
            slot = '0;
            slot.valid = 1'b1;
            slot.tile = 6'(t);
            slot.active = (t < 2);
            slot.kind = BEAT_SHIFT;
            slot.pattern = 16'(p);
            slot.beat = 12'(b);
            slot.expected = 8'h5A;
            slot.mask = 8'hFF;
            wpo = slot.expected;
            if (t == 0) wpo = wpo ^ 8'(1 << ((p + b) % TAM_W));
            if (t == 1 && (b % 1000) == 999) wpo = wpo ^ LANES;
            drive_slot(slot, wpo);
          end
          visits++;
        end
      end
      end_run(1'b0);
      clocks(3);
      check_contexts("saturation");
      checks++;
      exp = model_ctx[0];
      if (exp.fail_count !== 16'hFFFF || visits <= 65535)
        fail_now("saturation run did not saturate the model");
      $display("NOTE: saturation run: %0d failing visits of tile 0", visits);
    end

    map_checking = 1'b0;
    $display("NOTE: %0d compares, %0d failing", compares, failing_compares);
    if (errors == 0) $display("TEST PASSED (%0d checks)", checks);
    else $fatal(1, "%0d failures", errors);
    $finish;
  end

endmodule
