// herd-tam run sequencer: fixed prefill window, round-robin slot issue, beat
// and pattern counters, record pop and stall at shift-beat boundaries, abort
// and stop on fail, drain to the run end, and the run and stall counters.
module herd_tam_seq
  import herd_tam_pkg::*;
#(
    parameter int unsigned N_TILES     = 16,
    parameter int unsigned TAM_LATENCY = 0
) (
    input  logic                clk,
    input  logic                rst_n,
    input  run_cfg_t            regs_cfg_i,
    input  logic                regs_run_start_i,
    input  logic                regs_run_abort_i,
    input  rec_t                fetch_seq_rec_i,
    input  logic                fetch_seq_valid_i,
    input  logic                fetch_err_i,
    input  logic                fetch_timeout_i,
    input  logic                chk_seq_fail_i,
    output logic                seq_fetch_pop_o,
    output logic                seq_fetch_stop_o,
    output slot_t               seq_tam_issue_o,
    output logic         [ 7:0] seq_tam_wpi_o,
    output logic                seq_run_busy_o,
    output logic                seq_run_end_o,
    output logic                seq_run_aborted_o,
    output logic                seq_run_stopped_o,
    output abort_cause_e        seq_abort_cause_o,
    output logic         [31:0] seq_run_cycles_o,
    output logic         [31:0] seq_stall_cycles_o
);

  // Slot counter width: wide enough for tile N_TILES - 1.
  localparam int unsigned SEL_W = $clog2(N_TILES);
  localparam logic [SEL_W-1:0] SLOT_LAST = SEL_W'(N_TILES - 1);

  // The start pulse edge is E0 + 1; PREFILL then lasts N_TILES - 1 clocks so
  // that the first slot issues at I0 = E0 + N_TILES + 1 whatever the fetch
  // latency (the specification's fixed prefill window).
  localparam int unsigned PREFILL_W = $clog2(N_TILES);
  localparam logic [PREFILL_W-1:0] PREFILL_LOAD = PREFILL_W'(N_TILES - 2);

  // DRAIN counts down to the end clock. A normal run ends in the clock ending
  // at I_last + TAM_LATENCY + 3, when the last slot's context is written; an
  // aborted or stopped run ends in the clock ending at Ax + TAM_LATENCY + 2,
  // when the slot issued at Ax - 1 is written.
  localparam int unsigned DRAIN_W = 3;
  localparam logic [DRAIN_W-1:0] DRAIN_LOAD_LAST = DRAIN_W'(TAM_LATENCY + 2);
  localparam logic [DRAIN_W-1:0] DRAIN_LOAD_ABORT = DRAIN_W'(TAM_LATENCY + 1);

  typedef enum logic [1:0] {
    ST_IDLE    = 2'd0,
    ST_PREFILL = 2'd1,
    ST_ISSUE   = 2'd2,
    ST_DRAIN   = 2'd3
  } run_state_e;

  // ---------------------------------------------------------------------------
  // State and counters
  // ---------------------------------------------------------------------------
  run_state_e                   state_q;
  run_state_e                   state_d;
  logic         [PREFILL_W-1:0] prefill_cnt_q;
  logic         [  DRAIN_W-1:0] drain_cnt_q;

  // Run configuration latched at the start pulse
  logic         [  N_TILES-1:0] tile_mask_q;
  logic                         outward_q;
  logic                         stop_on_fail_q;
  logic         [   BEAT_W-1:0] shift_beats_m1_q;
  logic         [    PAT_W-1:0] pat_count_m1_q;

  // Position of the next slot to issue
  logic         [    SEL_W-1:0] slot_q;
  beat_kind_e                   kind_q;
  logic         [   BEAT_W-1:0] beat_q;
  logic         [    PAT_W-1:0] pattern_q;
  rec_t                         beat_rec_q;  // record of the current shift beat

  logic                         busy_q;
  logic                         aborted_q;
  logic                         stopped_q;
  abort_cause_e                 cause_q;
  logic                         abort_stop_q;
  logic         [         31:0] run_cycles_q;
  logic         [         31:0] stall_cycles_q;

  // ---------------------------------------------------------------------------
  // Issue stage
  // ---------------------------------------------------------------------------
  logic                         st_prefill;
  logic                         st_issue;
  logic                         st_drain;
  logic                         slot_first;
  logic                         slot_last;
  logic                         beat_last_shift;
  logic                         pattern_last;
  logic                         abort_req;
  logic                         abort_take;
  logic                         stop_req;
  logic                         stop_take;
  logic                         halt_req;
  abort_cause_e                 abort_cause;
  logic                         rec_needed;
  logic                         issue_stall;
  logic                         issue_fire;
  logic                         run_last_issue;
  logic                         run_end;
  rec_t                         rec_cur;

  assign st_prefill      = (state_q == ST_PREFILL);
  assign st_issue        = (state_q == ST_ISSUE);
  assign st_drain        = (state_q == ST_DRAIN);

  assign slot_first      = (slot_q == '0);
  assign slot_last       = (slot_q == SLOT_LAST);
  assign beat_last_shift = (beat_q == shift_beats_m1_q);
  assign pattern_last    = (pattern_q == pat_count_m1_q);

  // An abort is taken at the edge ending the clock of its request; once the
  // last slot has issued (DRAIN) the run completes and the request is ignored.
  assign abort_req       = fetch_err_i | fetch_timeout_i | regs_run_abort_i;
  assign abort_take      = (st_prefill | st_issue) & abort_req;

  // Stop on fail is taken like an abort, at the failing compare's edge, and
  // an abort in the same clock wins; after the last issue it is ignored too.
  assign stop_req        = stop_on_fail_q & chk_seq_fail_i;
  assign stop_take       = (st_prefill | st_issue) & stop_req & ~abort_req;
  assign halt_req        = abort_req | stop_req;

  always_comb begin
    if (fetch_timeout_i) begin
      abort_cause = CAUSE_TIMEOUT;
    end else if (fetch_err_i) begin
      abort_cause = CAUSE_FETCH;
    end else begin
      abort_cause = CAUSE_SOFTWARE;
    end
  end

  // The first slot of a shift beat takes the FIFO head; with no head the
  // issue stage holds (a lost slot) and nothing downstream sees a slot.
  assign rec_needed = st_issue & slot_first & (kind_q == BEAT_SHIFT);
  assign issue_stall = rec_needed & ~fetch_seq_valid_i & ~halt_req;
  assign issue_fire = st_issue & ~halt_req & ~(rec_needed & ~fetch_seq_valid_i);
  assign run_last_issue = issue_fire & slot_last & (kind_q == BEAT_CAPTURE) & pattern_last;
  assign run_end = st_drain & (drain_cnt_q == '0);

  assign rec_cur = rec_needed ? fetch_seq_rec_i : beat_rec_q;

  // ---------------------------------------------------------------------------
  // Run state
  // ---------------------------------------------------------------------------
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      ST_IDLE: state_d = ST_IDLE;
      ST_PREFILL: begin
        if (halt_req) begin
          state_d = ST_DRAIN;
        end else if (prefill_cnt_q == '0) begin
          state_d = ST_ISSUE;
        end
      end
      ST_ISSUE: begin
        if (halt_req || run_last_issue) begin
          state_d = ST_DRAIN;
        end
      end
      ST_DRAIN: begin
        if (run_end) begin
          state_d = ST_IDLE;
        end
      end
      default: state_d = ST_IDLE;
    endcase
    if (regs_run_start_i) begin
      state_d = ST_PREFILL;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefill_cnt_q <= '0;
    end else if (regs_run_start_i) begin
      prefill_cnt_q <= PREFILL_LOAD;
    end else if (st_prefill && (prefill_cnt_q != '0)) begin
      prefill_cnt_q <= prefill_cnt_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_cnt_q <= '0;
    end else if (abort_take || stop_take) begin
      drain_cnt_q <= DRAIN_LOAD_ABORT;
    end else if (run_last_issue) begin
      drain_cnt_q <= DRAIN_LOAD_LAST;
    end else if (st_drain && (drain_cnt_q != '0)) begin
      drain_cnt_q <= drain_cnt_q - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Configuration latch
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_mask_q      <= '0;
      outward_q        <= 1'b0;
      stop_on_fail_q   <= 1'b0;
      shift_beats_m1_q <= '0;
      pat_count_m1_q   <= '0;
    end else if (regs_run_start_i) begin
      tile_mask_q      <= regs_cfg_i.tile_mask[N_TILES-1:0];
      outward_q        <= regs_cfg_i.outward;
      stop_on_fail_q   <= regs_cfg_i.stop_on_fail;
      // The control registers refuse START with SHIFT_BEATS or PAT_COUNT 0.
      shift_beats_m1_q <= regs_cfg_i.shift_beats - 1'b1;
      pat_count_m1_q   <= regs_cfg_i.pat_count - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Slot, beat and pattern counters
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q    <= '0;
      kind_q    <= BEAT_SHIFT;
      beat_q    <= '0;
      pattern_q <= '0;
    end else if (regs_run_start_i) begin
      slot_q    <= '0;
      kind_q    <= BEAT_SHIFT;
      beat_q    <= '0;
      pattern_q <= '0;
    end else if (issue_fire) begin
      if (!slot_last) begin
        slot_q <= slot_q + 1'b1;
      end else begin
        slot_q <= '0;
        unique case (kind_q)
          BEAT_SHIFT: begin
            beat_q <= beat_q + 1'b1;
            if (beat_last_shift && outward_q) begin
              kind_q <= BEAT_UPDATE;
            end else if (beat_last_shift) begin
              kind_q <= BEAT_CAPTURE;
            end
          end
          BEAT_UPDATE: begin
            beat_q <= beat_q + 1'b1;
            kind_q <= BEAT_CAPTURE;
          end
          BEAT_CAPTURE: begin
            beat_q    <= '0;
            kind_q    <= BEAT_SHIFT;
            pattern_q <= pattern_q + 1'b1;
          end
          default: kind_q <= BEAT_SHIFT;
        endcase
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_rec_q <= '0;
    end else if (seq_fetch_pop_o) begin
      beat_rec_q <= fetch_seq_rec_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Busy, outcome and fetch stop
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
    end else if (regs_run_start_i) begin
      busy_q <= 1'b1;
    end else if (run_end) begin
      busy_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aborted_q <= 1'b0;
      stopped_q <= 1'b0;
      cause_q   <= CAUSE_NONE;
    end else if (regs_run_start_i) begin
      aborted_q <= 1'b0;
      stopped_q <= 1'b0;
      cause_q   <= CAUSE_NONE;
    end else if (abort_take) begin
      aborted_q <= 1'b1;
      cause_q   <= abort_cause;
    end else if (stop_take) begin
      stopped_q <= 1'b1;
    end
  end

  // Registered so that no combinational path runs from the fetch unit's error
  // flags back into its own stop input.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_stop_q <= 1'b0;
    end else begin
      abort_stop_q <= abort_take | stop_take;
    end
  end

  // ---------------------------------------------------------------------------
  // Run-cycle and stall-cycle counters (saturating)
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_cycles_q <= '0;
    end else if (regs_run_start_i) begin
      run_cycles_q <= 32'd1;
    end else if (busy_q && (run_cycles_q != '1)) begin
      run_cycles_q <= run_cycles_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_cycles_q <= '0;
    end else if (regs_run_start_i) begin
      stall_cycles_q <= '0;
    end else if (issue_stall && (stall_cycles_q != '1)) begin
      stall_cycles_q <= stall_cycles_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  always_comb begin
    seq_tam_issue_o.valid    = issue_fire;
    seq_tam_issue_o.active   = tile_mask_q[slot_q];
    seq_tam_issue_o.kind     = kind_q;
    seq_tam_issue_o.tile     = TILE_IDX_W'(slot_q);
    seq_tam_issue_o.pattern  = pattern_q;
    seq_tam_issue_o.beat     = beat_q;
    seq_tam_issue_o.expected = rec_cur.expected;
    seq_tam_issue_o.mask     = rec_cur.mask;
  end

  assign seq_tam_wpi_o      = rec_cur.stimulus;
  assign seq_fetch_pop_o    = issue_fire & rec_needed;
  assign seq_fetch_stop_o   = abort_stop_q | (run_end & ~aborted_q & ~stopped_q);
  assign seq_run_busy_o     = busy_q;
  assign seq_run_end_o      = run_end;
  assign seq_run_aborted_o  = aborted_q;
  assign seq_run_stopped_o  = stopped_q;
  assign seq_abort_cause_o  = cause_q;
  assign seq_run_cycles_o   = run_cycles_q;
  assign seq_stall_cycles_o = stall_cycles_q;

  // Configuration fields owned by the fetch unit, and the record's reserved
  // byte, are not used here.
  logic unused_seq_inputs;
  assign unused_seq_inputs = ^{
    regs_cfg_i.pat_base,
    regs_cfg_i.fetch_timeout,
    regs_cfg_i.fail_skip,
    regs_cfg_i.tile_mask,
    rec_cur.reserved
  };

endmodule
