// Checker bound to ctg_bfp.
module ctg_bfp_checker
  import ctg_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        seq_fe_flush,
    input logic        rfft_bfp_chirp_valid,
    input logic        rfft_bfp_chirp_ready,
    input ctg_chirp_t  rfft_bfp_chirp,
    input logic        rfft_bfp_bin_valid,
    input logic        rfft_bfp_bin_ready,
    input ctg_bin_t    rfft_bfp_bin,
    input logic        bfp_out_chirp_valid,
    input logic        bfp_out_chirp_ready,
    input ctg_chirp_t  bfp_out_chirp,
    input logic        bfp_out_record_valid,
    input logic        bfp_out_record_ready,
    input ctg_record_t bfp_out_record,
    input logic        bfp_seq_idle,
    input logic        even_valid_q,
    input logic        records_held,
    input logic        encoder_busy
);

  // The reset only disables the properties here and is never sampled by a flop.
  /* verilator lint_off SYNCASYNCNET */

  logic               chirp_in;
  logic               bin_in;
  logic               chirp_out;
  logic               record_out;
  logic               in_open_q;
  logic [COUNT_W-1:0] bin_index_q;
  logic               out_open_q;
  logic [ PAIR_W-1:0] pair_index_q;

  assign chirp_in   = rfft_bfp_chirp_valid && rfft_bfp_chirp_ready;
  assign bin_in     = rfft_bfp_bin_valid && rfft_bfp_bin_ready;
  assign chirp_out  = bfp_out_chirp_valid && bfp_out_chirp_ready;
  assign record_out = bfp_out_record_valid && bfp_out_record_ready;

  // HANDSHAKES
  ctg_handshake_checker #(
      .WIDTH($bits(ctg_chirp_t))
  ) u_rfft_chirp (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(rfft_bfp_chirp_valid),
      .ready(rfft_bfp_chirp_ready),
      .data (rfft_bfp_chirp)
  );

  ctg_handshake_checker #(
      .WIDTH($bits(ctg_bin_t))
  ) u_rfft_bin (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(rfft_bfp_bin_valid),
      .ready(rfft_bfp_bin_ready),
      .data (rfft_bfp_bin)
  );

  ctg_handshake_checker #(
      .WIDTH($bits(ctg_chirp_t))
  ) u_out_chirp (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(bfp_out_chirp_valid),
      .ready(bfp_out_chirp_ready),
      .data (bfp_out_chirp)
  );

  ctg_handshake_checker #(
      .WIDTH($bits(ctg_record_t))
  ) u_out_record (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(bfp_out_record_valid),
      .ready(bfp_out_record_ready),
      .data (bfp_out_record)
  );

  // INPUT ORDER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_open_q   <= 1'b0;
      bin_index_q <= '0;
    end else begin
      if (chirp_in) begin
        in_open_q   <= 1'b1;
        bin_index_q <= '0;
      end else if (bin_in) begin
        in_open_q   <= !rfft_bfp_bin.last;
        bin_index_q <= bin_index_q + 1'b1;
      end
    end
  end

  a_status_between_chirps :
  assert property (@(posedge clk) disable iff (!rst_n) chirp_in |-> !in_open_q)
  else $error("chirp status taken inside a chirp");

  a_bin_inside_chirp :
  assert property (@(posedge clk) disable iff (!rst_n) bin_in |-> in_open_q)
  else $error("bin taken without a chirp status");

  a_bin_first_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
    bin_in |-> (rfft_bfp_bin.first == (bin_index_q == '0)))
  else $error("bin first flag not on the first bin of the chirp");

  a_bin_count_even :
  assert property (@(posedge clk) disable iff (!rst_n) bin_in && rfft_bfp_bin.last |-> bin_index_q[0])
  else $error("chirp with an odd number of bins");

  // OUTPUT ORDER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_open_q   <= 1'b0;
      pair_index_q <= '0;
    end else begin
      if (chirp_out) begin
        out_open_q   <= 1'b1;
        pair_index_q <= '0;
      end else if (record_out) begin
        out_open_q   <= !bfp_out_record.last;
        pair_index_q <= pair_index_q + 1'b1;
      end
    end
  end

  a_status_before_records :
  assert property (@(posedge clk) disable iff (!rst_n) record_out |-> out_open_q)
  else $error("record sent before its chirp status");

  a_status_after_last_record :
  assert property (@(posedge clk) disable iff (!rst_n) chirp_out |-> !out_open_q)
  else $error("chirp status sent inside a chirp");

  a_record_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
    record_out |-> (bfp_out_record.pair == pair_index_q)
                   && (bfp_out_record.first == (pair_index_q == '0)))
  else $error("record pair index or first flag out of order");

  a_record_exponents :
  assert property (@(posedge clk) disable iff (!rst_n)
    bfp_out_record_valid |-> (bfp_out_record.exponents[3:0] <= 4'd8)
                             && (bfp_out_record.exponents[7:4] <= 4'd8))
  else $error("group exponent above 8");

  // IDLE
  a_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    bfp_seq_idle |-> !even_valid_q && !records_held && !encoder_busy && !in_open_q && !out_open_q)
  else $error("idle reported with a chirp in flight");

  c_flush_busy :
  cover property (@(posedge clk) disable iff (!rst_n) seq_fe_flush && !bfp_seq_idle);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind ctg_bfp ctg_bfp_checker u_bfp_checker (
    .clk(clk),
    .rst_n(rst_n),
    .seq_fe_flush(seq_fe_flush),
    .rfft_bfp_chirp_valid(rfft_bfp_chirp_valid),
    .rfft_bfp_chirp_ready(rfft_bfp_chirp_ready),
    .rfft_bfp_chirp(rfft_bfp_chirp),
    .rfft_bfp_bin_valid(rfft_bfp_bin_valid),
    .rfft_bfp_bin_ready(rfft_bfp_bin_ready),
    .rfft_bfp_bin(rfft_bfp_bin),
    .bfp_out_chirp_valid(bfp_out_chirp_valid),
    .bfp_out_chirp_ready(bfp_out_chirp_ready),
    .bfp_out_chirp(bfp_out_chirp),
    .bfp_out_record_valid(bfp_out_record_valid),
    .bfp_out_record_ready(bfp_out_record_ready),
    .bfp_out_record(bfp_out_record),
    .bfp_seq_idle(bfp_seq_idle),
    .even_valid_q(even_valid_q),
    .records_held(record_held != '0),
    .encoder_busy(u_encoder.valid_s1 || u_encoder.valid_s2)
);
