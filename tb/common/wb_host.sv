// Behavioural Wishbone B4 pipelined host for the control slave: single
// accesses, back-to-back pipelined bursts that honour STALL, a watchdog on a
// missing ACK/ERR and a monitor for spurious terminations. Outputs change only
// with nonblocking assignments at the rising edge; inputs are sampled there.
module wb_host (
    input  logic        clk,
    input  logic        rst_n,
    output logic        cyc_o,
    output logic        stb_o,
    output logic        we_o,
    output logic [ 7:0] adr_o,
    output logic [31:0] dat_o,
    output logic [ 3:0] sel_o,
    input  logic [31:0] dat_i,
    input  logic        ack_i,
    input  logic        err_i,
    input  logic        stall_i
);

  // Configuration (declaration initialisers are the defaults).
  int timeout_cycles = 1000;  // clocks without progress before the watchdog
  bit timeout_fatal = 1'b1;  // 0: a timeout returns err = 1 instead
  bit quiet = 1'b0;  // 1: protocol violations are only counted

  // Results and counters for the testbench.
  longint edge_count = 0;  // rising edges seen so far
  longint last_accept_edge = 0;  // edge number that accepted the last request
  time last_accept_time = 0;
  longint last_response_edge = 0;
  int last_latency = 0;  // edges from accept to ACK/ERR of the last access
  int last_stall_cycles = 0;  // clocks the last access or burst was stalled
  int timeout_count = 0;
  int violation_count = 0;
  int pending = 0;  // requests accepted and not yet answered

  // Burst buffers: fill burst_* [0 .. count-1] and call burst(count).
  localparam int BURST_MAX = 64;
  logic burst_we[BURST_MAX];
  logic [7:0] burst_adr[BURST_MAX];
  logic [31:0] burst_wdata[BURST_MAX];
  logic [3:0] burst_sel[BURST_MAX];
  logic [31:0] burst_rdata[BURST_MAX];
  bit burst_err[BURST_MAX];
  longint burst_accept_edge[BURST_MAX];
  longint burst_response_edge[BURST_MAX];

  initial begin
    cyc_o = 1'b0;
    stb_o = 1'b0;
    we_o  = 1'b0;
    adr_o = 8'h0;
    dat_o = 32'h0;
    sel_o = 4'h0;
  end

  function automatic void violation(input string what);
    violation_count++;
    if (!quiet) begin
      $display("TEST FAILED: wb_host: %s at edge %0d (time %0t)", what, edge_count + 1, $time);
      $fatal(1, "wb_host protocol violation");
    end
  endfunction

  // Monitor: every ACK or ERR must answer an outstanding request.
  always @(posedge clk or negedge rst_n) begin : monitor
    int accepted;
    if (!rst_n) begin
      pending <= 0;
    end else begin
      edge_count <= edge_count + 1;
      accepted = (cyc_o && stb_o && !stall_i) ? 1 : 0;
      if (ack_i === 1'b1 && err_i === 1'b1) violation("ACK and ERR together");
      if (cyc_o && (^{ack_i, err_i}) === 1'bx) violation("ACK or ERR unknown while CYC high");
      if (cyc_o && stb_o && (^stall_i) === 1'bx) violation("STALL unknown on a request");
      if (!cyc_o) begin
        pending <= 0;
      end else if (ack_i === 1'b1 || err_i === 1'b1) begin
        if (pending + accepted == 0) violation("ACK or ERR without an outstanding request");
        else pending <= pending + accepted - 1;
      end else begin
        pending <= pending + accepted;
      end
    end
  end

  task automatic drive_request(input int index);
    stb_o <= 1'b1;
    we_o  <= burst_we[index];
    adr_o <= burst_adr[index];
    dat_o <= burst_wdata[index];
    sel_o <= burst_sel[index];
  endtask

  // Issue burst_*[0 .. count-1] in consecutive clocks (a stalled request is
  // held), collect the in-order responses, then release CYC.
  task automatic burst(input int count);
    int issued;
    int answered;
    int idle;
    bit accepted;
    if (count < 1 || count > BURST_MAX) begin
      $display("TEST FAILED: wb_host: burst length %0d out of range", count);
      $fatal(1, "wb_host burst length");
    end
    @(posedge clk);
    issued = 0;
    answered = 0;
    idle = 0;
    last_stall_cycles = 0;
    cyc_o <= 1'b1;
    drive_request(0);
    while (answered < count) begin
      @(posedge clk);
      accepted = stb_o && !stall_i;
      if (ack_i === 1'b1 || err_i === 1'b1) begin
        if (answered < issued + (accepted ? 1 : 0)) begin
          burst_rdata[answered] = dat_i;
          burst_err[answered] = (err_i === 1'b1);
          burst_response_edge[answered] = edge_count + 1;
          answered++;
          idle = 0;
        end
      end
      if (accepted) begin
        burst_accept_edge[issued] = edge_count + 1;
        last_accept_edge = edge_count + 1;
        last_accept_time = $time;
        issued++;
        idle = 0;
        if (issued < count) drive_request(issued);
        else begin
          stb_o <= 1'b0;
          we_o  <= 1'b0;
        end
      end else if (stb_o) begin
        last_stall_cycles++;
      end
      idle++;
      if (idle > timeout_cycles && answered < count) begin
        timeout_count++;
        if (timeout_fatal) begin
          $display("TEST FAILED: wb_host: no %s within %0d clocks (request %0d, adr 0x%02h)",
                   (issued > answered) ? "ACK/ERR" : "acceptance", timeout_cycles, answered,
                   burst_adr[answered]);
          $fatal(1, "wb_host watchdog");
        end
        for (int i = answered; i < count; i++) begin
          burst_err[i]   = 1'b1;
          burst_rdata[i] = 32'hx;
        end
        answered = count;
      end
    end
    last_response_edge = burst_response_edge[count-1];
    last_latency = int'(burst_response_edge[count-1] - burst_accept_edge[count-1]);
    cyc_o <= 1'b0;
    stb_o <= 1'b0;
    we_o  <= 1'b0;
  endtask

  task automatic write_sel(input logic [7:0] adr, input logic [31:0] data, input logic [3:0] sel,
                           output bit err);
    burst_we[0] = 1'b1;
    burst_adr[0] = adr;
    burst_wdata[0] = data;
    burst_sel[0] = sel;
    burst(1);
    err = burst_err[0];
  endtask

  task automatic write(input logic [7:0] adr, input logic [31:0] data, output bit err);
    write_sel(adr, data, 4'hF, err);
  endtask

  task automatic read(input logic [7:0] adr, output logic [31:0] data, output bit err);
    burst_we[0] = 1'b0;
    burst_adr[0] = adr;
    burst_wdata[0] = 32'h0;
    burst_sel[0] = 4'hF;
    burst(1);
    data = burst_rdata[0];
    err  = burst_err[0];
  endtask

  // count reads at adr, adr + stride, ... in consecutive clocks; results in
  // burst_rdata / burst_err.
  task automatic read_burst(input logic [7:0] adr, input int count, input int stride);
    for (int i = 0; i < count; i++) begin
      burst_we[i] = 1'b0;
      burst_adr[i] = adr + 8'(i * stride);
      burst_wdata[i] = 32'h0;
      burst_sel[i] = 4'hF;
    end
    burst(count);
  endtask

  // A write and a read in consecutive clocks within one cycle.
  task automatic write_read(input logic [7:0] wadr, input logic [31:0] wdata,
                            input logic [7:0] radr, output logic [31:0] rdata, output bit werr,
                            output bit rerr);
    burst_we[0] = 1'b1;
    burst_adr[0] = wadr;
    burst_wdata[0] = wdata;
    burst_sel[0] = 4'hF;
    burst_we[1] = 1'b0;
    burst_adr[1] = radr;
    burst_wdata[1] = 32'h0;
    burst_sel[1] = 4'hF;
    burst(2);
    werr  = burst_err[0];
    rerr  = burst_err[1];
    rdata = burst_rdata[1];
  endtask

  task automatic idle(input int clocks);
    repeat (clocks) @(posedge clk);
  endtask

endmodule
