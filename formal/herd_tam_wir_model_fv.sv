// Reference model of the WIR for the wrapper proofs, from the specification's
// WIR actions, path-select table and step rule: the instruction in force (or
// transit) and the functional select pairs, with no reference to the RTL.
module herd_tam_wir_model_fv
  import herd_tam_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    input  wsc_t             wsc_i,
    input  logic             wsi_i,
    output logic [WIR_W-1:0] model_op_o,        // opcode register (the target)
    output logic             model_settled_o,   // both pairs at the target's
    output logic [      1:0] model_out_pair_o,  // {out_safe, out_update}
    output logic [      1:0] model_in_pair_o    // {in_safe, in_cell}
);

  // Functional select pairs of each instruction (every undefined opcode is
  // BYPASS, whose pairs are NORMAL's).
  function automatic logic [1:0] out_pair_of(logic [WIR_W-1:0] op);
    case (op)
      OP_INTEST:  out_pair_of = 2'b10;
      OP_EXTEST:  out_pair_of = 2'b01;
      OP_ISOLATE: out_pair_of = 2'b10;
      default:    out_pair_of = 2'b00;
    endcase
  endfunction

  function automatic logic [1:0] in_pair_of(logic [WIR_W-1:0] op);
    case (op)
      OP_INTEST:  in_pair_of = 2'b01;
      OP_EXTEST:  in_pair_of = 2'b10;
      OP_ISOLATE: in_pair_of = 2'b10;
      default:    in_pair_of = 2'b00;
    endcase
  endfunction

  // One step of a pair {safe, other} toward its target.
  function automatic logic [1:0] pair_step(logic [1:0] pair, logic [1:0] target);
    if ((pair ^ target) != 2'b11) begin
      pair_step = target;
    end else if (!pair[1]) begin
      pair_step = {1'b1, pair[0]};
    end else begin
      pair_step = {1'b1, target[0]};
    end
  endfunction

  // rst_n reaches the WIR through the wrapper's reset synchroniser:
  // asynchronous assertion, release two edges later.
  logic [1:0] model_rst_q;
  logic       model_rst_n;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_rst_q <= '0;
    end else begin
      model_rst_q <= {model_rst_q[0], 1'b1};
    end
  end

  assign model_rst_n = model_rst_q[1];

  // WIR actions, first match wins: WRSTN, CaptureWR, ShiftWR, UpdateWR.
  logic             model_capture;
  logic             model_shift;
  logic             model_update;
  logic [WIR_W-1:0] model_shift_q;
  logic [WIR_W-1:0] model_op_q;
  logic [WIR_W-1:0] model_op_d;
  logic [      1:0] model_out_pair_q;
  logic [      1:0] model_in_pair_q;

  assign model_capture = wsc_i.select_wir && wsc_i.capture_wr;
  assign model_shift = wsc_i.select_wir && !wsc_i.capture_wr && wsc_i.shift_wr;
  assign model_update = wsc_i.select_wir && !wsc_i.capture_wr && !wsc_i.shift_wr && wsc_i.update_wr;

  always_comb begin
    if (!wsc_i.wrstn) begin
      model_op_d = OP_NORMAL;
    end else if (model_update) begin
      model_op_d = model_shift_q;
    end else begin
      model_op_d = model_op_q;
    end
  end

  always_ff @(posedge clk or negedge model_rst_n) begin
    if (!model_rst_n) begin
      model_shift_q    <= OP_NORMAL;
      model_op_q       <= OP_NORMAL;
      model_out_pair_q <= 2'b00;
      model_in_pair_q  <= 2'b00;
    end else begin
      if (!wsc_i.wrstn) begin
        model_shift_q <= OP_NORMAL;
      end else if (model_capture) begin
        model_shift_q <= model_op_q;
      end else if (model_shift) begin
        model_shift_q <= {wsi_i, model_shift_q[WIR_W-1:1]};
      end
      model_op_q       <= model_op_d;
      model_out_pair_q <= pair_step(model_out_pair_q, out_pair_of(model_op_d));
      model_in_pair_q  <= pair_step(model_in_pair_q, in_pair_of(model_op_d));
    end
  end

  assign model_op_o = model_op_q;
  assign model_settled_o = (model_out_pair_q == out_pair_of(
      model_op_q
  )) && (model_in_pair_q == in_pair_of(
      model_op_q
  ));
  assign model_out_pair_o = model_out_pair_q;
  assign model_in_pair_o = model_in_pair_q;

endmodule
