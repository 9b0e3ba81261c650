// Formal harness of herd_tam_seq with herd_tam_tam_port: in a clock where the
// issue stage holds for a missing record no slot issues, and in the clock that
// slot would have driven no tile's WPC strobe is high at the TAM port.
module herd_tam_stall_fv
  import herd_tam_pkg::*;
#(
    parameter int unsigned N_TILES     = 16,
    parameter int unsigned TAM_W       = 8,
    parameter int unsigned TAM_LATENCY = 0
) (
    input logic                              clk,
    input logic                              rst_n,
    input run_cfg_t                          regs_cfg_i,
    input logic                              regs_run_start_i,
    input logic                              regs_run_abort_i,
    input rec_t                              fetch_seq_rec_i,
    input logic                              fetch_seq_valid_i,
    input logic                              fetch_err_i,
    input logic                              fetch_timeout_i,
    input logic                              chk_seq_fail_i,
    input logic     [N_TILES-1:0][TAM_W-1:0] wpo_i
);

  // Every input is free (a superset of what the control registers, the fetch
  // unit and the tiles can drive); reset is low in the first clock and free
  // afterwards.
  slot_t               seq_tam_issue;
  logic  [        7:0] seq_tam_wpi;
  wpc_t  [N_TILES-1:0] wpc;
  logic                fv_init_q = 1'b1;

  always_ff @(posedge clk) begin
    fv_init_q <= 1'b0;
  end

  always_comb begin
    if (fv_init_q) begin
      assume (!rst_n);
    end
  end

  herd_tam_seq #(
      .N_TILES    (N_TILES),
      .TAM_LATENCY(TAM_LATENCY)
  ) u_seq (
      .clk               (clk),
      .rst_n             (rst_n),
      .regs_cfg_i        (regs_cfg_i),
      .regs_run_start_i  (regs_run_start_i),
      .regs_run_abort_i  (regs_run_abort_i),
      .fetch_seq_rec_i   (fetch_seq_rec_i),
      .fetch_seq_valid_i (fetch_seq_valid_i),
      .fetch_err_i       (fetch_err_i),
      .fetch_timeout_i   (fetch_timeout_i),
      .chk_seq_fail_i    (chk_seq_fail_i),
      .seq_fetch_pop_o   (),
      .seq_fetch_stop_o  (),
      .seq_tam_issue_o   (seq_tam_issue),
      .seq_tam_wpi_o     (seq_tam_wpi),
      .seq_run_busy_o    (),
      .seq_run_end_o     (),
      .seq_run_aborted_o (),
      .seq_run_stopped_o (),
      .seq_abort_cause_o (),
      .seq_run_cycles_o  (),
      .seq_stall_cycles_o()
  );

  herd_tam_tam_port #(
      .N_TILES    (N_TILES),
      .TAM_W      (TAM_W),
      .TAM_LATENCY(TAM_LATENCY)
  ) u_tam_port (
      .clk            (clk),
      .rst_n          (rst_n),
      .seq_tam_issue_i(seq_tam_issue),
      .seq_tam_wpi_i  (seq_tam_wpi),
      .wpi_o          (),
      .wpc_o          (wpc),
      .wpo_i          (wpo_i),
      .tam_chk_slot_o (),
      .tam_chk_wpo_o  ()
  );

  // ---------------------------------------------------------------------------
  // The hold, in the specification's terms: the issue stage is issuing, its
  // next slot is the first slot of a shift beat, which pops a record, and the
  // FIFO has none.
  // ---------------------------------------------------------------------------
  logic fv_hold;
  logic fv_hold_q;

  assign fv_hold = u_seq.st_issue && (u_seq.slot_q == '0) && (u_seq.kind_q == BEAT_SHIFT) &&
      !fetch_seq_valid_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_hold_q <= 1'b0;
    end else begin
      fv_hold_q <= fv_hold;
    end
  end

  always_comb begin
    if (rst_n) begin
      if (fv_hold) begin
        a_no_issue_in_hold : assert (!seq_tam_issue.valid);
      end
      if (fv_hold_q) begin
        a_no_strobe_after_hold : assert (wpc == '0);
      end
    end
  end

endmodule
