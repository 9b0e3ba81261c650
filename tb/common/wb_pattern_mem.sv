// Behavioural Wishbone B4 pipelined pattern memory (read slave): in-order
// responses with random latency in [latency_min, latency_max], random STALL,
// ERR or no answer at a chosen address, protocol checks and counters. The
// testbench sets the configuration variables hierarchically before a run.
module wb_pattern_mem #(
    parameter int WORDS = 65536
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        cyc_i,
    input  logic        stb_i,
    input  logic        we_i,
    input  logic [31:0] adr_i,
    input  logic [ 3:0] sel_i,
    input  logic [31:0] dat_i,
    output logic [31:0] dat_o,
    output logic        ack_o,
    output logic        err_o,
    output logic        stall_o
);

  // Configuration (set by the testbench; declaration initialisers are the
  // defaults, so a testbench write at time 0 wins).
  int            latency_min = 1;
  int            latency_max = 1;
  int            stall_pct = 0;
  bit            err_en = 1'b0;
  logic   [31:0] err_addr = 32'h0;
  bit            hang_en = 1'b0;
  logic   [31:0] hang_addr = 32'h0;
  logic   [31:0] base = 32'h0;
  bit            quiet = 1'b0;
  bit            allow_write = 1'b0;

  // Counters for the testbench (cycle numbers count rising edges after time 0).
  longint        cycle_count = 0;
  int            accepted_count = 0;
  int            response_count = 0;
  int            ack_count = 0;
  int            err_count = 0;
  int            outstanding = 0;
  int            max_outstanding = 0;
  int            dropped_count = 0;
  int            out_of_range_count = 0;
  int            violation_count = 0;
  longint        first_accept_cycle = -1;
  longint        last_accept_cycle = -1;
  time           last_accept_time = 0;
  logic   [31:0] last_accept_addr = 32'h0;

  logic   [31:0] mem                      [WORDS];

  // Pending requests in acceptance order (circular buffer).
  localparam int QUEUE_DEPTH = 64;
  logic [31:0] queue_addr[QUEUE_DEPTH];
  logic [31:0] queue_wdata[QUEUE_DEPTH];
  logic [3:0] queue_sel[QUEUE_DEPTH];
  logic queue_we[QUEUE_DEPTH];
  longint queue_due[QUEUE_DEPTH];
  int queue_head = 0;
  int queue_count = 0;

  // Previous clock's stalled request, for the hold check.
  logic stalled_prev = 1'b0;
  logic [31:0] stalled_adr_prev = 32'h0;
  logic stalled_we_prev = 1'b0;

  logic ack_q = 1'b0;
  logic err_q = 1'b0;
  logic [31:0] dat_q;
  logic stall_q = 1'b0;

  // A slave must not terminate a cycle the master has ended.
  assign ack_o   = ack_q & cyc_i;
  assign err_o   = err_q & cyc_i;
  assign dat_o   = dat_q;
  assign stall_o = stall_q;

  initial begin
    for (int i = 0; i < WORDS; i++) mem[i] = 32'h0;
  end

  task automatic load(input string path);
    $readmemh(path, mem);
  endtask

  task automatic write_word(input logic [31:0] addr, input logic [31:0] data);
    int index;
    index = int'((addr - base) >> 2);
    if (index >= 0 && index < WORDS) mem[index] = data;
  endtask

  function automatic logic [31:0] read_word(input logic [31:0] addr);
    int index;
    index = int'((addr - base) >> 2);
    if (index >= 0 && index < WORDS) return mem[index];
    return 32'hx;
  endfunction

  task automatic clear_counters();
    accepted_count = 0;
    response_count = 0;
    ack_count = 0;
    err_count = 0;
    max_outstanding = outstanding;
    dropped_count = 0;
    out_of_range_count = 0;
    first_accept_cycle = -1;
    last_accept_cycle = -1;
  endtask

  function automatic void violation(input string what);
    violation_count++;
    if (!quiet) begin
      $display("TEST FAILED: wb_pattern_mem: %s at cycle %0d (time %0t)", what, cycle_count, $time);
      $fatal(1, "wb_pattern_mem protocol violation");
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin : slave
    int lat;
    int tail;
    int index;
    if (!rst_n) begin
      queue_head  = 0;
      queue_count = 0;
      outstanding = 0;
      ack_q <= 1'b0;
      err_q <= 1'b0;
      dat_q <= 32'hx;
      stall_q <= 1'b0;
      stalled_prev <= 1'b0;
    end else begin
      cycle_count++;
      // Protocol checks on what this edge samples.
      if ((^cyc_i) === 1'bx) violation("CYC unknown out of reset");
      if (!cyc_i && stb_i === 1'b1) violation("STB high with CYC low");
      if (cyc_i && (^stb_i) === 1'bx) violation("STB unknown while CYC high");
      if (cyc_i && stb_i && (^adr_i) === 1'bx) violation("ADR unknown on a request");
      if (stalled_prev && cyc_i) begin
        if (stb_i !== 1'b1) violation("STB dropped while stalled");
        else if (adr_i !== stalled_adr_prev) violation("ADR changed while stalled");
        else if (we_i !== stalled_we_prev) violation("WE changed while stalled");
      end
      stalled_prev <= cyc_i && stb_i && stall_q;
      stalled_adr_prev <= adr_i;
      stalled_we_prev <= we_i;

      // The previous clock's response was sampled at this edge.
      if (cyc_i && (ack_q || err_q)) begin
        outstanding = outstanding - 1;
        response_count++;
      end

      if (!cyc_i) begin
        // End of cycle: every outstanding request is dropped.
        dropped_count += queue_count;
        queue_count = 0;
        outstanding = 0;
        ack_q <= 1'b0;
        err_q <= 1'b0;
        dat_q <= 32'hx;
      end else begin
        // Accept a request presented in the clock ending at this edge.
        if (stb_i && !stall_q) begin
          if (we_i && !allow_write) violation("write request to the read-only pattern memory");
          if (queue_count == QUEUE_DEPTH) violation("more than 64 outstanding requests");
          lat = (latency_max > latency_min) ? int'($urandom_range(latency_max, latency_min)) :
              latency_min;
          if (lat < 1) lat = 1;
          tail = (queue_head + queue_count) % QUEUE_DEPTH;
          queue_addr[tail] = adr_i;
          queue_wdata[tail] = dat_i;
          queue_sel[tail] = sel_i;
          queue_we[tail] = we_i;
          queue_due[tail] = cycle_count + longint'(lat);
          queue_count++;
          outstanding++;
          if (outstanding > max_outstanding) max_outstanding = outstanding;
          accepted_count++;
          if (first_accept_cycle < 0) first_accept_cycle = cycle_count;
          last_accept_cycle = cycle_count;
          last_accept_time  = $time;
          last_accept_addr  = adr_i;
        end
        // Respond to the oldest request when its latency has elapsed; the
        // response is sampled by the master at the next edge.
        ack_q <= 1'b0;
        err_q <= 1'b0;
        dat_q <= 32'hx;
        if (queue_count > 0 && queue_due[queue_head] <= cycle_count + 1 &&
            !(hang_en && queue_addr[queue_head] == hang_addr)) begin
          if (err_en && queue_addr[queue_head] == err_addr) begin
            err_q <= 1'b1;
            err_count++;
          end else begin
            ack_q <= 1'b1;
            ack_count++;
            index = int'((queue_addr[queue_head] - base) >> 2);
            if (index >= 0 && index < WORDS) begin
              if (queue_we[queue_head]) begin
                for (int lane = 0; lane < 4; lane++) begin
                  if (queue_sel[queue_head][lane])
                    mem[index][lane*8+:8] = queue_wdata[queue_head][lane*8+:8];
                end
              end
              dat_q <= mem[index];
            end else begin
              out_of_range_count++;
              dat_q <= 32'hx;
            end
          end
          queue_head  = (queue_head + 1) % QUEUE_DEPTH;
          queue_count = queue_count - 1;
        end
      end
      stall_q <= (stall_pct > 0) && (int'($urandom_range(99, 0)) < stall_pct);
    end
  end

endmodule
