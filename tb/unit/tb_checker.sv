// Unit test of herd_tam_checker: slots and WPO samples are driven every clock
// as the TAM port would, round-robin over the tiles with stalls at beat
// boundaries; a scoreboard of the specification's merge rule (FAIL_SKIP
// included) checks the maps and the stop request every clock and every
// context through the diagnosis port after a run; replayed runs walk FAIL_SKIP.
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
  logic run_busy = 1'b0, run_end = 1'b0, run_aborted = 1'b0, run_stopped = 1'b0;
  logic [5:0] diag_index = 6'h0;
  ctx_t diag_ctx;
  logic [N_TILES-1:0] active_map, fail_map, abort_map, done_map, stop_map;
  logic seq_fail;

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
      .seq_run_stopped_i(run_stopped),
      .chk_seq_fail_o   (seq_fail),
      .regs_diag_index_i(diag_index),
      .chk_diag_ctx_o   (diag_ctx),
      .chk_active_map_o (active_map),
      .chk_fail_map_o   (fail_map),
      .chk_abort_map_o  (abort_map),
      .chk_done_map_o   (done_map),
      .chk_stop_map_o   (stop_map)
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
  // edge); START clears at the edge that samples the pulse and latches the
  // tile mask and FAIL_SKIP; the end edge sets the done, abort or stop map to
  // the active map.
  // ---------------------------------------------------------------------------
  ctx_t model_ctx[N_TILES];
  logic [N_TILES-1:0] model_valid = '0;
  logic [N_TILES-1:0] model_active = '0, model_fail = '0, model_abort = '0, model_done = '0;
  logic [N_TILES-1:0] model_stop = '0;
  logic [15:0] model_skip = 16'h0;
  slot_t model_slot_s1;
  logic [7:0] model_wpo_s1;
  logic model_s1 = 1'b0;
  int compares = 0, failing_compares = 0, recorded_fails = 0;

  function automatic logic [7:0] fail_bits_of(input slot_t slot, input logic [7:0] wpo);
    if (!(slot.valid && slot.active && slot.kind == BEAT_SHIFT)) return 8'h0;
    return (wpo ^ slot.expected) & slot.mask & LANES;
  endfunction

  // The merge rule of the specification's checker section: with old the
  // context read and skip the latched FAIL_SKIP, a failing compare counts
  // (saturating), ORs the union, sets the sticky fail, and records its
  // pattern, beat and bits when nothing is recorded yet and the old count
  // equals skip.
  function automatic ctx_t merge_rule(input ctx_t old, input slot_t slot, input logic [7:0] fail,
                                      input logic [15:0] skip);
    ctx_t ctx;
    ctx = old;
    if (fail != 8'h0) begin
      if (old.fail_count != 16'hFFFF) ctx.fail_count = old.fail_count + 16'd1;
      ctx.fail_union = old.fail_union | fail;
      ctx.fail = 1'b1;
      if (!old.first_valid && old.fail_count == skip) begin
        ctx.first_valid = 1'b1;
        ctx.first_pattern = slot.pattern;
        ctx.first_beat = slot.beat;
        ctx.first_mask = fail;
      end
    end
    return ctx;
  endfunction

  function automatic void model_merge(input slot_t slot, input logic [7:0] wpo);
    logic [7:0] fail_bits;
    ctx_t ctx;
    int tile;
    if (!(slot.valid && slot.active && slot.kind == BEAT_SHIFT)) return;
    tile = int'(slot.tile);
    fail_bits = fail_bits_of(slot, wpo);
    ctx = model_valid[tile] ? model_ctx[tile] : '0;
    compares++;
    if (fail_bits != 8'h0) begin
      failing_compares++;
      if (!ctx.first_valid && ctx.fail_count == model_skip) recorded_fails++;
      model_fail[tile] = 1'b1;
    end
    model_ctx[tile]   = merge_rule(ctx, slot, fail_bits, model_skip);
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
      model_stop = '0;
      model_skip = 16'h0;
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
        model_stop   = '0;
        model_active = cfg.tile_mask[N_TILES-1:0];
        model_skip   = cfg.fail_skip;
      end
      if (run_end) begin
        if (run_aborted) model_abort = model_active;
        else if (run_stopped) model_stop = model_active;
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
      if (stop_map !== model_stop)
        fail_now($sformatf("stop map 0x%h, expected 0x%h", stop_map, model_stop));
    end
  end

  // Stop request: combinational, high in the clock in which a valid active
  // shift slot's compare has a failing bit. Checked in every clock after
  // reset, between the edges.
  int seq_fail_clocks = 0;
  always @(negedge clk) begin
    logic exp_fail;
    if (rst_n && map_checking) begin
      exp_fail = (fail_bits_of(chk_slot, chk_wpo) != 8'h0);
      checks++;
      if (seq_fail !== exp_fail)
        fail_now($sformatf(
                 "chk_seq_fail_o %b, expected %b (slot valid %b active %b kind %0d)",
                 seq_fail,
                 exp_fail,
                 chk_slot.valid,
                 chk_slot.active,
                 chk_slot.kind
                 ));
      if (exp_fail) seq_fail_clocks++;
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

  // The sequencer's aborted and stopped outcome flops are set at the abort or
  // stop edge and cleared by the start pulse; they are read with the end pulse.
  task automatic start_run(input logic [N_TILES-1:0] mask, input logic [15:0] skip);
    run_cfg_t next_cfg;
    next_cfg = '0;
    next_cfg.tile_mask = 64'(mask);
    next_cfg.pat_count = 16'h1;
    next_cfg.shift_beats = 12'h1;
    next_cfg.fail_skip = skip;
    next_cfg.stop_on_fail = 1'($urandom);
    cfg <= next_cfg;
    @(posedge clk);
    run_start <= 1'b1;
    @(posedge clk);
    run_start <= 1'b0;
    run_busy <= 1'b1;
    run_aborted <= 1'b0;
    run_stopped <= 1'b0;
    // Later changes must not matter.
    next_cfg.tile_mask = ~next_cfg.tile_mask;
    next_cfg.fail_skip = ~next_cfg.fail_skip;
    cfg <= next_cfg;
  endtask

  localparam int END_DONE = 0, END_ABORTED = 1, END_STOPPED = 2;

  // End pulse in the clock ending at the end edge, two edges after the last
  // slot was loaded (the edge that writes its result). An aborted or stopped
  // outcome flop rises two clocks before the end edge (the drain) and stays
  // high until the next start.
  task automatic end_run(input int outcome);
    if (outcome == END_ABORTED) run_aborted <= 1'b1;
    if (outcome == END_STOPPED) run_stopped <= 1'b1;
    drive_idle(1);
    run_end <= 1'b1;
    @(posedge clk);
    run_end  <= 1'b0;
    run_busy <= 1'b0;
    chk_slot <= idle_slot;
  endtask

  // A run's slot stream, kept so that it can be replayed with another
  // FAIL_SKIP: one entry a clock after the prefill, an invalid entry for an
  // idle (stalled) clock.
  localparam int STREAM_MAX = 4096;
  slot_t stream_slot[STREAM_MAX];
  logic [7:0] stream_wpo[STREAM_MAX];
  int stream_len = 0;
  logic [N_TILES-1:0] stream_mask;

  // Build a run: patterns x (beats shift + capture [+ update]) beats of
  // N_TILES slots, fail_pct of compares disturbed, stall_pct of beat
  // boundaries with 1..5 idle clocks.
  task automatic build_stream(input logic [N_TILES-1:0] mask, input int patterns, input int beats,
                              input bit outward, input int fail_pct, input int stall_pct);
    slot_t slot;
    logic [7:0] wpo;
    int beats_per_pattern;
    stream_len = 0;
    stream_mask = mask;
    beats_per_pattern = beats + (outward ? 2 : 1);
    for (int p = 0; p < patterns; p++) begin
      for (int b = 0; b < beats_per_pattern; b++) begin
        if (int'($urandom_range(99)) < stall_pct) begin
          for (int i = $urandom_range(4); i >= 0; i--) begin
            stream_slot[stream_len] = '0;
            stream_wpo[stream_len]  = 8'h0;
            stream_len++;
          end
        end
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
          stream_slot[stream_len] = slot;
          stream_wpo[stream_len] = wpo;
          stream_len++;
        end
      end
    end
  endtask

  // Drive the stored stream as one run; idle clocks carry fresh junk.
  task automatic play_stream(input logic [15:0] skip, input int outcome);
    slot_t slot;
    start_run(stream_mask, skip);
    drive_idle(N_TILES + 1);
    for (int i = 0; i < stream_len; i++) begin
      slot = stream_slot[i];
      if (slot.valid) drive_slot(slot, stream_wpo[i]);
      else drive_idle(1);
    end
    end_run(outcome);
  endtask

  task automatic drive_run(input logic [N_TILES-1:0] mask, input int patterns, input int beats,
                           input bit outward, input int fail_pct, input int stall_pct,
                           input int outcome, input logic [15:0] skip);
    build_stream(mask, patterns, beats, outward, fail_pct, stall_pct);
    play_stream(skip, outcome);
  endtask

  // Fail walk reference, taken from the stream itself rather than the merge
  // model: every failing compare of each tile in issue order.
  localparam int WALK_MAX = 64;
  int walk_fails[N_TILES];
  // Flat arrays indexed tile * WALK_MAX + n (Icarus takes no two-dimensional
  // unpacked arrays of vectors here).
  logic [PAT_W-1:0] walk_pattern[N_TILES*WALK_MAX];
  logic [BEAT_W-1:0] walk_beat[N_TILES*WALK_MAX];
  logic [7:0] walk_mask[N_TILES*WALK_MAX];
  logic [7:0] walk_union[N_TILES];

  function automatic int list_stream_fails();
    int most;
    logic [7:0] bits;
    int tile;
    slot_t slot;
    most = 0;
    for (int t = 0; t < N_TILES; t++) begin
      walk_fails[t] = 0;
      walk_union[t] = 8'h0;
    end
    for (int i = 0; i < stream_len; i++) begin
      slot = stream_slot[i];
      bits = fail_bits_of(slot, stream_wpo[i]);
      if (bits == 8'h0) continue;
      tile = int'(slot.tile);
      if (walk_fails[tile] < WALK_MAX) begin
        walk_pattern[tile*WALK_MAX+walk_fails[tile]] = slot.pattern;
        walk_beat[tile*WALK_MAX+walk_fails[tile]] = slot.beat;
        walk_mask[tile*WALK_MAX+walk_fails[tile]] = bits;
      end
      walk_fails[tile]++;
      walk_union[tile] = walk_union[tile] | bits;
    end
    for (int t = 0; t < N_TILES; t++) if (walk_fails[t] > most) most = walk_fails[t];
    return most;
  endfunction

  // After a replay with FAIL_SKIP = skip, each tile shows its (skip + 1)-th
  // failing compare, or nothing recorded when it has skip or fewer.
  task automatic check_walk(input string name, input int skip);
    ctx_t exp;
    for (int t = 0; t < N_TILES; t++) begin
      exp = '0;
      exp.fail = (walk_fails[t] > 0);
      exp.fail_count = 16'((walk_fails[t] > 65535) ? 65535 : walk_fails[t]);
      exp.fail_union = walk_union[t];
      if (walk_fails[t] > skip && skip < WALK_MAX) begin
        exp.first_valid = 1'b1;
        exp.first_pattern = walk_pattern[t*WALK_MAX+skip];
        exp.first_beat = walk_beat[t*WALK_MAX+skip];
        exp.first_mask = walk_mask[t*WALK_MAX+skip];
      end
      @(posedge clk);
      diag_index <= 6'(t);
      @(posedge clk);
      @(posedge clk);
      @(negedge clk);
      checks++;
      if (diag_ctx !== exp)
        fail_now($sformatf(
                 "%s: FAIL_SKIP %0d, tile %0d (%0d fails) context %h, expected %h (valid %b pattern %0d beat %0d mask %h)",
                 name,
                 skip,
                 t,
                 walk_fails[t],
                 diag_ctx,
                 exp,
                 exp.first_valid,
                 exp.first_pattern,
                 exp.first_beat,
                 exp.first_mask
                 ));
    end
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
                 "%s: tile %0d context %h, expected %h (fail %b valid %b pattern %0d beat %0d mask %h union %h count %0d)",
                 name,
                 t,
                 diag_ctx,
                 exp,
                 exp.fail,
                 exp.first_valid,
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

    // 1. Random runs: masks, fail rates, stalls, inward and outward, every
    //    outcome, FAIL_SKIP 0 first, then random; the last runs have no stall,
    //    so every tile is read again N_TILES clocks after its write.
    for (int run = 0; run < 12; run++) begin
      logic [15:0] skip;
      int outcome, fail_pct, stall_pct;
      mask = N_TILES'({$urandom, $urandom});
      if (run == 0 || run >= 8) mask = '1;
      if (run == 1) mask = N_TILES'(1);
      if (mask == '0) mask[N_TILES-1] = 1'b1;
      outcome = (run == 5 || run == 9) ? END_ABORTED : (run == 6 || run == 10) ? END_STOPPED :
          END_DONE;
      fail_pct = (run == 2) ? 0 : (run == 3 || run == 8) ? 100 : (run >= 9) ? 60 : 20;
      stall_pct = (run < 2 || run >= 8) ? 0 : 30;
      skip = (run < 4) ? 16'h0 : (run == 7) ? 16'($urandom) : 16'($urandom_range(6));
      drive_run(mask, 1 + $urandom_range(4), 1 + $urandom_range(6), run[0], fail_pct, stall_pct,
                outcome, skip);
      clocks(3);
      check_contexts($sformatf("run %0d (FAIL_SKIP %0d)", run, skip));
    end

    // 2. The diagnosis window follows DIAG_INDEX held over a run.
    diag_index <= 6'(N_TILES - 1);
    drive_run('1, 2, 3, 1'b0, 50, 0, END_DONE, 16'h1);
    clocks(3);
    @(negedge clk);
    exp = model_valid[N_TILES-1] ? model_ctx[N_TILES-1] : '0;
    checks++;
    if (diag_ctx !== exp) fail_now("diagnosis window stale after a run with DIAG_INDEX held");

    // 3. START clears every context and map in one clock: a run with no slot.
    start_run('1, 16'h0);
    drive_idle(3);
    end_run(END_ABORTED);
    clocks(3);
    check_contexts("cleared by START");
    if (fail_map !== '0) fail_now("fail map not cleared by START");
    // Stop and abort maps are cleared by the next START as well.
    start_run('1, 16'h0);
    drive_idle(3);
    end_run(END_STOPPED);
    clocks(3);
    start_run(N_TILES'(2), 16'h0);
    drive_idle(3);
    end_run(END_DONE);
    clocks(3);

    // 4. Fail walk: one stream replayed with FAIL_SKIP = 0, 1, 2, ... up to
    //    one beyond the most fails of any tile, then far beyond; each replay
    //    ends done, stopped or aborted. Each tile must show its (FAIL_SKIP +
    //    1)-th failing compare in issue order, or nothing recorded with the
    //    right count and union. Inward with stalls, then outward without.
    for (int walk = 0; walk < 2; walk++) begin
      int most;
      mask = N_TILES'({$urandom, $urandom}) | N_TILES'(1);
      build_stream(mask, walk ? 2 : 3, walk ? 3 : 4, walk == 1, 40, walk ? 0 : 25);
      most = list_stream_fails();
      $display("NOTE: fail walk %0d: at most %0d fails on a tile", walk, most);
      for (int skip = 0; skip <= most + 1; skip++) begin
        play_stream(16'(skip), skip % 3);
        clocks(3);
        check_contexts($sformatf("fail walk %0d, FAIL_SKIP %0d (model)", walk, skip));
        check_walk($sformatf("fail walk %0d", walk), skip);
      end
      play_stream(16'h8000, END_DONE);
      clocks(3);
      check_walk($sformatf("fail walk %0d", walk), 32'h8000);
      play_stream(16'hFFFF, END_STOPPED);
      clocks(3);
      check_walk($sformatf("fail walk %0d", walk), 32'hFFFF);
    end

    // 5. Fail-count saturation (N_TILES = 4 only: 65,536 and more failing
    //    visits of one tile). FAIL_SKIP 0: tile 0 fails on every visit, tile
    //    1 on a few. FAIL_SKIP 0xFFFF: tile 0 fails on every visit (recorded
    //    at its 65,536th fail, then never again although the count stays at
    //    0xFFFF), tile 1 misses one early visit (recorded at its last fail),
    //    tile 2 fails on its first 65,535 visits only (count 0xFFFF, nothing
    //    recorded), tile 3 fails from visit 1,000 on.
    if (N_TILES == 4) begin
      for (int sat = 0; sat < 2; sat++) begin
        slot_t slot;
        logic [7:0] wpo;
        int visits, beats;
        beats = sat ? 3856 : 4000;
        start_run(sat ? 4'b1111 : 4'b0011, sat ? 16'hFFFF : 16'h0);
        drive_idle(N_TILES + 1);
        visits = 0;
        for (int p = 0; p < 17; p++) begin
          for (int b = 0; b < beats; b++) begin
            for (int t = 0; t < N_TILES; t++) begin
              slot = '0;
              slot.valid = 1'b1;
              slot.tile = 6'(t);
              slot.active = sat ? 1'b1 : (t < 2);
              slot.kind = BEAT_SHIFT;
              slot.pattern = 16'(p);
              slot.beat = 12'(b);
              slot.expected = 8'h5A;
              slot.mask = 8'hFF;
              wpo = slot.expected;
              if (t == 0) wpo = wpo ^ 8'(1 << ((p + b) % TAM_W));
              if (!sat && t == 1 && (b % 1000) == 999) wpo = wpo ^ LANES;
              if (sat && t == 1 && visits != 5 && visits <= 65536) wpo = wpo ^ 8'(1 << (b % TAM_W));
              if (sat && t == 2 && visits < 65535) wpo = wpo ^ 8'(1 << (p % TAM_W));
              if (sat && t == 3 && visits >= 1000) wpo = wpo ^ LANES;
              drive_slot(slot, wpo);
            end
            visits++;
          end
        end
        end_run(END_DONE);
        clocks(3);
        check_contexts($sformatf("saturation, FAIL_SKIP %0d", sat ? 16'hFFFF : 16'h0));
        checks++;
        exp = model_ctx[0];
        if (exp.fail_count !== 16'hFFFF || visits <= 65536)
          fail_now("saturation run did not saturate the model");
        if (sat) begin
          checks++;
          exp = model_ctx[0];
          if (!exp.first_valid || exp.first_pattern != 16'(65535 / beats) ||
              exp.first_beat != 12'(65535 % beats))
            fail_now("saturation with FAIL_SKIP 0xFFFF: model of tile 0 not at its 65,536th fail");
          exp = model_ctx[1];
          if (!exp.first_valid || exp.first_pattern != 16'(65536 / beats) ||
              exp.first_beat != 12'(65536 % beats))
            fail_now("saturation with FAIL_SKIP 0xFFFF: model of tile 1 not at its last fail");
          exp = model_ctx[2];
          if (exp.first_valid || exp.fail_count != 16'hFFFF)
            fail_now("saturation with FAIL_SKIP 0xFFFF: model of tile 2 recorded");
        end
        $display("NOTE: saturation run %0d: %0d failing visits of tile 0", sat, visits);
      end
    end

    map_checking = 1'b0;
    $display("NOTE: %0d compares, %0d failing, %0d recorded, %0d clocks with a stop request",
             compares, failing_compares, recorded_fails, seq_fail_clocks);
    if (errors == 0) $display("TEST PASSED (%0d checks)", checks);
    else $fatal(1, "%0d failures", errors);
    $finish;
  end

endmodule
