// WBR output cell: a shift stage with a capture mux on the core output, an
// update stage that holds the driven value while the shift stage moves, and the
// functional mux that feeds the tile output.
module herd_tam_wbr_out_cell #(
    parameter logic SAFE_VALUE = 1'b0
) (
    input  logic clk,
    input  logic rst_n,
    input  logic update_rst_n_i,  // WRSTN: synchronous return to the safe value
    input  logic shift_en_i,      // take the predecessor
    input  logic capture_en_i,    // take the core output (INTEST capture)
    input  logic update_en_i,     // update stage takes the shift stage
    input  logic scan_i,          // predecessor in the segment
    output logic scan_o,          // shift stage, to the successor
    input  logic func_i,          // from the core output
    output logic func_o,          // tile output to the chip net
    input  logic safe_sel_i,      // wrp_ctrl_t.out_safe flop
    input  logic update_sel_i     // wrp_ctrl_t.out_update flop
);

  logic shift_q;
  logic update_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_q <= 1'b0;
    end else if (capture_en_i) begin
      shift_q <= func_i;
    end else if (shift_en_i) begin
      shift_q <= scan_i;
    end
  end

  // The safe value replaces the standard's high-impedance state, because the
  // tile output drives an on-chip net.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_q <= SAFE_VALUE;
    end else if (!update_rst_n_i) begin
      update_q <= SAFE_VALUE;
    end else if (update_en_i) begin
      update_q <= shift_q;
    end
  end

  assign scan_o = shift_q;

  // Each select is one flop of the WIR update stage, and the WIR changes at
  // most one of the two per edge (break before make through the safe value).
  always_comb begin
    if (safe_sel_i) begin
      func_o = SAFE_VALUE;
    end else if (update_sel_i) begin
      func_o = update_q;
    end else begin
      func_o = func_i;
    end
  end

endmodule
