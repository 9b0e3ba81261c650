// Engine-level sequencer test of herd_tam_engine with the behavioural pattern
// memory and host: slot order and beat kinds on the WPC strobes, WPI timing,
// no strobe while idle, in the prefill window or in a stall, exact run cycle
// counts, software abort in every phase and every START refusal. WPO returns
// the expected value (junk on masked lanes), so no compare may fail.
module tb_engine_seq #(
    parameter int N_TILES = 16,
    parameter int TAM_W = 8,
    parameter int CHAIN_LEN = 256,
    parameter int TAM_LATENCY = 0
);
  import herd_tam_pkg::*;

  localparam int CLK_HALF = 10;
  localparam int WATCHDOG_CYCLES = 1000000;
  localparam int LOG_MAX = 40000;
  localparam logic [7:0] LANES = 8'((9'd1 << TAM_W) - 9'd1);
  localparam int L_RESET = (CHAIN_LEN + TAM_W - 1) / TAM_W;

  logic clk = 1'b0;
  logic rst_n = 1'b1;  // falls at time 1: the asynchronous reset takes effect at once
  always #CLK_HALF clk = ~clk;

  // Control bus
  logic ctl_cyc, ctl_stb, ctl_we, ctl_ack, ctl_err, ctl_stall;
  logic [7:0] ctl_adr;
  logic [31:0] ctl_wdat, ctl_rdat;
  logic [3:0] ctl_sel;
  // Pattern bus
  logic pat_cyc, pat_stb, pat_we, pat_ack, pat_err, pat_stall;
  logic [31:0] pat_adr, pat_wdat, pat_rdat;
  logic [3:0] pat_sel;
  // TAM and serial
  logic [TAM_W-1:0] wpi;
  wpc_t [N_TILES-1:0] wpc;
  logic [N_TILES-1:0][TAM_W-1:0] wpo;
  wsc_t wsc;
  logic wsi, ext_wso;
  logic irq;
  wsc_t ext_wsc;
  assign ext_wsc = WSC_IDLE;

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

  wb_pattern_mem #(
      .WORDS(65536)
  ) u_mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .cyc_i  (pat_cyc),
      .stb_i  (pat_stb),
      .we_i   (pat_we),
      .adr_i  (pat_adr),
      .sel_i  (pat_sel),
      .dat_i  (pat_wdat),
      .dat_o  (pat_rdat),
      .ack_o  (pat_ack),
      .err_o  (pat_err),
      .stall_o(pat_stall)
  );

  herd_tam_engine #(
      .N_TILES    (N_TILES),
      .TAM_W      (TAM_W),
      .CHAIN_LEN  (CHAIN_LEN),
      .TAM_LATENCY(TAM_LATENCY)
  ) dut (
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
      .pat_dat_i  (pat_rdat),
      .pat_ack_i  (pat_ack),
      .pat_err_i  (pat_err),
      .pat_stall_i(pat_stall),
      .wpi_o      (wpi),
      .wpc_o      (wpc),
      .wpo_i      (wpo),
      .wsc_o      (wsc),
      .wsi_o      (wsi),
      .wso_i      (1'b0),
      .ext_wsc_i  (ext_wsc),
      .ext_wsi_i  (1'b0),
      .ext_wso_o  (ext_wso),
      .irq_o      (irq)
  );

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  int errors = 0;
  int checks = 0;

  function automatic longint now_edge();
    return u_host.edge_count + 1;
  endfunction

  function automatic void fail_now(input string msg);
    errors++;
    $display("TEST FAILED: %s (edge %0d)", msg, now_edge());
    if (errors >= 30) $fatal(1, "too many failures");
  endfunction

  task automatic clocks(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic rd(input logic [7:0] adr, output logic [31:0] data);
    bit err;
    u_host.read(adr, data, err);
    if (err) fail_now($sformatf("read of 0x%02h answered ERR", adr));
  endtask

  task automatic wr(input logic [7:0] adr, input logic [31:0] data);
    bit err;
    u_host.write(adr, data, err);
    if (err) fail_now($sformatf("write of 0x%02h answered ERR", adr));
  endtask

  task automatic expect_rd(input logic [7:0] adr, input logic [31:0] exp, input string what);
    logic [31:0] data;
    rd(adr, data);
    checks++;
    if (data !== exp)
      fail_now($sformatf("%s (0x%02h): got 0x%08h, expected 0x%08h", what, adr, data, exp));
  endtask

  // ---------------------------------------------------------------------------
  // Tile-side models. WPO of tile k shows the expected value of the record of
  // its next shift (its shift count indexes the run's records); masked lanes
  // carry junk. TAM_LATENCY flops sit on the return path.
  // ---------------------------------------------------------------------------
  logic [31:0] run_base = 32'h0;
  int shift_count[N_TILES];
  logic [N_TILES-1:0][TAM_W-1:0] wpo_hist[4];  // [0]: the tiles' outputs now

  function automatic logic [TAM_W-1:0] tile_wpo(input int record);
    rec_t rec;
    logic [7:0] junk;
    rec  = rec_t'(u_mem.read_word(run_base + 32'(4 * record)));
    junk = rec.stimulus ^ rec.reserved ^ 8'h3C;
    return TAM_W'((rec.expected & rec.mask) | (junk & ~rec.mask));
  endfunction

  // A failing tile: from its record flip_from on, tile flip_tile returns
  // flip_bits inverted, so every record whose mask covers them fails there.
  int flip_tile = -1;
  int flip_from = 0;
  logic [TAM_W-1:0] flip_bits = '0;

  always @(posedge clk) begin
    logic [N_TILES-1:0][TAM_W-1:0] next;
    for (int k = 0; k < N_TILES; k++) if (rst_n && wpc[k].shift) shift_count[k]++;
    for (int k = 0; k < N_TILES; k++) begin
      next[k] = tile_wpo(shift_count[k]);
      if (k == flip_tile && shift_count[k] >= flip_from) next[k] = next[k] ^ flip_bits;
    end
    for (int i = 3; i > 0; i--) wpo_hist[i] <= wpo_hist[i-1];
    wpo_hist[0] <= next;
  end
  assign wpo = wpo_hist[TAM_LATENCY];

  // ---------------------------------------------------------------------------
  // Strobe monitor: at most one tile and one strobe per clock; every strobe is
  // logged with its edge, tile, kind and the WPI in that clock.
  // ---------------------------------------------------------------------------
  localparam int KIND_SHIFT = 0, KIND_CAPTURE = 1, KIND_UPDATE = 2;
  int log_count = 0;
  longint log_edge[LOG_MAX];
  int log_tile[LOG_MAX];
  int log_kind[LOG_MAX];
  logic [TAM_W-1:0] log_wpi[LOG_MAX];
  longint wpi_change_edge[LOG_MAX];
  int wpi_changes = 0;
  logic [TAM_W-1:0] wpi_prev;
  bit wpi_prev_valid = 1'b0;
  longint irq_rise_edge = -1;
  logic irq_prev = 1'b0;
  always @(posedge clk) begin
    int strobes;
    if (rst_n) begin
      strobes = 0;
      for (int k = 0; k < N_TILES; k++) begin
        if ((^wpc[k]) === 1'bx) fail_now($sformatf("WPC of tile %0d unknown", k));
        if ((wpc[k].shift + wpc[k].capture + wpc[k].update) > 1)
          fail_now($sformatf("tile %0d gets two strobes in one clock", k));
        if (wpc[k] != 3'b000) begin
          strobes++;
          if (log_count < LOG_MAX) begin
            log_edge[log_count] = now_edge();
            log_tile[log_count] = k;
            log_kind[log_count] = wpc[k].shift ? KIND_SHIFT : wpc[k].capture ? KIND_CAPTURE :
                KIND_UPDATE;
            log_wpi[log_count] = wpi;
          end
          log_count++;
        end
      end
      if (strobes > 1) fail_now($sformatf("%0d tiles strobed in one clock", strobes));
      if (wpi_prev_valid && wpi !== wpi_prev && wpi_changes < LOG_MAX) begin
        wpi_change_edge[wpi_changes] = now_edge();
        wpi_changes++;
      end
      wpi_prev = wpi;
      wpi_prev_valid = 1'b1;
      if (irq && !irq_prev) irq_rise_edge = now_edge() - 1;
      irq_prev <= irq;
    end
  end

  bit idle_checking = 1'b0;  // see the idle monitor below

  // Pattern bus reference for the fetch-abort runs. The specification's
  // FETCH_TIMEOUT count is the clocks with CYC high and neither ACK nor ERR;
  // pat_reach_edge is the edge ending the clock in which it first reaches
  // pat_quiet_limit, pat_err_edge the edge that samples the first ERR, and
  // pat_fail_edge the earlier of the two. Also CYC in the clock after it and
  // the requests accepted after it.
  int pat_quiet_clocks = 0;
  int pat_quiet_limit = 0;
  longint pat_reach_edge = -1;
  longint pat_err_edge = -1;
  longint pat_fail_edge = -1;
  int pat_cyc_after = -1;
  int pat_req_after = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      if (pat_fail_edge >= 0 && now_edge() == pat_fail_edge + 1) pat_cyc_after = int'(pat_cyc);
      if (pat_fail_edge >= 0 && now_edge() > pat_fail_edge && pat_cyc && pat_stb && !pat_stall)
        pat_req_after++;
      if (pat_cyc && (pat_ack || pat_err)) begin
        if (pat_err && pat_err_edge < 0) begin
          pat_err_edge = now_edge();
          if (pat_fail_edge < 0) pat_fail_edge = now_edge();
        end
        pat_quiet_clocks = 0;
      end else if (pat_cyc) begin
        pat_quiet_clocks++;
        if (pat_quiet_limit != 0 && pat_quiet_clocks == pat_quiet_limit && pat_reach_edge < 0) begin
          pat_reach_edge = now_edge();
          if (pat_fail_edge < 0) pat_fail_edge = now_edge();
        end
      end else begin
        pat_quiet_clocks = 0;
      end
    end
  end

  // Control slave stall: counted every clock.
  int ctl_stall_clocks = 0;
  longint ctl_stall_last_edge = 0;
  always @(posedge clk) begin
    if (rst_n && ctl_stall === 1'b1) begin
      ctl_stall_clocks++;
      ctl_stall_last_edge = now_edge();
    end
  end

  // ---------------------------------------------------------------------------
  // Run programming and checking
  // ---------------------------------------------------------------------------
  longint start_edge;  // E0: START accept edge
  int run_patterns, run_beats, run_kind_beats;
  bit run_outward;
  logic [63:0] run_mask;

  task automatic program_run(input logic [31:0] base, input int patterns, input int beats,
                             input bit outward, input logic [63:0] mask, input bit random_mask);
    rec_t rec;
    for (int r = 0; r < patterns * beats; r++) begin
      rec = rec_t'($urandom);
      if (!random_mask) rec.mask = 8'hFF;
      u_mem.write_word(base + 32'(4 * r), rec);
    end
    wr(REG_PAT_BASE, base);
    wr(REG_PAT_COUNT, 32'(patterns));
    wr(REG_SHIFT_BEATS, 32'(beats));
    wr(REG_RUN_MODE, 32'(outward));
    wr(REG_TILE_MASK0, mask[31:0]);
    wr(REG_TILE_MASK1, mask[63:32]);
    wr(REG_FETCH_TIMEOUT, 32'h0);
    wr(REG_IRQ_EN, 32'h1 << IRQ_DONE);
    wr(REG_IRQ_STATUS, 32'h1 << IRQ_DONE);
    wr(REG_ERROR, 32'hFF);
  endtask

  task automatic start_run(input logic [31:0] base, input int patterns, input int beats,
                           input bit outward, input logic [63:0] mask);
    clocks(2);
    run_base = base;
    run_patterns = patterns;
    run_beats = beats;
    run_outward = outward;
    run_kind_beats = beats + (outward ? 2 : 1);
    run_mask = mask & ((N_TILES >= 64) ? {64{1'b1}} : ((64'd1 << N_TILES) - 64'd1));
    for (int k = 0; k < N_TILES; k++) shift_count[k] = 0;
    log_count = 0;
    wpi_changes = 0;
    irq_rise_edge = -1;
    u_mem.clear_counters();
    wr(REG_CTRL, 32'h1 << CTRL_START);
    start_edge = u_host.burst_accept_edge[0];
  endtask

  function automatic int kind_of_beat(input int beat);
    if (beat < run_beats) return KIND_SHIFT;
    if (run_outward && beat == run_beats) return KIND_UPDATE;
    return KIND_CAPTURE;
  endfunction

  // Check the logged strobes against the slot schedule. Slot j (j = 0, 1, ...)
  // serves tile j mod N in beat j / N; its strobe is sampled at edge
  // E0 + N + 2 + j plus the stall clocks before it, which may only fall
  // before the first slot of a shift beat. Returns the stall clocks seen.
  // last_slot = number of slots that issued (all of them for a full run).
  function automatic bit lower_tiles_inactive(input int tile);
    for (int t = 0; t < tile; t++) if (run_mask[t]) return 1'b0;
    return 1'b1;
  endfunction

  task automatic check_strobes(input string name, input int issued_slots, input bit truncated_ok,
                               output int stalls);
    int strobe;
    longint base_edge, exp_edge;
    int beat, pattern, kind, record;
    strobe = 0;
    stalls = 0;
    base_edge = start_edge + N_TILES + 2;
    for (int j = 0; j < issued_slots; j++) begin
      int tile;
      tile = j % N_TILES;
      beat = (j / N_TILES) % run_kind_beats;
      pattern = j / (N_TILES * run_kind_beats);
      kind = kind_of_beat(beat);
      if (!run_mask[tile]) continue;
      if (strobe >= log_count) begin
        if (truncated_ok) return;
        fail_now($sformatf("%s: slot %0d (tile %0d) has no strobe", name, j, tile));
        return;
      end
      exp_edge = base_edge + j + stalls;
      checks++;
      if (log_tile[strobe] != tile || log_kind[strobe] != kind) begin
        fail_now($sformatf(
                 "%s: strobe %0d is tile %0d kind %0d, expected tile %0d kind %0d",
                 name,
                 strobe,
                 log_tile[strobe],
                 log_kind[strobe],
                 tile,
                 kind
                 ));
        return;
      end
      if (log_edge[strobe] != exp_edge) begin
        // Lost slots are allowed only before the first slot of a shift beat.
        if (log_edge[strobe] > exp_edge && tile == 0 && kind == KIND_SHIFT) begin
          stalls += int'(log_edge[strobe] - exp_edge);
        end else if (log_edge[strobe] > exp_edge && kind == KIND_SHIFT && lower_tiles_inactive(
                tile
            )) begin
          // Lower tiles inactive: the stall hides before this strobe.
          stalls += int'(log_edge[strobe] - exp_edge);
        end else begin
          fail_now($sformatf(
                   "%s: slot %0d (tile %0d, beat %0d) strobed at edge %0d, expected %0d",
                   name,
                   j,
                   tile,
                   beat,
                   log_edge[strobe],
                   exp_edge
                   ));
          return;
        end
      end
      if (kind == KIND_SHIFT) begin
        record = pattern * run_beats + beat;
        if (log_wpi[strobe] !== tile_stimulus(record))
          fail_now($sformatf(
                   "%s: WPI 0x%h in the shift of record %0d, expected 0x%h",
                   name,
                   log_wpi[strobe],
                   record,
                   tile_stimulus(
                       record
                   )
                   ));
      end
      strobe++;
    end
    if (strobe != log_count)
      fail_now($sformatf("%s: %0d strobes, expected %0d", name, log_count, strobe));
  endtask

  function automatic logic [TAM_W-1:0] tile_stimulus(input int record);
    rec_t rec;
    rec = rec_t'(u_mem.read_word(run_base + 32'(4 * record)));
    return TAM_W'(rec.stimulus);
  endfunction

  // WPI changes only in the clock after the first slot of a shift beat issued.
  task automatic check_wpi_changes(input string name);
    for (int i = 0; i < wpi_changes; i++) begin
      bit found;
      found = 1'b0;
      for (int s = 0; s < log_count && s < LOG_MAX; s++)
      if (log_edge[s] == wpi_change_edge[i] && log_tile[s] == 0 && log_kind[s] == KIND_SHIFT)
        found = 1'b1;
      checks++;
      if (!found)
        fail_now(
            $sformatf(
            "%s: WPI changed at edge %0d, not with a first shift slot", name, wpi_change_edge[i]));
    end
  endtask

  task automatic wait_run_end(input string name);
    logic [31:0] status;
    int limit;
    limit = 0;
    do begin
      clocks(8);
      rd(REG_STATUS, status);
      limit++;
    end while (status[STATUS_RUN_BUSY] && limit < 20000);
    if (status[STATUS_RUN_BUSY]) fail_now($sformatf("%s: run never ended", name));
    clocks(4);
  endtask

  // Registers after a completed or aborted run.
  task automatic check_end_registers(input string name, input bit aborted, input longint end_edge,
                                     input int stalls);
    logic [31:0] status, exp_status;
    logic [31:0] mask_lo, mask_hi;
    mask_lo = run_mask[31:0];
    mask_hi = run_mask[63:32];
    exp_status = 32'h0;
    exp_status[STATUS_RUN_END] = 1'b1;
    exp_status[STATUS_ABORTED] = aborted;
    exp_status[STATUS_CAUSE_LSB+:2] = aborted ? CAUSE_SOFTWARE : CAUSE_NONE;
    expect_rd(REG_STATUS, exp_status, $sformatf("%s: STATUS", name));
    expect_rd(REG_ERROR, 32'h0, $sformatf("%s: ERROR", name));
    expect_rd(REG_IRQ_STATUS, 32'h1, $sformatf("%s: IRQ_STATUS", name));
    expect_rd(REG_RUN_CYCLES, 32'(end_edge - start_edge), $sformatf("%s: RUN_CYCLES", name));
    expect_rd(REG_STALL_CYCLES, 32'(stalls), $sformatf("%s: STALL_CYCLES", name));
    expect_rd(REG_ACTIVE_MAP0, mask_lo, $sformatf("%s: ACTIVE_MAP0", name));
    expect_rd(REG_ACTIVE_MAP1, mask_hi, $sformatf("%s: ACTIVE_MAP1", name));
    expect_rd(REG_FAIL_MAP0, 32'h0, $sformatf("%s: FAIL_MAP0", name));
    expect_rd(REG_FAIL_MAP1, 32'h0, $sformatf("%s: FAIL_MAP1", name));
    expect_rd(REG_DONE_MAP0, aborted ? 32'h0 : mask_lo, $sformatf("%s: DONE_MAP0", name));
    expect_rd(REG_DONE_MAP1, aborted ? 32'h0 : mask_hi, $sformatf("%s: DONE_MAP1", name));
    expect_rd(REG_ABORT_MAP0, aborted ? mask_lo : 32'h0, $sformatf("%s: ABORT_MAP0", name));
    expect_rd(REG_ABORT_MAP1, aborted ? mask_hi : 32'h0, $sformatf("%s: ABORT_MAP1", name));
    checks++;
    if (irq_rise_edge != end_edge)
      fail_now(
          $sformatf(
          "%s: irq_o rose at edge %0d, expected the end edge %0d", name, irq_rise_edge, end_edge));
    if (pat_cyc !== 1'b0) fail_now($sformatf("%s: pattern CYC high after the run", name));
    if (u_mem.violation_count != 0) fail_now($sformatf("%s: pattern bus violations", name));
  endtask

  // A complete run with the exact cycle count.
  task automatic full_run(input string name, input logic [31:0] base, input int patterns,
                          input int beats, input bit outward, input logic [63:0] mask,
                          input bit expect_no_stall, input bit figure);
    int stalls, slots;
    longint end_edge, exp_cycles;
    program_run(base, patterns, beats, outward, mask, 1'b1);
    start_run(base, patterns, beats, outward, mask);
    wait_run_end(name);
    slots = N_TILES * patterns * run_kind_beats;
    check_strobes(name, slots, 1'b0, stalls);
    if (run_mask == ((N_TILES >= 64) ? {64{1'b1}} : ((64'd1 << N_TILES) - 64'd1)))
      check_wpi_changes(name);
    exp_cycles = longint'(slots) + N_TILES + TAM_LATENCY + 3 + stalls;
    end_edge   = start_edge + exp_cycles;
    checks++;
    if (irq_rise_edge - start_edge != exp_cycles)
      fail_now($sformatf(
               "%s: run took %0d clocks (START accept to irq), expected %0d",
               name,
               irq_rise_edge - start_edge,
               exp_cycles
               ));
    if (!expect_no_stall) $display("NOTE: %s: %0d lost slots", name, stalls);
    if (expect_no_stall && stalls != 0)
      fail_now($sformatf("%s: %0d lost slots within the latency bound", name, stalls));
    check_end_registers(name, 1'b0, end_edge, stalls);
    for (int k = 0; k < N_TILES; k++) begin
      checks++;
      if (shift_count[k] != (run_mask[k] ? patterns * beats : 0))
        fail_now($sformatf(
                 "%s: tile %0d got %0d shifts, expected %0d",
                 name,
                 k,
                 shift_count[k],
                 run_mask[k] ? patterns * beats : 0
                 ));
    end
    checks++;
    if (u_mem.accepted_count != patterns * beats)
      fail_now($sformatf(
               "%s: %0d record fetches, expected %0d", name, u_mem.accepted_count, patterns * beats
               ));
    if (figure) begin
      $display("FIGURE: %s_run_cycles_n%0d_tl%0d = %0d (target %0d)", name, N_TILES, TAM_LATENCY,
               irq_rise_edge - start_edge, longint'(slots) + N_TILES + TAM_LATENCY + 3);
      $display("FIGURE: %s_lost_slots_n%0d = %0d (target 0)", name, N_TILES, stalls);
    end
  endtask

  function automatic int count_active(input int slots);
    int count;
    count = 0;
    for (int j = 0; j < slots; j++) if (run_mask[j%N_TILES]) count++;
    return count;
  endfunction

  // Software abort: the ABORT write is accepted at edge W, the abort is taken
  // at Ax = W + 1; no strobe after Ax, the run ends at Ax + TAM_LATENCY + 2.
  // target_accept = -1: abort once the run has stalled for 3 N clocks.
  task automatic abort_run(input string name, input longint target_accept, input int patterns,
                           input int beats, input logic [63:0] mask, input int hang_record);
    longint accept_edge, abort_edge, end_edge, last_issue;
    int stalls, issued, slots;
    bit ignored;
    program_run(32'h8000, patterns, beats, 1'b0, mask, 1'b1);
    if (hang_record >= 0) begin
      u_mem.hang_en   = 1'b1;
      u_mem.hang_addr = 32'h8000 + 32'(4 * hang_record);
    end
    start_run(32'h8000, patterns, beats, 1'b0, mask);
    slots = N_TILES * patterns * run_kind_beats;
    if (target_accept < 0) begin
      longint last_strobe;
      // Wait for the stall: no strobe for 3 N clocks after strobes began.
      do begin
        clocks(1);
        last_strobe = (log_count > 0) ? log_edge[log_count-1] : now_edge();
      end while (now_edge() - last_strobe < 3 * N_TILES);
      target_accept = now_edge() + 2 - start_edge;
    end
    // The host presents its request in the clock after the call's first edge.
    while (now_edge() < start_edge + target_accept - 2) @(posedge clk);
    wr(REG_CTRL, 32'h1 << CTRL_ABORT);
    accept_edge = u_host.burst_accept_edge[0];
    abort_edge  = accept_edge + 1;
    wait_run_end(name);
    u_mem.hang_en = 1'b0;
    last_issue = start_edge + N_TILES + 1 + slots - 1;  // without stalls
    // Without stalls, exactly the active slots that issue before Ax strobe.
    issued = 0;
    for (int j = 0; j < slots; j++)
      if (start_edge + N_TILES + 1 + j < abort_edge && run_mask[j%N_TILES]) issued++;
    check_strobes(name, slots, 1'b1, stalls);
    ignored = (hang_record < 0) && (abort_edge > last_issue);
    if (hang_record >= 0) begin
      // Lost slots from the issue edge of the hung record's first slot up to
      // the clock before Ax.
      int hung_slot;
      hung_slot = ((hang_record / beats) * run_kind_beats + (hang_record % beats)) * N_TILES;
      stalls = int'(abort_edge - (start_edge + N_TILES + 1 + hung_slot));
      checks++;
      if (log_count != count_active(hung_slot))
        fail_now($sformatf(
                 "%s: %0d strobes before the stall, expected %0d",
                 name,
                 log_count,
                 count_active(
                     hung_slot
                 )
                 ));
    end else if (!ignored) begin
      checks++;
      if (log_count != issued)
        fail_now($sformatf("%s: %0d strobes before the abort, expected %0d", name, log_count, issued
                 ));
    end
    if (ignored) begin
      end_edge = start_edge + slots + N_TILES + TAM_LATENCY + 3;
      check_end_registers(name, 1'b0, end_edge, 0);
    end else begin
      end_edge = abort_edge + TAM_LATENCY + 2;
      check_end_registers(name, 1'b1, end_edge, stalls);
      checks++;
      if (log_count > 0 && log_edge[log_count-1] > abort_edge)
        fail_now($sformatf(
                 "%s: strobe at edge %0d after the abort edge %0d",
                 name,
                 log_edge[log_count-1],
                 abort_edge
                 ));
    end
    $display("NOTE: %s: abort taken %0d clocks after START, %0s, %0d strobes", name,
             abort_edge - start_edge, ignored ? "ignored (run completed)" : "run aborted",
             log_count);
  endtask

  // A refused START: error bit, no fetch, no strobe, STATUS unchanged.
  task automatic refused_start(input string name, input int err_bit);
    logic [31:0] status_before, status_after, error;
    int fetches;
    rd(REG_STATUS, status_before);
    fetches = u_mem.accepted_count;
    if (!status_before[STATUS_RUN_BUSY]) log_count = 0;
    wr(REG_CTRL, 32'h1 << CTRL_START);
    clocks(3 * N_TILES);
    rd(REG_STATUS, status_after);
    rd(REG_ERROR, error);
    checks++;
    if (error[err_bit] !== 1'b1) fail_now($sformatf("%s: ERROR bit %0d not set", name, err_bit));
    if (status_after[STATUS_RUN_BUSY] && !status_before[STATUS_RUN_BUSY])
      fail_now($sformatf("%s: a run started", name));
    if (!status_before[STATUS_RUN_BUSY]) begin
      status_before[STATUS_SER_BUSY] = 1'b0;
      status_after[STATUS_SER_BUSY]  = 1'b0;
      if (status_after !== status_before)
        fail_now($sformatf("%s: STATUS 0x%08h changed to 0x%08h", name, status_before, status_after
                 ));
      if (u_mem.accepted_count != fetches) fail_now($sformatf("%s: records fetched", name));
      if (log_count != 0) fail_now($sformatf("%s: strobes", name));
    end
    wr(REG_ERROR, 32'h1 << err_bit);
  endtask

  // Expected context of the failing tile, from the records of the run (the
  // merge rule of the specification's checker section).
  function automatic ctx_t flip_context(input int records);
    ctx_t ctx;
    rec_t rec;
    logic [7:0] fail;
    ctx = '0;
    for (int r = flip_from; r < records; r++) begin
      rec  = rec_t'(u_mem.read_word(run_base + 32'(4 * r)));
      fail = 8'(flip_bits) & rec.mask & LANES;
      if (fail != 8'h0) begin
        if (ctx.fail_count != 16'hFFFF) ctx.fail_count++;
        ctx.fail_union = ctx.fail_union | fail;
        if (!ctx.fail) begin
          ctx.fail = 1'b1;
          ctx.first_pattern = PAT_W'(r / run_beats);
          ctx.first_beat = BEAT_W'(r % run_beats);
          ctx.first_mask = fail;
        end
      end
    end
    return ctx;
  endfunction

  // Diagnosis window right after a run's end: one tile fails, DIAG_INDEX
  // shows it, and DIAG_CTX0/1 are read back to back across the end edge.
  // lead >= 0: the host's request lead is presented in the clock after the
  // end edge (the slave must stall it); lead < 0: the host reads when it
  // sees irq_o. Reads accepted up to the end edge see a busy run (0); later
  // ones the context the model expects; ctl_stall_o is high exactly in the
  // clock after the end edge.
  task automatic diag_end_run(input string name, input int lead, input int tile, input int patterns,
                              input int beats);
    ctx_t exp_ctx;
    longint end_edge, accept;
    int stalls_before, length;
    logic [31:0] exp, data;
    logic [63:0] tile_bit;
    rec_t rec;
    program_run(32'h0000_9000, patterns, beats, 1'b0, {64{1'b1}}, 1'b1);
    run_base  = 32'h0000_9000;
    run_beats = beats;
    flip_tile = tile;
    flip_bits = TAM_W'(LANES);
    flip_from = $urandom_range(patterns * beats - 1);
    exp_ctx   = flip_context(patterns * beats);
    if (!exp_ctx.fail) begin
      rec = rec_t'(u_mem.read_word(run_base + 32'(4 * flip_from)));
      rec.mask = 8'hFF;
      u_mem.write_word(run_base + 32'(4 * flip_from), rec);
    end
    exp_ctx = flip_context(patterns * beats);
    wr(REG_DIAG_INDEX, 32'(tile));
    start_run(32'h0000_9000, patterns, beats, 1'b0, {64{1'b1}});
    stalls_before = ctl_stall_clocks;
    end_edge = start_edge + N_TILES * patterns * (beats + 1) + N_TILES + TAM_LATENCY + 3;
    length = (lead >= 0) ? lead + 6 : 4;
    for (int i = 0; i < length; i++) begin
      u_host.burst_we[i] = 1'b0;
      u_host.burst_adr[i] = (i % 2) ? REG_DIAG_CTX1 : REG_DIAG_CTX0;
      u_host.burst_wdata[i] = 32'h0;
      u_host.burst_sel[i] = 4'hF;
    end
    if (lead >= 0) begin
      // A burst called at edge X presents request i in the clock ending at
      // X + 2 + i; request lead goes in the clock after the end edge.
      while (now_edge() < end_edge - 1 - lead) @(posedge clk);
    end else begin
      // A synchronous host sees irq_o at the first edge after it rose.
      do @(posedge clk); while (irq !== 1'b1 && now_edge() < end_edge + 100);
    end
    u_host.burst(length);
    clocks(2);
    checks++;
    if (irq_rise_edge != end_edge)
      fail_now(
          $sformatf(
          "%s: irq_o rose at edge %0d, expected the end edge %0d", name, irq_rise_edge, end_edge));
    for (int i = 0; i < length; i++) begin
      accept = u_host.burst_accept_edge[i];
      if (u_host.burst_err[i]) fail_now($sformatf("%s: read %0d answered ERR", name, i));
      if (accept == end_edge + 1)
        fail_now($sformatf("%s: read %0d accepted in the clock after the end edge", name, i));
      if (accept <= end_edge) exp = 32'h0;
      else if (u_host.burst_adr[i] == REG_DIAG_CTX0)
        exp = {exp_ctx.fail, 3'b000, exp_ctx.first_beat, exp_ctx.first_pattern};
      else exp = {exp_ctx.fail_count, exp_ctx.fail_union, exp_ctx.first_mask};
      checks++;
      if (u_host.burst_rdata[i] !== exp)
        fail_now($sformatf(
                 "%s: tile %0d read %0d of 0x%02h accepted %0d edges after the end edge: 0x%08h, expected 0x%08h",
                 name,
                 tile,
                 i,
                 u_host.burst_adr[i],
                 accept - end_edge,
                 u_host.burst_rdata[i],
                 exp
                 ));
    end
    if (lead >= 0 && u_host.burst_accept_edge[lead] <= end_edge)
      fail_now($sformatf("%s: bench timing, read %0d accepted before the end edge", name, lead));
    checks++;
    if (ctl_stall_clocks != stalls_before + 1)
      fail_now($sformatf(
               "%s: ctl_stall_o high %0d clocks over the run and its end, expected 1",
               name,
               ctl_stall_clocks - stalls_before
               ));
    else if (ctl_stall_last_edge != end_edge + 1)
      fail_now($sformatf(
               "%s: ctl_stall_o in the clock ending at edge %0d, end edge %0d",
               name,
               ctl_stall_last_edge,
               end_edge
               ));
    // The window still shows the tile, and the maps and status the failure.
    tile_bit = 64'h1 << tile;
    expect_rd(REG_DIAG_CTX0, {exp_ctx.fail, 3'b000, exp_ctx.first_beat, exp_ctx.first_pattern},
              $sformatf("%s: DIAG_CTX0 later", name));
    expect_rd(REG_DIAG_CTX1, {exp_ctx.fail_count, exp_ctx.fail_union, exp_ctx.first_mask},
              $sformatf("%s: DIAG_CTX1 later", name));
    expect_rd(REG_FAIL_MAP0, tile_bit[31:0], $sformatf("%s: FAIL_MAP0", name));
    expect_rd(REG_FAIL_MAP1, tile_bit[63:32], $sformatf("%s: FAIL_MAP1", name));
    expect_rd(REG_DONE_MAP0, run_mask[31:0], $sformatf("%s: DONE_MAP0", name));
    expect_rd(REG_DONE_MAP1, run_mask[63:32], $sformatf("%s: DONE_MAP1", name));
    expect_rd(REG_STATUS, (32'h1 << STATUS_RUN_END) | (32'h1 << STATUS_ANY_FAIL), $sformatf(
              "%s: STATUS", name));
    // A passing tile's context is all zero.
    wr(REG_DIAG_INDEX, 32'((tile + 1) % N_TILES));
    expect_rd(REG_DIAG_CTX0, 32'h0, $sformatf("%s: DIAG_CTX0 of a passing tile", name));
    expect_rd(REG_DIAG_CTX1, 32'h0, $sformatf("%s: DIAG_CTX1 of a passing tile", name));
    flip_tile = -1;
  endtask

  // Like wait_run_end, but a run still busy after max_clocks is a hang and
  // stops the test at once.
  task automatic wait_run_end_within(input string name, input longint max_clocks);
    logic [31:0] status;
    longint deadline;
    deadline = now_edge() + max_clocks;
    do begin
      clocks(8);
      rd(REG_STATUS, status);
    end while (status[STATUS_RUN_BUSY] && now_edge() < deadline);
    if (status[STATUS_RUN_BUSY]) begin
      fail_now($sformatf("%s: run still busy %0d clocks on (hang)", name, max_clocks));
      $fatal(1, "run hang");
    end
    clocks(4);
  endtask

  // Fetch abort through the whole engine. Record bad_record answers ERR
  // (use_err) or never (a hang), with FETCH_TIMEOUT = limit and a fixed read
  // latency within the bound (no lost slot before the bad record). The abort
  // is taken at Ax, the edge after the one that samples ERR (expect_timeout
  // = 0) or after the one ending the clock in which the pattern bus's count of
  // clocks without a response reaches the limit (expect_timeout = 1); the run
  // ends at Ax + TAM_LATENCY + 2 with STATUS aborted and the cause, the
  // cause's error bit alone, FAIL_ADDR the bad record's address, ABORT_MAP =
  // ACTIVE_MAP, DONE_MAP = 0, and the lost slots from the bad record's slot
  // to Ax - 1. For bad_record 0 the edge is also checked against the first
  // request accepted at E0 + 2.
  task automatic fetch_abort_run(input string name, input int patterns, input int beats,
                                 input logic [63:0] mask, input int bad_record, input bit use_err,
                                 input int limit, input int latency, input bit expect_timeout);
    logic [31:0] base, bad_addr, exp_status;
    longint ref_edge, abort_edge, end_edge, issue_base, bad_issue;
    int slots, bad_slot, issued_slots, stalls, dummy_stalls, cause, err_bit;
    base = 32'h0000_A000;
    bad_addr = base + 32'(4 * bad_record);
    program_run(base, patterns, beats, 1'b0, mask, 1'b1);
    wr(REG_FETCH_TIMEOUT, 32'(limit));
    u_mem.latency_min = latency;
    u_mem.latency_max = latency;
    u_mem.stall_pct = 0;
    u_mem.err_en = use_err;
    u_mem.err_addr = bad_addr;
    u_mem.hang_en = !use_err;
    u_mem.hang_addr = bad_addr;
    pat_quiet_limit = limit;
    pat_reach_edge = -1;
    pat_err_edge = -1;
    pat_fail_edge = -1;
    pat_cyc_after = -1;
    pat_req_after = 0;
    start_run(base, patterns, beats, 1'b0, mask);
    slots = N_TILES * patterns * run_kind_beats;
    wait_run_end_within(name, slots + 3 * N_TILES + limit + 200);
    u_mem.err_en = 1'b0;
    u_mem.hang_en = 1'b0;
    pat_quiet_limit = 0;
    cause = expect_timeout ? CAUSE_TIMEOUT : CAUSE_FETCH;
    err_bit = expect_timeout ? ERR_TIMEOUT : ERR_FETCH;
    ref_edge = expect_timeout ? pat_reach_edge : pat_err_edge;
    checks++;
    if (ref_edge < 0 || pat_fail_edge != ref_edge) begin
      fail_now($sformatf(
               "%s: bench: the pattern bus shows %0s first (ERR edge %0d, count edge %0d)",
               name,
               expect_timeout ? "no timeout" : "no ERR",
               pat_err_edge,
               pat_reach_edge
               ));
      return;
    end
    if (bad_record == 0 && ref_edge != start_edge + 2 + (expect_timeout ? limit - 1 : latency))
      fail_now($sformatf(
               "%s: %0s at edge %0d, expected E0 + %0d",
               name,
               expect_timeout ? "count reached the limit" : "ERR sampled",
               ref_edge,
               2 + (expect_timeout ? limit - 1 : latency)
               ));
    abort_edge = ref_edge + 1;
    end_edge = abort_edge + TAM_LATENCY + 2;
    issue_base = start_edge + N_TILES + 1;
    bad_slot = ((bad_record / beats) * run_kind_beats + (bad_record % beats)) * N_TILES;
    bad_issue = issue_base + bad_slot;
    stalls = (abort_edge > bad_issue) ? int'(abort_edge - bad_issue) : 0;
    issued_slots = (abort_edge > issue_base) ? int'(abort_edge - issue_base) : 0;
    if (issued_slots > bad_slot) issued_slots = bad_slot;
    check_strobes(name, slots, 1'b1, dummy_stalls);
    checks++;
    if (log_count != count_active(issued_slots))
      fail_now($sformatf(
               "%s: %0d strobes, expected %0d (slots issued before the abort)",
               name,
               log_count,
               count_active(
                   issued_slots
               )
               ));
    if (log_count > 0 && log_edge[log_count-1] > abort_edge)
      fail_now(
          $sformatf(
          "%s: strobe at edge %0d after the abort edge %0d", name, log_edge[log_count-1], abort_edge
          ));
    if (irq_rise_edge != end_edge)
      fail_now($sformatf(
               "%s: run end (irq_o) at edge %0d, expected the abort edge %0d + TAM_LATENCY + 2 = %0d",
               name,
               irq_rise_edge,
               abort_edge,
               end_edge
               ));
    if (pat_cyc_after != 0)
      fail_now($sformatf(
               "%s: CYC not dropped in the clock after the %0s",
               name,
               expect_timeout ? "timeout count" : "ERR"
               ));
    if (pat_req_after != 0)
      fail_now($sformatf("%s: %0d requests after the abort", name, pat_req_after));
    exp_status = 32'h0;
    exp_status[STATUS_RUN_END] = 1'b1;
    exp_status[STATUS_ABORTED] = 1'b1;
    exp_status[STATUS_CAUSE_LSB+:2] = 2'(cause);
    expect_rd(REG_STATUS, exp_status, $sformatf("%s: STATUS", name));
    expect_rd(REG_ERROR, 32'h1 << err_bit, $sformatf("%s: ERROR", name));
    expect_rd(REG_IRQ_STATUS, (32'h1 << IRQ_DONE) | (32'h1 << IRQ_ERROR), $sformatf(
              "%s: IRQ_STATUS", name));
    expect_rd(REG_FAIL_ADDR, bad_addr, $sformatf("%s: FAIL_ADDR", name));
    expect_rd(REG_RUN_CYCLES, 32'(end_edge - start_edge), $sformatf("%s: RUN_CYCLES", name));
    expect_rd(REG_STALL_CYCLES, 32'(stalls), $sformatf("%s: STALL_CYCLES", name));
    expect_rd(REG_ACTIVE_MAP0, run_mask[31:0], $sformatf("%s: ACTIVE_MAP0", name));
    expect_rd(REG_ACTIVE_MAP1, run_mask[63:32], $sformatf("%s: ACTIVE_MAP1", name));
    expect_rd(REG_ABORT_MAP0, run_mask[31:0], $sformatf("%s: ABORT_MAP0", name));
    expect_rd(REG_ABORT_MAP1, run_mask[63:32], $sformatf("%s: ABORT_MAP1", name));
    expect_rd(REG_DONE_MAP0, 32'h0, $sformatf("%s: DONE_MAP0", name));
    expect_rd(REG_DONE_MAP1, 32'h0, $sformatf("%s: DONE_MAP1", name));
    expect_rd(REG_FAIL_MAP0, 32'h0, $sformatf("%s: FAIL_MAP0", name));
    expect_rd(REG_FAIL_MAP1, 32'h0, $sformatf("%s: FAIL_MAP1", name));
    if (pat_cyc !== 1'b0) fail_now($sformatf("%s: pattern CYC high after the run", name));
    if (u_mem.violation_count != 0) fail_now($sformatf("%s: pattern bus violations", name));
    $display("NOTE: %s: abort taken %0d clocks after START, %0d strobes, %0d lost slots", name,
             abort_edge - start_edge, log_count, stalls);
  endtask

  // Every register of the specification's register map at its reset value,
  // read through the control slave, and the engine's outputs idle.
  task automatic check_reset_values(input string name);
    logic [31:0] config_exp;
    config_exp = {16'(CHAIN_LEN), 2'b00, 2'(TAM_LATENCY), 4'(TAM_W), 8'(N_TILES)};
    expect_rd(REG_ID, ID_VALUE, $sformatf("%s: ID", name));
    expect_rd(REG_CONFIG, config_exp, $sformatf("%s: CONFIG", name));
    expect_rd(REG_CTRL, 32'h0, $sformatf("%s: CTRL", name));
    expect_rd(REG_STATUS, 32'h0, $sformatf("%s: STATUS", name));
    expect_rd(REG_ERROR, 32'h0, $sformatf("%s: ERROR", name));
    expect_rd(REG_IRQ_EN, 32'h0, $sformatf("%s: IRQ_EN", name));
    expect_rd(REG_IRQ_STATUS, 32'h0, $sformatf("%s: IRQ_STATUS", name));
    expect_rd(REG_PAT_BASE, 32'h0, $sformatf("%s: PAT_BASE", name));
    expect_rd(REG_PAT_COUNT, 32'h0, $sformatf("%s: PAT_COUNT", name));
    expect_rd(REG_SHIFT_BEATS, 32'(L_RESET), $sformatf("%s: SHIFT_BEATS", name));
    expect_rd(REG_RUN_MODE, 32'h0, $sformatf("%s: RUN_MODE", name));
    expect_rd(REG_TILE_MASK0, 32'h0, $sformatf("%s: TILE_MASK0", name));
    expect_rd(REG_TILE_MASK1, 32'h0, $sformatf("%s: TILE_MASK1", name));
    expect_rd(REG_FETCH_TIMEOUT, 32'h0, $sformatf("%s: FETCH_TIMEOUT", name));
    expect_rd(REG_FAIL_MAP0, 32'h0, $sformatf("%s: FAIL_MAP0", name));
    expect_rd(REG_FAIL_MAP1, 32'h0, $sformatf("%s: FAIL_MAP1", name));
    expect_rd(REG_ABORT_MAP0, 32'h0, $sformatf("%s: ABORT_MAP0", name));
    expect_rd(REG_ABORT_MAP1, 32'h0, $sformatf("%s: ABORT_MAP1", name));
    expect_rd(REG_DONE_MAP0, 32'h0, $sformatf("%s: DONE_MAP0", name));
    expect_rd(REG_DONE_MAP1, 32'h0, $sformatf("%s: DONE_MAP1", name));
    expect_rd(REG_ACTIVE_MAP0, 32'h0, $sformatf("%s: ACTIVE_MAP0", name));
    expect_rd(REG_ACTIVE_MAP1, 32'h0, $sformatf("%s: ACTIVE_MAP1", name));
    expect_rd(REG_RUN_CYCLES, 32'h0, $sformatf("%s: RUN_CYCLES", name));
    expect_rd(REG_STALL_CYCLES, 32'h0, $sformatf("%s: STALL_CYCLES", name));
    expect_rd(REG_FAIL_ADDR, 32'h0, $sformatf("%s: FAIL_ADDR", name));
    expect_rd(REG_DIAG_INDEX, 32'h0, $sformatf("%s: DIAG_INDEX", name));
    expect_rd(REG_DIAG_CTX0, 32'h0, $sformatf("%s: DIAG_CTX0", name));
    expect_rd(REG_DIAG_CTX1, 32'h0, $sformatf("%s: DIAG_CTX1", name));
    expect_rd(REG_SER_CMD, 32'h0, $sformatf("%s: SER_CMD", name));
    expect_rd(REG_SER_DIN, 32'h0, $sformatf("%s: SER_DIN", name));
    expect_rd(REG_SER_DOUT, 32'h0, $sformatf("%s: SER_DOUT", name));
    expect_rd(REG_WSC_SEL, 32'h0, $sformatf("%s: WSC_SEL", name));
    checks++;
    if (irq !== 1'b0) fail_now($sformatf("%s: irq_o high", name));
    if (pat_cyc !== 1'b0 || pat_stb !== 1'b0) fail_now($sformatf("%s: pattern CYC or STB", name));
    if (wsc !== WSC_IDLE) fail_now($sformatf("%s: WSC 0x%h, expected idle", name, wsc));
  endtask

  // Pin reset from a negative edge for reset_clocks clocks: WRSTN low, no
  // strobe and no pattern request while in reset; released at a negative
  // edge, then the reset synchroniser's two clocks and a margin.
  task automatic pin_reset(input string name, input int reset_clocks);
    @(negedge clk);
    rst_n = 1'b0;
    for (int i = 0; i < reset_clocks; i++) begin
      @(negedge clk);
      checks++;
      if (wsc.wrstn !== 1'b0) fail_now($sformatf("%s: WRSTN not low in reset", name));
      for (int k = 0; k < N_TILES; k++)
      if (wpc[k] !== 3'b000) fail_now($sformatf("%s: strobe to tile %0d in reset", name, k));
      if (pat_cyc !== 1'b0) fail_now($sformatf("%s: pattern CYC in reset", name));
    end
    rst_n = 1'b1;
    clocks(4);
    idle_checking = 1'b1;
    clocks(3 * N_TILES);
    idle_checking = 1'b0;
  endtask

  initial begin : watchdog
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", WATCHDOG_CYCLES);
    $fatal(1, "watchdog");
  end

  // No strobe and no pattern request while the engine is idle.
  always @(posedge clk) begin
    if (rst_n && idle_checking) begin
      for (int k = 0; k < N_TILES; k++)
      if (wpc[k] != 3'b000) fail_now($sformatf("strobe to tile %0d while idle", k));
      if (pat_cyc) fail_now("pattern CYC while idle");
    end
  end

  initial begin : main
    int unsigned seed;
    logic [63:0] all_tiles, some_tiles;
    logic [31:0] data;
    longint slots_total;
    #1 rst_n = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    all_tiles = (N_TILES >= 64) ? {64{1'b1}} : ((64'd1 << N_TILES) - 64'd1);
    some_tiles = {$urandom, $urandom} & all_tiles;
    some_tiles[0] = 1'b0;
    some_tiles[N_TILES/2] = 1'b1;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    clocks(4);
    idle_checking = 1'b1;
    clocks(20);
    idle_checking = 1'b0;
    expect_rd(REG_SHIFT_BEATS, 32'(L_RESET), "SHIFT_BEATS reset value");

    // 1. Exact run lengths at the latency bound (N_TILES - 2, no STALL).
    u_mem.latency_min = N_TILES - 2;
    u_mem.latency_max = N_TILES - 2;
    u_mem.stall_pct   = 0;
    full_run("inward", 32'h0000_1000, 3, L_RESET > 40 ? 40 : L_RESET, 1'b0, all_tiles, 1'b1, 1'b1);
    full_run("outward", 32'h0000_2000, 2, 4, 1'b1, all_tiles, 1'b1, 1'b1);
    // Random latency within the bound, a partial tile mask (tile 0 inactive).
    u_mem.latency_min = 1;
    u_mem.latency_max = N_TILES - 2;
    full_run("inward_partial_mask", 32'h0000_3000, 2, 5, 1'b0, some_tiles, 1'b1, 1'b1);
    u_mem.latency_min = 1;
    u_mem.latency_max = 1;
    full_run("one_beat", 32'h0000_3800, 4, 1, 1'b0, all_tiles, 1'b1, 1'b0);
    full_run("one_tile", 32'h0000_3C00, 1, 3, 1'b1, 64'h1 << (N_TILES - 1), 1'b1, 1'b0);

    // 2. A slow fetch: stalls at beat boundaries only, no strobe in a stall,
    //    run time grows by STALL_CYCLES.
    u_mem.latency_min = N_TILES;
    u_mem.latency_max = 3 * N_TILES;
    u_mem.stall_pct   = 60;
    full_run("slow_fetch", 32'h0000_4000, 3, 6, 1'b0, all_tiles, 1'b0, 1'b0);
    full_run("slow_fetch_outward", 32'h0000_4800, 2, 5, 1'b1, all_tiles, 1'b0, 1'b0);
    u_mem.latency_min = 1;
    u_mem.latency_max = N_TILES - 2;
    u_mem.stall_pct = 0;

    // 3. Software abort in every phase.
    slots_total = N_TILES * 3 * (5 + 1);
    abort_run("abort_prefill", 3, 3, 5, all_tiles, -1);
    abort_run("abort_issue", N_TILES + 1 + slots_total / 2 + 1, 3, 5, all_tiles, -1);
    abort_run("abort_stall", -1, 3, 5, all_tiles, 7);
    // Taken at the last slot's issue edge: that slot does not issue.
    abort_run("abort_last_slot", N_TILES + slots_total - 1, 3, 5, all_tiles, -1);
    // Taken after the last slot issued: ignored, the run completes.
    abort_run("abort_drain", N_TILES + slots_total, 3, 5, all_tiles, -1);
    abort_run("abort_drain_late", N_TILES + slots_total + TAM_LATENCY + 1, 3, 5, all_tiles, -1);
    abort_run("abort_partial_mask", N_TILES + 1 + slots_total / 3, 3, 5, some_tiles, -1);

    // 4. START refusals.
    program_run(32'h0000_5000, 3, 8, 1'b0, all_tiles, 1'b1);
    wr(REG_TILE_MASK0, 32'h0);
    wr(REG_TILE_MASK1, 32'h0);
    refused_start("start_empty_mask", ERR_START_CONFIG);
    if (N_TILES < 64) begin
      wr(REG_TILE_MASK0, ~all_tiles[31:0]);
      wr(REG_TILE_MASK1, ~all_tiles[63:32]);
      refused_start("start_mask_above_n_tiles", ERR_START_CONFIG);
    end
    wr(REG_TILE_MASK0, all_tiles[31:0]);
    wr(REG_TILE_MASK1, all_tiles[63:32]);
    wr(REG_PAT_COUNT, 32'h0);
    refused_start("start_pat_count_0", ERR_START_CONFIG);
    wr(REG_PAT_COUNT, 32'h3);
    wr(REG_SHIFT_BEATS, 32'h0);
    refused_start("start_shift_beats_0", ERR_START_CONFIG);
    wr(REG_SHIFT_BEATS, 32'h8);
    // START while a serial command is busy (a WIR broadcast of N_TILES * 4
    // shifts), then START while a run is busy: the run is unaffected.
    wr(REG_SER_CMD, 32'h000F_0000);
    refused_start("start_serial_busy", ERR_START_BUSY);
    clocks(4 * N_TILES + 8);
    u_mem.clear_counters();
    start_run(32'h0000_5000, 3, 8, 1'b0, all_tiles);
    clocks(N_TILES + 10);
    refused_start("start_run_busy", ERR_START_BUSY);
    // Configuration writes during a run take effect at the next START only.
    wr(REG_PAT_BASE, 32'h0000_7000);
    wr(REG_PAT_COUNT, 32'h1);
    wr(REG_SHIFT_BEATS, 32'h1);
    wr(REG_RUN_MODE, 32'h1);
    wr(REG_TILE_MASK0, 32'h1);
    wr(REG_TILE_MASK1, 32'h0);
    wr(REG_FETCH_TIMEOUT, 32'h1);
    wait_run_end("run_with_refused_start");
    begin
      int stalls;
      check_strobes("run_with_refused_start", N_TILES * 3 * 9, 1'b0, stalls);
      check_end_registers("run_with_refused_start", 1'b0,
                          start_edge + N_TILES * 3 * 9 + N_TILES + TAM_LATENCY + 3, stalls);
      if (u_mem.accepted_count != 24) fail_now("run_with_refused_start: records refetched");
    end

    // 5. Diagnosis window right after the run end: a read pipelined right
    //    behind the end edge (each request position) and a read on irq_o.
    u_mem.latency_min = 1;
    u_mem.latency_max = N_TILES - 2;
    u_mem.stall_pct   = 0;
    for (int lead = 0; lead < 4; lead++)
    diag_end_run($sformatf("diag_at_end_%0d", lead), lead, (5 * lead + 3) % N_TILES, 3, 6);
    diag_end_run("diag_on_irq", -1, N_TILES - 1, 2, 5);

    // 6. Fetch aborts through the whole engine: a hung record with the
    //    timeout on (cause 2), ERR (cause 1), and ERR against the timeout
    //    around the clock where the count reaches FETCH_TIMEOUT.
    begin
      int lat;
      lat = N_TILES - 2;
      // Hung record 0, limit N: the count reaches N in the first slot's issue
      // clock, so one lost slot, then the abort.
      fetch_abort_run("timeout_record0", 3, 5, all_tiles, 0, 1'b0, N_TILES, lat, 1'b1);
      // Hung records in the middle: the limit beyond the prefetch lead stalls
      // the issue stage until the abort (timeout_mid); a shorter one aborts
      // before the record is needed (timeout_mid_partial).
      fetch_abort_run("timeout_mid", 3, 5, all_tiles, 5 + 2, 1'b0, 6 * N_TILES + 5, 1, 1'b1);
      fetch_abort_run("timeout_mid_partial", 3, 5, some_tiles, 9, 1'b0, 2 * N_TILES, lat, 1'b1);
      // FETCH_TIMEOUT 1 always aborts, at the first request.
      fetch_abort_run("timeout_1", 2, 4, all_tiles, 0, 1'b0, 1, 1, 1'b1);
      fetch_abort_run("err_record0", 3, 5, all_tiles, 0, 1'b1, 0, lat, 1'b0);
      fetch_abort_run("err_mid", 3, 5, all_tiles, 7, 1'b1, 0, 1, 1'b0);
      fetch_abort_run("err_mid_timeout_on", 3, 5, some_tiles, 12, 1'b1, 4 * N_TILES, lat, 1'b0);
      // ERR in the clock where the count would reach the limit: ERR only.
      fetch_abort_run("err_at_expiry", 2, 4, all_tiles, 0, 1'b1, lat + 1, lat, 1'b0);
      fetch_abort_run("err_before_expiry", 2, 4, all_tiles, 0, 1'b1, lat + 2, lat, 1'b0);
      // The count reaches the limit a clock before ERR: timeout only.
      fetch_abort_run("timeout_before_err", 2, 4, all_tiles, 0, 1'b1, lat, lat, 1'b1);
    end

    // 7. Pin reset: after a fetch-aborted run, and in the middle of a run with
    //    the RW registers away from their reset values, every register reads
    //    its reset value.
    fetch_abort_run("err_before_reset", 3, 5, some_tiles, 6, 1'b1, 0, 1, 1'b0);
    wr(REG_IRQ_EN, 32'h3);
    wr(REG_DIAG_INDEX, 32'(N_TILES - 1));
    wr(REG_SER_DIN, 32'hA5A5_5A5A);
    pin_reset("reset_after_fetch_abort", 3);
    check_reset_values("reset_after_fetch_abort");
    begin
      logic [31:0] stall_cycles;
      int polls;
      wr(REG_SER_CMD, 32'h2);  // wrapper reset: SER_CMD reads back its value
      clocks(10);
      program_run(32'h0000_C000, 3, 6, 1'b1, all_tiles, 1'b1);
      wr(REG_PAT_BASE, 32'h0000_C000);
      wr(REG_FETCH_TIMEOUT, 32'h0000_7FFF);
      wr(REG_IRQ_EN, 32'h3);
      wr(REG_SER_DIN, 32'h5A5A_A5A5);
      wr(REG_WSC_SEL, 32'h1);
      wr(REG_DIAG_INDEX, 32'h1);
      flip_tile = 1;
      flip_bits = TAM_W'(LANES);
      flip_from = 0;
      u_mem.latency_min = N_TILES;
      u_mem.latency_max = 3 * N_TILES;
      u_mem.stall_pct = 50;
      start_run(32'h0000_C000, 3, 6, 1'b1, all_tiles);
      wr(REG_CTRL, 32'h1 << CTRL_START);  // refused: START_BUSY
      polls = 0;
      do begin
        clocks(N_TILES);
        rd(REG_STALL_CYCLES, stall_cycles);
        polls++;
      end while ((stall_cycles == 0 || log_count < 3 * N_TILES) && polls < 200);
      rd(REG_STATUS, data);
      checks++;
      if (!data[STATUS_RUN_BUSY]) fail_now("reset_mid_run: the run is not busy before the reset");
      rd(REG_ERROR, data);
      if (data == 32'h0) fail_now("reset_mid_run: no error bit before the reset");
      rd(REG_FAIL_MAP0, data);
      if (data != 32'h2) fail_now("reset_mid_run: tile 1 not failing before the reset");
      if (stall_cycles == 0) fail_now("reset_mid_run: no lost slot before the reset");
      rd(REG_WSC_SEL, data);
      if (data != 32'h1) fail_now("reset_mid_run: WSC_SEL not external before the reset");
      pin_reset("reset_mid_run", 2);
      check_reset_values("reset_mid_run");
      flip_tile = -1;
      u_mem.latency_min = 1;
      u_mem.latency_max = N_TILES - 2;
      u_mem.stall_pct = 0;
    end

    // 8. A clean run after everything above.
    full_run("final", 32'h0000_6000, 2, 7, 1'b0, all_tiles, 1'b1, 1'b0);
    idle_checking = 1'b1;
    clocks(3 * N_TILES);
    idle_checking = 1'b0;
    rd(REG_FAIL_MAP0, data);

    if (errors == 0) $display("TEST PASSED (%0d checks)", checks);
    else $fatal(1, "%0d failures", errors);
    $finish;
  end

endmodule
