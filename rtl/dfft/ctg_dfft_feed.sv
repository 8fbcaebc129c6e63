// FFT feed, which reads, decodes and windows each channel of a segment from the ring for the core.
module ctg_dfft_feed
  import ctg_pkg::*;
  import ctg_fft_pkg::ctg_fft_sample_t;
  import ctg_dfft_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic abort,
    input logic [SLOT_W-1:0] num_slots,
    input logic [LOG2_SIZE_W-1:0] log2_chirps,
    input logic [PAIR_W-1:0] last_pair,
    input logic window_en,
    input logic fetch_feed_segment_ready,
    output logic feed_fetch_slot_free,
    input logic writeback_feed_slot_free,
    input logic nci_feed_buffer_free,
    output logic ring_rd_en,
    output logic ring_rd_half,
    output logic [1:0][1:0][RING_ROW_W-1:0] ring_rd_row,  // copies by bank and half
    input logic [1:0][1:0][RING_WORD_W-1:0] ring_rd_data,  // [bank][half], 3 cycles on
    output logic hint_rd_en,
    output logic [RING_SLOT_W-1:0] hint_rd_slot,
    input logic [HINT_WORD_W-1:0] hint_rd_data,
    output logic feed_window_valid,
    output logic [WINDOW_INDEX_W-1:0] feed_window_index_low,
    output logic [WINDOW_INDEX_W-1:0] feed_window_index_high,
    input logic [1:0][WINDOW_W-1:0] window_feed_data,
    output logic feed_core_valid,
    output logic feed_core_first,
    output logic [SAMPLE_W-2:0] feed_core_magnitude,
    output ctg_fft_sample_t [1:0] feed_core_data,
    output logic feed_idle
);

  localparam int unsigned PAIR_INDEX_W = LOG2_LOOPS_MAX - 1;
  localparam int unsigned PRODUCT_W = SAMPLE_W + WINDOW_W + 1;

  // Position
  logic active_q;
  logic [PAIR_W-1:0] pair_q;
  logic [SLOT_W-1:0] slot_q;
  logic [CHANNEL_W-1:0] channel_q;
  logic [PAIR_INDEX_W-1:0] index_q;
  logic [RING_ROW_W-1:0] row_base_q;
  logic [1:0][1:0][RING_ROW_W-1:0] row_q;  // row_base_q + index_q, one copy per ring RAM
  logic [RING_ROW_W-1:0] row_base_next;
  logic [RING_SLOT_W-1:0] hint_slot_q;

  // Credits
  logic [RING_SLOT_W-1:0] ready_q;
  logic [STAGE_SLOT_W-1:0] stage_credit_q;
  logic [NCI_BUFFER_W-1:0] nci_credit_q;

  logic [PAIR_INDEX_W-1:0] last_index;
  logic [RING_ROW_W-1:0] half_rows;
  logic [RING_SLOT_W-1:0] ring_slots;
  logic segment_start;
  logic segment_go;
  logic issue;
  logic channel_end;
  logic segment_end;
  logic run_end;

  // Pipeline
  logic [2:0] valid_f;
  logic [2:0] first_f;
  logic [2:0] segment_first_f;
  logic [1:0][CHANNEL_W-1:0] channel_f;
  logic window_valid_f;
  logic [WINDOW_INDEX_W-1:0] window_index_low_f;
  logic [WINDOW_INDEX_W-1:0] window_index_high_f;
  logic [1:0][1:0][CHANNELS-1:0] lane_pick_f;  // [bank][I, Q][half and lane]
  logic [1:0][1:0] half_pick_f;  // [bank][half]
  logic [CHANNELS-1:0] hint_pick_f;
  logic [HINT_WORD_W/32-1:0] hint_load_f;  // one copy per 32 hint bits
  logic [1:0][1:0][MANT_W-1:0] lane_picked;  // [bank][I, Q]
  logic [1:0][GEXP_W-1:0] exponent_picked;
  logic [HINT_LEN_W-1:0] length_new;
  logic [HINT_LEN_W-1:0] length_held;
  logic valid_s3;
  logic [1:0] decode_valid_s3;  // copies by sample
  logic first_s3;
  logic [1:0][MANT_W-1:0] in_phase_s3;
  logic [1:0][MANT_W-1:0] quadrature_s3;
  logic [1:0][GEXP_W-1:0] exponent_s3;
  logic [HINT_LEN_W-1:0] length_s3;
  logic [HINT_WORD_W-1:0] hint_q;
  logic valid_s4;
  logic first_s4;
  ctg_fft_sample_t [1:0] sample_s4;
  logic [1:0][WINDOW_W:0] weight_s4;
  logic [HINT_LEN_W-1:0] length_s4;
  logic valid_s5;
  logic first_s5;
  logic [1:0][1:0][PRODUCT_W-1:0] product_s5;  // [sample][I, Q]
  logic [HINT_LEN_W-1:0] length_s5;
  logic valid_s6;
  logic first_s6;
  ctg_fft_sample_t [1:0] sample_s6;
  logic [HINT_LEN_W-1:0] length_s6;

  // SIZES
  assign last_index = PAIR_INDEX_W'((1 << (log2_chirps - 1)) - 1);
  assign half_rows = RING_ROW_W'(1 << (log2_chirps - 1));
  assign ring_slots = RING_SLOT_W'(RING_RECORDS >> log2_chirps);

  // ISSUE
  // A segment starts only when it is in the ring, a staging slot is free and, for the first
  // segment of a pair, an integration buffer is free. Within a segment the channels follow
  // without a gap, and an abort stops the feed at a block boundary because the core cannot
  // take a partial block.
  assign segment_start = (channel_q == '0) && (index_q == '0);
  assign segment_go    = (ready_q != '0) && (stage_credit_q != '0) &&
                         ((slot_q != '0) || (nci_credit_q != '0));
  assign issue = active_q && (segment_start ? (segment_go && !abort) : ((index_q != '0) || !abort));
  assign channel_end = (index_q == last_index);
  assign segment_end = channel_end && (channel_q == CHANNEL_W'(CHANNELS - 1));
  assign run_end = segment_end && (pair_q == '0) && (slot_q == num_slots - 1'b1);
  assign row_base_next = (row_base_q + half_rows == RING_ROW_W'(RING_ROWS)) ? '0 : row_base_q + half_rows;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q    <= 1'b0;
      pair_q      <= '0;
      slot_q      <= '0;
      channel_q   <= '0;
      index_q     <= '0;
      row_base_q  <= '0;
      hint_slot_q <= '0;
    end else if (start) begin
      active_q    <= 1'b1;
      pair_q      <= last_pair;
      slot_q      <= '0;
      channel_q   <= '0;
      index_q     <= '0;
      row_base_q  <= '0;
      hint_slot_q <= '0;
    end else if (issue) begin
      index_q <= channel_end ? '0 : index_q + 1'b1;
      if (channel_end) begin
        channel_q <= channel_q + 1'b1;
      end
      if (segment_end) begin
        row_base_q  <= row_base_next;
        hint_slot_q <= (hint_slot_q == ring_slots - 1'b1) ? '0 : hint_slot_q + 1'b1;
        if (run_end) begin
          active_q <= 1'b0;
        end else if (slot_q == num_slots - 1'b1) begin
          slot_q <= '0;
          pair_q <= pair_q - 1'b1;
        end else begin
          slot_q <= slot_q + 1'b1;
        end
      end
    end else if (abort && (index_q == '0)) begin
      active_q <= 1'b0;
    end
  end

  // Every ring RAM has its own copy of the read row, kept apart in synthesis, so no flop
  // drives the address pins of more than one RAM.
  for (genvar bank = 0; bank < 2; bank++) begin : g_row_bank
    for (genvar half = 0; half < 2; half++) begin : g_row_half
      (* keep *)
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          row_q[bank][half] <= '0;
        end else if (start) begin
          row_q[bank][half] <= '0;
        end else if (issue) begin
          if (!channel_end) begin
            row_q[bank][half] <= row_q[bank][half] + 1'b1;
          end else begin
            row_q[bank][half] <= segment_end ? row_base_next : row_base_q;
          end
        end
      end
    end
  end

  // CREDITS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q        <= '0;
      stage_credit_q <= '0;
      nci_credit_q   <= '0;
    end else if (start) begin
      ready_q        <= '0;
      stage_credit_q <= STAGE_SLOT_W'(STAGE_ROWS >> log2_chirps);
      nci_credit_q   <= NCI_BUFFER_W'(NCI_BUFFERS);
    end else begin
      if (fetch_feed_segment_ready != (issue && segment_start)) begin
        ready_q <= fetch_feed_segment_ready ? ready_q + 1'b1 : ready_q - 1'b1;
      end
      if (writeback_feed_slot_free != (issue && segment_start)) begin
        stage_credit_q <= writeback_feed_slot_free ? stage_credit_q + 1'b1 : stage_credit_q - 1'b1;
      end
      if (nci_feed_buffer_free != (issue && segment_start && (slot_q == '0))) begin
        nci_credit_q <= nci_feed_buffer_free ? nci_credit_q + 1'b1 : nci_credit_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feed_fetch_slot_free <= 1'b0;
    end else begin
      feed_fetch_slot_free <= issue && segment_end;
    end
  end

  // RING, HINT AND WINDOW READS
  // Ring and hint data arrive three cycles after the issue and window data three cycles
  // after its read, so the window read leaves a cycle after the issue.
  assign ring_rd_en             = issue;
  assign ring_rd_half           = channel_q[CHANNEL_W-1];
  assign ring_rd_row            = row_q;
  assign hint_rd_en             = issue && segment_start;
  assign hint_rd_slot           = hint_slot_q;
  assign feed_window_valid      = window_valid_f;
  assign feed_window_index_low  = window_index_low_f;
  assign feed_window_index_high = window_index_high_f;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_f        <= '0;
      window_valid_f <= 1'b0;
    end else begin
      valid_f        <= {valid_f[1:0], issue};
      window_valid_f <= issue && window_en;
    end
  end

  always_ff @(posedge clk) begin
    first_f             <= {first_f[1:0], index_q == '0};
    segment_first_f     <= {segment_first_f[1:0], segment_start};
    channel_f           <= {channel_f[0], channel_q};
    window_index_low_f  <= WINDOW_INDEX_W'(index_q);
    window_index_high_f <= WINDOW_INDEX_W'(index_q) | WINDOW_INDEX_W'(half_rows);
  end

  // LANE PICKS
  // The half and lane of the channel are kept as one-hot picks, one copy per bank and
  // component and one for the hint, kept apart in synthesis, so each pick bit gates one
  // byte and no channel flop drives the whole lane select.
  for (genvar bank = 0; bank < 2; bank++) begin : g_pick_bank
    for (genvar part = 0; part < 2; part++) begin : g_pick_part
      (* keep *)
      always_ff @(posedge clk) begin
        for (int c = 0; c < CHANNELS; c++) begin
          lane_pick_f[bank][part][c] <= channel_f[1] == CHANNEL_W'(c);
        end
      end
    end

    (* keep *)
    always_ff @(posedge clk) begin
      half_pick_f[bank] <= channel_f[1][CHANNEL_W-1] ? 2'b10 : 2'b01;
    end
  end

  (* keep *)
  always_ff @(posedge clk) begin
    for (int c = 0; c < CHANNELS; c++) begin
      hint_pick_f[c] <= channel_f[1] == CHANNEL_W'(c);
    end
  end

  for (genvar chunk = 0; chunk < HINT_WORD_W / 32; chunk++) begin : g_hint_load
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hint_load_f[chunk] <= 1'b0;
      end else begin
        hint_load_f[chunk] <= valid_f[1] && segment_first_f[1];
      end
    end
  end

  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      for (int part = 0; part < 2; part++) begin
        lane_picked[bank][part] = '0;
        for (int c = 0; c < CHANNELS; c++) begin
          lane_picked[bank][part] = lane_picked[bank][part]
              | (ring_rd_data[bank][c/NUM_RX][16*(c%NUM_RX)+8*part+:8]
                 & {8{lane_pick_f[bank][part][c]}});
        end
      end
      exponent_picked[bank] =
          (ring_rd_data[bank][0][BEAT_W+:GEXP_W] & {GEXP_W{half_pick_f[bank][0]}})
        | (ring_rd_data[bank][1][BEAT_W+:GEXP_W] & {GEXP_W{half_pick_f[bank][1]}});
    end
    length_new  = '0;
    length_held = '0;
    for (int c = 0; c < CHANNELS; c++) begin
      length_new  = length_new | (hint_rd_data[HINT_LEN_W*c+:HINT_LEN_W] & {HINT_LEN_W{hint_pick_f[c]}});
      length_held = length_held | (hint_q[HINT_LEN_W*c+:HINT_LEN_W] & {HINT_LEN_W{hint_pick_f[c]}});
    end
  end

  // LANE SELECT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= valid_f[2];
    end
  end

  // Each sample of the pair has its own copy of the valid for the decode stage, kept apart
  // in synthesis.
  for (genvar k = 0; k < 2; k++) begin : g_decode_valid
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        decode_valid_s3[k] <= 1'b0;
      end else begin
        decode_valid_s3[k] <= valid_f[2];
      end
    end
  end

  for (genvar chunk = 0; chunk < HINT_WORD_W / 32; chunk++) begin : g_hint
    always_ff @(posedge clk) begin
      if (hint_load_f[chunk]) begin
        hint_q[32*chunk+:32] <= hint_rd_data[32*chunk+:32];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_f[2]) begin
      for (int k = 0; k < 2; k++) begin
        in_phase_s3[k]   <= lane_picked[k][0];
        quadrature_s3[k] <= lane_picked[k][1];
        exponent_s3[k]   <= exponent_picked[k];
      end
      first_s3  <= first_f[2];
      length_s3 <= segment_first_f[2] ? length_new : length_held;
    end
  end

  // DECODE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
    end else begin
      valid_s4 <= valid_s3;
    end
  end

  for (genvar k = 0; k < 2; k++) begin : g_decode
    always_ff @(posedge clk) begin
      if (decode_valid_s3[k]) begin
        logic [GEXP_W-1:0] shift;
        shift = (exponent_s3[k] > GEXP_W'(8)) ? GEXP_W'(8) : exponent_s3[k];
        sample_s4[k].re <= $signed(SAMPLE_W'($signed(in_phase_s3[k]))) <<< shift;
        sample_s4[k].im <= $signed(SAMPLE_W'($signed(quadrature_s3[k]))) <<< shift;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      first_s4  <= first_s3;
      length_s4 <= length_s3;
    end
  end

  // Window data arrives in the decode cycle. With the window off every weight is unity,
  // which passes the sample through the rounding exactly.
  for (genvar k = 0; k < 2; k++) begin : g_weight
    always_ff @(posedge clk) begin
      if (decode_valid_s3[k]) begin
        if (!window_en || ({1'b0, window_feed_data[k]} > WINDOW_UNITY)) begin
          weight_s4[k] <= WINDOW_UNITY;
        end else begin
          weight_s4[k] <= {1'b0, window_feed_data[k]};
        end
      end
    end
  end

  // WINDOW PRODUCT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s5 <= 1'b0;
    end else begin
      valid_s5 <= valid_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s4) begin
      for (int k = 0; k < 2; k++) begin
        product_s5[k][0] <= sample_s4[k].re * $signed({1'b0, weight_s4[k]});
        product_s5[k][1] <= sample_s4[k].im * $signed({1'b0, weight_s4[k]});
      end
      first_s5  <= first_s4;
      length_s5 <= length_s4;
    end
  end

  // ROUND
  function automatic logic [SAMPLE_W-1:0] round_window(input logic signed [PRODUCT_W-1:0] value);
    return SAMPLE_W'((value + PRODUCT_W'(1 << 14)) >>> 15);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s6 <= 1'b0;
    end else begin
      valid_s6 <= valid_s5;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s5) begin
      for (int k = 0; k < 2; k++) begin
        sample_s6[k].re <= round_window(product_s5[k][0]);
        sample_s6[k].im <= round_window(product_s5[k][1]);
      end
      first_s6  <= first_s5;
      length_s6 <= length_s5;
    end
  end

  assign feed_core_valid = valid_s6;
  assign feed_core_first = valid_s6 && first_s6;
  assign feed_core_magnitude = (SAMPLE_W - 1)'((1 << length_s6) - 1);
  assign feed_core_data = sample_s6;

  assign feed_idle = !active_q && (valid_f == '0) && !valid_s3 && !valid_s4 && !valid_s5 &&
                     !window_valid_f && !valid_s6;

endmodule
