// Bound checker of herd_tam_serial: one WSC action per clock, actions only while
// busy, busy only after a start, WRSTN low in reset, and the WSC source select.
module herd_tam_serial_sva
  import herd_tam_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic regs_ser_start_i,
    input logic regs_soft_reset_i,
    input logic regs_wsc_ext_i,
    input logic ser_busy_o,
    input wsc_t wsc_o,
    input logic wsi_o,
    input logic wso_i,
    input wsc_t ext_wsc_i,
    input logic ext_wsi_i,
    input logic ext_wso_o,
    input wsc_t ser_wsc_q
);

  // Set by a rising edge seen in reset. The reset-time check samples on the
  // falling edge after it, so neither this flop nor the checked flops can
  // still hold their random initial values.
  logic sva_reset_seen_q;

  always_ff @(posedge clk) begin
    sva_reset_seen_q <= !rst_n;
  end

  // ---------------------------------------------------------------------------
  // Internal WSC source
  // ---------------------------------------------------------------------------
  a_one_action_per_clock :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {ser_wsc_q.shift_wr, ser_wsc_q.capture_wr, ser_wsc_q.update_wr}
  ))
  else $error("serial: more than one of ShiftWR, CaptureWR, UpdateWR in a clock");

  a_no_action_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    !ser_busy_o |-> !(ser_wsc_q.shift_wr || ser_wsc_q.capture_wr || ser_wsc_q.update_wr))
  else $error("serial: WSC action while not busy");

  a_no_select_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !ser_busy_o |-> !ser_wsc_q.select_wir)
  else $error("serial: SelectWIR high while not busy");

  a_busy_needs_start :
  assert property (@(posedge clk) disable iff (!rst_n) (ser_busy_o && !$past(
      ser_busy_o
  )) |-> $past(
      regs_ser_start_i
  ))
  else $error("serial: busy rose without a start pulse");

  a_start_while_idle :
  assert property (@(posedge clk) disable iff (!rst_n) regs_ser_start_i |-> !ser_busy_o)
  else $error("serial: start pulse while busy");

  a_soft_reset_stops :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_soft_reset_i |=> (!ser_busy_o && !ser_wsc_q.wrstn))
  else $error("serial: soft reset did not stop the command and drive WRSTN low");

  a_wrstn_low_in_reset :
  assert property (@(negedge clk) (!rst_n && sva_reset_seen_q) |-> !wsc_o.wrstn)
  else $error("serial: WRSTN not low while the engine is in reset");

  // ---------------------------------------------------------------------------
  // WSC source select
  // ---------------------------------------------------------------------------
  a_internal_source :
  assert property (@(posedge clk) disable iff (!rst_n) !regs_wsc_ext_i |-> (wsc_o == ser_wsc_q))
  else $error("serial: WSC does not follow the internal source");

  a_external_source :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_wsc_ext_i |-> ((wsc_o.select_wir == ext_wsc_i.select_wir) &&
                        (wsc_o.shift_wr == ext_wsc_i.shift_wr) &&
                        (wsc_o.capture_wr == ext_wsc_i.capture_wr) &&
                        (wsc_o.update_wr == ext_wsc_i.update_wr) &&
                        (wsc_o.wrstn == (ext_wsc_i.wrstn && ser_wsc_q.wrstn)) &&
                        (wsi_o == ext_wsi_i)))
  else $error("serial: WSC does not follow the external source");

  a_ext_wso_follows :
  assert property (@(posedge clk) disable iff (!rst_n) ext_wso_o == wso_i)
  else $error("serial: ext_wso_o differs from wso_i");

endmodule

bind herd_tam_serial herd_tam_serial_sva u_herd_tam_serial_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .regs_ser_start_i (regs_ser_start_i),
    .regs_soft_reset_i(regs_soft_reset_i),
    .regs_wsc_ext_i   (regs_wsc_ext_i),
    .ser_busy_o       (ser_busy_o),
    .wsc_o            (wsc_o),
    .wsi_o            (wsi_o),
    .wso_i            (wso_i),
    .ext_wsc_i        (ext_wsc_i),
    .ext_wsi_i        (ext_wsi_i),
    .ext_wso_o        (ext_wso_o),
    .ser_wsc_q        (ser_wsc_q)
);
