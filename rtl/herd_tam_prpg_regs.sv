// herd_tam_prpg control slave: Wishbone B4 pipelined register file, START and
// SEED checks, sticky error bits, the run-cycle counter and the interrupt.
module herd_tam_prpg_regs
  import herd_tam_pkg::*;
  import herd_tam_prpg_pkg::*;
#(
    parameter int unsigned N_TILES   = 16,
    parameter int unsigned TAM_W     = 8,
    parameter int unsigned CHAIN_LEN = 256,
    parameter int unsigned PRPG_W    = 32
) (
    input  logic                      clk,
    input  logic                      rst_n,
    // Control slave, Wishbone B4 pipelined
    input  logic                      ctl_cyc_i,
    input  logic                      ctl_stb_i,
    input  logic                      ctl_we_i,
    // Bits 1:0 of the byte address are ignored: every register is a word.
    input  logic      [CTL_ADR_W-1:0] ctl_adr_i,
    input  logic      [         31:0] ctl_dat_i,
    input  logic      [          3:0] ctl_sel_i,
    output logic      [         31:0] ctl_dat_o,
    output logic                      ctl_ack_o,
    output logic                      ctl_err_o,
    output logic                      ctl_stall_o,
    // Run control
    output prpg_cfg_t                 regs_cfg_o,
    output logic      [   PRPG_W-1:0] regs_seed_o,
    output logic                      regs_run_start_o,
    output logic                      regs_run_abort_o,
    output logic                      regs_run_busy_o,
    // Sequencer, generator and stage status
    input  logic                      seq_run_busy_i,
    input  logic                      seq_run_end_i,
    input  logic                      seq_run_aborted_i,
    input  logic      [   PRPG_W-1:0] gen_state_i,
    input  logic                      stage_regs_eng_strobe_i,
    input  logic                      stage_regs_collision_i,
    input  logic                      eng_busy_i,
    // Interrupt
    output logic                      irq_o
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int unsigned SHIFT_BEATS_RESET_INT = (CHAIN_LEN + TAM_W - 1) / TAM_W;
  localparam logic [BEAT_W-1:0] SHIFT_BEATS_RESET = BEAT_W'(SHIFT_BEATS_RESET_INT);
  localparam logic [31:0] CONFIG_VALUE = {16'(CHAIN_LEN), 4'b0000, 4'(TAM_W), 8'(N_TILES)};
  localparam logic [31:0] GEN_CONFIG_VALUE = 32'(PRPG_W);
  localparam logic [PRPG_W-1:0] SEED_RESET = PRPG_W'(PRPG_SEED_RESET);

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------
  logic                  ctl_accept;
  logic [ CTL_ADR_W-1:0] ctl_offset;
  logic                  ctl_hit;
  logic                  ctl_wr;
  logic                  ctl_rd;
  logic [          31:0] ctl_rd_data;
  logic [          31:0] ctl_wr_bits;

  logic                  wr_ctrl;
  logic                  wr_error;
  logic                  wr_irq_en;
  logic                  wr_irq_status;
  logic                  wr_seed;
  logic                  wr_pat_count;
  logic                  wr_shift_beats;
  logic                  wr_tile_mask0;
  logic                  wr_tile_mask1;

  logic                  ctl_ack_q;
  logic                  ctl_err_q;
  logic [          31:0] ctl_dat_q;
  logic [PRPG_ERR_W-1:0] error_q;
  logic [           1:0] irq_en_q;
  logic                  irq_done_q;
  logic                  run_end_q;
  logic                  run_aborted_q;
  logic [    PRPG_W-1:0] seed_q;
  logic [     PAT_W-1:0] pat_count_q;
  logic [    BEAT_W-1:0] shift_beats_q;
  logic [   N_TILES-1:0] tile_mask_q;
  logic                  run_start_q;
  logic                  run_abort_q;
  logic [          31:0] run_cycles_q;

  logic [           1:0] wr_irq_en_value;
  logic [    PRPG_W-1:0] wr_seed_value;
  logic [     PAT_W-1:0] wr_pat_count_value;
  logic [    BEAT_W-1:0] wr_shift_beats_value;
  logic [   N_TILES-1:0] wr_tile_mask_value;
  logic [ MAX_TILES-1:0] tile_mask_wide;

  logic [           1:0] ctrl_cmd;
  logic                  ctrl_start;
  logic                  ctrl_abort;
  logic                  run_busy;
  logic                  eng_claim;
  logic                  start_busy_err;
  logic                  start_engine_err;
  logic                  start_free;
  logic                  empty_mask;
  logic                  zero_count;
  logic                  zero_beats;
  logic                  start_legal;
  logic                  seed_zero;
  logic                  seed_write_en;
  logic [PRPG_ERR_W-1:0] error_set;
  logic [PRPG_ERR_W-1:0] error_clr;
  logic                  error_en;
  logic                  irq_done_clr;
  logic                  irq_done_en;
  logic                  run_status_en;
  logic                  run_cycles_en;
  logic [          31:0] run_cycles_d;

  function automatic logic [31:0] sel_merge(
      input logic [31:0] old_word, input logic [31:0] new_word, input logic [31:0] lane_bits);
    return (old_word & ~lane_bits) | (new_word & lane_bits);
  endfunction

  // ---------------------------------------------------------------------------
  // Request decode
  // ---------------------------------------------------------------------------
  // The slave never stalls, so every request presented is accepted.
  assign ctl_accept = ctl_cyc_i & ctl_stb_i;
  assign ctl_offset = {ctl_adr_i[CTL_ADR_W-1:2], 2'b00};
  assign ctl_wr     = ctl_accept & ctl_we_i;
  assign ctl_rd     = ctl_accept & ~ctl_we_i;

  always_comb begin
    unique case (ctl_offset)
      PRPG_REG_ID, PRPG_REG_CONFIG, PRPG_REG_CTRL, PRPG_REG_STATUS, PRPG_REG_ERROR,
      PRPG_REG_IRQ_EN, PRPG_REG_IRQ_STATUS, PRPG_REG_GEN_CONFIG, PRPG_REG_SEED,
      PRPG_REG_PAT_COUNT, PRPG_REG_SHIFT_BEATS, PRPG_REG_TILE_MASK0, PRPG_REG_TILE_MASK1,
      PRPG_REG_LFSR, PRPG_REG_RUN_CYCLES:
      ctl_hit = 1'b1;
      default: ctl_hit = 1'b0;
    endcase
  end

  assign wr_ctrl = ctl_wr & (ctl_offset == PRPG_REG_CTRL);
  assign wr_error = ctl_wr & (ctl_offset == PRPG_REG_ERROR);
  assign wr_irq_en = ctl_wr & (ctl_offset == PRPG_REG_IRQ_EN);
  assign wr_irq_status = ctl_wr & (ctl_offset == PRPG_REG_IRQ_STATUS);
  assign wr_seed = ctl_wr & (ctl_offset == PRPG_REG_SEED);
  assign wr_pat_count = ctl_wr & (ctl_offset == PRPG_REG_PAT_COUNT);
  assign wr_shift_beats = ctl_wr & (ctl_offset == PRPG_REG_SHIFT_BEATS);
  assign wr_tile_mask0 = ctl_wr & (ctl_offset == PRPG_REG_TILE_MASK0);
  assign wr_tile_mask1 = ctl_wr & (ctl_offset == PRPG_REG_TILE_MASK1);

  // ---------------------------------------------------------------------------
  // Merged write data
  // ---------------------------------------------------------------------------
  assign ctl_wr_bits = {{8{ctl_sel_i[3]}}, {8{ctl_sel_i[2]}}, {8{ctl_sel_i[1]}}, {8{ctl_sel_i[0]}}};
  assign tile_mask_wide = MAX_TILES'(tile_mask_q);

  assign wr_irq_en_value = 2'(sel_merge(32'(irq_en_q), ctl_dat_i, ctl_wr_bits));
  assign wr_seed_value = PRPG_W'(sel_merge(32'(seed_q), ctl_dat_i, ctl_wr_bits));
  assign wr_pat_count_value = PAT_W'(sel_merge(32'(pat_count_q), ctl_dat_i, ctl_wr_bits));
  assign wr_shift_beats_value = BEAT_W'(sel_merge(32'(shift_beats_q), ctl_dat_i, ctl_wr_bits));

  // TILE_MASK0 and TILE_MASK1 are the two halves of one mask; only its low
  // N_TILES bits are stored.
  assign wr_tile_mask_value = N_TILES'({
    sel_merge(tile_mask_wide[63:32], ctl_dat_i, wr_tile_mask1 ? ctl_wr_bits : 32'h0),
    sel_merge(tile_mask_wide[31:0], ctl_dat_i, wr_tile_mask0 ? ctl_wr_bits : 32'h0)
  });

  // A zero seed would lock the LFSR: the write is refused and SEED keeps its
  // value, so a start never meets a zero seed.
  assign seed_zero = (wr_seed_value == '0);
  assign seed_write_en = wr_seed & ~seed_zero;

  // ---------------------------------------------------------------------------
  // START and ABORT
  // ---------------------------------------------------------------------------
  // ABORT in the same write as START wins: START is ignored.
  assign ctrl_cmd = wr_ctrl ? (ctl_dat_i[1:0] & {2{ctl_sel_i[0]}}) : 2'b00;
  assign ctrl_abort = ctrl_cmd[PRPG_CTRL_ABORT];
  assign ctrl_start = ctrl_cmd[PRPG_CTRL_START] & ~ctrl_abort;

  // Busy includes the start pulse not yet seen by the sequencer.
  assign run_busy = seq_run_busy_i | run_start_q;
  // The engine side claims the TAM: its busy input, or one of its strobes at
  // the stage's input in this clock.
  assign eng_claim = eng_busy_i | stage_regs_eng_strobe_i;

  assign empty_mask = (tile_mask_q == '0);
  assign zero_count = (pat_count_q == '0);
  assign zero_beats = (shift_beats_q == '0);

  assign start_busy_err = ctrl_start & run_busy;
  assign start_engine_err = ctrl_start & ~run_busy & eng_claim;
  assign start_free = ctrl_start & ~run_busy & ~eng_claim;
  assign start_legal = start_free & ~(empty_mask | zero_count | zero_beats);

  // ---------------------------------------------------------------------------
  // Errors, interrupt and run status
  // ---------------------------------------------------------------------------
  always_comb begin
    error_set                        = '0;
    error_set[PRPG_ERR_START_BUSY]   = start_busy_err;
    error_set[PRPG_ERR_START_ENGINE] = start_engine_err;
    error_set[PRPG_ERR_EMPTY_MASK]   = start_free & empty_mask;
    error_set[PRPG_ERR_ZERO_COUNT]   = start_free & zero_count;
    error_set[PRPG_ERR_ZERO_BEATS]   = start_free & zero_beats;
    error_set[PRPG_ERR_ZERO_SEED]    = wr_seed & seed_zero;
    error_set[PRPG_ERR_COLLISION]    = stage_regs_collision_i;
  end

  // A new event wins over a write-one-to-clear in the same clock.
  assign error_clr = wr_error ? (ctl_dat_i[PRPG_ERR_W-1:0] & {PRPG_ERR_W{ctl_sel_i[0]}}) : '0;
  assign error_en  = wr_error | (error_set != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_q <= '0;
    end else if (error_en) begin
      error_q <= (error_q & ~error_clr) | error_set;
    end
  end

  assign irq_done_clr = wr_irq_status & ctl_sel_i[0] & ctl_dat_i[PRPG_IRQ_DONE];
  assign irq_done_en  = irq_done_clr | seq_run_end_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_done_q <= 1'b0;
    end else if (irq_done_en) begin
      irq_done_q <= seq_run_end_i;
    end
  end

  // A legal START clears the outcome at its accept edge; the run end records
  // it. The two never meet: a legal START needs the sequencer idle.
  assign run_status_en = seq_run_end_i | start_legal;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_end_q     <= 1'b0;
      run_aborted_q <= 1'b0;
    end else if (run_status_en) begin
      run_end_q     <= seq_run_end_i;
      run_aborted_q <= seq_run_end_i & seq_run_aborted_i;
    end
  end

  // Edges after the START accept edge up to and including the end edge:
  // cleared at the accept edge, counted in every busy clock, saturating.
  assign run_cycles_en = start_legal | (run_busy & (run_cycles_q != '1));
  assign run_cycles_d  = start_legal ? '0 : (run_cycles_q + 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_cycles_q <= '0;
    end else if (run_cycles_en) begin
      run_cycles_q <= run_cycles_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Command pulses
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_start_q <= 1'b0;
      run_abort_q <= 1'b0;
    end else begin
      run_start_q <= start_legal;
      run_abort_q <= ctrl_abort;
    end
  end

  // ---------------------------------------------------------------------------
  // Read-write registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_en_q <= '0;
    end else if (wr_irq_en) begin
      irq_en_q <= wr_irq_en_value;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seed_q <= SEED_RESET;
    end else if (seed_write_en) begin
      seed_q <= wr_seed_value;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pat_count_q <= '0;
    end else if (wr_pat_count) begin
      pat_count_q <= wr_pat_count_value;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_beats_q <= SHIFT_BEATS_RESET;
    end else if (wr_shift_beats) begin
      shift_beats_q <= wr_shift_beats_value;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_mask_q <= '0;
    end else if (wr_tile_mask0 | wr_tile_mask1) begin
      tile_mask_q <= wr_tile_mask_value;
    end
  end

  // ---------------------------------------------------------------------------
  // Read data and termination
  // ---------------------------------------------------------------------------
  always_comb begin
    ctl_rd_data = '0;
    unique case (ctl_offset)
      PRPG_REG_ID:          ctl_rd_data = PRPG_ID_VALUE;
      PRPG_REG_CONFIG:      ctl_rd_data = CONFIG_VALUE;
      PRPG_REG_CTRL:        ctl_rd_data = '0;
      PRPG_REG_STATUS: begin
        ctl_rd_data[PRPG_STATUS_BUSY]     = run_busy;
        ctl_rd_data[PRPG_STATUS_RUN_END]  = run_end_q;
        ctl_rd_data[PRPG_STATUS_ABORTED]  = run_aborted_q;
        ctl_rd_data[PRPG_STATUS_ENG_BUSY] = eng_busy_i;
      end
      PRPG_REG_ERROR:       ctl_rd_data[PRPG_ERR_W-1:0] = error_q;
      PRPG_REG_IRQ_EN:      ctl_rd_data[1:0] = irq_en_q;
      PRPG_REG_IRQ_STATUS: begin
        ctl_rd_data[PRPG_IRQ_DONE]  = irq_done_q;
        ctl_rd_data[PRPG_IRQ_ERROR] = |error_q;
      end
      PRPG_REG_GEN_CONFIG:  ctl_rd_data = GEN_CONFIG_VALUE;
      PRPG_REG_SEED:        ctl_rd_data = 32'(seed_q);
      PRPG_REG_PAT_COUNT:   ctl_rd_data[PAT_W-1:0] = pat_count_q;
      PRPG_REG_SHIFT_BEATS: ctl_rd_data[BEAT_W-1:0] = shift_beats_q;
      PRPG_REG_TILE_MASK0:  ctl_rd_data = tile_mask_wide[31:0];
      PRPG_REG_TILE_MASK1:  ctl_rd_data = tile_mask_wide[63:32];
      // While a run is busy the state steps every beat: it reads 0.
      PRPG_REG_LFSR: begin
        if (!run_busy) begin
          ctl_rd_data = 32'(gen_state_i);
        end
      end
      PRPG_REG_RUN_CYCLES:  ctl_rd_data = run_cycles_q;
      default:              ctl_rd_data = '0;
    endcase
  end

  // Every accepted request terminates in the next clock: ACK inside the map,
  // ERR outside it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_ack_q <= 1'b0;
      ctl_err_q <= 1'b0;
    end else begin
      ctl_ack_q <= ctl_accept & ctl_hit;
      ctl_err_q <= ctl_accept & ~ctl_hit;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_dat_q <= '0;
    end else if (ctl_accept) begin
      ctl_dat_q <= (ctl_rd & ctl_hit) ? ctl_rd_data : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign ctl_dat_o = ctl_dat_q;
  assign ctl_ack_o = ctl_ack_q;
  assign ctl_err_o = ctl_err_q;
  assign ctl_stall_o = 1'b0;

  assign regs_cfg_o.pat_count = pat_count_q;
  assign regs_cfg_o.shift_beats = shift_beats_q;
  assign regs_cfg_o.tile_mask = tile_mask_wide;
  assign regs_seed_o = seed_q;
  assign regs_run_start_o = run_start_q;
  assign regs_run_abort_o = run_abort_q;
  assign regs_run_busy_o = run_busy;

  assign irq_o = (irq_done_q & irq_en_q[PRPG_IRQ_DONE]) | ((|error_q) & irq_en_q[PRPG_IRQ_ERROR]);

  // Byte lanes within a word are selected by ctl_sel_i, not by the address.
  logic unused_adr_bits;
  assign unused_adr_bits = ^ctl_adr_i[1:0];

endmodule
