// Unit test of herd_tam_fetch with the behavioural pattern memory: record
// order and completeness against a scoreboard, no lost slot up to the latency
// bound, the request range, CYC release, the prefetch bound, ERR, timeout and
// stop. A sequencer model pops records on the specification's beat schedule.
module tb_fetch #(
    parameter int N_TILES = 16
);
  import herd_tam_pkg::*;

  localparam int CLK_HALF = 10;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int MEM_WORDS = 16384;

  logic clk = 1'b0;
  logic rst_n = 1'b1;  // falls at time 1: the asynchronous reset takes effect at once
  always #CLK_HALF clk = ~clk;

  // Pattern bus
  logic pat_cyc, pat_stb, pat_we, pat_stall;
  logic [31:0] pat_adr, pat_wdat, pat_rdat, mem_rdat;
  logic [3:0] pat_sel;
  logic mem_ack, mem_err, pat_ack, pat_err;
  // Responses injected by the bench to check that late ones are ignored.
  logic inject_ack = 1'b0;
  logic [31:0] inject_dat = 32'h0;
  assign pat_ack  = mem_ack | inject_ack;
  assign pat_err  = mem_err;
  assign pat_rdat = inject_ack ? inject_dat : mem_rdat;

  // Unit control
  run_cfg_t cfg;
  logic run_start = 1'b0;
  logic fetch_stop = 1'b0;
  logic fetch_pop;
  rec_t fetch_rec;
  logic fetch_valid, fetch_err, fetch_timeout;
  logic [31:0] fail_addr;

  wb_pattern_mem #(
      .WORDS(MEM_WORDS)
  ) u_mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .cyc_i  (pat_cyc),
      .stb_i  (pat_stb),
      .we_i   (pat_we),
      .adr_i  (pat_adr),
      .sel_i  (pat_sel),
      .dat_i  (pat_wdat),
      .dat_o  (mem_rdat),
      .ack_o  (mem_ack),
      .err_o  (mem_err),
      .stall_o(pat_stall)
  );

  herd_tam_fetch dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .pat_cyc_o             (pat_cyc),
      .pat_stb_o             (pat_stb),
      .pat_we_o              (pat_we),
      .pat_adr_o             (pat_adr),
      .pat_sel_o             (pat_sel),
      .pat_dat_o             (pat_wdat),
      .pat_dat_i             (pat_rdat),
      .pat_ack_i             (pat_ack),
      .pat_err_i             (pat_err),
      .pat_stall_i           (pat_stall),
      .regs_cfg_i            (cfg),
      .regs_run_start_i      (run_start),
      .seq_fetch_stop_i      (fetch_stop),
      .seq_fetch_pop_i       (fetch_pop),
      .fetch_seq_rec_o       (fetch_rec),
      .fetch_seq_valid_o     (fetch_valid),
      .fetch_err_o           (fetch_err),
      .fetch_timeout_o       (fetch_timeout),
      .fetch_regs_fail_addr_o(fail_addr)
  );

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  int errors = 0;
  int checks = 0;
  longint edge_no = 0;  // rising edges since time 0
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
  // Sequencer model: pops at the first slot of each shift beat. The first pop
  // is at E0 + N + 1, that is N edges after the edge that samples the start
  // pulse; a capture beat (and an update beat outward) fetches nothing.
  // strict = 1: a missing record at a pop edge is a lost slot and fails.
  // ---------------------------------------------------------------------------
  bit consumer_on = 1'b0;
  bit strict = 1'b0;
  int run_records = 0;  // records in the run (PAT_COUNT * SHIFT_BEATS)
  int run_beats = 1;  // SHIFT_BEATS
  int run_extra_beats = 1;  // beats without a record after the shift beats
  logic [31:0] run_base = 32'h0;
  int popped = 0;
  int lost_slots = 0;
  int wait_left = 0;
  logic want_pop = 1'b0;
  logic manual_pop = 1'b0;  // a single pop driven by the bench (consumer off)
  assign fetch_pop = (want_pop | manual_pop) & fetch_valid;

  always @(posedge clk) begin
    if (run_start) begin
      // The edge that samples the start pulse: first pop N edges later.
      wait_left = N_TILES - 1;
      want_pop <= 1'b0;
    end else if (consumer_on) begin
      if (want_pop) begin
        if (fetch_valid) begin
          checks++;
          if (fetch_rec !== u_mem.read_word(run_base + 32'(4 * popped)))
            fail_now($sformatf(
                     "record %0d: got 0x%08h, expected 0x%08h",
                     popped,
                     fetch_rec,
                     u_mem.read_word(
                         run_base + 32'(4 * popped)
                     )
                     ));
          popped++;
          want_pop <= 1'b0;
          // Next pop one beat later, or after the capture (update) beats.
          wait_left = ((popped % run_beats) == 0) ? N_TILES * (1 + run_extra_beats) - 1 :
              N_TILES - 1;
          if (popped >= run_records) wait_left = -1;
        end else begin
          lost_slots++;
          if (strict) fail_now($sformatf("lost slot: record %0d missing at its pop edge", popped));
        end
      end else if (wait_left > 0) begin
        wait_left--;
        if (wait_left == 0) want_pop <= 1'b1;
      end
    end else begin
      want_pop <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Bus monitor: request range and order, prefetch bound, CYC release.
  // ---------------------------------------------------------------------------
  int accepted = 0;  // requests accepted in this run
  int responded = 0;  // ACK or ERR sampled while CYC was high
  int max_in_flight = 0;  // accepted - popped
  bit monitor_on = 1'b0;
  bit after_stop = 1'b0;  // no request may be issued
  longint first_accept_edge = 0;
  longint accept_edge_of[64];  // accept edge of each request of the run
  always @(posedge clk) begin
    if (rst_n && monitor_on) begin
      if (pat_cyc) begin
        if (pat_we !== 1'b0) fail_now("pat_we_o high");
        if (pat_sel !== 4'hF) fail_now("pat_sel_o not 0xF");
        if (pat_wdat !== 32'h0) fail_now("pat_dat_o not 0");
        if (!pat_stb && accepted == responded)
          fail_now("CYC high with no request outstanding or presented");
      end
      if (pat_stb && !pat_cyc) fail_now("STB without CYC");
      if (pat_cyc && pat_stb && after_stop) fail_now("request after stop, ERR or timeout");
      if (pat_cyc && (pat_ack || pat_err)) responded++;
      if (pat_cyc && pat_stb && !pat_stall) begin
        checks++;
        if (accepted == 0) first_accept_edge = edge_no + 1;
        if (accepted < 64) accept_edge_of[accepted] = edge_no + 1;
        if (accepted >= run_records)
          fail_now($sformatf(
                   "request %0d beyond the last record (%0d records)", accepted, run_records));
        else if (pat_adr !== run_base + 32'(4 * accepted))
          fail_now($sformatf(
                   "request %0d at 0x%08h, expected 0x%08h",
                   accepted,
                   pat_adr,
                   run_base + 32'(4 * accepted)
                   ));
        accepted++;
      end
      if (accepted - popped > max_in_flight) max_in_flight = accepted - popped;
      if (accepted - popped > PREFETCH_DEPTH)
        fail_now(
            $sformatf(
            "%0d records outstanding or buffered, more than %0d", accepted - popped, PREFETCH_DEPTH
            ));
    end
  end

  // Timeout reference: clocks without ACK or ERR while CYC is high.
  int quiet_clocks = 0;
  int timeout_pulses = 0, err_pulses = 0;
  longint timeout_due_edge = -1;  // edge at which the count reaches FETCH_TIMEOUT
  longint timeout_edge = -1, err_edge = -1;
  int timeout_limit = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      if (fetch_timeout) begin
        timeout_pulses++;
        timeout_edge = edge_no + 1;
      end
      if (fetch_err) begin
        err_pulses++;
        err_edge = edge_no + 1;
      end
      if (fetch_err && fetch_timeout) fail_now("fetch_err_o and fetch_timeout_o together");
      if (pat_cyc && !pat_ack && !pat_err) begin
        quiet_clocks++;
        if (timeout_limit != 0 && quiet_clocks == timeout_limit && timeout_due_edge < 0)
          timeout_due_edge = edge_no + 1;
      end else begin
        quiet_clocks = 0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Run control
  // ---------------------------------------------------------------------------
  longint start_edge = 0;  // edge that samples the start pulse (E0 + 1)

  task automatic fill_memory(input logic [31:0] base, input int records);
    for (int i = 0; i < records; i++) u_mem.write_word(base + 32'(4 * i), $urandom);
  endtask

  task automatic start_run(input logic [31:0] base, input int patterns, input int beats,
                           input bit outward, input int timeout);
    run_cfg_t next_cfg;
    next_cfg = '0;
    next_cfg.pat_base = base;
    next_cfg.pat_count = 16'(patterns);
    next_cfg.shift_beats = 12'(beats);
    next_cfg.outward = outward;
    next_cfg.fetch_timeout = 16'(timeout);
    next_cfg.tile_mask = 64'h1;
    cfg <= next_cfg;
    run_records = patterns * beats;
    run_beats = beats;
    run_extra_beats = outward ? 2 : 1;
    run_base = base;
    popped = 0;
    lost_slots = 0;
    accepted = 0;
    responded = 0;
    max_in_flight = 0;
    timeout_pulses = 0;
    err_pulses = 0;
    timeout_due_edge = -1;
    timeout_limit = timeout;
    after_stop = 1'b0;
    monitor_on = 1'b1;
    wait_left = -1;
    @(posedge clk);
    run_start <= 1'b1;
    consumer_on = 1'b1;
    @(posedge clk);
    run_start <= 1'b0;
    start_edge = edge_no + 1;
    // Configuration changes after the start edge must not matter.
    next_cfg.pat_base = 32'hDEAD_0000;
    next_cfg.pat_count = 16'h1;
    next_cfg.shift_beats = 12'h1;
    cfg <= next_cfg;
  endtask

  task automatic stop_run();
    @(posedge clk);
    fetch_stop <= 1'b1;
    @(posedge clk);
    fetch_stop <= 1'b0;
    consumer_on = 1'b0;
    #1;
    // From the clock after the stop edge no request may be presented.
    after_stop = 1'b1;
  endtask

  // Wait until every record was popped (or the limit), then check the end.
  task automatic finish_run(input string name);
    int limit;
    limit = 0;
    while (popped < run_records && limit < 200000) begin
      @(posedge clk);
      limit++;
    end
    clocks(4);
    checks++;
    if (popped != run_records)
      fail_now($sformatf("%s: %0d of %0d records delivered", name, popped, run_records));
    if (accepted != run_records)
      fail_now($sformatf("%s: %0d requests for %0d records", name, accepted, run_records));
    if (pat_cyc !== 1'b0) fail_now($sformatf("%s: CYC still high after the last record", name));
    if (fetch_valid !== 1'b0) fail_now($sformatf("%s: FIFO not empty at the end", name));
    if (err_pulses != 0 || timeout_pulses != 0)
      fail_now($sformatf("%s: error pulse in a clean run", name));
    if (max_in_flight > PREFETCH_DEPTH) fail_now($sformatf("%s: prefetch bound", name));
    stop_run();
    clocks(2);
  endtask

  // One pop of the FIFO head at the next edge, checked against the image.
  task automatic pop_one(input string name);
    @(negedge clk);
    checks++;
    if (fetch_valid !== 1'b1) begin
      fail_now($sformatf("%s: no record to pop", name));
    end else begin
      if (fetch_rec !== u_mem.read_word(run_base + 32'(4 * popped)))
        fail_now($sformatf(
                 "%s: record %0d: got 0x%08h, expected 0x%08h",
                 name,
                 popped,
                 fetch_rec,
                 u_mem.read_word(
                     run_base + 32'(4 * popped)
                 )
                 ));
      manual_pop = 1'b1;
      @(posedge clk);
      popped++;
      #1 manual_pop = 1'b0;
    end
  endtask

  // ERR against the timeout. Record err_record answers ERR after exactly
  // latency clocks (fixed latency, no STALL) with FETCH_TIMEOUT = limit.
  // The request is presented and accepted in the clock ending at edge Acc
  // with nothing else due before it, so the clocks ending at Acc .. Acc +
  // latency - 1 are the clocks without a response and ERR is sampled at
  // Acc + latency. latency < limit: ERR comes before or in the clock where
  // the count would reach the limit, so only fetch_err_o, at Acc + latency
  // + 1. latency >= limit: the count reaches the limit in the clock ending
  // at Acc + limit - 1 first, so only fetch_timeout_o, at Acc + limit.
  // Never both; the failing address is the ERR record's either way.
  task automatic err_timeout_race(input int limit, input int latency, input int err_record);
    string name;
    logic [31:0] base, bad_addr;
    longint acc;
    bit expect_err;
    int wait_clocks;
    name = $sformatf("ERR/timeout race: limit %0d, latency %0d, record %0d", limit, latency,
                     err_record);
    base = 32'h0000_3000;
    bad_addr = base + 32'(4 * err_record);
    // Records before the ERR record answer after 1 clock (limit >= 2 then).
    u_mem.latency_min = (err_record > 0) ? 1 : latency;
    u_mem.latency_max = (err_record > 0) ? 1 : latency;
    u_mem.stall_pct = 0;
    u_mem.hang_en = 1'b0;
    u_mem.err_en = 1'b1;
    u_mem.err_addr = bad_addr;
    strict = 1'b0;
    fill_memory(base, 4 * 4);
    start_run(base, 4, 4, 1'b0, limit);
    consumer_on = 1'b0;
    if (err_record > 0) begin
      // err_record = PREFETCH_DEPTH: records 0 .. 3 fill the FIFO and CYC
      // falls; one pop makes room for the ERR record alone, so its count
      // starts from a CYC low clock.
      wait_clocks = 0;
      #1;
      while (!(accepted == 4 && responded == 4 && pat_cyc === 1'b0) && wait_clocks < 200) begin
        @(posedge clk);
        #1;
        wait_clocks++;
      end
      if (timeout_pulses != 0 || err_pulses != 0)
        fail_now($sformatf("%s: error pulse before the ERR record", name));
      if (accepted != 4 || pat_cyc !== 1'b0)
        fail_now($sformatf("%s: FIFO did not fill and release CYC", name));
      clocks(3);
      u_mem.latency_min = latency;
      u_mem.latency_max = latency;
      for (int i = 0; i < err_record - 3; i++) pop_one(name);
    end
    expect_err  = (latency < limit);
    wait_clocks = 0;
    while (fetch_err !== 1'b1 && fetch_timeout !== 1'b1 && wait_clocks < limit + latency + 40) begin
      @(posedge clk);
      #1;
      wait_clocks++;
    end
    clocks(4);
    checks++;
    acc = accept_edge_of[err_record];
    if (accepted <= err_record) begin
      fail_now($sformatf("%s: the ERR record was never requested", name));
    end else if (expect_err) begin
      if (err_pulses != 1 || timeout_pulses != 0)
        fail_now($sformatf(
                 "%s: %0d fetch_err_o and %0d fetch_timeout_o pulses, expected ERR only",
                 name,
                 err_pulses,
                 timeout_pulses
                 ));
      else if (err_edge != acc + latency + 1)
        fail_now(
            $sformatf(
            "%s: fetch_err_o sampled at edge %0d, expected %0d", name, err_edge, acc + latency + 1
            ));
    end else begin
      if (timeout_pulses != 1 || err_pulses != 0)
        fail_now($sformatf(
                 "%s: %0d fetch_timeout_o and %0d fetch_err_o pulses, expected timeout only",
                 name,
                 timeout_pulses,
                 err_pulses
                 ));
      else if (timeout_edge != acc + limit)
        fail_now(
            $sformatf(
            "%s: fetch_timeout_o sampled at edge %0d, expected %0d", name, timeout_edge, acc + limit
            ));
    end
    if (fail_addr !== bad_addr)
      fail_now($sformatf("%s: failing address 0x%08h, expected 0x%08h", name, fail_addr, bad_addr));
    if (pat_cyc !== 1'b0) fail_now($sformatf("%s: CYC high after the abort", name));
    after_stop = 1'b1;
    stop_run();
    clocks(2);
    if (err_pulses + timeout_pulses != 1) fail_now($sformatf("%s: pulses after the abort", name));
    u_mem.err_en = 1'b0;
  endtask

  // Pin reset at a negative edge: asynchronous, so the outputs are at their
  // reset values at once, through the reset and after it. FAIL_ADDR resets
  // to 0 (the specification's register map).
  // The caller calls it at a negative edge.
  task automatic pin_reset(input string name, input int reset_clocks);
    monitor_on = 1'b0;
    consumer_on = 1'b0;
    strict = 1'b0;
    rst_n = 1'b0;
    #1;
    check_reset_outputs($sformatf("%s: in reset", name));
    repeat (reset_clocks) @(posedge clk);
    #1;
    check_reset_outputs($sformatf("%s: in reset, %0d clocks on", name, reset_clocks));
    @(negedge clk);
    rst_n = 1'b1;
    clocks(1);
    #1;
    check_reset_outputs($sformatf("%s: after reset", name));
    clocks(4);
    check_reset_outputs($sformatf("%s: 5 clocks after reset", name));
  endtask

  task automatic check_reset_outputs(input string name);
    checks++;
    if (fail_addr !== 32'h0)
      fail_now($sformatf("%s: failing address 0x%08h, expected 0 (reset value)", name, fail_addr));
    if (pat_cyc !== 1'b0 || pat_stb !== 1'b0) fail_now($sformatf("%s: CYC or STB high", name));
    if (fetch_valid !== 1'b0) fail_now($sformatf("%s: FIFO not empty", name));
    if (fetch_err !== 1'b0 || fetch_timeout !== 1'b0) fail_now($sformatf("%s: error pulse", name));
  endtask

  initial begin : watchdog
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", WATCHDOG_CYCLES);
    $fatal(1, "watchdog");
  end

  initial begin : main
    int unsigned seed;
    logic [31:0] addr;
    int err_record;
    int race_limit;
    #1 rst_n = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cfg <= '0;
    repeat (4) @(posedge clk);
    #1;
    check_reset_outputs("first reset");
    rst_n <= 1'b1;
    clocks(3);
    if (pat_cyc !== 1'b0 || fetch_valid !== 1'b0 || fetch_err !== 1'b0 || fetch_timeout !== 1'b0)
      fail_now("outputs not idle out of reset");
    check_reset_outputs("out of the first reset");

    // 1. No lost slot at fixed latencies 1 .. N_TILES - 2 without STALL; the
    //    first request is accepted in the clock after the start pulse.
    for (int latency = 1; latency <= N_TILES - 2; latency++) begin
      if (latency > 3 && latency < N_TILES - 3 && (latency % 3) != 0) continue;
      u_mem.latency_min = latency;
      u_mem.latency_max = latency;
      u_mem.stall_pct = 0;
      strict = 1'b1;
      addr = 32'h0000_0400 + 32'(latency * 64);
      fill_memory(addr, 3 * 5);
      start_run(addr, 3, 5, latency[0], 0);
      finish_run($sformatf("latency %0d", latency));
      checks++;
      if (first_accept_edge != start_edge + 1)
        fail_now($sformatf(
                 "latency %0d: first request accepted %0d edges after the start pulse",
                 latency,
                 first_accept_edge - start_edge
                 ));
      if (lost_slots != 0) fail_now($sformatf("latency %0d: %0d lost slots", latency, lost_slots));
    end

    // 2. Random latency within the bound: still no lost slot; CYC released
    //    while the FIFO is full.
    u_mem.latency_min = 1;
    u_mem.latency_max = N_TILES - 2;
    strict = 1'b1;
    fill_memory(32'h0, 40 * 3);
    start_run(32'h0, 40, 3, 1'b0, 0);
    finish_run("random latency within the bound");

    // 3. Random STALL and latency beyond the bound: stalls allowed, records
    //    still complete and in order; one beat per pattern and long patterns.
    strict = 1'b0;
    for (int run = 0; run < 6; run++) begin
      int patterns, beats;
      u_mem.latency_min = 1;
      u_mem.latency_max = (run < 3) ? N_TILES - 2 : 2 * N_TILES + 5;
      u_mem.stall_pct = (run % 3 == 0) ? 0 : (run % 3 == 1) ? 30 : 70;
      patterns = (run == 2) ? 1 : 1 + int'($urandom_range(6));
      beats = (run == 4) ? 1 : 1 + int'($urandom_range(9));
      addr = 32'h0001_0000 + 32'($urandom_range(255) * 4);
      u_mem.base = 32'h0001_0000;
      fill_memory(addr, patterns * beats);
      start_run(addr, patterns, beats, run[0], (run == 5) ? 2000 : 0);
      finish_run($sformatf("random run %0d", run));
    end
    u_mem.base = 32'h0;

    // 4. ERR at a chosen record: error pulse, failing address, CYC dropped in
    //    the clock after, no later request, injected late ACKs ignored.
    for (int run = 0; run < 3; run++) begin
      u_mem.latency_min = 1;
      u_mem.latency_max = (run == 0) ? 1 : 6;
      u_mem.stall_pct = (run == 2) ? 40 : 0;
      strict = 1'b0;
      err_record = (run == 0) ? 0 : (run == 1) ? 7 : 3;
      fill_memory(32'h200, 4 * 4);
      u_mem.err_en   = 1'b1;
      u_mem.err_addr = 32'h200 + 32'(4 * err_record);
      start_run(32'h200, 4, 4, 1'b0, 0);
      wait (pat_err === 1'b1 && pat_cyc === 1'b1);
      @(posedge clk);
      #1;
      checks++;
      // Clock after the ERR edge: pulse, CYC low.
      if (fetch_err !== 1'b1)
        fail_now($sformatf("ERR run %0d: no fetch_err_o in the clock after ERR", run));
      if (pat_cyc !== 1'b0)
        fail_now($sformatf("ERR run %0d: CYC not dropped the clock after ERR", run));
      if (fetch_timeout !== 1'b0) fail_now("fetch_timeout_o on ERR");
      after_stop  = 1'b1;
      consumer_on = 1'b0;
      @(posedge clk);
      #1;
      if (fail_addr !== u_mem.err_addr)
        fail_now(
            $sformatf(
            "ERR run %0d: failing address 0x%08h, expected 0x%08h", run, fail_addr, u_mem.err_addr
            ));
      // Late ACKs (a misbehaving slave) must not load the FIFO.
      @(posedge clk);
      inject_ack <= 1'b1;
      inject_dat <= 32'hBAD0_BAD0;
      clocks(3);
      inject_ack <= 1'b0;
      clocks(2);
      if (popped > err_record) fail_now("a record at or after the ERR record was delivered");
      stop_run();
      clocks(1);
      if (fetch_valid !== 1'b0) fail_now("FIFO not empty after stop");
      @(posedge clk);
      inject_ack <= 1'b1;
      clocks(2);
      inject_ack <= 1'b0;
      clocks(3);
      if (fetch_valid !== 1'b0) fail_now("late ACK after stop loaded the FIFO");
      if (err_pulses != 1)
        fail_now($sformatf("ERR run %0d: %0d fetch_err_o pulses", run, err_pulses));
      if (fail_addr !== u_mem.err_addr) fail_now("failing address not held after stop");
      u_mem.err_en = 1'b0;
      // A clean run afterwards starts from record 0 with the address cleared.
      fill_memory(32'h800, 2 * 3);
      start_run(32'h800, 2, 3, 1'b0, 0);
      clocks(1);
      if (fail_addr !== 32'h0) fail_now("failing address not cleared at start");
      finish_run($sformatf("clean run after ERR %0d", run));
    end

    // 5. Timeout: no ACK for FETCH_TIMEOUT clocks while CYC is high.
    for (int run = 0; run < 3; run++) begin
      int limit;
      limit = (run == 0) ? 1 : (run == 1) ? 25 : 300;
      u_mem.latency_min = 1;
      u_mem.latency_max = 3;
      u_mem.stall_pct = (run == 2) ? 20 : 0;
      u_mem.hang_en = 1'b1;
      err_record = (run == 0) ? 0 : 5;
      u_mem.hang_addr = 32'h300 + 32'(4 * err_record);
      fill_memory(32'h300, 3 * 4);
      start_run(32'h300, 3, 4, 1'b0, limit);
      strict = 1'b0;
      wait (fetch_timeout === 1'b1 || edge_no > start_edge + 20000);
      @(posedge clk);
      #1;
      checks++;
      if (timeout_edge != timeout_due_edge + 1)
        fail_now($sformatf(
                 "timeout %0d: pulse at edge %0d, count reached the limit at edge %0d",
                 limit,
                 timeout_edge,
                 timeout_due_edge
                 ));
      if (pat_cyc !== 1'b0) fail_now($sformatf("timeout %0d: CYC not dropped", limit));
      if (fail_addr !== u_mem.hang_addr)
        fail_now($sformatf(
                 "timeout %0d: failing address 0x%08h, expected 0x%08h",
                 limit,
                 fail_addr,
                 u_mem.hang_addr
                 ));
      after_stop  = 1'b1;
      consumer_on = 1'b0;
      clocks(4);
      stop_run();
      clocks(2);
      if (timeout_pulses != 1 || err_pulses != 0)
        fail_now($sformatf(
                 "timeout %0d: %0d timeout and %0d ERR pulses", limit, timeout_pulses, err_pulses));
      u_mem.hang_en = 1'b0;
    end
    // FETCH_TIMEOUT 0 is off.
    u_mem.hang_en = 1'b1;
    u_mem.hang_addr = 32'h300;
    u_mem.latency_max = 1;
    u_mem.stall_pct = 0;
    start_run(32'h300, 3, 4, 1'b0, 0);
    clocks(3000);
    if (timeout_pulses != 0) fail_now("timeout with FETCH_TIMEOUT 0");
    if (pat_cyc !== 1'b1) fail_now("CYC dropped while a request is outstanding");
    stop_run();
    clocks(1);
    if (pat_cyc !== 1'b0) fail_now("CYC not dropped by stop");
    u_mem.hang_en = 1'b0;

    // 6. Stop in the middle of a run with requests outstanding.
    for (int run = 0; run < 4; run++) begin
      u_mem.latency_min = 2;
      u_mem.latency_max = 9;
      u_mem.stall_pct   = 25;
      fill_memory(32'h1000, 8 * 6);
      start_run(32'h1000, 8, 6, 1'b0, 0);
      clocks(20 + int'($urandom_range(8 * N_TILES)));
      stop_run();
      if (pat_cyc !== 1'b0) fail_now("CYC not dropped the clock after stop");
      if (fetch_valid !== 1'b0) fail_now("FIFO not emptied by stop");
      inject_ack <= 1'b1;
      clocks(2);
      inject_ack <= 1'b0;
      clocks(20);
      if (fetch_valid !== 1'b0) fail_now("late ACK after stop loaded the FIFO");
      fill_memory(32'h2000, 3 * 2);
      start_run(32'h2000, 3, 2, 1'b0, 0);
      finish_run($sformatf("run after stop %0d", run));
    end

    // 7. ERR against the timeout, around the clock where the count reaches
    //    FETCH_TIMEOUT: exactly one of the two pulses, the one that comes
    //    first (ERR in the expiry clock wins), at its edge.
    for (int i = 0; i < 5; i++) begin
      race_limit = (i < 3) ? i + 1 : (i == 3) ? 7 : N_TILES + 2;
      for (int latency = race_limit - 2; latency <= race_limit + 1; latency++) begin
        if (latency < 1) continue;
        err_timeout_race(race_limit, latency, 0);
        if (race_limit > 1) err_timeout_race(race_limit, latency, 4);
      end
    end
    u_mem.latency_min = 1;
    u_mem.latency_max = 1;

    // 8. Pin reset: FAIL_ADDR reads 0 whatever it held, and a reset in the
    //    middle of a fetch leaves the unit idle; the next run is correct.
    u_mem.err_en = 1'b1;
    u_mem.err_addr = 32'h0000_0A0C;
    fill_memory(32'h0000_0A00, 3 * 4);
    start_run(32'h0000_0A00, 3, 4, 1'b0, 0);
    strict = 1'b0;
    wait (fetch_err === 1'b1);
    clocks(2);
    checks++;
    if (fail_addr !== 32'h0000_0A0C) fail_now("reset case: failing address not loaded by ERR");
    after_stop = 1'b1;
    stop_run();
    u_mem.err_en = 1'b0;
    @(negedge clk);
    pin_reset("reset after ERR", 2);
    for (int run = 0; run < 3; run++) begin
      // A run in the middle of its fetch (requests outstanding, random
      // latency and STALL, or a hung record) is reset.
      u_mem.latency_min = 2;
      u_mem.latency_max = 9;
      u_mem.stall_pct = (run == 1) ? 40 : 0;
      u_mem.hang_en = (run == 2);
      u_mem.hang_addr = 32'h0000_1008;
      fill_memory(32'h0000_1000, 8 * 6);
      strict = 1'b0;
      start_run(32'h0000_1000, 8, 6, 1'b0, 0);
      clocks(5 + int'($urandom_range(3 * N_TILES)));
      // Reset in a clock with CYC high and a request outstanding.
      @(negedge clk);
      while (!(pat_cyc === 1'b1 && accepted > responded)) @(negedge clk);
      pin_reset($sformatf("reset in the middle of fetch %0d", run), 1 + run);
      u_mem.hang_en = 1'b0;
      u_mem.stall_pct = 0;
      u_mem.latency_min = 1;
      u_mem.latency_max = N_TILES - 2;
      strict = 1'b1;
      fill_memory(32'h0000_2000, 3 * 2);
      start_run(32'h0000_2000, 3, 2, 1'b0, 0);
      clocks(1);
      if (fail_addr !== 32'h0) fail_now("failing address not 0 after a start");
      finish_run($sformatf("run after reset %0d", run));
    end

    if (u_mem.violation_count != 0) fail_now("pattern memory saw protocol violations");
    if (errors == 0) $display("TEST PASSED (%0d checks)", checks);
    else $fatal(1, "%0d failures", errors);
    $finish;
  end

endmodule
