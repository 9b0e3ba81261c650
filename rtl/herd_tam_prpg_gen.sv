// herd_tam_prpg generator: Fibonacci LFSR, loaded with the seed at run start and
// stepped once per shift beat, and the phase shifter that gives each TAM lane
// the XOR of three LFSR bits.
module herd_tam_prpg_gen
  import herd_tam_prpg_pkg::*;
#(
    parameter int unsigned TAM_W  = 8,
    parameter int unsigned PRPG_W = 32
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic       [PRPG_W-1:0] regs_seed_i,
    input  logic                    regs_run_start_i,
    input  prpg_slot_t              seq_slot_i,
    output logic       [PRPG_W-1:0] gen_state_o,
    output logic       [ TAM_W-1:0] gen_wpi_o
);

  localparam logic [PRPG_W-1:0] FEEDBACK_MASK = PRPG_W'(prpg_feedback_mask(PRPG_W));
  localparam logic [PRPG_W-1:0] STATE_RESET = PRPG_W'(PRPG_SEED_RESET);

  logic [PRPG_W-1:0] lfsr_q;
  logic [PRPG_W-1:0] lfsr_next;
  logic              lfsr_step;
  logic              lfsr_en;

  // The beat value is taken from the current state at the beat's first slot,
  // and the state steps at that same edge.
  assign lfsr_step = seq_slot_i.valid & seq_slot_i.first;
  assign lfsr_en   = regs_run_start_i | lfsr_step;

  // The start pulse never meets a step: no slot issues in the start clock.
  always_comb begin
    if (regs_run_start_i) begin
      lfsr_next = regs_seed_i;
    end else begin
      lfsr_next = {lfsr_q[PRPG_W-2:0], ^(lfsr_q & FEEDBACK_MASK)};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lfsr_q <= STATE_RESET;
    end else if (lfsr_en) begin
      lfsr_q <= lfsr_next;
    end
  end

  // Phase shifter: lanes at or above TAM_W are not built.
  for (genvar lane = 0; lane < TAM_W; lane++) begin : g_lane
    localparam logic [PRPG_W-1:0] LANE_MASK = PRPG_W'(prpg_lane_mask(PRPG_W, lane));
    assign gen_wpi_o[lane] = ^(lfsr_q & LANE_MASK);
  end

  assign gen_state_o = lfsr_q;

  // The slot's tile, kind and mask bit are the stage's concern.
  logic unused_slot_fields;
  assign unused_slot_fields = ^{seq_slot_i.capture, seq_slot_i.active, seq_slot_i.tile};

endmodule
