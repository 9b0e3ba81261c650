// Bound checker of herd_tam_seq: no issue outside the issue state or while
// stalled, round-robin order, every tile once in every N_TILES issues, stall
// and pop rules at shift-beat boundaries, busy and end pulse consistency, and
// the stop on fail: taken only on a failing compare, no issue after it, end
// TAM_LATENCY + 2 edges later.
module herd_tam_seq_sva
  import herd_tam_pkg::*;
#(
    parameter int unsigned N_TILES     = 16,
    parameter int unsigned TAM_LATENCY = 0,
    parameter int unsigned SEL_W       = $clog2(N_TILES)
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   regs_run_start_i,
    input logic                   regs_run_abort_i,
    input logic                   fetch_seq_valid_i,
    input logic                   fetch_err_i,
    input logic                   fetch_timeout_i,
    input logic                   chk_seq_fail_i,
    input logic                   seq_fetch_pop_o,
    input logic                   seq_fetch_stop_o,
    input slot_t                  seq_tam_issue_o,
    input logic       [      7:0] seq_tam_wpi_o,
    input logic                   seq_run_busy_o,
    input logic                   seq_run_end_o,
    input logic                   seq_run_aborted_o,
    input logic                   seq_run_stopped_o,
    input logic                   stop_on_fail_q,
    input logic                   stop_take,
    input logic                   st_idle,
    input logic                   st_prefill,
    input logic                   st_issue,
    input logic                   st_drain,
    input logic                   issue_stall,
    input logic                   abort_take,
    input logic                   run_last_issue,
    input logic       [SEL_W-1:0] slot_q,
    input beat_kind_e             kind_q
);

  localparam logic [TILE_IDX_W-1:0] TILE_LAST = TILE_IDX_W'(N_TILES - 1);
  localparam int unsigned CNT_W = $clog2(N_TILES + 1);

  logic                                  sva_issue;
  logic                                  sva_abort_req;
  logic                                  sva_issued_q;
  logic [TILE_IDX_W-1:0]                 sva_last_tile_q;
  logic [TILE_IDX_W-1:0]                 sva_next_tile;
  logic [           7:0]                 sva_last_wpi_q;
  logic [   N_TILES-1:0][TILE_IDX_W-1:0] sva_hist_q;
  logic [     CNT_W-1:0]                 sva_hist_cnt_q;
  logic                                  sva_dup;

  assign sva_issue     = seq_tam_issue_o.valid;
  assign sva_abort_req = fetch_err_i || fetch_timeout_i || regs_run_abort_i;
  assign sva_next_tile = (sva_last_tile_q == TILE_LAST) ? '0 : sva_last_tile_q + 1'b1;

  // Last issue of the run and the last N_TILES issued tiles, newest first.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_issued_q    <= 1'b0;
      sva_last_tile_q <= '0;
      sva_last_wpi_q  <= '0;
      sva_hist_q      <= '0;
      sva_hist_cnt_q  <= '0;
    end else if (regs_run_start_i) begin
      sva_issued_q   <= 1'b0;
      sva_hist_cnt_q <= '0;
    end else if (sva_issue) begin
      sva_issued_q    <= 1'b1;
      sva_last_tile_q <= seq_tam_issue_o.tile;
      sva_last_wpi_q  <= seq_tam_wpi_o;
      sva_hist_q      <= {sva_hist_q[N_TILES-2:0], seq_tam_issue_o.tile};
      if (sva_hist_cnt_q != CNT_W'(N_TILES)) begin
        sva_hist_cnt_q <= sva_hist_cnt_q + 1'b1;
      end
    end
  end

  // The issuing tile must differ from each of the previous N_TILES - 1
  // issues: N_TILES consecutive distinct tiles out of N_TILES means each
  // tile exactly once in every window.
  always_comb begin
    sva_dup = 1'b0;
    for (int idx = 0; idx < N_TILES - 1; idx++) begin
      if ((CNT_W'(idx) < sva_hist_cnt_q) && (sva_hist_q[idx] == seq_tam_issue_o.tile)) begin
        sva_dup = 1'b1;
      end
    end
  end

  a_no_issue_idle :
  assert property (@(posedge clk) disable iff (!rst_n) st_idle |-> !sva_issue)
  else $error("seq: slot issued while idle");

  a_no_issue_prefill :
  assert property (@(posedge clk) disable iff (!rst_n) st_prefill |-> !sva_issue)
  else $error("seq: slot issued in the prefill window");

  a_no_issue_drain :
  assert property (@(posedge clk) disable iff (!rst_n) st_drain |-> !sva_issue)
  else $error("seq: slot issued after the last slot or an abort");

  a_no_issue_stall :
  assert property (@(posedge clk) disable iff (!rst_n) issue_stall |-> !sva_issue)
  else $error("seq: slot issued while stalled");

  // The hold in the specification's terms, independent of the sequencer's own
  // stall flag: issuing, the next slot opens a shift beat, and no record.
  a_no_issue_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    (st_issue && (slot_q == '0) && (kind_q == BEAT_SHIFT) && !fetch_seq_valid_i) |-> !sva_issue)
  else $error("seq: slot issued while the issue stage holds for a missing record");

  a_no_issue_abort :
  assert property (@(posedge clk) disable iff (!rst_n) sva_abort_req |-> !sva_issue)
  else $error("seq: slot issued at an abort edge");

  a_issue_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) sva_issue |-> seq_run_busy_o)
  else $error("seq: slot issued while not busy");

  a_tile_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    sva_issue |-> ({1'b0, seq_tam_issue_o.tile} < 7'(N_TILES)))
  else $error("seq: slot tile index out of range");

  a_first_tile_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    (sva_issue && !sva_issued_q) |-> (seq_tam_issue_o.tile == '0))
  else $error("seq: first slot of a run is not tile 0");

  a_tile_advance :
  assert property (@(posedge clk) disable iff (!rst_n)
    (sva_issue && sva_issued_q) |-> (seq_tam_issue_o.tile == sva_next_tile))
  else $error("seq: slot tile did not advance by one modulo N_TILES");

  a_tile_once_per_window :
  assert property (@(posedge clk) disable iff (!rst_n) sva_issue |-> !sva_dup)
  else $error("seq: a tile issued twice within N_TILES issues");

  a_tile_returns_after_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    (sva_issue && (sva_hist_cnt_q == CNT_W'(N_TILES))) |->
      (seq_tam_issue_o.tile == sva_hist_q[N_TILES-1]))
  else $error("seq: a tile not served again N_TILES issues later");

  a_wpi_stable_in_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    (sva_issue && sva_issued_q && (seq_tam_issue_o.kind == BEAT_SHIFT) &&
     (seq_tam_issue_o.tile != '0)) |-> (seq_tam_wpi_o == sva_last_wpi_q))
  else $error("seq: stimulus changed inside a shift beat");

  a_stall_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue_stall |-> (st_issue && (slot_q == '0) && (kind_q == BEAT_SHIFT) && !fetch_seq_valid_i))
  else $error("seq: stall away from a shift-beat boundary or with a record");

  a_pop_with_record :
  assert property (@(posedge clk) disable iff (!rst_n) seq_fetch_pop_o |-> fetch_seq_valid_i)
  else $error("seq: pop with an empty FIFO");

  a_pop_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_fetch_pop_o |-> (sva_issue && (seq_tam_issue_o.tile == '0) &&
                         (seq_tam_issue_o.kind == BEAT_SHIFT)))
  else $error("seq: pop away from the first slot of a shift beat");

  a_boundary_pops :
  assert property (@(posedge clk) disable iff (!rst_n)
    (sva_issue && (seq_tam_issue_o.tile == '0) && (seq_tam_issue_o.kind == BEAT_SHIFT))
      |-> seq_fetch_pop_o)
  else $error("seq: shift beat started without a pop");

  a_start_while_idle :
  assert property (@(posedge clk) disable iff (!rst_n) regs_run_start_i |-> !seq_run_busy_o)
  else $error("seq: start pulse while a run is busy");

  a_busy_rise_on_start :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      seq_run_busy_o
  ) |-> $past(
      regs_run_start_i
  ))
  else $error("seq: busy rose without a start pulse");

  a_busy_fall_on_end :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      seq_run_busy_o
  ) |-> $past(
      seq_run_end_o
  ))
  else $error("seq: busy fell without a run end pulse");

  a_end_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) seq_run_end_o |-> seq_run_busy_o)
  else $error("seq: run end pulse while not busy");

  a_end_clears_busy :
  assert property (@(posedge clk) disable iff (!rst_n) seq_run_end_o |=> !seq_run_busy_o)
  else $error("seq: busy still high after the run end pulse");

  a_end_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) seq_run_end_o |=> !seq_run_end_o)
  else $error("seq: run end longer than one clock");

  a_stop_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) seq_fetch_stop_o |=> !seq_fetch_stop_o)
  else $error("seq: fetch stop longer than one clock");

  a_end_after_last_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
    run_last_issue |-> ##(TAM_LATENCY + 3) seq_run_end_o)
  else $error("seq: run end not TAM_LATENCY + 3 edges after the last issue");

  a_end_after_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
    abort_take |-> ##(TAM_LATENCY + 2) (seq_run_end_o && seq_run_aborted_o))
  else $error("seq: aborted run did not end TAM_LATENCY + 2 edges after the abort");

  a_stop_on_fail_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    stop_take |-> (stop_on_fail_q && chk_seq_fail_i && !sva_abort_req))
  else $error("seq: stop taken without stop on fail and a failing compare, or with an abort");

  a_stop_when_issuing :
  assert property (@(posedge clk) disable iff (!rst_n)
    (stop_on_fail_q && chk_seq_fail_i && !sva_abort_req && (st_prefill || st_issue)) |-> stop_take)
  else $error("seq: failing compare with stop on fail not taken as a stop");

  a_no_issue_stop :
  assert property (@(posedge clk) disable iff (!rst_n)
    (stop_on_fail_q && chk_seq_fail_i) |-> !sva_issue)
  else $error("seq: slot issued at a stop edge");

  a_no_issue_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) seq_run_stopped_o |-> !sva_issue)
  else $error("seq: slot issued after the stop edge");

  a_end_after_stop :
  assert property (@(posedge clk) disable iff (!rst_n)
    stop_take |-> ##(TAM_LATENCY + 2) (seq_run_end_o && seq_run_stopped_o && !seq_run_aborted_o))
  else $error("seq: stopped run did not end TAM_LATENCY + 2 edges after the stop");

  a_stop_abort_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(seq_run_stopped_o && seq_run_aborted_o))
  else $error("seq: run both stopped and aborted");

  a_stopped_rise :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      seq_run_stopped_o
  ) |-> $past(
      stop_take
  ))
  else $error("seq: stopped rose without a stop");

  // Only the slot's position fields are checked here.
  logic sva_unused;
  assign sva_unused = ^{seq_tam_issue_o.active, seq_tam_issue_o.pattern, seq_tam_issue_o.beat,
                        seq_tam_issue_o.expected, seq_tam_issue_o.mask};

endmodule

bind herd_tam_seq herd_tam_seq_sva #(
    .N_TILES    (N_TILES),
    .TAM_LATENCY(TAM_LATENCY)
) u_herd_tam_seq_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .regs_run_start_i (regs_run_start_i),
    .regs_run_abort_i (regs_run_abort_i),
    .fetch_seq_valid_i(fetch_seq_valid_i),
    .fetch_err_i      (fetch_err_i),
    .fetch_timeout_i  (fetch_timeout_i),
    .chk_seq_fail_i   (chk_seq_fail_i),
    .seq_fetch_pop_o  (seq_fetch_pop_o),
    .seq_fetch_stop_o (seq_fetch_stop_o),
    .seq_tam_issue_o  (seq_tam_issue_o),
    .seq_tam_wpi_o    (seq_tam_wpi_o),
    .seq_run_busy_o   (seq_run_busy_o),
    .seq_run_end_o    (seq_run_end_o),
    .seq_run_aborted_o(seq_run_aborted_o),
    .seq_run_stopped_o(seq_run_stopped_o),
    .stop_on_fail_q   (stop_on_fail_q),
    .stop_take        (stop_take),
    .st_idle          (state_q == ST_IDLE),
    .st_prefill       (st_prefill),
    .st_issue         (st_issue),
    .st_drain         (st_drain),
    .issue_stall      (issue_stall),
    .abort_take       (abort_take),
    .run_last_issue   (run_last_issue),
    .slot_q           (slot_q),
    .kind_q           (kind_q)
);
