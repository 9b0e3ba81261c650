// Engine-level sequencer test of herd_tam_engine with the behavioural pattern
// memory and host: slot order, beat kinds, WPI timing, stalls, exact run
// lengths, aborts, START refusals, pin and soft resets. WPO returns the
// expected value (junk on masked lanes) except where the bench injects failing
// beats: stop on fail (also around stalls and fetch faults) and the fail walk.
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
  // Single failing beats: tile fault_tile[i] returns fault_bits[i] inverted
  // in its shift of record fault_record[i] only.
  localparam int MAX_FAULTS = 8;
  int fault_count = 0;
  int fault_tile[MAX_FAULTS];
  int fault_record[MAX_FAULTS];
  logic [TAM_W-1:0] fault_bits[MAX_FAULTS];

  function automatic logic [TAM_W-1:0] injected_bits(input int tile, input int record);
    logic [TAM_W-1:0] bits;
    bits = '0;
    if (tile == flip_tile && record >= flip_from) bits = flip_bits;
    for (int i = 0; i < fault_count; i++)
    if (fault_tile[i] == tile && fault_record[i] == record) bits = bits ^ fault_bits[i];
    return bits;
  endfunction

  always @(posedge clk) begin
    logic [N_TILES-1:0][TAM_W-1:0] next;
    for (int k = 0; k < N_TILES; k++) if (rst_n && wpc[k].shift) shift_count[k]++;
    for (int k = 0; k < N_TILES; k++)
    next[k] = tile_wpo(shift_count[k]) ^ injected_bits(k, shift_count[k]);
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

  // Pattern bus history for the stop checks: CYC in the clock ending at each
  // edge (a ring) and the last edge that accepted a request.
  localparam int PAT_RING = 4096;
  logic pat_cyc_ring[PAT_RING];
  longint pat_last_accept = -1;
  always @(posedge clk) begin
    if (rst_n) begin
      pat_cyc_ring[now_edge()%PAT_RING] = pat_cyc;
      if (pat_cyc && pat_stb && !pat_stall) pat_last_accept = now_edge();
    end
  end

  // Per-record pattern bus log of the current run: the edge that accepted
  // the request of record r and the edge that sampled its ACK or ERR (-1:
  // none), the responses matched in order to the accepted requests; and the
  // count of clocks without a response while CYC is high (pat_quiet_clocks)
  // after each edge, in a ring.
  localparam int REC_LOG = 1024;
  longint rec_accept_edge[REC_LOG];
  longint rec_resp_edge[REC_LOG];
  int pend_rec[64];
  int pend_head = 0;
  int pend_count = 0;
  int pat_quiet_ring[PAT_RING];
  always @(posedge clk) begin
    int record;
    if (rst_n) begin
      if (!pat_cyc) begin
        pend_count = 0;
      end else begin
        if ((pat_ack || pat_err) && pend_count > 0) begin
          record = pend_rec[pend_head];
          if (record >= 0 && record < REC_LOG) rec_resp_edge[record] = now_edge();
          pend_head = (pend_head + 1) % 64;
          pend_count--;
        end
        if (pat_stb && !pat_stall) begin
          record = int'((pat_adr - run_base) >> 2);
          if (pat_adr < run_base) record = -1;
          if (record >= 0 && record < REC_LOG) rec_accept_edge[record] = now_edge();
          pend_rec[(pend_head+pend_count)%64] = record;
          pend_count++;
        end
      end
    end
  end
  // Sampled after the quiet-count monitor above has updated for this edge.
  always @(negedge clk) if (rst_n) pat_quiet_ring[(now_edge()-1)%PAT_RING] = pat_quiet_clocks;

  // WRSTN low clocks of the current run (cleared by start_run): how many,
  // and the edges ending the first and the last.
  int wrstn_low_clocks = 0;
  longint wrstn_first_low = -1;
  longint wrstn_last_low = -1;
  always @(posedge clk) begin
    if (rst_n && wsc.wrstn === 1'b0) begin
      if (wrstn_first_low < 0) wrstn_first_low = now_edge();
      wrstn_last_low = now_edge();
      wrstn_low_clocks++;
    end
  end

  // A held record: the pattern memory answers it only once the bench clears
  // hang_en; cleared at the negative edge before hold_release_edge, so the
  // memory raises ACK at that edge and the engine samples it one edge later.
  longint hold_release_edge = -1;
  always @(negedge clk) begin
    if (rst_n && hold_release_edge >= 0 && now_edge() == hold_release_edge) u_mem.hang_en = 1'b0;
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

  // RUN_MODE.STOP_ON_FAIL, FAIL_SKIP and FETCH_TIMEOUT of the next
  // programmed run.
  bit bench_stop_on_fail = 1'b0;
  logic [15:0] bench_fail_skip = 16'h0;
  logic [15:0] bench_fetch_timeout = 16'h0;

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
    wr(REG_RUN_MODE,
       (32'(outward) << RUN_MODE_OUTWARD) | (32'(bench_stop_on_fail) << RUN_MODE_STOP_ON_FAIL));
    wr(REG_FAIL_SKIP, 32'(bench_fail_skip));
    wr(REG_TILE_MASK0, mask[31:0]);
    wr(REG_TILE_MASK1, mask[63:32]);
    wr(REG_FETCH_TIMEOUT, 32'(bench_fetch_timeout));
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
    wrstn_low_clocks = 0;
    wrstn_first_low = -1;
    wrstn_last_low = -1;
    for (int r = 0; r < REC_LOG; r++) begin
      rec_accept_edge[r] = -1;
      rec_resp_edge[r]   = -1;
    end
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
    expect_rd(REG_STOP_MAP0, 32'h0, $sformatf("%s: STOP_MAP0", name));
    expect_rd(REG_STOP_MAP1, 32'h0, $sformatf("%s: STOP_MAP1", name));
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

  // The merge rule of the specification's checker section: a failing compare
  // counts (saturating), ORs the union, sets the sticky fail and, when nothing
  // is recorded yet and the old count equals FAIL_SKIP, records its pattern,
  // beat and bits.
  function automatic ctx_t merge_rule(input ctx_t old, input int pattern, input int beat,
                                      input logic [7:0] fail, input logic [15:0] skip);
    ctx_t ctx;
    ctx = old;
    if (fail != 8'h0) begin
      if (old.fail_count != 16'hFFFF) ctx.fail_count = old.fail_count + 16'd1;
      ctx.fail_union = old.fail_union | fail;
      ctx.fail = 1'b1;
      if (!old.first_valid && old.fail_count == skip) begin
        ctx.first_valid = 1'b1;
        ctx.first_pattern = PAT_W'(pattern);
        ctx.first_beat = BEAT_W'(beat);
        ctx.first_mask = fail;
      end
    end
    return ctx;
  endfunction

  // Expected context of the failing tile, from the records of the run.
  function automatic ctx_t flip_context(input int records);
    ctx_t ctx;
    rec_t rec;
    logic [7:0] fail;
    ctx = '0;
    for (int r = flip_from; r < records; r++) begin
      rec  = rec_t'(u_mem.read_word(run_base + 32'(4 * r)));
      fail = 8'(flip_bits) & rec.mask & LANES;
      ctx  = merge_rule(ctx, r / run_beats, r % run_beats, fail, bench_fail_skip);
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
    expect_rd(REG_DIAG_CTX2, {31'h0, exp_ctx.first_valid}, $sformatf("%s: DIAG_CTX2 later", name));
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
    expect_rd(REG_DIAG_CTX2, 32'h0, $sformatf("%s: DIAG_CTX2 of a passing tile", name));
    flip_tile = -1;
  endtask

  // ---------------------------------------------------------------------------
  // Runs with failing beats: stop on fail and the fail walk
  // ---------------------------------------------------------------------------
  ctx_t exp_ctx_of[N_TILES];
  logic [63:0] exp_fail_map;

  // Pattern, beat (or -1 for a capture or update slot) of slot j of the run.
  function automatic int slot_beat(input int j);
    int beat;
    beat = (j / N_TILES) % run_kind_beats;
    return (beat < run_beats) ? beat : -1;
  endfunction

  function automatic logic [7:0] slot_fail_bits(input int j);
    int tile, beat, record;
    rec_t rec;
    tile = j % N_TILES;
    beat = slot_beat(j);
    if (!run_mask[tile] || beat < 0) return 8'h0;
    record = (j / (N_TILES * run_kind_beats)) * run_beats + beat;
    rec = rec_t'(u_mem.read_word(run_base + 32'(4 * record)));
    return 8'(injected_bits(tile, record)) & rec.mask & LANES;
  endfunction

  // Index of the run's first failing slot, -1 if none.
  function automatic int first_fail_slot(input int slots);
    for (int j = 0; j < slots; j++) if (slot_fail_bits(j) != 8'h0) return j;
    return -1;
  endfunction

  // Issue edges of the run's slots by the specification's stall rule: each
  // slot issues one edge after the one before it (slot 0 at I0), except that
  // the first slot of a shift beat waits for its record, which is usable from
  // the edge after the one that sampled its ACK on the pattern bus; a record
  // never answered holds the issue stage for good (NEVER).
  localparam longint NEVER = 64'h3FFF_FFFF_FFFF_FFFF;
  longint model_issue_edge[LOG_MAX];
  function automatic void model_issue_edges(input int slots, input longint i0);
    longint issue_edge;
    int beat, record;
    issue_edge = i0 - 1;
    for (int j = 0; j < slots && j < LOG_MAX; j++) begin
      if (issue_edge != NEVER) issue_edge++;
      beat = slot_beat(j);
      if (j % N_TILES == 0 && beat >= 0 && issue_edge != NEVER) begin
        record = (j / (N_TILES * run_kind_beats)) * run_beats + beat;
        if (record >= REC_LOG || rec_resp_edge[record] < 0) issue_edge = NEVER;
        else if (rec_resp_edge[record] + 1 > issue_edge) issue_edge = rec_resp_edge[record] + 1;
      end
      model_issue_edge[j] = issue_edge;
    end
  endfunction

  // Expected contexts and fail map after the first issued_slots slots.
  function automatic void model_contexts(input int issued_slots);
    logic [7:0] bits;
    int tile;
    exp_fail_map = '0;
    for (int t = 0; t < N_TILES; t++) exp_ctx_of[t] = '0;
    for (int j = 0; j < issued_slots; j++) begin
      bits = slot_fail_bits(j);
      if (bits == 8'h0) continue;
      tile = j % N_TILES;
      exp_ctx_of[tile] = merge_rule(exp_ctx_of[tile], j / (N_TILES * run_kind_beats), slot_beat(j),
                                    bits, bench_fail_skip);
      exp_fail_map[tile] = 1'b1;
    end
  endfunction

  // Every tile's context through the diagnosis window (at 64 tiles, the
  // failing tiles and every seventh other).
  task automatic check_all_contexts(input string name);
    ctx_t exp;
    for (int t = 0; t < N_TILES; t++) begin
      if (N_TILES > 16 && !exp_fail_map[t] && (t % 7) != 0) continue;
      exp = exp_ctx_of[t];
      wr(REG_DIAG_INDEX, 32'(t));
      expect_rd(REG_DIAG_CTX0, {exp.fail, 3'b000, exp.first_beat, exp.first_pattern}, $sformatf(
                "%s: tile %0d DIAG_CTX0", name, t));
      expect_rd(REG_DIAG_CTX1, {exp.fail_count, exp.fail_union, exp.first_mask}, $sformatf(
                "%s: tile %0d DIAG_CTX1", name, t));
      expect_rd(REG_DIAG_CTX2, {31'h0, exp.first_valid}, $sformatf("%s: tile %0d DIAG_CTX2", name, t
                ));
    end
  endtask

  localparam int NO_ABORT = 99;

  // Options of the next fault run, cleared by it. bench_cmd_start: the CTRL
  // write at S + abort_delta is a START instead of an ABORT. A fetch fault,
  // set up by the caller on the pattern memory (ERR or a hung record) with
  // FETCH_TIMEOUT in bench_fetch_timeout: bench_fetch_at is the edge, relative
  // to S, that must sample the ERR or end the clock in which the pattern
  // bus's count reaches FETCH_TIMEOUT (bench_fetch_is_timeout), NO_ABORT for
  // none; bench_fetch_addr is the failing request's address.
  // bench_fixed_latency: a fixed read latency instead of a random one within
  // the bound.
  bit bench_cmd_start = 1'b0;
  // bench_cmd_soft_reset: the CTRL write is a SOFT_RESET instead of an ABORT.
  // bench_hold_record: a record the pattern memory holds back (-1: none),
  // answered so that the first slot of its beat issues bench_hold_clocks
  // clocks late (HOLD_FOREVER: not answered during the run); inward runs
  // with every tile active and a stop only.
  localparam int HOLD_FOREVER = 1 << 30;
  bit bench_cmd_soft_reset = 1'b0;
  int bench_hold_record = -1;
  int bench_hold_clocks = 0;
  int bench_fetch_at = NO_ABORT;
  bit bench_fetch_is_timeout = 1'b0;
  logic [31:0] bench_fetch_addr = 32'h0;
  int bench_fixed_latency = 0;
  // The last fault run's I0 and the stop edge S it could take (-1: none).
  longint last_i0 = 0;
  longint last_stop_edge = -1;

  // A run with the bench's faults (fault_*), RUN_MODE.STOP_ON_FAIL = stop_bit
  // and FAIL_SKIP = skip. The first failing slot k issues at If = I0 + k
  // (I0 = E0 + N + 1, no stall within the latency bound); the stop is taken
  // at S = If + 2 + TL if S is no later than the last slot's issue edge, and
  // the run ends at S + TL + 2 with RUN_CYCLES = N + k + 2 TL + 5. With
  // abort_delta the ABORT write is accepted so that the abort is taken at
  // Ax = S + abort_delta: at or before S it wins (aborted, cause 3, end
  // Ax + TL + 2), after S it is ignored. A fetch ERR or timeout at S - 1
  // aborts at S (cause 1 or 2); at S it only sets its error bit. mode_write:
  // RUN_MODE and FAIL_SKIP are rewritten right after START (the next run's
  // values only). slow: a fetch beyond the latency bound with STALL, every
  // tile active; If is then read from the strobe log and STALL_CYCLES =
  // S - I0 - issued slots.
  task automatic fault_run(input string name, input int patterns, input int beats,
                           input bit outward, input logic [63:0] mask, input bit stop_bit,
                           input logic [15:0] skip, input int abort_delta, input bit mode_write,
                           input bit slow);
    logic [31:0] base, exp_status, exp_error;
    longint i0, if_edge, stop_edge, cmd_edge, soft_ax, fetch_event, fetch_ax, ax, cut;
    longint end_edge, last_issue, accept, first_high, abort_limit;
    int slots, k, issued, stalls, exp_stalls, stall_before, cause, hold_slot;
    longint hold_t0, hold_resp;
    bit stopped, aborted, ignored, can_stop, fetch_abort, fetch_late, hold;
    string outcome;
    rec_t  rec;
    base = 32'h0000_D000;
    bench_stop_on_fail = stop_bit;
    bench_fail_skip = skip;
    program_run(base, patterns, beats, outward, mask, 1'b1);
    // Every injected beat compares all lanes, so it fails if its tile is active.
    for (int i = 0; i < fault_count; i++) begin
      rec = rec_t'(u_mem.read_word(base + 32'(4 * fault_record[i])));
      rec.mask = 8'hFF;
      u_mem.write_word(base + 32'(4 * fault_record[i]), rec);
    end
    if (slow) begin
      u_mem.latency_min = N_TILES;
      u_mem.latency_max = 3 * N_TILES;
      u_mem.stall_pct   = 50;
    end else if (bench_fixed_latency > 0) begin
      u_mem.latency_min = bench_fixed_latency;
      u_mem.latency_max = bench_fixed_latency;
      u_mem.stall_pct   = 0;
    end else begin
      u_mem.latency_min = 1;
      u_mem.latency_max = N_TILES - 2;
      u_mem.stall_pct   = 0;
    end
    pat_quiet_limit = int'(bench_fetch_timeout);
    pat_reach_edge = -1;
    pat_err_edge = -1;
    pat_fail_edge = -1;
    pat_cyc_after = -1;
    pat_req_after = 0;
    stall_before = ctl_stall_clocks;
    hold = (bench_hold_record >= 0);
    if (hold) begin
      u_mem.hang_en   = 1'b1;
      u_mem.hang_addr = base + 32'(4 * bench_hold_record);
    end
    start_run(base, patterns, beats, outward, mask);
    hold_slot = hold ? first_slot_of_record(bench_hold_record, beats, run_kind_beats) : 0;
    hold_t0   = start_edge + N_TILES + 1 + hold_slot;
    if (hold && bench_hold_clocks < HOLD_FOREVER)
      hold_release_edge = hold_t0 + bench_hold_clocks - 2;
    if (mode_write) begin
      wr(REG_RUN_MODE,
         (32'(outward) << RUN_MODE_OUTWARD) | (32'(!stop_bit) << RUN_MODE_STOP_ON_FAIL));
      wr(REG_FAIL_SKIP, 32'(skip ^ 16'h0001));
    end
    slots = N_TILES * patterns * run_kind_beats;
    i0 = start_edge + N_TILES + 1;
    last_issue = i0 + slots - 1;
    k = first_fail_slot(slots);
    if_edge = i0 + k;
    stop_edge = if_edge + 2 + TAM_LATENCY;
    cmd_edge = -1;
    if (abort_delta != NO_ABORT && k >= 0) begin
      cmd_edge = stop_edge + abort_delta;
      while (now_edge() < cmd_edge - 3) @(posedge clk);
      wr(REG_CTRL,
         32'h1 << (bench_cmd_start ? CTRL_START : bench_cmd_soft_reset ? CTRL_SOFT_RESET :
                   CTRL_ABORT));
      accept = u_host.burst_accept_edge[0];
      checks++;
      if (accept + 1 != cmd_edge)
        fail_now(
            $sformatf(
            "%s: bench timing, CTRL accepted at edge %0d, wanted %0d", name, accept, cmd_edge - 1));
    end
    wait_run_end(name);
    u_mem.latency_min = 1;
    u_mem.latency_max = N_TILES - 2;
    u_mem.stall_pct = 0;
    u_mem.err_en = 1'b0;
    u_mem.hang_en = 1'b0;
    hold_release_edge = -1;
    pat_quiet_limit = 0;
    check_strobes(name, slots, 1'b1, stalls);
    if (hold) begin
      // The issue edges follow from the held record's ACK on the pattern bus;
      // the bench checks that it came where the stall was meant to end.
      model_issue_edges(slots, i0);
      if (k >= 0) if_edge = model_issue_edge[k];
      stop_edge  = if_edge + 2 + TAM_LATENCY;
      last_issue = model_issue_edge[slots-1];
      hold_resp  = rec_resp_edge[bench_hold_record];
      checks++;
      if (bench_hold_clocks >= HOLD_FOREVER ? hold_resp >= 0 :
          hold_resp != hold_t0 + bench_hold_clocks - 1)
        fail_now($sformatf(
                 "%s: bench timing, held record %0d answered at edge %0d (its slot due at %0d, hold %0d clocks)",
                 name,
                 bench_hold_record,
                 hold_resp,
                 hold_t0,
                 bench_hold_clocks
                 ));
    end
    if (slow && k >= 0 && k < log_count) begin
      // Every tile active: strobe j is slot j.
      if_edge   = log_edge[k] - 1;
      stop_edge = if_edge + 2 + TAM_LATENCY;
    end
    // The fetch fault as the pattern bus shows it: the bench's placement is
    // checked, and its abort would be taken at the next edge.
    fetch_event = -1;
    fetch_ax = -1;
    if (bench_fetch_at != NO_ABORT && k >= 0) begin
      fetch_event = stop_edge + bench_fetch_at;
      fetch_ax = fetch_event + 1;
      checks++;
      if (bench_fetch_at > 0 && pat_fail_edge < 0 && pat_cyc_ring[fetch_event%PAT_RING] === 1'b0)
        $display(
            "NOTE: %s: CYC low in the clock ending at S + %0d: the %0s cannot be sampled there",
            name,
            bench_fetch_at,
            bench_fetch_is_timeout ? "timeout" : "ERR"
        );
      else if (pat_fail_edge != fetch_event ||
          (bench_fetch_is_timeout ? pat_reach_edge : pat_err_edge) != fetch_event)
        fail_now($sformatf(
                 "%s: bench timing, the pattern bus shows ERR at edge %0d and the count at the limit at %0d, wanted %0s at S %0d = %0d",
                 name,
                 pat_err_edge,
                 pat_reach_edge,
                 bench_fetch_is_timeout ? "the limit" : "ERR",
                 bench_fetch_at,
                 fetch_event
                 ));
    end
    soft_ax = (cmd_edge >= 0 && !bench_cmd_start) ? cmd_edge : -1;
    can_stop = stop_bit && k >= 0 && (stop_edge <= last_issue + (slow ? stalls : 0));
    // The earliest abort wins where it is taken at or before S (or the last
    // slot's issue edge when no stop is due); a later one is ignored.
    ax = soft_ax;
    fetch_abort = 1'b0;
    if (fetch_ax >= 0 && (ax < 0 || fetch_ax < ax)) begin
      ax = fetch_ax;
      fetch_abort = 1'b1;
    end
    abort_limit = can_stop ? stop_edge : last_issue + (slow ? stalls : 0);
    aborted = (ax >= 0) && (ax <= abort_limit);
    ignored = (ax >= 0) && !aborted;
    stopped = can_stop && !aborted;
    cause = !aborted ? CAUSE_NONE : !fetch_abort ? CAUSE_SOFTWARE :
        bench_fetch_is_timeout ? CAUSE_TIMEOUT : CAUSE_FETCH;
    cut = -1;
    if (aborted || stopped) begin
      cut = aborted ? ax : stop_edge;
      end_edge = cut + TAM_LATENCY + 2;
      issued = 0;
      if (hold) begin
        for (int j = 0; j < slots && j < LOG_MAX; j++) if (model_issue_edge[j] < cut) issued++;
        exp_stalls = int'(cut - i0) - issued;
      end else if (slow) begin
        for (int s = 0; s < log_count && s < LOG_MAX; s++) if (log_edge[s] <= cut) issued++;
        exp_stalls = int'(cut - i0) - issued;
      end else begin
        issued = int'(cut - i0);
        exp_stalls = 0;
      end
    end else begin
      issued = slots;
      exp_stalls = slow ? stalls : 0;
      end_edge = start_edge + slots + N_TILES + TAM_LATENCY + 3 + exp_stalls;
    end
    model_contexts(issued);
    checks++;
    if (log_count != count_active(issued))
      fail_now($sformatf(
               "%s: %0d strobes, expected %0d (slots issued before the end)",
               name,
               log_count,
               count_active(
                   issued
               )
               ));
    if (irq_rise_edge != end_edge)
      fail_now($sformatf(
               "%s: run end (irq_o) at edge %0d, expected %0d (first failing slot %0d)",
               name,
               irq_rise_edge,
               end_edge,
               k
               ));
    if (hold) begin
      // Every tile active: strobe j is slot j, sampled the edge after it issued.
      for (int j = 0; j < issued && j < log_count && j < LOG_MAX; j++) begin
        checks++;
        if (log_edge[j] != model_issue_edge[j] + 1) begin
          fail_now($sformatf(
                   "%s: slot %0d strobed at edge %0d, expected %0d (held record %0d)",
                   name,
                   j,
                   log_edge[j],
                   model_issue_edge[j] + 1,
                   bench_hold_record
                   ));
          break;
        end
      end
    end
    if (stopped && !slow) begin
      checks++;
      // Stall clocks before If add to the stop's run time; later ones do not.
      if (end_edge - start_edge != longint'(N_TILES + k + 2 * TAM_LATENCY + 5) +
          (hold ? if_edge - (i0 + k) : 0))
        fail_now($sformatf("%s: bench: stop end edge off the formula", name));
      if (end_edge != if_edge + 2 * TAM_LATENCY + 4)
        fail_now($sformatf("%s: bench: stop end edge not If + 2 TL + 4", name));
    end
    // A fetch ERR or timeout at the stop or abort edge or earlier sets its
    // bit and FAIL_ADDR; one after it (S + 1, while CYC may still be high)
    // is ignored like a later response (an assumption of the test plan).
    fetch_late = (fetch_event >= 0) && (aborted || stopped) && (fetch_event > cut);
    exp_error  = 32'h0;
    if (fetch_event >= 0 && !fetch_late)
      exp_error[bench_fetch_is_timeout?ERR_TIMEOUT : ERR_FETCH] = 1'b1;
    if (cmd_edge >= 0 && bench_cmd_start) exp_error[ERR_START_BUSY] = 1'b1;
    exp_status = 32'h0;
    exp_status[STATUS_RUN_END] = 1'b1;
    exp_status[STATUS_STOPPED] = stopped;
    exp_status[STATUS_ABORTED] = aborted;
    exp_status[STATUS_CAUSE_LSB+:2] = 2'(cause);
    exp_status[STATUS_ANY_FAIL] = (exp_fail_map != 0);
    expect_rd(REG_STATUS, exp_status, $sformatf("%s: STATUS", name));
    expect_rd(REG_ERROR, exp_error, $sformatf("%s: ERROR", name));
    expect_rd(REG_IRQ_STATUS, (32'h1 << IRQ_DONE) | (32'(exp_error != 0) << IRQ_ERROR), $sformatf(
              "%s: IRQ_STATUS", name));
    // FAIL_ADDR: cleared by START; the failing request's address wherever
    // its error bit is set (a fetch abort, or an ERR or timeout at S that
    // the stop made too late to abort); 0 for one after the stop edge.
    if (fetch_event < 0 || fetch_late)
      expect_rd(REG_FAIL_ADDR, 32'h0, $sformatf("%s: FAIL_ADDR", name));
    else expect_rd(REG_FAIL_ADDR, bench_fetch_addr, $sformatf("%s: FAIL_ADDR", name));
    expect_rd(REG_RUN_CYCLES, 32'(end_edge - start_edge), $sformatf("%s: RUN_CYCLES", name));
    expect_rd(REG_STALL_CYCLES, 32'(exp_stalls), $sformatf("%s: STALL_CYCLES", name));
    expect_rd(REG_ACTIVE_MAP0, run_mask[31:0], $sformatf("%s: ACTIVE_MAP0", name));
    expect_rd(REG_ACTIVE_MAP1, run_mask[63:32], $sformatf("%s: ACTIVE_MAP1", name));
    expect_rd(REG_FAIL_MAP0, exp_fail_map[31:0], $sformatf("%s: FAIL_MAP0", name));
    expect_rd(REG_FAIL_MAP1, exp_fail_map[63:32], $sformatf("%s: FAIL_MAP1", name));
    expect_rd(REG_DONE_MAP0, (stopped || aborted) ? 32'h0 : run_mask[31:0], $sformatf(
              "%s: DONE_MAP0", name));
    expect_rd(REG_DONE_MAP1, (stopped || aborted) ? 32'h0 : run_mask[63:32], $sformatf(
              "%s: DONE_MAP1", name));
    expect_rd(REG_ABORT_MAP0, aborted ? run_mask[31:0] : 32'h0, $sformatf("%s: ABORT_MAP0", name));
    expect_rd(REG_ABORT_MAP1, aborted ? run_mask[63:32] : 32'h0, $sformatf("%s: ABORT_MAP1", name));
    expect_rd(REG_STOP_MAP0, stopped ? run_mask[31:0] : 32'h0, $sformatf("%s: STOP_MAP0", name));
    expect_rd(REG_STOP_MAP1, stopped ? run_mask[63:32] : 32'h0, $sformatf("%s: STOP_MAP1", name));
    checks++;
    if (ctl_stall_clocks != stall_before + 1 || ctl_stall_last_edge != end_edge + 1)
      fail_now($sformatf(
               "%s: ctl_stall_o high %0d clocks over the run, last in the clock ending at %0d; expected once, at %0d",
               name,
               ctl_stall_clocks - stall_before,
               ctl_stall_last_edge,
               end_edge + 1
               ));
    if (stopped || aborted) begin
      // The sequencer's fetch stop pulse is registered at the stop or abort
      // edge: CYC is high at most in the clock ending at cut + 1, low from
      // the clock ending at cut + 2 on, and no request is accepted after
      // cut + 1.
      first_high = -1;
      for (longint e = cut + 2; e < now_edge() && e < cut + PAT_RING; e++)
      if (first_high < 0 && pat_cyc_ring[e%PAT_RING] !== 1'b0) first_high = e;
      checks++;
      if (first_high >= 0)
        fail_now($sformatf(
                 "%s: pattern CYC high in the clock ending at %0s + %0d (%0s edge %0d); expected low from %0s + 2 on",
                 name,
                 stopped ? "S" : "Ax",
                 first_high - cut,
                 stopped ? "stop" : "abort",
                 cut,
                 stopped ? "S" : "Ax"
                 ));
      if (pat_last_accept > cut + 1)
        fail_now($sformatf(
                 "%s: pattern request accepted at edge %0d, later than %0s + 1 (%0s edge %0d)",
                 name,
                 pat_last_accept,
                 stopped ? "S" : "Ax",
                 stopped ? "stop" : "abort",
                 cut
                 ));
    end
    if (aborted && fetch_abort) begin
      checks++;
      if (pat_cyc_after != 0)
        fail_now($sformatf(
                 "%s: CYC not dropped in the clock after the %0s",
                 name,
                 bench_fetch_is_timeout ? "timeout count" : "ERR"
                 ));
      if (pat_req_after != 0)
        fail_now($sformatf("%s: %0d requests after the fetch abort", name, pat_req_after));
    end
    if (pat_cyc !== 1'b0) fail_now($sformatf("%s: pattern CYC high after the run", name));
    if (u_mem.violation_count != 0) fail_now($sformatf("%s: pattern bus violations", name));
    if (cmd_edge >= 0 && bench_cmd_soft_reset) begin
      // The soft reset's WRSTN waits for the run's end edge, so that every
      // slot in flight is sampled in INTEST; then WRSTN_CLOCKS clocks low,
      // starting with the pulse to the serial unit in one of the two clocks
      // after the end edge.
      checks++;
      if (wrstn_low_clocks != WRSTN_CLOCKS ||
          wrstn_last_low - wrstn_first_low != WRSTN_CLOCKS - 1 ||
          wrstn_first_low < end_edge + 2 || wrstn_first_low > end_edge + 3)
        fail_now($sformatf(
                 "%s: WRSTN low %0d clocks, from the clock ending at %0d to %0d; expected %0d clocks from end edge %0d + 2 or + 3",
                 name,
                 wrstn_low_clocks,
                 wrstn_first_low,
                 wrstn_last_low,
                 WRSTN_CLOCKS,
                 end_edge
                 ));
    end
    check_all_contexts(name);
    if (aborted) outcome = $sformatf("aborted (cause %0d)", cause);
    else if (stopped) outcome = ignored ? "stopped, abort ignored" : "stopped";
    else outcome = ignored ? "abort ignored, completed" : "completed";
    $display("NOTE: %s: first failing slot %0d, %0s, %0d slots issued, %0d clocks", name, k,
             outcome, issued, end_edge - start_edge);
    if (stopped && !slow && !hold && abort_delta == NO_ABORT && fetch_event < 0)
      $display(
          "FIGURE: %s_stop_cycles_n%0d_tl%0d = %0d (N + k + 2 TL + 5 = %0d)",
          name,
          N_TILES,
          TAM_LATENCY,
          end_edge - start_edge,
          N_TILES + k + 2 * TAM_LATENCY + 5
      );
    last_i0 = i0;
    last_stop_edge = can_stop ? stop_edge : -1;
    fault_count = 0;
    bench_stop_on_fail = 1'b0;
    bench_fail_skip = 16'h0;
    bench_fetch_timeout = 16'h0;
    bench_cmd_start = 1'b0;
    bench_cmd_soft_reset = 1'b0;
    bench_hold_record = -1;
    bench_hold_clocks = 0;
    bench_fetch_at = NO_ABORT;
    bench_fetch_is_timeout = 1'b0;
    bench_fixed_latency = 0;
  endtask

  // One failing beat: tile, record, bits.
  task automatic add_fault(input int tile, input int record, input logic [TAM_W-1:0] bits);
    fault_tile[fault_count]   = tile;
    fault_record[fault_count] = record;
    fault_bits[fault_count]   = bits;
    fault_count++;
  endtask

  // A failing beat at inward slot j, which must be a shift slot.
  task automatic add_fault_at_slot(input string name, input int slot, input int beats,
                                   input int kind_beats, input logic [TAM_W-1:0] bits);
    checks++;
    if (slot < 0 || (slot / N_TILES) % kind_beats >= beats)
      fail_now($sformatf("%s: bench, slot %0d is not a shift slot", name, slot));
    add_fault(slot % N_TILES, record_of_slot(slot, beats, kind_beats), bits);
  endtask

  // Tile and record of slot j in a run of beats shift beats (kind_beats per
  // pattern), for placing a fault at a chosen slot.
  function automatic int record_of_slot(input int j, input int beats, input int kind_beats);
    return (j / (N_TILES * kind_beats)) * beats + (j / N_TILES) % kind_beats;
  endfunction

  // First slot (index in the run) of record r, inward.
  function automatic int first_slot_of_record(input int record, input int beats,
                                              input int kind_beats);
    return ((record / beats) * kind_beats + record % beats) * N_TILES;
  endfunction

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
    expect_rd(REG_STOP_MAP0, 32'h0, $sformatf("%s: STOP_MAP0", name));
    expect_rd(REG_STOP_MAP1, 32'h0, $sformatf("%s: STOP_MAP1", name));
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
    expect_rd(REG_FAIL_SKIP, 32'h0, $sformatf("%s: FAIL_SKIP", name));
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
    expect_rd(REG_DIAG_CTX2, 32'h0, $sformatf("%s: DIAG_CTX2", name));
    expect_rd(REG_SER_CMD, 32'h0, $sformatf("%s: SER_CMD", name));
    expect_rd(REG_SER_DIN, 32'h0, $sformatf("%s: SER_DIN", name));
    expect_rd(REG_SER_DOUT, 32'h0, $sformatf("%s: SER_DOUT", name));
    expect_rd(REG_WSC_SEL, 32'h0, $sformatf("%s: WSC_SEL", name));
    expect_rd(REG_STOP_MAP0, 32'h0, $sformatf("%s: STOP_MAP0", name));
    expect_rd(REG_STOP_MAP1, 32'h0, $sformatf("%s: STOP_MAP1", name));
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
    pin_reset_now(name, reset_clocks);
  endtask

  // The same from the current negative edge.
  task automatic pin_reset_now(input string name, input int reset_clocks);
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

  // A stop with a fetch ERR sampled at S - shift, at a fixed read latency.
  // A fault-free probe run logs the edge that samples each record's ACK; the
  // first failing slot is then placed so that a record needed only after S
  // has its ERR sampled at S - 1 (the abort is taken at S and wins: cause 1),
  // at S (the stop stands, FETCH_ERR and FAIL_ADDR are still set) or at
  // S + 1 (after the stop: ignored).
  task automatic stop_err_run(input int shift, input int patterns, input int beats,
                              input int kind_beats, input logic [63:0] mask);
    int lat, found, k_err;
    string tag, probe_tag;
    // The probe names of S - 1 and S keep their earlier form.
    if (shift > 0) begin
      tag = "sm1";
      probe_tag = "1";
    end else if (shift == 0) begin
      tag = "s";
      probe_tag = "0";
    end else begin
      tag = "sp1";
      probe_tag = "p1";
    end
    found = -1;
    k_err = -1;
    lat   = 1;
    for (int attempt = 0; attempt < 3 && found < 0; attempt++) begin
      lat = (attempt == 0) ? N_TILES / 2 : (attempt == 1) ? 1 : N_TILES - 2;
      bench_fixed_latency = lat;
      fault_run($sformatf("stop_err_probe_%0s_lat%0d", probe_tag, lat), patterns, beats, 1'b0, mask,
                1'b1, 16'h0, NO_ABORT, 1'b0, 1'b0);
      for (int r = 4; r < patterns * beats && found < 0; r++) begin
        int k_try;
        if (rec_resp_edge[r] < 0) continue;
        k_try = int'(rec_resp_edge[r] - last_i0) + shift - 2 - TAM_LATENCY;
        if (k_try < 0 || (k_try / N_TILES) % kind_beats >= beats) continue;
        if (first_slot_of_record(r, beats, kind_beats) < k_try + 2 + TAM_LATENCY) continue;
        found = r;
        k_err = k_try;
      end
    end
    checks++;
    if (found < 0) begin
      fail_now($sformatf("stop with ERR at S - %0d: bench found no record to place", shift));
    end else begin
      add_fault(k_err % N_TILES, record_of_slot(k_err, beats, kind_beats), TAM_W'(LANES));
      u_mem.err_en = 1'b1;
      u_mem.err_addr = 32'h0000_D000 + 32'(4 * found);
      bench_fetch_at = -shift;
      bench_fetch_is_timeout = 1'b0;
      bench_fetch_addr = 32'h0000_D000 + 32'(4 * found);
      bench_fixed_latency = lat;
      fault_run($sformatf("stop_err_at_%0s", tag), patterns, beats, 1'b0, mask, 1'b1, 16'h0,
                NO_ABORT, 1'b0, 1'b0);
    end
  endtask

  // Pin reset in a stopped run's drain: the failing compare at slot
  // fail_slot stops the run at S (no stall within the latency bound); the
  // reset is asserted in the clock ending at S + reset_at (1 to TL + 2, so
  // before the end edge S + TL + 2). Up to the reset the strobes are those of
  // the slots issued before S and CYC is low from the clock ending at S + 2;
  // then every register reads its reset value and the engine stays idle.
  task automatic stop_pin_reset_run(input string name, input int patterns, input int beats,
                                    input int fail_slot, input int reset_at);
    logic [31:0] base;
    longint i0, stop_edge;
    int slots, k, stalls, kind_beats;
    logic [63:0] every_tile;
    rec_t rec;
    base = 32'h0000_D000;
    kind_beats = beats + 1;
    every_tile = (N_TILES >= 64) ? {64{1'b1}} : ((64'd1 << N_TILES) - 64'd1);
    add_fault(fail_slot % N_TILES, record_of_slot(fail_slot, beats, kind_beats), TAM_W'(LANES));
    // A second failing tile in the drain, so that the maps are not empty.
    add_fault((fail_slot + 1) % N_TILES, record_of_slot(fail_slot + 1, beats, kind_beats),
              TAM_W'(1));
    bench_stop_on_fail = 1'b1;
    bench_fail_skip = 16'h0;
    program_run(base, patterns, beats, 1'b0, every_tile, 1'b1);
    for (int i = 0; i < fault_count; i++) begin
      rec = rec_t'(u_mem.read_word(base + 32'(4 * fault_record[i])));
      rec.mask = 8'hFF;
      u_mem.write_word(base + 32'(4 * fault_record[i]), rec);
    end
    wr(REG_IRQ_EN, 32'h3);
    wr(REG_DIAG_INDEX, 32'(fail_slot % N_TILES));
    u_mem.latency_min = 1;
    u_mem.latency_max = N_TILES - 2;
    u_mem.stall_pct   = 0;
    start_run(base, patterns, beats, 1'b0, every_tile);
    slots = N_TILES * patterns * kind_beats;
    k = first_fail_slot(slots);
    i0 = start_edge + N_TILES + 1;
    stop_edge = i0 + k + 2 + TAM_LATENCY;
    checks++;
    if (k != fail_slot || stop_edge > i0 + slots - 1)
      fail_now($sformatf(
               "%s: bench, first failing slot %0d, wanted %0d before the last", name, k, fail_slot
               ));
    while (now_edge() < stop_edge + reset_at - 1) @(posedge clk);
    @(negedge clk);
    // In the clock ending at S + reset_at, just before the reset.
    checks++;
    for (int t = 0; t < N_TILES; t++)
      if (wpc[t] !== 3'b000)
        fail_now($sformatf(
                 "%s: strobe to tile %0d in the clock ending at S + %0d", name, t, reset_at));
    if (reset_at >= 2 && pat_cyc !== 1'b0)
      fail_now($sformatf("%s: pattern CYC high in the clock ending at S + %0d", name, reset_at));
    if (irq_rise_edge >= 0) fail_now($sformatf("%s: the run ended before the reset", name));
    check_strobes(name, slots, 1'b1, stalls);
    if (log_count != count_active(int'(stop_edge - i0)) || stalls != 0)
      fail_now($sformatf(
               "%s: %0d strobes and %0d lost slots before the reset, expected %0d and 0",
               name,
               log_count,
               stalls,
               count_active(
                   int'(stop_edge - i0)
               )
               ));
    pin_reset_now(name, 2);
    check_reset_values(name);
    fault_count = 0;
    bench_stop_on_fail = 1'b0;
    $display("NOTE: %s: stop edge %0d, pin reset in the clock ending at S + %0d", name, stop_edge,
             reset_at);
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
      logic [31:0] fail_map;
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
      // Tile 1's first failing compare waits for a record whose random mask
      // compares a lane, which at TAM_W 1 can take several beats.
      do begin
        clocks(N_TILES);
        rd(REG_STALL_CYCLES, stall_cycles);
        rd(REG_FAIL_MAP0, fail_map);
        polls++;
      end while ((stall_cycles == 0 || log_count < 3 * N_TILES || fail_map == 32'h0) &&
                 polls < 200);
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

    // 9. Stop on fail (RUN_MODE.STOP_ON_FAIL): the first failing compare at
    //    the run's first slot, at its last shift slot, at the latest slot that
    //    still stops, in the middle with failing tiles in and after the drain,
    //    with FAIL_SKIP 1, behind an inactive failing tile, outward, with an
    //    abort one clock before, in the stop's clock and in every clock of the
    //    drain, with the bit changed during the run, with a slow fetch, at
    //    four more slots, with START in the drain and with a fetch ERR or
    //    timeout at S - 1 and S; then fault-free runs with the bit set take
    //    exactly the normal time.
    begin
      localparam int SB = 5;  // shift beats
      localparam int KB = SB + 1;  // beats of an inward pattern
      // Patterns: two at 64 tiles, to keep the run short.
      localparam int PC = (N_TILES > 16) ? 2 : 3;
      logic [TAM_W-1:0] all_lanes;
      int total, slot, tile, mid_slot;
      all_lanes = TAM_W'(LANES);
      total = N_TILES * PC * KB;
      mid_slot = N_TILES * (KB + 1) + 1;
      add_fault(0, 0, all_lanes);
      fault_run("stop_first_slot", PC, SB, 1'b0, all_tiles, 1'b1, 16'h0, NO_ABORT, 1'b0, 1'b0);
      // Tile N-1 in the last shift beat: at N_TILES = 4 with TAM_LATENCY = 3
      // the stop edge falls after the last slot's issue edge, so no stop.
      add_fault(N_TILES - 1, PC * SB - 1, TAM_W'(1));
      fault_run("stop_last_shift", PC, SB, 1'b0, all_tiles, 1'b1, 16'h0, NO_ABORT, 1'b0, 1'b0);
      // S at the last slot's issue edge exactly (that slot does not issue):
      // possible where slot total - TL - 3 is a shift slot (N <= TL + 2).
      slot = total - TAM_LATENCY - 3;
      if ((slot / N_TILES) % KB < SB) begin
        add_fault(slot % N_TILES, record_of_slot(slot, SB, KB), all_lanes);
        fault_run("stop_at_last_issue", PC, SB, 1'b0, all_tiles, 1'b1, 16'h0, NO_ABORT, 1'b0, 1'b0);
      end
      // Pattern 1, beat 1, tile 1; the last drained slot (issued at S - 1)
      // fails too, and the first slot not issued would.
      slot = N_TILES * (KB + 1) + 1;
      for (int skip = 0; skip < 2; skip++) begin
        add_fault(1, record_of_slot(slot, SB, KB), all_lanes);
        add_fault((slot + TAM_LATENCY + 1) % N_TILES, record_of_slot(slot + TAM_LATENCY + 1, SB, KB
                  ), TAM_W'(1));
        add_fault((slot + TAM_LATENCY + 2) % N_TILES, record_of_slot(slot + TAM_LATENCY + 2, SB, KB
                  ), TAM_W'(1) << (TAM_W - 1));
        fault_run($sformatf("stop_mid_drain_skip%0d", skip), PC, SB, 1'b0, all_tiles, 1'b1,
                  16'(skip), NO_ABORT, 1'b0, 1'b0);
      end
      // Tile 0 is inactive: its failing beat is no compare.
      add_fault(0, 0, all_lanes);
      add_fault(N_TILES / 2, 7, all_lanes);
      fault_run("stop_partial_mask", PC, SB, 1'b0, some_tiles, 1'b1, 16'h0, NO_ABORT, 1'b0, 1'b0);
      // Outward: pattern 1, last shift beat.
      add_fault(N_TILES / 2, 4 + 3, all_lanes);
      fault_run("stop_outward", 2, 4, 1'b1, all_tiles, 1'b1, 16'h0, NO_ABORT, 1'b0, 1'b0);
      // An abort taken at S - 1 or S wins; one taken later, at S + 1 up to
      // the end edge S + TL + 2, is ignored.
      for (int delta = -1; delta <= TAM_LATENCY + 2; delta++) begin
        add_fault(1, record_of_slot(slot, SB, KB), all_lanes);
        add_fault((slot + TAM_LATENCY + 1) % N_TILES, record_of_slot(slot + TAM_LATENCY + 1, SB, KB
                  ), TAM_W'(1));
        fault_run($sformatf(
                  "stop_abort_at_s%0s%0d", (delta < 0) ? "m" : "p", (delta < 0) ? -delta : delta),
                  PC, SB, 1'b0, all_tiles, 1'b1, 16'h0, delta, 1'b0, 1'b0);
      end
      // RUN_MODE written during the run takes effect at the next START only.
      add_fault(2, 6, all_lanes);
      fault_run("stop_bit_set_during_run", PC, SB, 1'b0, all_tiles, 1'b0, 16'h0, NO_ABORT, 1'b1,
                1'b0);
      add_fault(2, 6, all_lanes);
      fault_run("stop_bit_cleared_during_run", PC, SB, 1'b0, all_tiles, 1'b1, 16'h0, NO_ABORT, 1'b1,
                1'b0);
      // A slow fetch: lost slots before the stop count in STALL_CYCLES.
      add_fault(N_TILES / 2, 8, all_lanes);
      fault_run("stop_slow_fetch", PC, SB, 1'b0, all_tiles, 1'b1, 16'h0, NO_ABORT, 1'b0, 1'b1);
      // More first failing slots: the last tile of the first beat, the last
      // shift slot before a capture beat (the drained slots are captures),
      // the first slot of the second pattern and tile 0 in the last
      // pattern's last shift beat.
      for (int i = 0; i < 4; i++) begin
        slot = (i == 0) ? N_TILES - 1 : (i == 1) ? N_TILES * SB - 1 : (i == 2) ? N_TILES * KB :
            N_TILES * KB * (PC - 1) + N_TILES * (SB - 1);
        add_fault(slot % N_TILES, record_of_slot(slot, SB, KB), all_lanes);
        fault_run($sformatf("stop_slot_%0d", slot), PC, SB, 1'b0, all_tiles, 1'b1, 16'h0, NO_ABORT,
                  1'b0, 1'b0);
      end
      // START in the stop's clock and during the drain: refused with
      // START_BUSY, the run ends stopped all the same.
      for (int delta = 0; delta <= TAM_LATENCY + 1; delta++) begin
        add_fault(1, record_of_slot(mid_slot, SB, KB), all_lanes);
        bench_cmd_start = 1'b1;
        fault_run($sformatf("stop_start_at_sp%0d", delta), PC, SB, 1'b0, all_tiles, 1'b1, 16'h0,
                  delta, 1'b0, 1'b0);
      end
      // Fetch ERR and timeout around the stop edge, at a fixed read latency.
      // A fault-free probe run logs the edge that samples each record's ACK;
      // the first failing slot is then placed so that a record needed only
      // after S has its ERR sampled at S - 1 (the abort is taken at S and
      // wins: cause 1) or at S (the stop stands, FETCH_ERR is still set).
      for (int shift = 0; shift < 2; shift++) stop_err_run(shift, PC, SB, KB, all_tiles);
      // Timeout: the newest record requested at least three clocks before S
      // (first failing slot mid_slot) and needed only after it never answers.
      // A run with the timeout off stops as usual and gives the pattern bus's
      // count of clocks without a response in the clocks ending at S - 1 and
      // S; FETCH_TIMEOUT set to the first aborts at S (cause 2), set to the
      // second lets the stop stand with FETCH_TIMEOUT set.
      begin
        int lat, hang_rec, quiet_s, quiet_s1, quiet_sp1;
        longint stop_rel;
        lat = N_TILES / 2;
        bench_fixed_latency = lat;
        fault_run("stop_hang_probe", PC, SB, 1'b0, all_tiles, 1'b1, 16'h0, NO_ABORT, 1'b0, 1'b0);
        stop_rel = mid_slot + 2 + TAM_LATENCY;
        hang_rec = -1;
        for (int r = 0; r < PC * SB; r++)
        if (rec_accept_edge[r] >= 0 && rec_accept_edge[r] - last_i0 <= stop_rel - 3 &&
            first_slot_of_record(
                r, SB, KB
            ) >= stop_rel)
          hang_rec = r;
        checks++;
        if (hang_rec < 0) begin
          fail_now("stop with a timeout: bench found no record to hang");
        end else begin
          add_fault(1, record_of_slot(mid_slot, SB, KB), all_lanes);
          u_mem.hang_en = 1'b1;
          u_mem.hang_addr = 32'h0000_D000 + 32'(4 * hang_rec);
          bench_fixed_latency = lat;
          fault_run("stop_hung_fetch", PC, SB, 1'b0, all_tiles, 1'b1, 16'h0, NO_ABORT, 1'b0, 1'b0);
          quiet_s   = pat_quiet_ring[last_stop_edge%PAT_RING];
          quiet_s1  = pat_quiet_ring[(last_stop_edge-1)%PAT_RING];
          quiet_sp1 = pat_quiet_ring[(last_stop_edge+1)%PAT_RING];
          checks++;
          if (last_stop_edge < 0 || quiet_s1 < 1 || quiet_s != quiet_s1 + 1) begin
            fail_now(
                $sformatf(
                "stop with a timeout: bench, count %0d and %0d at S - 1 and S", quiet_s1, quiet_s));
          end else begin
            for (int shift = 0; shift < 2; shift++) begin
              add_fault(1, record_of_slot(mid_slot, SB, KB), all_lanes);
              u_mem.hang_en = 1'b1;
              u_mem.hang_addr = 32'h0000_D000 + 32'(4 * hang_rec);
              bench_fetch_timeout = 16'(shift ? quiet_s1 : quiet_s);
              bench_fetch_at = -shift;
              bench_fetch_is_timeout = 1'b1;
              bench_fetch_addr = 32'h0000_D000 + 32'(4 * hang_rec);
              bench_fixed_latency = lat;
              fault_run(shift ? "stop_timeout_at_sm1" : "stop_timeout_at_s", PC, SB, 1'b0,
                        all_tiles, 1'b1, 16'h0, NO_ABORT, 1'b0, 1'b0);
            end
            // Set one or two beyond the count at S, the limit is reached in
            // the clock ending at S + 1 (CYC may still be high there) or
            // would be at S + 2 (CYC low): after the stop, so ignored like a
            // later response, no error bit and FAIL_ADDR 0, the run stopped.
            // In the hung run the count at S + 1 is one more than at S
            // exactly when CYC is high there with no response.
            checks++;
            if (quiet_sp1 != 0 && quiet_sp1 != quiet_s + 1)
              fail_now(
                  $sformatf(
                  "stop with a timeout: bench, count %0d at S and %0d at S + 1", quiet_s, quiet_sp1
                  ));
            for (int delta = 1; delta <= 2; delta++) begin
              add_fault(1, record_of_slot(mid_slot, SB, KB), all_lanes);
              u_mem.hang_en = 1'b1;
              u_mem.hang_addr = 32'h0000_D000 + 32'(4 * hang_rec);
              bench_fetch_timeout = 16'(quiet_s + delta);
              bench_fetch_at = delta;
              bench_fetch_is_timeout = 1'b1;
              bench_fetch_addr = 32'h0000_D000 + 32'(4 * hang_rec);
              bench_fixed_latency = lat;
              fault_run($sformatf("stop_timeout_at_sp%0d", delta), PC, SB, 1'b0, all_tiles, 1'b1,
                        16'h0, NO_ABORT, 1'b0, 1'b0);
            end
          end
        end
      end
      // No failing compare: the bit changes nothing.
      u_mem.latency_min  = N_TILES - 2;
      u_mem.latency_max  = N_TILES - 2;
      bench_stop_on_fail = 1'b1;
      full_run("no_fail_stop_bit", 32'h0000_E000, PC, SB, 1'b0, all_tiles, 1'b1, 1'b1);
      bench_stop_on_fail = 1'b1;
      full_run("no_fail_stop_bit_outward", 32'h0000_E800, 2, 4, 1'b1, some_tiles, 1'b1, 1'b1);
      // And with a slow fetch: the normal time plus STALL_CYCLES.
      u_mem.latency_min  = N_TILES;
      u_mem.latency_max  = 3 * N_TILES;
      u_mem.stall_pct    = 60;
      bench_stop_on_fail = 1'b1;
      full_run("no_fail_stop_bit_slow", 32'h0000_F000, PC, SB, 1'b0, all_tiles, 1'b0, 1'b0);
      u_mem.stall_pct    = 0;
      bench_stop_on_fail = 1'b0;
      u_mem.latency_min  = 1;
      u_mem.latency_max  = N_TILES - 2;
    end

    // 10. Fail walk through the engine: tile N-2 fails in four beats, tile 1
    //     in two; reruns with FAIL_SKIP = 0 to 5 record each fail in turn,
    //     then nothing, with the count and union unchanged; then FAIL_SKIP
    //     0xFFFF.
    for (int skip = 0; skip <= 5; skip++) begin
      // At 64 tiles FAIL_SKIP 0, 1, 2 and 5 only, to keep the run short.
      if (N_TILES > 16 && (skip == 3 || skip == 4)) continue;
      add_fault(N_TILES - 2, 1, TAM_W'(1));
      add_fault(N_TILES - 2, 4, TAM_W'(LANES));
      add_fault(N_TILES - 2, 9, TAM_W'(1) << (TAM_W - 1));
      add_fault(N_TILES - 2, 14, TAM_W'(LANES));
      add_fault(1, 3, TAM_W'(LANES));
      add_fault(1, 10, TAM_W'(1));
      fault_run($sformatf("fail_walk_skip%0d", skip), 3, 5, 1'b0, all_tiles, 1'b0, 16'(skip),
                NO_ABORT, 1'b0, 1'b0);
    end
    // FAIL_SKIP = 0xFFFF: nothing recorded, first_valid 0, count and union
    // as before.
    add_fault(N_TILES - 2, 1, TAM_W'(1));
    add_fault(N_TILES - 2, 4, TAM_W'(LANES));
    add_fault(1, 3, TAM_W'(LANES));
    fault_run("fail_walk_skip_ffff", 3, 5, 1'b0, all_tiles, 1'b0, 16'hFFFF, NO_ABORT, 1'b0, 1'b0);

    // 11. Random failing beats (up to MAX_FAULTS, on random tiles and
    //     records, back-to-back visits of a tile among them), random
    //     FAIL_SKIP, tile mask and stop bit, inward and outward: every
    //     context, map and the end against the model.
    for (int run = 0; run < ((N_TILES > 16) ? 4 : 6); run++) begin
      int beats, patterns, tile0;
      bit outward;
      outward = run[0];
      patterns = 2 + $urandom_range(1);
      beats = 2 + $urandom_range(3);
      tile0 = $urandom_range(N_TILES - 1);
      for (int i = 0; i < MAX_FAULTS; i++) begin
        int first, records;
        // Stopping runs fail late in the run only, so that they stop late.
        records = patterns * beats;
        first   = (run >= 3) ? records / 2 : 0;
        // Half the faults on one tile in consecutive records.
        if (i < MAX_FAULTS / 2)
          add_fault(tile0, first + (i + run) % (records - first), TAM_W'($urandom));
        else
          add_fault($urandom_range(N_TILES - 1), first + $urandom_range(records - first - 1),
                    TAM_W'($urandom));
      end
      fault_run($sformatf("random_faults_%0d", run), patterns, beats, outward,
                run[1] ? some_tiles | (64'h1 << tile0) : all_tiles, run >= 3, 16'($urandom_range(2
                )), NO_ABORT, 1'b0, 1'b0);
    end

    // 12. Stop on fail around a stall of the issue stage (a record the
    //     pattern memory holds back): the stop edge S at the stall's first
    //     clock, inside it and at its last clock; one lost slot at each edge
    //     between If and S; a stall before If. Then a soft reset taken at S
    //     and in every clock of the drain, a pin reset in every clock of the
    //     drain (each followed by a stopped run), and, on request, a fetch
    //     ERR sampled at S + 1.
    begin
      localparam int SB = 5;  // shift beats
      localparam int KB = SB + 1;  // beats of an inward pattern
      localparam int PC = (N_TILES > 16) ? 2 : 3;
      localparam int HOLD_REC = SB + 2;  // pattern 1, shift beat 2
      logic [TAM_W-1:0] all_lanes;
      int hold_slot, mid_slot;
      string name;
      all_lanes = TAM_W'(LANES);
      hold_slot = first_slot_of_record(HOLD_REC, SB, KB);
      mid_slot  = N_TILES * (KB + 1) + 1;
      // S at the first clock of the stall, held for good or for that clock.
      for (int i = 0; i < 2; i++) begin
        name = i ? "stop_at_stall_start_1clk" : "stop_at_stall_start";
        add_fault_at_slot(name, hold_slot - TAM_LATENCY - 2, SB, KB, all_lanes);
        bench_hold_record = HOLD_REC;
        bench_hold_clocks = i ? 1 : HOLD_FOREVER;
        fault_run(name, PC, SB, 1'b0, all_tiles, 1'b1, 16'h0, NO_ABORT, 1'b0, 1'b0);
      end
      // A stall from If + 1 through S (held for good), and one whose last
      // clock is S (the held slot would issue at S + 1).
      for (int i = 0; i < 2; i++) begin
        name = i ? "stop_at_stall_end" : "stop_in_stall";
        add_fault_at_slot(name, hold_slot - 1, SB, KB, all_lanes);
        bench_hold_record = HOLD_REC;
        bench_hold_clocks = i ? TAM_LATENCY + 2 : HOLD_FOREVER;
        fault_run(name, PC, SB, 1'b0, all_tiles, 1'b1, 16'h0, NO_ABORT, 1'b0, 1'b0);
      end
      // One lost slot at If + 1 + m: STALL_CYCLES 1, S unchanged; at m = TL
      // the held slot's record comes just in time for S, where the stop wins.
      for (int m = 0; m <= TAM_LATENCY; m++) begin
        // At 64 tiles the first and the last edge only, to keep the run short.
        if (N_TILES > 16 && m != 0 && m != TAM_LATENCY) continue;
        name = $sformatf("stop_stall_after_if_m%0d", m);
        add_fault_at_slot(name, hold_slot - 1 - m, SB, KB, all_lanes);
        add_fault_at_slot(name, hold_slot + 1, SB, KB, TAM_W'(1));
        bench_hold_record = HOLD_REC;
        bench_hold_clocks = 1;
        fault_run(name, PC, SB, 1'b0, all_tiles, 1'b1, 16'h0, NO_ABORT, 1'b0, 1'b0);
      end
      // Three lost slots before If: they add to the stop's run time.
      add_fault_at_slot("stop_after_stall", hold_slot, SB, KB, all_lanes);
      bench_hold_record = HOLD_REC;
      bench_hold_clocks = 3;
      fault_run("stop_after_stall", PC, SB, 1'b0, all_tiles, 1'b1, 16'h0, NO_ABORT, 1'b0, 1'b0);
      // SOFT_RESET taken at S wins (aborted, cause 3); taken in any clock of
      // the drain it leaves the run stopped; WRSTN falls only after the end.
      for (int delta = 0; delta <= TAM_LATENCY + 2; delta++) begin
        // At 64 tiles S, S + 1 and the end edge only.
        if (N_TILES > 16 && delta > 1 && delta != TAM_LATENCY + 2) continue;
        name = $sformatf("stop_soft_reset_at_sp%0d", delta);
        add_fault_at_slot(name, mid_slot, SB, KB, all_lanes);
        add_fault_at_slot(name, mid_slot + TAM_LATENCY + 1, SB, KB, TAM_W'(1));
        bench_cmd_soft_reset = 1'b1;
        fault_run(name, PC, SB, 1'b0, all_tiles, 1'b1, 16'h0, delta, 1'b0, 1'b0);
      end
      // Pin reset in each clock of the drain, then a correct stopped run.
      for (int reset_at = 1; reset_at <= TAM_LATENCY + 2; reset_at++) begin
        // At 64 tiles the drain's first and last clocks only.
        if (N_TILES > 16 && reset_at != 1 && reset_at != TAM_LATENCY + 2) continue;
        stop_pin_reset_run($sformatf("stop_pin_reset_sp%0d", reset_at), PC, SB, mid_slot, reset_at);
        name = $sformatf("stop_after_pin_reset_sp%0d", reset_at);
        add_fault_at_slot(name, mid_slot, SB, KB, all_lanes);
        fault_run(name, PC, SB, 1'b0, all_tiles, 1'b1, 16'h0, NO_ABORT, 1'b0, 1'b0);
      end
      // A fetch ERR sampled at S + 1 comes after the stop and is ignored.
      stop_err_run(-1, PC, SB, KB, all_tiles);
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
