// Range-cube record builder between the range FFT and the output unit.
module ctg_bfp
  import ctg_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    // ctg_bfp completes every chirp it has begun, so the flush only reaches the checker.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        seq_fe_flush,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        rfft_bfp_chirp_valid,
    output logic        rfft_bfp_chirp_ready,
    input  ctg_chirp_t  rfft_bfp_chirp,
    input  logic        rfft_bfp_bin_valid,
    output logic        rfft_bfp_bin_ready,
    input  ctg_bin_t    rfft_bfp_bin,
    output logic        bfp_out_chirp_valid,
    input  logic        bfp_out_chirp_ready,
    output ctg_chirp_t  bfp_out_chirp,
    output logic        bfp_out_record_valid,
    input  logic        bfp_out_record_ready,
    output ctg_record_t bfp_out_record,
    output logic        bfp_seq_idle
);

  localparam int unsigned GROUP_BYTES = 2 * NUM_RX;
  localparam int unsigned GROUP_W = GROUP_BYTES * MANT_W;
  localparam int unsigned CHIRP_W = $bits(ctg_chirp_t);
  localparam int unsigned ENTRY_W = $bits(ctg_record_t);

  // Encoder tag
  typedef struct packed {
    logic first;
    logic last;
  } bin_tag_t;

  logic                                      bin_open_q;  // chirp status taken, bins still due
  logic                                      chirp_open_q;  // status sent, records still due

  logic                                      chirp_push;
  logic                                      chirp_fifo_ready;
  logic                                      chirp_fifo_valid;
  logic                                      chirp_fifo_pop_ready;
  logic        [    CHIRP_W-1:0]             chirp_fifo_data;
  logic        [            1:0]             chirp_held;
  logic                                      chirp_send;

  logic                                      bin_take;
  logic                                      encoder_in_ready;
  bin_tag_t                                  encoder_in_tag;
  logic                                      encoder_valid;
  logic                                      encoder_ready;
  logic        [GROUP_BYTES-1:0][MANT_W-1:0] encoder_mantissa;
  logic        [     GEXP_W-1:0]             encoder_exponent;
  bin_tag_t                                  encoder_tag;
  logic                                      group_take;
  logic                                      group_even;

  logic                                      even_valid_q;  // even group of the pair held
  logic        [    GROUP_W-1:0]             even_mantissa_q;
  logic        [     GEXP_W-1:0]             even_exponent_q;
  logic                                      even_first_q;
  logic        [     PAIR_W-1:0]             pair_count_q;
  logic        [     PAIR_W-1:0]             pair_next;
  // The entry flags are seen by the checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [            1:0]             record_held;
  /* verilator lint_on UNUSEDSIGNAL */
  ctg_record_t                               record_entry;
  ctg_record_t                               record_head;
  logic                                      record_head_valid;
  logic                                      record_room;
  logic                                      record_push;
  logic                                      record_last;
  logic                                      record_send;

  // CHIRP STATUS INTAKE
  // A status is taken only between chirps, which keeps statuses and bins in one order. Two
  // statuses wait in a skid buffer, so the valid and ready of both status ports reach only
  // its state and the two open flags.
  assign rfft_bfp_chirp_ready = !bin_open_q && chirp_fifo_ready;
  assign chirp_push           = rfft_bfp_chirp_valid && rfft_bfp_chirp_ready;

  assign rfft_bfp_bin_ready   = bin_open_q && encoder_in_ready;
  assign bin_take             = rfft_bfp_bin_valid && rfft_bfp_bin_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bin_open_q <= 1'b0;
    end else if (chirp_push || (bin_take && rfft_bfp_bin.last)) begin
      bin_open_q <= chirp_push;
    end
  end

  ctg_skid_buffer #(
      .WIDTH(CHIRP_W)
  ) u_chirp_buffer (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .in_valid(chirp_push),
      .in_ready(chirp_fifo_ready),
      .in_data(rfft_bfp_chirp),
      .out_valid(chirp_fifo_valid),
      .out_ready(chirp_fifo_pop_ready),
      .out_data(chirp_fifo_data),
      .held(chirp_held)
  );

  // ENCODER
  assign encoder_in_tag = '{first: rfft_bfp_bin.first, last: rfft_bfp_bin.last};

  ctg_bfp_encoder #(
      .TAG_W($bits(bin_tag_t))
  ) u_encoder (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(rfft_bfp_bin_valid && bin_open_q),
      .in_ready(encoder_in_ready),
      .in_i(rfft_bfp_bin.i),
      .in_q(rfft_bfp_bin.q),
      .in_tag(encoder_in_tag),
      .out_valid(encoder_valid),
      .out_ready(encoder_ready),
      .out_mantissa(encoder_mantissa),
      .out_exponent(encoder_exponent),
      .out_tag(encoder_tag)
  );

  // RECORD ASSEMBLY
  // The even group waits in its own register, and a record goes into one of two entries, so
  // records go out back to back under back-pressure. The output's ready moves only the read
  // pointer, the entry flags and the chirp state, and the encoder stalls on a full buffer,
  // which the flags tell a cycle ahead, so the ready never reaches the encoder.
  assign group_even    = !even_valid_q;
  assign encoder_ready = group_even || record_room;
  assign group_take    = encoder_valid && encoder_ready;
  assign record_push   = group_take && !group_even;
  assign pair_next     = even_first_q ? '0 : pair_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      even_valid_q <= 1'b0;
    end else if (group_take) begin
      even_valid_q <= group_even;
    end
  end

  always_ff @(posedge clk) begin
    if (group_take && group_even) begin
      even_mantissa_q <= encoder_mantissa;
      even_exponent_q <= encoder_exponent;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      even_first_q <= 1'b0;
    end else if (group_take && group_even) begin
      even_first_q <= encoder_tag.first;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_count_q <= '0;
    end else if (record_push) begin
      pair_count_q <= pair_next + 1'b1;
    end
  end

  // RECORD BUFFER
  assign record_entry = '{
          first: even_first_q,
          last: encoder_tag.last,
          pair: pair_next,
          exponents: {encoder_exponent, even_exponent_q},
          data: {encoder_mantissa, even_mantissa_q}
      };

  // Groups of 72 bits keep the buffer's state eight times for a record.
  ctg_skid_buffer #(
      .WIDTH(ENTRY_W),
      .GROUP_BITS(72)
  ) u_record_buffer (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .in_valid(encoder_valid && !group_even),
      .in_ready(record_room),
      .in_data(record_entry),
      .out_valid(record_head_valid),
      .out_ready(bfp_out_record_ready && chirp_open_q),
      .out_data(record_head),
      .held(record_held)
  );

  // OUTPUT ORDER
  // A chirp status goes out after the previous chirp's last record and before the first
  // record of its own chirp.
  assign bfp_out_chirp_valid = chirp_fifo_valid && !chirp_open_q;
  assign bfp_out_chirp = chirp_fifo_data;
  assign chirp_fifo_pop_ready = bfp_out_chirp_ready && !chirp_open_q;
  assign chirp_send = bfp_out_chirp_valid && bfp_out_chirp_ready;

  assign record_last = record_head.last;
  assign record_send = bfp_out_record_valid && bfp_out_record_ready;
  assign bfp_out_record_valid = record_head_valid && chirp_open_q;
  assign bfp_out_record = record_head;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chirp_open_q <= 1'b0;
    end else if (chirp_send || (record_send && record_last)) begin
      chirp_open_q <= chirp_send;
    end
  end

  // IDLE
  assign bfp_seq_idle = !bin_open_q && !chirp_open_q && (chirp_held == '0);

endmodule
