// Bound checker for the WIR's break-before-make mode change, bound in
// herd_tam_wrapper so that it sees the reset pin: each functional mux's select
// pair changes in at most one bit per edge, steps as the specification states
// and passes the old instruction's source, the new one's or the safe value.
module herd_tam_wir_sva
  import herd_tam_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  rst_sync_n,
    input wsc_t                  wsc_i,
    input logic      [WIR_W-1:0] wir_op_q,
    input wir_mode_t             wir_mode_q,
    input wrp_ctrl_t             wir_ctrl_q
);

  // Sources of a functional mux, decoded from its select pair {safe, other}.
  typedef enum logic [1:0] {
    SRC_DIRECT = 2'd0,  // core output / tile input
    SRC_CELL   = 2'd1,  // update stage / input cell
    SRC_SAFE   = 2'd2
  } mux_src_e;

  function automatic mux_src_e pair_src(logic [1:0] sel_pair);
    if (sel_pair[1]) return SRC_SAFE;
    if (sel_pair[0]) return SRC_CELL;
    return SRC_DIRECT;
  endfunction

  // Functional select pairs of each instruction, from the instruction table;
  // undefined opcodes are BYPASS, whose pairs equal NORMAL's.
  function automatic logic [1:0] op_out_pair(logic [WIR_W-1:0] op);
    case (wir_op_e'(op))
      OP_INTEST, OP_ISOLATE: return 2'b10;  // safe
      OP_EXTEST: return 2'b01;  // update stage
      default: return 2'b00;  // NORMAL, BYPASS: core output
    endcase
  endfunction

  function automatic logic [1:0] op_in_pair(logic [WIR_W-1:0] op);
    case (wir_op_e'(op))
      OP_EXTEST, OP_ISOLATE: return 2'b10;  // safe
      OP_INTEST: return 2'b01;  // input cell
      default: return 2'b00;  // NORMAL, BYPASS: tile input
    endcase
  endfunction

  function automatic wir_mode_t op_to_mode(logic [WIR_W-1:0] op);
    wir_mode_t mode;
    mode = '0;
    case (wir_op_e'(op))
      OP_NORMAL: mode.normal = 1'b1;
      OP_INTEST: mode.intest = 1'b1;
      OP_EXTEST: mode.extest = 1'b1;
      OP_ISOLATE: mode.isolate = 1'b1;
      default: mode.bypass = 1'b1;
    endcase
    return mode;
  endfunction

  function automatic logic src_allowed(mux_src_e src, mux_src_e src_old, mux_src_e src_new);
    return (src == src_old) || (src == src_new) || (src == SRC_SAFE);
  endfunction

  // The specification's step of a select pair {safe, other} toward its target.
  function automatic logic [1:0] spec_step(logic [1:0] sel_pair, logic [1:0] target_pair);
    if ((sel_pair ^ target_pair) != 2'b11) return target_pair;
    if (sel_pair[1]) return {1'b1, target_pair[0]};
    return {1'b1, sel_pair[0]};
  endfunction

  logic     [1:0] out_pair;
  logic     [1:0] in_pair;
  logic     [1:0] out_target;
  logic     [1:0] in_target;
  logic           wir_op_load;
  logic           other_sel_clear;
  // Source of each mux in the last clock that was not an intermediate one: the
  // old instruction's while a change is in progress.
  mux_src_e       out_src_old_q;
  mux_src_e       in_src_old_q;

  assign out_pair = {wir_ctrl_q.out_safe, wir_ctrl_q.out_update};
  assign in_pair = {wir_ctrl_q.in_safe, wir_ctrl_q.in_cell};
  assign out_target = op_out_pair(wir_op_q);
  assign in_target = op_in_pair(wir_op_q);
  assign wir_op_load = !wsc_i.wrstn ||
      (wsc_i.select_wir && wsc_i.update_wr && !wsc_i.shift_wr && !wsc_i.capture_wr);
  assign other_sel_clear = !(wir_ctrl_q.clk_free || wir_ctrl_q.core_test || wir_ctrl_q.dr_wbr ||
                             wir_ctrl_q.wpp_wbr || wir_ctrl_q.wpp_bypass);

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      out_src_old_q <= SRC_DIRECT;
      in_src_old_q  <= SRC_DIRECT;
    end else if (!wir_mode_q.transit) begin
      out_src_old_q <= pair_src(out_pair);
      in_src_old_q  <= pair_src(in_pair);
    end
  end

`ifdef FORMAL
  // One-expression forms for read_slang proofs: each select pair against its
  // value in the previous clock.
  logic [1:0] out_pair_prev_q;
  logic [1:0] in_pair_prev_q;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      out_pair_prev_q <= 2'b00;
      in_pair_prev_q  <= 2'b00;
    end else begin
      out_pair_prev_q <= out_pair;
      in_pair_prev_q  <= in_pair;
    end
  end

  always_comb begin
    if (rst_sync_n) begin
      a_f_out_pair_one_bit : assert ((out_pair ^ out_pair_prev_q) != 2'b11);
      a_f_in_pair_one_bit : assert ((in_pair ^ in_pair_prev_q) != 2'b11);
    end
  end
`else
  default clocking cb @(posedge clk);
  endclocking
  // The pin term covers the first clock, when a reset held from time 0 has not
  // yet reached flops that start from a random state.
  default disable iff (!rst_n || !rst_sync_n);

  // ---------------------------------------------------------------------------
  // At most one select of each functional mux changes per edge
  // ---------------------------------------------------------------------------
  a_out_pair_one_bit :
  assert property ((out_pair ^ $past(out_pair)) != 2'b11)
  else $error("herd_tam_wir_sva: both tile-output selects changed at one edge");

  a_in_pair_one_bit :
  assert property ((in_pair ^ $past(in_pair)) != 2'b11)
  else $error("herd_tam_wir_sva: both core-input selects changed at one edge");

  // ---------------------------------------------------------------------------
  // Each mux passes the old instruction's source, the new one's or safe
  // ---------------------------------------------------------------------------
  a_out_src_old_new_safe :
  assert property (src_allowed(pair_src(out_pair), out_src_old_q, pair_src(out_target)))
  else $error("herd_tam_wir_sva: tile outputs pass a third source (selects %b)", out_pair);

  a_in_src_old_new_safe :
  assert property (src_allowed(pair_src(in_pair), in_src_old_q, pair_src(in_target)))
  else $error("herd_tam_wir_sva: core inputs pass a third source (selects %b)", in_pair);

  // ---------------------------------------------------------------------------
  // Step rule: every edge moves each pair one step toward the target of the
  // opcode register; the mode is transit exactly while a pair is short of it
  // ---------------------------------------------------------------------------
  a_out_pair_step :
  assert property (out_pair == spec_step($past(out_pair), out_target))
  else
    $error(
        "herd_tam_wir_sva: tile-output selects %b are not one step toward %b", out_pair, out_target
    );

  a_in_pair_step :
  assert property (in_pair == spec_step($past(in_pair), in_target))
  else
    $error(
        "herd_tam_wir_sva: core-input selects %b are not one step toward %b", in_pair, in_target
    );

  a_transit_while_short :
  assert property (wir_mode_q.transit == ((out_pair != out_target) || (in_pair != in_target)))
  else
    $error("herd_tam_wir_sva: mode %b against select pairs %b %b", wir_mode_q, out_pair, in_pair);

  a_settled_mode_is_target :
  assert property (!wir_mode_q.transit |-> (wir_mode_q == op_to_mode(wir_op_q)))
  else $error("herd_tam_wir_sva: settled mode %b does not match opcode %h", wir_mode_q, wir_op_q);

  a_transit_other_clear :
  assert property (wir_mode_q.transit |-> other_sel_clear)
  else $error("herd_tam_wir_sva: a non-functional select is set in an intermediate clock");

  a_transit_one_clock :
  assert property (wir_mode_q.transit && !wir_op_load |=> !wir_mode_q.transit)
  else $error("herd_tam_wir_sva: intermediate clock without a new target not followed by it");
`endif

endmodule

bind herd_tam_wrapper herd_tam_wir_sva u_herd_tam_wir_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .rst_sync_n(rst_sync_n),
    .wsc_i     (wsc_i),
    .wir_op_q  (u_wir.wir_op_q),
    .wir_mode_q(wir_mode),
    .wir_ctrl_q(wir_ctrl)
);
