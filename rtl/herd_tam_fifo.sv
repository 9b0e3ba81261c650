// herd-tam show-ahead FIFO of flops: the head is visible on rd_data_o while
// rd_valid_o is high, a write is visible from the clock after its edge.
// Pointers and count are reset; the storage is datapath and is not.
module herd_tam_fifo #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 4
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       wr_en_i,
    input  logic [          WIDTH-1:0] wr_data_i,
    input  logic                       rd_en_i,
    input  logic                       flush_i,
    output logic [          WIDTH-1:0] rd_data_o,
    output logic                       rd_valid_o,
    output logic                       full_o,
    output logic [$clog2(DEPTH+1)-1:0] count_o
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);
  localparam logic [PTR_W-1:0] PTR_LAST = PTR_W'(DEPTH - 1);
  localparam logic [CNT_W-1:0] CNT_FULL = CNT_W'(DEPTH);

  logic [WIDTH-1:0] fifo_mem_q     [DEPTH];
  logic [PTR_W-1:0] fifo_wr_ptr_q;
  logic [PTR_W-1:0] fifo_rd_ptr_q;
  logic [CNT_W-1:0] fifo_count_q;
  logic             fifo_wr_accept;
  logic             fifo_rd_accept;

  // Write when full and read when empty are ignored; the bound checker of the
  // user flags them as protocol errors.
  assign fifo_wr_accept = wr_en_i && (fifo_count_q != CNT_FULL) && !flush_i;
  assign fifo_rd_accept = rd_en_i && (fifo_count_q != '0) && !flush_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wr_ptr_q <= '0;
      fifo_rd_ptr_q <= '0;
      fifo_count_q  <= '0;
    end else if (flush_i) begin
      fifo_wr_ptr_q <= '0;
      fifo_rd_ptr_q <= '0;
      fifo_count_q  <= '0;
    end else begin
      if (fifo_wr_accept) begin
        fifo_wr_ptr_q <= (fifo_wr_ptr_q == PTR_LAST) ? '0 : fifo_wr_ptr_q + 1'b1;
      end
      if (fifo_rd_accept) begin
        fifo_rd_ptr_q <= (fifo_rd_ptr_q == PTR_LAST) ? '0 : fifo_rd_ptr_q + 1'b1;
      end
      if (fifo_wr_accept && !fifo_rd_accept) begin
        fifo_count_q <= fifo_count_q + 1'b1;
      end else if (fifo_rd_accept && !fifo_wr_accept) begin
        fifo_count_q <= fifo_count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fifo_wr_accept) begin
      fifo_mem_q[fifo_wr_ptr_q] <= wr_data_i;
    end
  end

  assign rd_data_o  = fifo_mem_q[fifo_rd_ptr_q];
  assign rd_valid_o = (fifo_count_q != '0);
  assign full_o     = (fifo_count_q == CNT_FULL);
  assign count_o    = fifo_count_q;

endmodule
