// herd_tam_misr signature RAM wrapper: one write port and two synchronous
// read ports over flop storage (read-before-write on a shared address), no
// reset.
module herd_tam_misr_ram #(
    parameter int unsigned DEPTH = 16,
    parameter int unsigned WIDTH = 32
) (
    input  logic                     clk,
    input  logic                     wr_en_i,
    input  logic [$clog2(DEPTH)-1:0] wr_addr_i,
    input  logic [        WIDTH-1:0] wr_data_i,
    input  logic                     rd_a_en_i,
    input  logic [$clog2(DEPTH)-1:0] rd_a_addr_i,
    output logic [        WIDTH-1:0] rd_a_data_o,
    input  logic                     rd_b_en_i,
    input  logic [$clog2(DEPTH)-1:0] rd_b_addr_i,
    output logic [        WIDTH-1:0] rd_b_data_o
);

  // Above this size synthesis would need the PDK's SRAM macros, whose timing
  // views do not meet sign-off; the specification keeps the array in flops.
  localparam int unsigned MAX_BITS = 4096;

  if (DEPTH * WIDTH > MAX_BITS) begin : g_bad_size
    $error("herd_tam_misr_ram: DEPTH * WIDTH exceeds 4096 bits");
  end

  // Storage is datapath: the signature unit's valid vector masks every entry
  // not written since the last seeding.
  logic [WIDTH-1:0] mem_q       [DEPTH];
  logic [WIDTH-1:0] rd_a_data_q;
  logic [WIDTH-1:0] rd_b_data_q;

  always_ff @(posedge clk) begin
    if (wr_en_i) begin
      mem_q[wr_addr_i] <= wr_data_i;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_a_en_i) begin
      rd_a_data_q <= mem_q[rd_a_addr_i];
    end
  end

  always_ff @(posedge clk) begin
    if (rd_b_en_i) begin
      rd_b_data_q <= mem_q[rd_b_addr_i];
    end
  end

  assign rd_a_data_o = rd_a_data_q;
  assign rd_b_data_o = rd_b_data_q;

endmodule
