// Bound checker of herd_tam_fetch: Wishbone B4 pipelined master rules, the
// prefetch room rule, the record range of a run and the FIFO handshakes.
module herd_tam_fetch_sva
  import herd_tam_pkg::*;
#(
    parameter int unsigned DEPTH = PREFETCH_DEPTH,
    parameter int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 pat_cyc_o,
    input logic                 pat_stb_o,
    input logic                 pat_we_o,
    input logic     [     31:0] pat_adr_o,
    input logic     [      3:0] pat_sel_o,
    input logic                 pat_err_i,
    input logic                 pat_stall_i,
    // only the record range of the configuration is checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input run_cfg_t             regs_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                 regs_run_start_i,
    input logic                 seq_fetch_stop_i,
    input logic                 seq_fetch_pop_i,
    input logic                 fetch_seq_valid_o,
    input logic                 fetch_err_o,
    input logic                 fetch_timeout_o,
    input logic     [CNT_W-1:0] fetch_outstanding_q,
    input logic     [CNT_W-1:0] fifo_count,
    input logic                 fifo_full,
    input logic                 fifo_wr_en,
    input logic                 fifo_flush
);

  // Independent record of the run: base, record total and requests accepted.
  logic [31:0] sva_base_q;
  logic [31:0] sva_total_q;
  logic [31:0] sva_req_count_q;
  logic        sva_req_accept;
  logic        sva_in_reset;

  // A named reset term keeps Verilator from seeing the synchronised reset
  // as both an asynchronous reset and a sampled signal.
  assign sva_in_reset   = !rst_n;

  assign sva_req_accept = pat_cyc_o && pat_stb_o && !pat_stall_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_base_q      <= '0;
      sva_total_q     <= '0;
      sva_req_count_q <= '0;
    end else if (regs_run_start_i) begin
      sva_base_q      <= {regs_cfg_i.pat_base[31:2], 2'b00};
      sva_total_q     <= 32'(regs_cfg_i.pat_count) * 32'(regs_cfg_i.shift_beats);
      sva_req_count_q <= '0;
    end else if (sva_req_accept) begin
      sva_req_count_q <= sva_req_count_q + 32'd1;
    end
  end

  a_stb_held_while_stalled :
  assert property (@(posedge clk) disable iff (sva_in_reset)
    (pat_stb_o && pat_stall_i && !seq_fetch_stop_i && !regs_run_start_i)
    |=> (!pat_cyc_o || (pat_stb_o && $stable(
      pat_adr_o
  ))))
  else $error("fetch: STB or ADR changed while the slave stalled");

  a_room_within_depth :
  assert property (@(posedge clk) disable iff (sva_in_reset)
    ((CNT_W + 1)'(fetch_outstanding_q) + (CNT_W + 1)'(fifo_count)) <= (CNT_W + 1)'(DEPTH))
  else $error("fetch: outstanding reads plus FIFO count exceed the prefetch depth");

  a_cyc_with_stb :
  assert property (@(posedge clk) disable iff (sva_in_reset) pat_stb_o |-> pat_cyc_o)
  else $error("fetch: STB without CYC");

  a_cyc_with_outstanding :
  assert property (@(posedge clk) disable iff (sva_in_reset)
    (fetch_outstanding_q != '0) |-> pat_cyc_o)
  else $error("fetch: CYC low with a read outstanding");

  a_no_request_after_last :
  assert property (@(posedge clk) disable iff (sva_in_reset)
    pat_stb_o |-> (sva_req_count_q < sva_total_q))
  else $error("fetch: request past the run's last record");

  a_request_address :
  assert property (@(posedge clk) disable iff (sva_in_reset)
    pat_stb_o |-> (pat_adr_o == (sva_base_q + (sva_req_count_q << 2))))
  else $error("fetch: request address out of sequence");

  a_read_only :
  assert property (@(posedge clk) disable iff (sva_in_reset) (!pat_we_o && (pat_sel_o == 4'hF)))
  else $error("fetch: master must issue full-word reads only");

  a_fifo_no_write_when_full :
  assert property (@(posedge clk) disable iff (sva_in_reset)
    (fifo_wr_en && !fifo_flush) |-> !fifo_full)
  else $error("fetch: FIFO write while full");

  a_fifo_no_pop_when_empty :
  assert property (@(posedge clk) disable iff (sva_in_reset)
    (seq_fetch_pop_i && !fifo_flush) |-> fetch_seq_valid_o)
  else $error("fetch: FIFO pop while empty");

  // An ERR in the clock of the sequencer's fetch stop pulse comes after the
  // run's end or stop and is ignored like a late ACK.
  a_cyc_dropped_after_err :
  assert property (@(posedge clk) disable iff (sva_in_reset)
    (pat_cyc_o && pat_err_i && (fetch_outstanding_q != '0) && !regs_run_start_i &&
     !seq_fetch_stop_i)
    |=> (!pat_cyc_o && fetch_err_o))
  else $error("fetch: CYC not dropped, or no error pulse, after ERR");

  a_err_ignored_at_stop :
  assert property (@(posedge clk) disable iff (sva_in_reset)
    (pat_cyc_o && pat_err_i && seq_fetch_stop_i && !regs_run_start_i)
    |=> (!pat_cyc_o && !fetch_err_o))
  else $error("fetch: ERR in the fetch stop clock not ignored");

  a_cyc_dropped_after_timeout :
  assert property (@(posedge clk) disable iff (sva_in_reset) fetch_timeout_o |-> !pat_cyc_o)
  else $error("fetch: CYC high in the clock of the timeout pulse");

  a_err_timeout_exclusive :
  assert property (@(posedge clk) disable iff (sva_in_reset) !(fetch_err_o && fetch_timeout_o))
  else $error("fetch: ERR and timeout pulses together");

  a_err_is_pulse :
  assert property (@(posedge clk) disable iff (sva_in_reset) fetch_err_o |=> !fetch_err_o)
  else $error("fetch: error pulse longer than one clock");

  a_timeout_is_pulse :
  assert property (@(posedge clk) disable iff (sva_in_reset) fetch_timeout_o |=> !fetch_timeout_o)
  else $error("fetch: timeout pulse longer than one clock");

  a_stop_drops_cyc :
  assert property (@(posedge clk) disable iff (sva_in_reset)
    (seq_fetch_stop_i && !regs_run_start_i) |=> (!pat_cyc_o && !fetch_seq_valid_o))
  else $error("fetch: CYC or FIFO not cleared by stop");

endmodule

bind herd_tam_fetch herd_tam_fetch_sva #(
    .DEPTH(DEPTH)
) u_herd_tam_fetch_sva (
    .clk                (clk),
    .rst_n              (rst_n),
    .pat_cyc_o          (pat_cyc_o),
    .pat_stb_o          (pat_stb_o),
    .pat_we_o           (pat_we_o),
    .pat_adr_o          (pat_adr_o),
    .pat_sel_o          (pat_sel_o),
    .pat_err_i          (pat_err_i),
    .pat_stall_i        (pat_stall_i),
    .regs_cfg_i         (regs_cfg_i),
    .regs_run_start_i   (regs_run_start_i),
    .seq_fetch_stop_i   (seq_fetch_stop_i),
    .seq_fetch_pop_i    (seq_fetch_pop_i),
    .fetch_seq_valid_o  (fetch_seq_valid_o),
    .fetch_err_o        (fetch_err_o),
    .fetch_timeout_o    (fetch_timeout_o),
    .fetch_outstanding_q(fetch_outstanding_q),
    .fifo_count         (fifo_count),
    .fifo_full          (fifo_full),
    .fifo_wr_en         (fifo_wr_en),
    .fifo_flush         (fifo_flush)
);
