// herd_tam_tap CTL_ACCESS bridge: the 46-bit data register and a single-transfer
// Wishbone B4 pipelined master with a fixed no-response limit.
module herd_tam_tap_bridge
  import herd_tam_tap_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    // Data-register steps, already qualified by the CTL_ACCESS instruction
    input  logic        tap_bridge_capture_i,
    input  logic        tap_bridge_shift_i,
    input  logic        tap_bridge_update_i,
    input  logic        sync_bridge_tdi_i,
    output logic        bridge_tdo_o,
    // Wishbone B4 pipelined master
    output logic        ctl_cyc_o,
    output logic        ctl_stb_o,
    output logic        ctl_we_o,
    output logic [ 7:0] ctl_adr_o,
    output logic [31:0] ctl_dat_o,
    output logic [ 3:0] ctl_sel_o,
    input  logic [31:0] ctl_dat_i,
    input  logic        ctl_ack_i,
    input  logic        ctl_err_i,
    input  logic        ctl_stall_i
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int unsigned TIMER_W = $clog2(CTL_TIMEOUT_CLOCKS);
  localparam logic [TIMER_W-1:0] TIMER_LAST = TIMER_W'(CTL_TIMEOUT_CLOCKS - 1);
  // Shifting steps since Capture-DR, saturating once the register is full.
  localparam int unsigned STEPS_W = $clog2(CTL_DR_W + 1);
  localparam logic [STEPS_W-1:0] STEPS_FULL = STEPS_W'(CTL_DR_W);

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------
  logic        [CTL_DR_W-1:0] bridge_dr_q;
  logic        [CTL_DR_W-1:0] bridge_dr_d;
  logic                       bridge_dr_en;
  ctl_req_t                   bridge_req;
  ctl_status_t                bridge_status;

  logic                       bridge_cyc_q;
  logic                       bridge_stb_q;
  logic                       bridge_we_q;
  logic        [         7:0] bridge_adr_q;
  logic        [        31:0] bridge_dat_q;
  logic        [         3:0] bridge_sel_q;
  logic                       bridge_done_q;
  logic                       bridge_ack_q;
  logic                       bridge_err_q;
  logic                       bridge_timeout_q;
  logic                       bridge_refused_q;
  logic                       bridge_short_q;
  logic        [ STEPS_W-1:0] bridge_steps_q;
  logic                       bridge_steps_en;
  logic                       bridge_full;
  logic        [        31:0] bridge_rdata_q;
  logic        [        31:0] bridge_rdata_d;
  logic        [ TIMER_W-1:0] bridge_timer_q;

  logic                       bridge_issue;
  logic                       bridge_refuse;
  logic                       bridge_short;
  logic                       bridge_response;
  logic                       bridge_expire;
  logic                       bridge_end;
  logic                       bridge_accept;

  // ---------------------------------------------------------------------------
  // Data register: capture the status flops, shift right with TDI entering the
  // last bit, and hand the request to the master at Update-DR.
  // ---------------------------------------------------------------------------
  always_comb begin
    bridge_status            = '0;
    bridge_status.rdata      = bridge_rdata_q;
    bridge_status.short_scan = bridge_short_q;
    bridge_status.refused    = bridge_refused_q;
    bridge_status.busy       = bridge_cyc_q;
    bridge_status.timeout    = bridge_timeout_q;
    bridge_status.err        = bridge_err_q;
    bridge_status.ack        = bridge_ack_q;
    bridge_status.done       = bridge_done_q;
  end

  assign bridge_dr_en = tap_bridge_capture_i | tap_bridge_shift_i;
  assign bridge_dr_d  = tap_bridge_capture_i ? bridge_status :
      {sync_bridge_tdi_i, bridge_dr_q[CTL_DR_W-1:1]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bridge_dr_q <= '0;
    end else if (bridge_dr_en) begin
      bridge_dr_q <= bridge_dr_d;
    end
  end

  // A scan shorter than the register leaves captured status bits in the
  // request fields: such a request is dropped, never issued. Longer scans
  // are normal on a board chain and keep the last CTL_DR_W bits.
  assign bridge_full     = bridge_steps_q == STEPS_FULL;
  assign bridge_steps_en = tap_bridge_capture_i | (tap_bridge_shift_i & ~bridge_full);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bridge_steps_q <= '0;
    end else if (bridge_steps_en) begin
      bridge_steps_q <= tap_bridge_capture_i ? '0 : bridge_steps_q + 1'b1;
    end
  end

  assign bridge_req      = bridge_dr_q;
  assign bridge_short    = tap_bridge_update_i & bridge_req.req & ~bridge_full;
  assign bridge_issue    = tap_bridge_update_i & bridge_req.req & bridge_full & ~bridge_cyc_q;
  assign bridge_refuse   = tap_bridge_update_i & bridge_req.req & bridge_full & bridge_cyc_q;

  // ---------------------------------------------------------------------------
  // Wishbone master: one transfer at a time. CYC is the busy flag; STB drops
  // at the edge that finds the slave not stalled; the transfer ends at the
  // first ACK or ERR, or at the limit.
  // ---------------------------------------------------------------------------
  assign bridge_response = bridge_cyc_q & (ctl_ack_i | ctl_err_i);
  assign bridge_expire   = bridge_cyc_q & ~bridge_response & (bridge_timer_q == TIMER_LAST);
  assign bridge_end      = bridge_response | bridge_expire;
  assign bridge_accept   = bridge_stb_q & ~ctl_stall_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bridge_cyc_q <= 1'b0;
      bridge_stb_q <= 1'b0;
    end else if (bridge_issue) begin
      bridge_cyc_q <= 1'b1;
      bridge_stb_q <= 1'b1;
    end else if (bridge_end) begin
      bridge_cyc_q <= 1'b0;
      bridge_stb_q <= 1'b0;
    end else if (bridge_accept) begin
      bridge_stb_q <= 1'b0;
    end
  end

  // Request fields hold from one issue to the next.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bridge_we_q  <= 1'b0;
      bridge_adr_q <= '0;
      bridge_dat_q <= '0;
      bridge_sel_q <= '0;
    end else if (bridge_issue) begin
      bridge_we_q  <= bridge_req.we;
      bridge_adr_q <= bridge_req.adr;
      bridge_dat_q <= bridge_req.wdata;
      bridge_sel_q <= bridge_req.sel;
    end
  end

  // Clocks since the issue; only its value while CYC is high matters.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bridge_timer_q <= '0;
    end else if (bridge_issue) begin
      bridge_timer_q <= '0;
    end else if (bridge_cyc_q) begin
      bridge_timer_q <= bridge_timer_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Status: cleared at the issue, set at the end. A transfer cannot issue and
  // end at one edge, since it issues only with CYC low.
  // ---------------------------------------------------------------------------
  assign bridge_rdata_d = (ctl_ack_i & ~bridge_we_q) ? ctl_dat_i : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bridge_done_q    <= 1'b0;
      bridge_ack_q     <= 1'b0;
      bridge_err_q     <= 1'b0;
      bridge_timeout_q <= 1'b0;
      bridge_rdata_q   <= '0;
    end else if (bridge_issue) begin
      bridge_done_q    <= 1'b0;
      bridge_ack_q     <= 1'b0;
      bridge_err_q     <= 1'b0;
      bridge_timeout_q <= 1'b0;
      bridge_rdata_q   <= '0;
    end else if (bridge_end) begin
      bridge_done_q    <= 1'b1;
      bridge_ack_q     <= ctl_ack_i;
      bridge_err_q     <= ctl_err_i;
      bridge_timeout_q <= bridge_expire;
      bridge_rdata_q   <= bridge_rdata_d;
    end
  end

  // Sticky refusal flag, cleared by the capture that reports it. A refusal
  // comes at a falling-edge step and a capture at a rising-edge step, so the
  // two never meet at one edge.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bridge_refused_q <= 1'b0;
    end else if (bridge_refuse) begin
      bridge_refused_q <= 1'b1;
    end else if (tap_bridge_capture_i) begin
      bridge_refused_q <= 1'b0;
    end
  end

  // Sticky short-scan flag, the same way.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bridge_short_q <= 1'b0;
    end else if (bridge_short) begin
      bridge_short_q <= 1'b1;
    end else if (tap_bridge_capture_i) begin
      bridge_short_q <= 1'b0;
    end
  end

  assign bridge_tdo_o = bridge_dr_q[0];
  assign ctl_cyc_o    = bridge_cyc_q;
  assign ctl_stb_o    = bridge_stb_q;
  assign ctl_we_o     = bridge_we_q;
  assign ctl_adr_o    = bridge_adr_q;
  assign ctl_dat_o    = bridge_dat_q;
  assign ctl_sel_o    = bridge_sel_q;

endmodule
