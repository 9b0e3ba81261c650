// Unit testbench of herd_tam_misr: replays, clock by clock, the inputs the
// reference model wrote into +rundir (reset, control slave requests, WPC
// strobes, WPO of every tile, the WPO bits to drive unknown) and compares the
// outputs of every clock (ACK, ERR, STALL, IRQ, read data under the model's
// mask) with the model's.
module tb_misr
  import herd_tam_pkg::*;
#(
    parameter int N_TILES      = 16,
    parameter int TAM_W        = 8,
    parameter int SIG_W        = 32,
    parameter int MISR_LATENCY = 0,
    parameter int CLOCKS       = 131072
);

  localparam int WpoBits = N_TILES * TAM_W;
  localparam int WpcBits = 3 * N_TILES;
  localparam int BusBase = WpoBits + WpcBits;
  localparam int StimW = BusBase + 48;
  localparam int ExpW = 96;
  localparam int MaxErrors = 20;
  // Fields of an expected word (model/herd_tam_misr_model.py, UnitBench).
  localparam int ExpAck = 64;
  localparam int ExpErr = 65;
  localparam int ExpStall = 66;
  localparam int ExpIrq = 67;
  localparam int ExpChkBus = 68;
  localparam int ExpChkIrq = 69;
  localparam int ExpStep = 70;

  logic                          clk;
  logic                          rst_n;
  logic                          ctl_cyc;
  logic                          ctl_stb;
  logic                          ctl_we;
  logic [        7:0]            ctl_adr;
  logic [       31:0]            ctl_dat_w;
  logic [       31:0]            ctl_dat_r;
  logic [        3:0]            ctl_sel;
  logic                          ctl_ack;
  logic                          ctl_err;
  logic                          ctl_stall;
  logic [WpcBits-1:0]            wpc_bits;
  wpc_t [N_TILES-1:0]            wpc;
  logic [N_TILES-1:0][TAM_W-1:0] wpo;
  logic                          irq;

  assign wpc = wpc_bits;

  herd_tam_misr #(
      .N_TILES     (N_TILES),
      .TAM_W       (TAM_W),
      .SIG_W       (SIG_W),
      .MISR_LATENCY(MISR_LATENCY)
  ) u_misr (
      .clk        (clk),
      .rst_n      (rst_n),
      .ctl_cyc_i  (ctl_cyc),
      .ctl_stb_i  (ctl_stb),
      .ctl_we_i   (ctl_we),
      .ctl_adr_i  (ctl_adr),
      .ctl_dat_i  (ctl_dat_w),
      .ctl_sel_i  (ctl_sel),
      .ctl_dat_o  (ctl_dat_r),
      .ctl_ack_o  (ctl_ack),
      .ctl_err_o  (ctl_err),
      .ctl_stall_o(ctl_stall),
      .wpc_i      (wpc),
      .wpo_i      (wpo),
      .irq_o      (irq)
  );

  logic [StimW-1:0] stim[CLOCKS];
  logic [ExpW-1:0] expected[CLOCKS];
  // WPO bits the model never samples: unknown in Icarus when the case asks
  // for it; Verilator is two-state and keeps the random value there.
  logic [WpoBits-1:0] xmask[CLOCKS];
  logic use_xmask;
  logic [31:0] meta[5];
  string rundir;
  int errors = 0;
  int clocks_checked = 0;
  int reads_checked = 0;
  int acks_seen = 0;
  int errs_seen = 0;
  int stalls_seen = 0;
  int irq_high = 0;

  // Clock n lasts from edge n - 1 to edge n: its inputs are applied 1 ns
  // after edge n - 1 and its outputs compared at the falling edge.
  initial begin
    clk = 1'b1;
    forever #5 clk = ~clk;
  end

  task automatic apply(input logic [StimW-1:0] word, input logic [WpoBits-1:0] unknown);
    wpo = word[WpoBits-1:0];
`ifndef VERILATOR
    if (use_xmask) wpo = (word[WpoBits-1:0] & ~unknown) | ({WpoBits{1'bx}} & unknown);
`endif
    wpc_bits  = word[WpoBits+:WpcBits];
    ctl_sel   = word[BusBase+:4];
    ctl_dat_w = word[BusBase+4+:32];
    ctl_adr   = word[BusBase+36+:8];
    ctl_we    = word[BusBase+44];
    ctl_stb   = word[BusBase+45];
    ctl_cyc   = word[BusBase+46];
    rst_n     = word[BusBase+47];
  endtask

  task automatic error(input int clock, input logic [ExpW-1:0] want, input string what);
    errors++;
    if (errors <= MaxErrors)
      $display(
          "TEST FAILED: clock %0d (step %0d of steps.txt): %s", clock, want[ExpStep+:16], what
      );
  endtask

  task automatic check(input int clock);
    logic [ExpW-1:0] want;
    logic [31:0] data_mask;
    want = expected[clock];
    data_mask = want[63:32];
    if (want[ExpChkBus]) begin
      clocks_checked++;
      if (ctl_ack !== want[ExpAck] || ctl_err !== want[ExpErr] || ctl_stall !== want[ExpStall])
        error(clock, want, $sformatf(
              "ack/err/stall %b%b%b, model %b%b%b",
              ctl_ack,
              ctl_err,
              ctl_stall,
              want[ExpAck],
              want[ExpErr],
              want[ExpStall]
              ));
      if (ctl_ack === 1'b1) acks_seen++;
      if (ctl_err === 1'b1) errs_seen++;
      if (ctl_stall === 1'b1) stalls_seen++;
    end
    if (want[ExpChkIrq]) begin
      if (irq !== want[ExpIrq])
        error(clock, want, $sformatf("irq_o %b, model %b", irq, want[ExpIrq]));
      if (irq === 1'b1) irq_high++;
    end
    if (data_mask != 32'h0) begin
      reads_checked++;
      if ((ctl_dat_r & data_mask) !== (want[31:0] & data_mask))
        error(clock, want, $sformatf(
              "read data 0x%08h, model 0x%08h (mask 0x%08h)", ctl_dat_r, want[31:0], data_mask));
    end
  endtask

  initial begin : replay
    int count;
    logic [StimW-1:0] last_stim;
    logic [ExpW-1:0] last_expected;
    rst_n     = 1'b0;
    ctl_cyc   = 1'b0;
    ctl_stb   = 1'b0;
    ctl_we    = 1'b0;
    ctl_adr   = 8'h0;
    ctl_dat_w = 32'h0;
    ctl_sel   = 4'h0;
    wpc_bits  = '0;
    wpo       = '0;
    if (!$value$plusargs("rundir=%s", rundir)) begin
      $display("TEST FAILED: no +rundir");
      $fatal(1, "no rundir");
    end
    for (int i = 0; i < 5; i++) meta[i] = 'x;
    $readmemh({rundir, "/meta.hex"}, meta);
    if ($isunknown(meta[0]) || $isunknown(meta[1]) || $isunknown(meta[4])) begin
      $display("TEST FAILED: meta.hex missing or short in %s", rundir);
      $fatal(1, "no input files");
    end
    count = int'(meta[0]);
    if (count < 1 || count > CLOCKS) begin
      $display("TEST FAILED: %0d clocks in the files, the testbench holds %0d", count, CLOCKS);
      $fatal(1, "trace length");
    end
    if (meta[1] != {10'd0, 6'(SIG_W), 2'd0, 2'(MISR_LATENCY), 4'(TAM_W), 8'(N_TILES)}) begin
      $display("TEST FAILED: the files are for configuration 0x%08h", meta[1]);
      $fatal(1, "parameter mismatch");
    end
    $readmemh({rundir, "/stim.hex"}, stim, 0, count - 1);
    $readmemh({rundir, "/exp.hex"}, expected, 0, count - 1);
    use_xmask = (meta[4] == 32'd1);
    if (use_xmask) begin : read_xmask
      logic [WpoBits-1:0] last_xmask;
      $readmemh({rundir, "/xmask.hex"}, xmask, 0, count - 1);
      last_xmask = xmask[count-1];
      if ($isunknown(last_xmask)) begin
        $display("TEST FAILED: xmask.hex shorter than %0d clocks", count);
        $fatal(1, "short xmask file");
      end
    end
    // Copied first: Icarus misjudges $isunknown of a word picked by a
    // variable index at some widths.
    last_stim = stim[count-1];
    last_expected = expected[count-1];
    if ($isunknown(last_stim) || $isunknown(last_expected)) begin
      $display("TEST FAILED: stim.hex or exp.hex shorter than %0d clocks", count);
      $fatal(1, "short input files");
    end
    for (int clock = 0; clock < count; clock++) begin
      #1 apply(stim[clock], use_xmask ? xmask[clock] : '0);
      #4 check(clock);
      @(posedge clk);
    end
    $display(
        "replayed %0d clocks: %0d with bus checks, %0d reads compared, %0d ACK, %0d ERR, %0d STALL, %0d with irq_o high; model: %0d reads, %0d compacted slots",
        count, clocks_checked, reads_checked, acks_seen, errs_seen, stalls_seen, irq_high, meta[2],
        meta[3]);
    if (errors == 0 && reads_checked > 0 && reads_checked == int'(meta[2])) $display("TEST PASSED");
    else if (errors == 0)
      $display("TEST FAILED: %0d reads compared, the model wrote %0d", reads_checked, meta[2]);
    else $display("TEST FAILED: %0d mismatches", errors);
    $finish;
  end

endmodule
