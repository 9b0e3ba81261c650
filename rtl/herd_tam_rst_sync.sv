// Reset synchroniser: asynchronous assertion, release synchronised to clk by
// two flops so that every flop of the block leaves reset in the same clock.
module herd_tam_rst_sync (
    input  logic clk,
    input  logic rst_n_i,
    output logic rst_n_o
);

  // The first stage may go metastable when rst_n_i rises near an edge; the
  // second gives it a clock to resolve before the release reaches the block.
  logic rst_meta_q;
  logic rst_sync_q;

  always_ff @(posedge clk or negedge rst_n_i) begin
    if (!rst_n_i) begin
      rst_meta_q <= 1'b0;
      rst_sync_q <= 1'b0;
    end else begin
      rst_meta_q <= 1'b1;
      rst_sync_q <= rst_meta_q;
    end
  end

  assign rst_n_o = rst_sync_q;

endmodule
