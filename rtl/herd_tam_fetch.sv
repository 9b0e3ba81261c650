// herd-tam pattern fetch: Wishbone B4 pipelined read master that streams the
// run's records in address order into a show-ahead prefetch FIFO, with a
// fetch timeout and the address of the request that failed.
module herd_tam_fetch
  import herd_tam_pkg::*;
#(
    parameter int unsigned DEPTH = PREFETCH_DEPTH
) (
    input  logic            clk,
    input  logic            rst_n,
    // Wishbone B4 pipelined master
    output logic            pat_cyc_o,
    output logic            pat_stb_o,
    output logic            pat_we_o,
    output logic     [31:0] pat_adr_o,
    output logic     [ 3:0] pat_sel_o,
    output logic     [31:0] pat_dat_o,
    input  logic     [31:0] pat_dat_i,
    input  logic            pat_ack_i,
    input  logic            pat_err_i,
    input  logic            pat_stall_i,
    // run control; fetch needs only the record range and the timeout of the
    // shared configuration
    input  run_cfg_t        regs_cfg_i,
    input  logic            regs_run_start_i,
    input  logic            seq_fetch_stop_i,
    input  logic            seq_fetch_pop_i,
    // FIFO head to the sequencer
    output rec_t            fetch_seq_rec_o,
    output logic            fetch_seq_valid_o,
    // errors
    output logic            fetch_err_o,
    output logic            fetch_timeout_o,
    output logic     [31:0] fetch_regs_fail_addr_o
);

  localparam int unsigned CNT_W = $clog2(DEPTH + 1);
  localparam logic [CNT_W:0] ROOM_LIMIT = (CNT_W + 1)'(DEPTH);
  localparam logic [31:0] REC_BYTES = 32'd4;

  // Latched run configuration
  logic [BEAT_W-1:0] fetch_beat_last_q;  // SHIFT_BEATS - 1
  logic [PAT_W-1:0] fetch_pat_last_q;  // PAT_COUNT - 1
  logic [15:0] fetch_timeout_limit_q;

  // Request side: position of the next record to request
  logic fetch_active_q;  // between start and stop or abort
  logic fetch_req_left_q;  // records remain to be requested
  logic [BEAT_W-1:0] fetch_req_beat_q;
  logic [PAT_W-1:0] fetch_req_pat_q;
  logic [31:0] fetch_req_addr_q;
  logic fetch_req_last;
  logic fetch_req_room;
  logic fetch_req_accept;

  // Response side
  logic [CNT_W-1:0] fetch_outstanding_q;
  logic [31:0] fetch_resp_addr_q;  // address of the oldest outstanding request
  logic [15:0] fetch_wait_count_q;
  logic fetch_resp_ack;
  logic fetch_resp_err;
  logic fetch_wait_expired;
  logic fetch_abort;
  logic fetch_err_q;
  logic fetch_timeout_q;
  logic [31:0] fetch_fail_addr_q;

  // FIFO
  logic fifo_flush;
  logic fifo_wr_en;
  logic [31:0] fifo_rd_data;
  logic fifo_rd_valid;
  // Full is implied by the room rule above; the bound checker observes it.
  logic fifo_full;
  logic [CNT_W-1:0] fifo_count;

  // ---------------------------------------------------------------------------
  // Request issue. Only an accepted request raises FIFO count plus outstanding
  // (an ACK moves one from outstanding to the FIFO, a pop frees one), so a
  // presented request keeps its room and STB stays high until accepted.
  // ---------------------------------------------------------------------------
  assign fetch_req_last = (fetch_req_beat_q == fetch_beat_last_q) &&
                          (fetch_req_pat_q == fetch_pat_last_q);
  assign fetch_req_room = ({1'b0, fifo_count} + {1'b0, fetch_outstanding_q}) < ROOM_LIMIT;

  assign pat_stb_o = fetch_active_q && fetch_req_left_q && fetch_req_room;
  assign pat_cyc_o = pat_stb_o || (fetch_active_q && (fetch_outstanding_q != '0));
  assign pat_adr_o = fetch_req_addr_q;
  assign pat_we_o = 1'b0;
  assign pat_sel_o = 4'hF;
  assign pat_dat_o = '0;

  assign fetch_req_accept = pat_stb_o && !pat_stall_i;

  // ---------------------------------------------------------------------------
  // Responses arrive in request order; one with nothing outstanding, or after
  // stop or abort, is not ours and is ignored. ERR wins over a stray ACK.
  // ---------------------------------------------------------------------------
  assign fetch_resp_err = fetch_active_q && (fetch_outstanding_q != '0) && pat_err_i &&
                          !seq_fetch_stop_i;
  assign fetch_resp_ack = fetch_active_q && (fetch_outstanding_q != '0) && pat_ack_i &&
                          !pat_err_i && !seq_fetch_stop_i;

  // The wait counter counts clocks with CYC high and no response; it expires in
  // the clock that completes FETCH_TIMEOUT such clocks.
  assign fetch_wait_expired = pat_cyc_o && !pat_ack_i && !pat_err_i && !seq_fetch_stop_i &&
                              (fetch_timeout_limit_q != '0) &&
                              ((fetch_wait_count_q + 16'd1) == fetch_timeout_limit_q);

  assign fetch_abort = fetch_resp_err || fetch_wait_expired;

  assign fifo_flush = regs_run_start_i || seq_fetch_stop_i;
  assign fifo_wr_en = fetch_resp_ack;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_beat_last_q     <= '0;
      fetch_pat_last_q      <= '0;
      fetch_timeout_limit_q <= '0;
    end else if (regs_run_start_i) begin
      fetch_beat_last_q     <= regs_cfg_i.shift_beats - 1'b1;
      fetch_pat_last_q      <= regs_cfg_i.pat_count - 1'b1;
      fetch_timeout_limit_q <= regs_cfg_i.fetch_timeout;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_active_q   <= 1'b0;
      fetch_req_left_q <= 1'b0;
      fetch_req_beat_q <= '0;
      fetch_req_pat_q  <= '0;
      fetch_req_addr_q <= '0;
    end else if (regs_run_start_i) begin
      // A start without records cannot be legal; it fetches nothing.
      fetch_active_q   <= 1'b1;
      fetch_req_left_q <= (regs_cfg_i.shift_beats != '0) && (regs_cfg_i.pat_count != '0);
      fetch_req_beat_q <= '0;
      fetch_req_pat_q  <= '0;
      fetch_req_addr_q <= {regs_cfg_i.pat_base[31:2], 2'b00};
    end else if (seq_fetch_stop_i || fetch_abort) begin
      fetch_active_q   <= 1'b0;
      fetch_req_left_q <= 1'b0;
    end else if (fetch_req_accept) begin
      fetch_req_addr_q <= fetch_req_addr_q + REC_BYTES;
      if (fetch_req_last) begin
        fetch_req_left_q <= 1'b0;
      end else if (fetch_req_beat_q == fetch_beat_last_q) begin
        fetch_req_beat_q <= '0;
        fetch_req_pat_q  <= fetch_req_pat_q + 1'b1;
      end else begin
        fetch_req_beat_q <= fetch_req_beat_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_outstanding_q <= '0;
      fetch_resp_addr_q   <= '0;
    end else if (regs_run_start_i) begin
      fetch_outstanding_q <= '0;
      fetch_resp_addr_q   <= {regs_cfg_i.pat_base[31:2], 2'b00};
    end else if (seq_fetch_stop_i || fetch_abort) begin
      fetch_outstanding_q <= '0;
    end else begin
      if (fetch_req_accept && !fetch_resp_ack) begin
        fetch_outstanding_q <= fetch_outstanding_q + 1'b1;
      end else if (fetch_resp_ack && !fetch_req_accept) begin
        fetch_outstanding_q <= fetch_outstanding_q - 1'b1;
      end
      if (fetch_resp_ack) begin
        fetch_resp_addr_q <= fetch_resp_addr_q + REC_BYTES;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_wait_count_q <= '0;
    end else if (!pat_cyc_o || pat_ack_i || pat_err_i) begin
      fetch_wait_count_q <= '0;
    end else begin
      fetch_wait_count_q <= fetch_wait_count_q + 16'd1;
    end
  end

  // Error pulses in the clock after the response edge; the failing address is
  // the oldest outstanding request (the presented one if none is outstanding).
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_err_q       <= 1'b0;
      fetch_timeout_q   <= 1'b0;
      fetch_fail_addr_q <= '0;
    end else begin
      fetch_err_q     <= fetch_resp_err;
      fetch_timeout_q <= fetch_wait_expired;
      if (regs_run_start_i) begin
        fetch_fail_addr_q <= '0;
      end else if (fetch_abort) begin
        fetch_fail_addr_q <= fetch_resp_addr_q;
      end
    end
  end

  assign fetch_err_o            = fetch_err_q;
  assign fetch_timeout_o        = fetch_timeout_q;
  assign fetch_regs_fail_addr_o = fetch_fail_addr_q;

  herd_tam_fifo #(
      .WIDTH(32),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .wr_en_i   (fifo_wr_en),
      .wr_data_i (pat_dat_i),
      .rd_en_i   (seq_fetch_pop_i),
      .flush_i   (fifo_flush),
      .rd_data_o (fifo_rd_data),
      .rd_valid_o(fifo_rd_valid),
      .full_o    (fifo_full),
      .count_o   (fifo_count)
  );

  assign fetch_seq_rec_o   = rec_t'(fifo_rd_data);
  assign fetch_seq_valid_o = fifo_rd_valid;

  // The run mode, tile mask and FAIL_SKIP are the sequencer's and the checker's.
  logic unused_fetch_inputs;
  assign unused_fetch_inputs = ^{
    regs_cfg_i.outward, regs_cfg_i.stop_on_fail, regs_cfg_i.fail_skip, regs_cfg_i.tile_mask, fifo_full
  };

endmodule
