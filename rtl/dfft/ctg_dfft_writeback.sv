// Write-back of Doppler results through staging and recompression as records to ctg_cube.
module ctg_dfft_writeback
  import ctg_pkg::*;
  import ctg_dfft_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH = 8
) (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic abort,
    input logic buffer,
    input logic [SLOT_W-1:0] num_slots,
    input logic [LOG2_SIZE_W-1:0] log2_chirps,
    input logic [PAIR_W-1:0] last_pair,
    input logic scale_valid,
    input logic [1:0][Z_W-1:0] scale_z,
    input logic [LANE_W-1:0] scale_lane,
    input logic [STAGE_ROW_W-1:0] scale_stage_row,
    input logic scale_writeback_segment_done,
    output logic writeback_feed_slot_free,
    output logic dfft_cube_wb_valid,
    input logic dfft_cube_wb_ready,
    output ctg_cube_wb_t dfft_cube_wb,
    output logic writeback_done,  // the last record was taken
    output logic writeback_idle
);

  localparam int unsigned GROUP_W = NUM_RX * Z_W;
  localparam int unsigned QUEUE_LEVEL_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned GROUP_BYTES = 2 * NUM_RX;

  typedef struct packed {
    logic         last;
    ctg_cube_wb_t record;
  } wb_entry_t;

  // Read side
  logic      [      STAGE_SLOT_W-1:0]                           pending_q;
  logic      [       STAGE_ROW_W-1:0]                           read_base_q;
  logic      [    LOG2_LOOPS_MAX-1:0]                           read_loop_q;
  logic                                                         read_bin_q;
  logic      [                   2:0]                           read_valid_q;
  logic      [                   1:0]                           read_bank_q;
  logic      [    LOG2_LOOPS_MAX-1:0]                           last_loop;
  logic      [       STAGE_ROW_W-1:0]                           read_row;
  logic                                                         read_bank;
  logic                                                         read_issue;
  logic                                                         read_segment_end;
  logic      [            NUM_RX-1:0][            1:0][Z_W-1:0] stage_data;  // [lane][bank]
  logic      [           GROUP_W-1:0]                           group_data;
  logic      [            NUM_RX-1:0]                           write_enable_q;
  logic      [            NUM_RX-1:0][STAGE_ROW_W-1:0]          write_row_q;
  logic      [            NUM_RX-1:0][            1:0][Z_W-1:0] write_z_q;  // [lane][bank]
  logic      [            NUM_RX-1:0]                           read_enable_q;
  logic      [            NUM_RX-1:0][STAGE_ROW_W-1:0]          read_row_q;
  logic      [            NUM_RX-1:0][            1:0]          bank_pick_q;  // [lane][bank]

  // Queue and encoder
  logic                                                         queue_in_ready;
  logic                                                         queue_out_valid;
  logic                                                         queue_out_ready;
  logic      [           GROUP_W-1:0]                           queue_out_data;
  logic      [     QUEUE_LEVEL_W-1:0]                           queue_level;
  logic      [            NUM_RX-1:0][   SAMPLE_W-1:0]          encoder_in_phase;
  logic      [            NUM_RX-1:0][   SAMPLE_W-1:0]          encoder_quadrature;
  logic                                                         encoder_out_valid;
  logic                                                         encoder_out_ready;
  logic      [       GROUP_BYTES-1:0][     MANT_W-1:0]          encoder_mantissa;
  logic      [            GEXP_W-1:0]                           encoder_exponent;
  logic      [                   1:0]                           encoder_count_q;
  logic                                                         encoder_take;
  logic                                                         encoder_put;
  logic                                                         encoder_out_tag;
  logic                                                         unused_handshake;

  // Records
  logic                                                         odd_q;
  logic      [GROUP_BYTES*MANT_W-1:0]                           even_mantissa_q;
  logic      [            GEXP_W-1:0]                           even_exponent_q;
  logic      [                   1:0]                           record_held;
  wb_entry_t                                                    record_entry;
  wb_entry_t                                                    record_head;
  logic                                                         record_room;
  logic                                                         record_valid;
  logic                                                         record_taken_q;  // popped now
  logic                                                         record_pop;
  logic                                                         record_last;
  logic      [            PAIR_W-1:0]                           record_pair_q;
  logic      [            SLOT_W-1:0]                           record_slot_q;
  logic      [    LOG2_LOOPS_MAX-1:0]                           record_loop_q;
  logic                                                         done_q;

  // STAGING
  // One RAM per lane holds both halves of the Doppler axis side by side, so a core pair
  // (d, d + Nc/2) is one 64-bit word and a group read takes one row of all sixteen lanes.
  // A 32-bit RAM would be folded two words to a macro row, and the word select would then
  // drive the write mask of every column. The write is registered per lane, kept apart in
  // synthesis, and lands a cycle after the scale output, which is still before the
  // segment-done pulse lets the group reads of the segment start.
  for (genvar lane = 0; lane < NUM_RX; lane++) begin : g_lane
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_enable_q[lane] <= 1'b0;
        write_row_q[lane]    <= '0;
        write_z_q[lane]      <= '0;
      end else begin
        write_enable_q[lane] <= scale_valid && (scale_lane == LANE_W'(lane));
        if (scale_valid && (scale_lane == LANE_W'(lane))) begin
          write_row_q[lane] <= scale_stage_row;
          write_z_q[lane]   <= scale_z;
        end
      end
    end

    // The read row and enable are registered per lane too, a cycle after the issue, so no
    // flop or adder drives the address pins of more than one RAM. The row register loads in
    // every cycle and is used only under its enable.
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_enable_q[lane] <= 1'b0;
        read_row_q[lane]    <= '0;
      end else begin
        read_enable_q[lane] <= read_issue;
        read_row_q[lane]    <= read_row;
      end
    end

    ctg_ram_1r1w #(
        .WIDTH       (2 * Z_W),
        .DEPTH       (STAGE_ROWS),
        .READ_LATENCY(2)
    ) u_ram (
        .clk    (clk),
        .wr_en  (write_enable_q[lane]),
        .wr_addr(write_row_q[lane]),
        .wr_data(write_z_q[lane]),
        .rd_en  (read_enable_q[lane]),
        .rd_addr(read_row_q[lane]),
        .rd_data(stage_data[lane])
    );
  end

  // GROUP READS
  // Group (d, b) is read for b = 0 then 1, d from 0, and reaches the queue three cycles after
  // its issue. A read is issued only when the queue has room for it and for every read still
  // in flight.
  assign last_loop = LOG2_LOOPS_MAX'((1 << log2_chirps) - 1);
  assign read_bank = read_loop_q[log2_chirps-1];
  assign read_row         = read_base_q + (STAGE_ROW_W'(read_bin_q) << (log2_chirps - 1)) +
                            STAGE_ROW_W'(LOG2_LOOPS_MAX'(read_loop_q & (last_loop >> 1'b1)));
  assign read_segment_end = read_bin_q && (read_loop_q == last_loop);
  assign read_issue       = (pending_q != '0) && !abort &&
                            (32'(queue_level) + 32'(read_valid_q[0]) + 32'(read_valid_q[1]) +
                             32'(read_valid_q[2]) < QUEUE_DEPTH);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q   <= '0;
      read_base_q <= '0;
      read_loop_q <= '0;
      read_bin_q  <= 1'b0;
    end else if (start) begin
      pending_q   <= '0;
      read_base_q <= '0;
      read_loop_q <= '0;
      read_bin_q  <= 1'b0;
    end else begin
      if (scale_writeback_segment_done != (read_issue && read_segment_end)) begin
        pending_q <= scale_writeback_segment_done ? pending_q + 1'b1 : pending_q - 1'b1;
      end
      if (read_issue) begin
        read_bin_q <= !read_bin_q;
        if (read_bin_q) begin
          read_loop_q <= read_segment_end ? '0 : read_loop_q + 1'b1;
        end
        if (read_segment_end) begin
          read_base_q <= read_base_q + STAGE_ROW_W'(1 << log2_chirps);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q             <= '0;
      read_bank_q              <= '0;
      writeback_feed_slot_free <= 1'b0;
    end else begin
      read_valid_q             <= {read_valid_q[1:0], read_issue};
      read_bank_q              <= {read_bank_q[0], read_bank};
      writeback_feed_slot_free <= read_issue && read_segment_end;
    end
  end

  // A one-hot bank pick per lane, kept apart in synthesis, gates one lane word each.
  for (genvar lane = 0; lane < NUM_RX; lane++) begin : g_pick
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bank_pick_q[lane] <= 2'b01;
      end else begin
        bank_pick_q[lane] <= read_bank_q[1] ? 2'b10 : 2'b01;
      end
    end

    assign group_data[lane*Z_W+:Z_W] = (stage_data[lane][0] & {Z_W{bank_pick_q[lane][0]}})
                                     | (stage_data[lane][1] & {Z_W{bank_pick_q[lane][1]}});
  end

  // QUEUE
  ctg_dfft_queue #(
      .WIDTH(GROUP_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_valid_q[2]),
      .in_ready (queue_in_ready),
      .in_data  (group_data),
      .out_valid(queue_out_valid),
      .out_ready(queue_out_ready),
      .out_data (queue_out_data),
      .level    (queue_level)
  );

  // Reads are issued only with room in the queue, which the checker asserts, and every
  // group carries the same tag.
  assign unused_handshake = ^{queue_in_ready, encoder_out_tag};

  // ENCODER
  always_comb begin
    for (int r = 0; r < NUM_RX; r++) begin
      encoder_in_phase[r]   = queue_out_data[Z_W*r+SAMPLE_W+:SAMPLE_W];
      encoder_quadrature[r] = queue_out_data[Z_W*r+:SAMPLE_W];
    end
  end

  ctg_bfp_encoder #(
      .TAG_W(1)
  ) u_encoder (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (queue_out_valid),
      .in_ready    (queue_out_ready),
      .in_i        (encoder_in_phase),
      .in_q        (encoder_quadrature),
      .in_tag      (1'b0),
      .out_valid   (encoder_out_valid),
      .out_ready   (encoder_out_ready),
      .out_mantissa(encoder_mantissa),
      .out_exponent(encoder_exponent),
      .out_tag     (encoder_out_tag)
  );

  assign encoder_put  = queue_out_valid && queue_out_ready;
  assign encoder_take = encoder_out_valid && encoder_out_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      encoder_count_q <= '0;
    end else if (encoder_put != encoder_take) begin
      encoder_count_q <= encoder_put ? encoder_count_q + 1'b1 : encoder_count_q - 1'b1;
    end
  end

  // RECORD ASSEMBLY
  // The even group waits in a register for the odd one. During an abort groups are still
  // taken from the encoder but no new record is presented.
  assign encoder_out_ready = !odd_q || record_room || abort;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      odd_q <= 1'b0;
    end else if (start) begin
      odd_q <= 1'b0;
    end else if (encoder_take) begin
      odd_q <= !odd_q;
    end
  end

  always_ff @(posedge clk) begin
    if (encoder_take && !odd_q) begin
      even_mantissa_q <= encoder_mantissa;
      even_exponent_q <= encoder_exponent;
    end
  end

  // RECORD BUFFER
  // Two entries hold records for the cube port, and a record is written while its entry is
  // free, so the ready never reaches the record registers or the encoder. A record taken at
  // the port is popped from the buffer in the next cycle, and the port's valid is held low
  // in that cycle so the popped record is not offered twice. The ready then reaches two
  // flops instead of the state the buffer keeps for every 48 bits. A record needs two encoder
  // groups, so records are formed at most every other cycle and the later pop keeps the rate.
  assign record_last = (record_pair_q == '0) && (record_slot_q == num_slots - 1'b1)
      && (record_loop_q == last_loop);
  assign record_entry = '{
          last: record_last,
          record: '{
              buffer: buffer,
              pair: record_pair_q,
              slot: record_slot_q,
              loop: LOOP_W'(record_loop_q),
              exponents: {encoder_exponent, even_exponent_q},
              data: {encoder_mantissa, even_mantissa_q}
          }
      };

  ctg_skid_buffer #(
      .WIDTH($bits(wb_entry_t))
  ) u_record_buffer (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .in_valid(encoder_out_valid && odd_q && !abort),
      .in_ready(record_room),
      .in_data(record_entry),
      .out_valid(record_valid),
      .out_ready(record_taken_q),
      .out_data(record_head),
      .held(record_held)
  );

  assign dfft_cube_wb_valid = record_valid && !record_taken_q;
  assign record_pop = dfft_cube_wb_valid && dfft_cube_wb_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_taken_q <= 1'b0;
    end else begin
      record_taken_q <= record_pop;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_pair_q <= '0;
      record_slot_q <= '0;
      record_loop_q <= '0;
    end else if (start) begin
      record_pair_q <= last_pair;
      record_slot_q <= '0;
      record_loop_q <= '0;
    end else if (encoder_take && odd_q) begin
      if (record_loop_q != last_loop) begin
        record_loop_q <= record_loop_q + 1'b1;
      end else begin
        record_loop_q <= '0;
        if (record_slot_q == num_slots - 1'b1) begin
          record_slot_q <= '0;
          record_pair_q <= record_pair_q - 1'b1;
        end else begin
          record_slot_q <= record_slot_q + 1'b1;
        end
      end
    end
  end

  assign dfft_cube_wb = record_head.record;

  // COMPLETION
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= 1'b0;
    end else begin
      done_q <= record_pop && record_head.last;
    end
  end

  assign writeback_done = done_q;
  assign writeback_idle = (read_valid_q == '0) && (queue_level == '0) && (encoder_count_q == '0) &&
                          (record_held == '0);

endmodule
