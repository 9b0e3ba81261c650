// Synchronizer wrapper: two flops per bit for signals asynchronous to clk,
// with a reset value per bit.
module herd_tam_sync #(
    parameter int unsigned WIDTH = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] async_i,
    output logic [WIDTH-1:0] sync_o
);

  // The first stage may go metastable; the second gives it a clock period to
  // resolve before anything decodes the value.
  logic [WIDTH-1:0] sync_meta_q;
  logic [WIDTH-1:0] sync_out_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_meta_q <= RESET_VALUE;
      sync_out_q  <= RESET_VALUE;
    end else begin
      sync_meta_q <= async_i;
      sync_out_q  <= sync_meta_q;
    end
  end

  assign sync_o = sync_out_q;

endmodule
