// Bound checker of herd_tam_regs: Wishbone B4 pipelined slave rules, sticky
// error bits, the single-clock command pulses to the run and serial units, and
// the soft reset held back until no run is busy.
module herd_tam_regs_sva
  import herd_tam_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 ctl_cyc_i,
    input logic                 ctl_stb_i,
    input logic                 ctl_we_i,
    // Only the word offset and the byte enable of the control bits matter here.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [CTL_ADR_W-1:0] ctl_adr_i,
    input logic [         31:0] ctl_dat_i,
    input logic [          3:0] ctl_sel_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                 ctl_ack_o,
    input logic                 ctl_err_o,
    input logic                 ctl_stall_o,
    input logic                 regs_run_start_o,
    input logic                 regs_run_abort_o,
    input logic                 regs_soft_reset_o,
    input logic                 regs_ser_start_o,
    input logic                 seq_run_busy_i,
    input logic                 seq_run_end_i,
    input logic                 fetch_err_i,
    input logic                 fetch_timeout_i,
    input logic                 ser_busy_i,
    input logic [    ERR_W-1:0] error_q,
    input logic                 soft_reset_pend_q,
    input logic                 soft_reset_busy,
    input logic                 run_aborted_q,
    input logic                 run_stopped_q
);

  logic                 sva_accept;
  logic [CTL_ADR_W-1:0] sva_offset;
  logic                 sva_wr_error;
  logic                 sva_wr_diag_index;
  logic                 sva_wr_start;
  logic                 sva_wr_soft_reset;
  logic                 sva_wr_ser_cmd;

  assign sva_accept = ctl_cyc_i && ctl_stb_i && !ctl_stall_o;
  assign sva_offset = {ctl_adr_i[CTL_ADR_W-1:2], 2'b00};
  assign sva_wr_error = sva_accept && ctl_we_i && (sva_offset == REG_ERROR) && ctl_sel_i[0];
  assign sva_wr_diag_index = sva_accept && ctl_we_i && (sva_offset == REG_DIAG_INDEX);
  assign sva_wr_start = sva_accept && ctl_we_i && (sva_offset == REG_CTRL) && ctl_sel_i[0] &&
      ctl_dat_i[CTRL_START];
  assign sva_wr_soft_reset = sva_accept && ctl_we_i && (sva_offset == REG_CTRL) && ctl_sel_i[0] &&
      ctl_dat_i[CTRL_SOFT_RESET];
  assign sva_wr_ser_cmd = sva_accept && ctl_we_i && (sva_offset == REG_SER_CMD);

  // ---------------------------------------------------------------------------
  // Wishbone slave
  // ---------------------------------------------------------------------------
  a_wb_term_needs_request :
  assert property (@(posedge clk) disable iff (!rst_n) (ctl_ack_o || ctl_err_o) |-> $past(
      sva_accept
  ))
  else $error("regs: ACK or ERR without a request accepted one clock earlier");

  a_wb_ack_err_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(ctl_ack_o && ctl_err_o))
  else $error("regs: ACK and ERR in the same clock");

  a_wb_one_termination :
  assert property (@(posedge clk) disable iff (!rst_n) sva_accept |=> (ctl_ack_o || ctl_err_o))
  else $error("regs: accepted request without a termination in the next clock");

  a_wb_stall_after_diag_index :
  assert property (@(posedge clk) disable iff (!rst_n) sva_wr_diag_index |=> ctl_stall_o)
  else $error("regs: no stall after a DIAG_INDEX write");

  a_wb_stall_after_run_end :
  assert property (@(posedge clk) disable iff (!rst_n) seq_run_end_i |=> ctl_stall_o)
  else $error("regs: no stall after a run's end edge");

  a_wb_stall_cause :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_stall_o |-> $past(
      sva_wr_diag_index || seq_run_end_i
  ))
  else $error("regs: stall without a DIAG_INDEX write or a run end one clock earlier");

  // ---------------------------------------------------------------------------
  // Sticky error bits, cleared only by writing one
  // ---------------------------------------------------------------------------
  for (genvar bit_idx = 0; bit_idx < ERR_W; bit_idx++) begin : g_error_bit
    a_error_sticky :
    assert property (@(posedge clk) disable iff (!rst_n)
      (error_q[bit_idx] && !(sva_wr_error && ctl_dat_i[bit_idx])) |=> error_q[bit_idx])
    else $error("regs: ERROR bit %0d cleared without a write of one", bit_idx);
  end

  a_error_fetch_set :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_err_i |=> error_q[ERR_FETCH])
  else $error("regs: fetch ERR did not set ERROR.FETCH_ERR");

  a_error_timeout_set :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_timeout_i |=> error_q[ERR_TIMEOUT])
  else $error("regs: fetch timeout did not set ERROR.FETCH_TIMEOUT");

  // A run stopped on a fail is not an abort: STATUS never shows both.
  a_status_stopped_not_aborted :
  assert property (@(posedge clk) disable iff (!rst_n) !(run_aborted_q && run_stopped_q))
  else $error("regs: STATUS shows a run both stopped and aborted");

  // ---------------------------------------------------------------------------
  // Command pulses
  // ---------------------------------------------------------------------------
  a_run_start_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) regs_run_start_o |=> !regs_run_start_o)
  else $error("regs: run start longer than one clock");

  a_run_start_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) regs_run_start_o |-> !seq_run_busy_i)
  else $error("regs: run start while a run is busy");

  a_run_start_cause :
  assert property (@(posedge clk) disable iff (!rst_n) regs_run_start_o |-> $past(sva_wr_start))
  else $error("regs: run start without a START write one clock earlier");

  a_ser_start_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) regs_ser_start_o |=> !regs_ser_start_o)
  else $error("regs: serial start longer than one clock");

  a_ser_start_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) regs_ser_start_o |-> !ser_busy_i)
  else $error("regs: serial start while a serial command is busy");

  a_ser_start_cause :
  assert property (@(posedge clk) disable iff (!rst_n) regs_ser_start_o |-> $past(sva_wr_ser_cmd))
  else $error("regs: serial start without a SER_CMD write one clock earlier");

  a_run_ser_start_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(regs_run_start_o && regs_ser_start_o))
  else $error("regs: run start and serial start in the same clock");

  a_abort_start_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(regs_run_abort_o && regs_run_start_o))
  else $error("regs: run start together with an abort");

  // ---------------------------------------------------------------------------
  // Soft reset: the run abort at once, the wrapper reset once no run is busy
  // ---------------------------------------------------------------------------
  a_soft_reset_aborts :
  assert property (@(posedge clk) disable iff (!rst_n) sva_wr_soft_reset |=> regs_run_abort_o)
  else $error("regs: SOFT_RESET without the run abort pulse in the next clock");

  a_soft_reset_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) regs_soft_reset_o |=> !regs_soft_reset_o)
  else $error("regs: soft reset longer than one clock");

  a_soft_reset_run_idle :
  assert property (@(posedge clk) disable iff (!rst_n) regs_soft_reset_o |-> !seq_run_busy_i)
  else $error("regs: soft reset pulse while a run is busy");

  a_soft_reset_cause :
  assert property (@(posedge clk) disable iff (!rst_n) regs_soft_reset_o |-> $past(
      sva_wr_soft_reset || soft_reset_pend_q
  ))
  else $error("regs: soft reset pulse without a SOFT_RESET accepted or pending");

  // A pending soft reset waits only for a busy run, so it cannot hang.
  a_soft_reset_pend_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
    (soft_reset_pend_q && !seq_run_busy_i) |=> regs_soft_reset_o)
  else $error("regs: soft reset still pending with no run busy");

  a_soft_reset_ser_busy :
  assert property (@(posedge clk) disable iff (!rst_n) sva_wr_soft_reset |=> soft_reset_busy)
  else $error("regs: serial port not busy in the clock after a SOFT_RESET accept");

  // Nothing starts on the WSC or the TAM while the wrappers are being reset.
  a_no_start_in_soft_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
    (regs_ser_start_o || regs_run_start_o) |-> !soft_reset_busy)
  else $error("regs: a serial command or a run started during a soft reset");

endmodule

bind herd_tam_regs herd_tam_regs_sva u_herd_tam_regs_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .ctl_cyc_i        (ctl_cyc_i),
    .ctl_stb_i        (ctl_stb_i),
    .ctl_we_i         (ctl_we_i),
    .ctl_adr_i        (ctl_adr_i),
    .ctl_dat_i        (ctl_dat_i),
    .ctl_sel_i        (ctl_sel_i),
    .ctl_ack_o        (ctl_ack_o),
    .ctl_err_o        (ctl_err_o),
    .ctl_stall_o      (ctl_stall_o),
    .regs_run_start_o (regs_run_start_o),
    .regs_run_abort_o (regs_run_abort_o),
    .regs_soft_reset_o(regs_soft_reset_o),
    .regs_ser_start_o (regs_ser_start_o),
    .seq_run_busy_i   (seq_run_busy_i),
    .seq_run_end_i    (seq_run_end_i),
    .fetch_err_i      (fetch_err_i),
    .fetch_timeout_i  (fetch_timeout_i),
    .ser_busy_i       (ser_busy_i),
    .error_q          (error_q),
    .soft_reset_pend_q(soft_reset_pend_q),
    .soft_reset_busy  (soft_reset_busy),
    .run_aborted_q    (run_aborted_q),
    .run_stopped_q    (run_stopped_q)
);
