// Noncoherent integration of channel powers into map rows and the row drain toward ctg_cfar.
module ctg_dfft_nci
  import ctg_pkg::*;
  import ctg_dfft_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH = 8
) (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic abort,
    input logic [LOG2_SIZE_W-1:0] log2_chirps,
    input logic [PAIR_W-1:0] last_pair,
    input logic [4:0] nci_shift,
    input logic scale_valid,
    input logic [1:0][Z_W-1:0] scale_z,
    input logic scale_bin,
    input logic [LOG2_LOOPS_MAX-2:0] scale_index,
    input logic [NCI_BUFFER_W-1:0] scale_nci_buffer,
    input logic scale_nci_first,
    input logic scale_pair_end,
    output logic nci_feed_buffer_free,
    output logic dfft_cfar_cell_valid,
    input logic dfft_cfar_cell_ready,
    output ctg_rd_cell_t dfft_cfar_cell,
    output logic nci_done,  // the last cell was taken
    output logic nci_idle
);

  localparam int unsigned SQUARE_W = 2 * SAMPLE_W;
  localparam int unsigned QUEUE_LEVEL_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned CELL_W = $bits(ctg_rd_cell_t);

  typedef struct packed {
    logic [NCI_BUFFER_W-1:0] buffer;
    logic [NCI_ROW_W-1:0]    row;
    logic                    first;
    logic                    pair_end;
  } ctg_nci_tag_t;

  // Accumulation
  ctg_nci_tag_t tag_n0;
  logic valid_n1;
  ctg_nci_tag_t tag_n1;
  logic [1:0][1:0][SQUARE_W-1:0] square_n1;  // [bin][I, Q]
  logic valid_n2;
  ctg_nci_tag_t tag_n2;
  logic [1:0][POWER_W-1:0] power_n2;
  logic valid_n3;
  ctg_nci_tag_t tag_n3;
  logic [1:0][NCI_W-1:0] sum_n3;
  logic pair_done_q;
  logic [NCI_BUFFERS-1:0][1:0][NCI_W-1:0] buffer_data;  // [buffer][bank]
  logic [1:0][NCI_W-1:0] accumulate_data;
  logic [1:0] sum_valid_n2;  // copies by bank
  logic [1:0] first_n2;
  logic [1:0][NCI_BUFFERS-1:0] buffer_pick_n2;  // [bank][buffer]

  // Drain
  logic [NCI_BUFFER_W-1:0] pending_q;
  logic [NCI_BUFFER_W-1:0] drain_buffer_q;
  logic [PAIR_W-1:0] drain_pair_q;
  logic drain_bin_q;
  logic [LOG2_LOOPS_MAX-1:0] drain_loop_q;
  logic [LOG2_LOOPS_MAX-1:0] last_loop;
  logic drain_issue;
  logic drain_pair_end;
  logic [NCI_ROW_W-1:0] drain_row;
  logic drain_bank;
  logic [1:0] drain_valid_q;
  ctg_rd_cell_t [1:0] drain_cell_q;
  logic [NCI_BUFFER_W-1:0] drain_buffer_pipe_q;
  logic drain_bank_q;
  logic [NCI_BUFFERS-1:0][1:0] drain_pick_q;  // [buffer][bank]
  logic [1:0] power_valid_n1;  // copies by bank
  logic [NCI_W-1:0] drain_data;
  logic shift_valid_q;
  ctg_rd_cell_t shift_cell_q;
  logic [NCI_W-1:0] shift_sum_q;
  logic cell_valid_q;
  ctg_rd_cell_t cell_q;
  logic queue_in_ready;
  logic queue_out_valid;
  logic queue_out_ready;
  logic [CELL_W-1:0] queue_out_data;
  logic [1:0] out_held;
  logic out_room;
  logic out_pop;
  logic [QUEUE_LEVEL_W-1:0] queue_level;
  logic done_q;
  logic unused_flags;

  // ACCUMULATION
  // Row b of a pair sits in rows b Nc/2 onward of both banks, bank 1 holding bins from
  // Nc/2. A bin is updated again Nc/2 cycles later at the earliest, 8 at Nc = 16, which is
  // after the write three cycles on, so the read-modify-write needs no bypass.
  assign tag_n0.buffer = scale_nci_buffer;
  assign tag_n0.row      = NCI_ROW_W'(({scale_bin, 7'd0} >> (LOG2_SIZE_W'(LOG2_LOOPS_MAX) - log2_chirps)) |
                                      NCI_ROW_W'(scale_index));
  assign tag_n0.first = scale_nci_first;
  assign tag_n0.pair_end = scale_pair_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_n1 <= 1'b0;
      valid_n2 <= 1'b0;
      valid_n3 <= 1'b0;
    end else begin
      valid_n1 <= scale_valid;
      valid_n2 <= valid_n1;
      valid_n3 <= valid_n2;
    end
  end

  // The square stage loads in every cycle and is used only under valid_n1, so the scale
  // valid drives no enable here.
  always_ff @(posedge clk) begin
    for (int k = 0; k < 2; k++) begin
      logic signed [SAMPLE_W-1:0] in_phase;
      logic signed [SAMPLE_W-1:0] quadrature;
      in_phase   = scale_z[k][SAMPLE_W+:SAMPLE_W];
      quadrature = scale_z[k][0+:SAMPLE_W];
      square_n1[k][0] <= SQUARE_W'(in_phase * in_phase);
      square_n1[k][1] <= SQUARE_W'(quadrature * quadrature);
    end
    tag_n1 <= tag_n0;
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_power
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        power_valid_n1[bank] <= 1'b0;
      end else begin
        power_valid_n1[bank] <= scale_valid;
      end
    end

    always_ff @(posedge clk) begin
      if (power_valid_n1[bank]) begin
        power_n2[bank] <= POWER_W'(square_n1[bank][0]) + POWER_W'(square_n1[bank][1]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_n1) begin
      tag_n2 <= tag_n1;
    end
  end

  // Each bank has its own copies of the valid, the first flag and a one-hot buffer pick,
  // kept apart in synthesis, so no flop drives the sum of both banks.
  for (genvar bank = 0; bank < 2; bank++) begin : g_copy
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        sum_valid_n2[bank] <= 1'b0;
      end else begin
        sum_valid_n2[bank] <= valid_n1;
      end
    end

    (* keep *)
    always_ff @(posedge clk) begin
      if (valid_n1) begin
        first_n2[bank] <= tag_n1.first;
        for (int buffer = 0; buffer < NCI_BUFFERS; buffer++) begin
          buffer_pick_n2[bank][buffer] <= tag_n1.buffer == NCI_BUFFER_W'(buffer);
        end
      end
    end

    always_comb begin
      accumulate_data[bank] = '0;
      for (int buffer = 0; buffer < NCI_BUFFERS; buffer++) begin
        accumulate_data[bank] = accumulate_data[bank]
            | (buffer_data[buffer][bank] & {NCI_W{buffer_pick_n2[bank][buffer]}});
      end
    end

    always_ff @(posedge clk) begin
      if (sum_valid_n2[bank]) begin
        sum_n3[bank] <= (first_n2[bank] ? '0 : accumulate_data[bank]) + NCI_W'(power_n2[bank]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_n2) begin
      tag_n3 <= tag_n2;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_done_q <= 1'b0;
    end else begin
      pair_done_q <= valid_n3 && tag_n3.pair_end;
    end
  end

  // BUFFERS
  // The feed starts a pair only when its buffer has been drained, so accumulation and drain
  // never share a buffer's read port.
  for (genvar buffer = 0; buffer < NCI_BUFFERS; buffer++) begin : g_buffer
    for (genvar bank = 0; bank < 2; bank++) begin : g_bank
      logic                 accumulate_read;
      logic                 drain_read;
      logic [NCI_ROW_W-1:0] read_row;
      assign accumulate_read = scale_valid && (scale_nci_buffer == NCI_BUFFER_W'(buffer));
      assign drain_read      = drain_issue && (drain_buffer_q == NCI_BUFFER_W'(buffer)) &&
                               (drain_bank == 1'(bank));
      assign read_row = accumulate_read ? tag_n0.row : drain_row;

      ctg_ram_1r1w #(
          .WIDTH       (NCI_W),
          .DEPTH       (NCI_ROWS),
          .READ_LATENCY(2)
      ) u_ram (
          .clk    (clk),
          .wr_en  (valid_n3 && (tag_n3.buffer == NCI_BUFFER_W'(buffer))),
          .wr_addr(tag_n3.row),
          .wr_data(sum_n3[bank]),
          .rd_en  (accumulate_read || drain_read),
          .rd_addr(read_row),
          .rd_data(buffer_data[buffer][bank])
      );
    end
  end

  // DRAIN
  // Rows leave from the longest range inward, row 2p + 1 before row 2p, bins from 0.
  assign last_loop = LOG2_LOOPS_MAX'((1 << log2_chirps) - 1);
  assign drain_bank = drain_loop_q[log2_chirps-1];
  assign drain_row      = NCI_ROW_W'(({drain_bin_q, 7'd0} >> (LOG2_SIZE_W'(LOG2_LOOPS_MAX) - log2_chirps)) |
                                     NCI_ROW_W'(drain_loop_q & (last_loop >> 1)));
  assign drain_pair_end = !drain_bin_q && (drain_loop_q == last_loop);
  assign drain_issue    = (pending_q != '0) && !abort &&
                          (32'(queue_level) + 32'(drain_valid_q[0]) + 32'(drain_valid_q[1]) +
                           32'(shift_valid_q) + 32'(cell_valid_q) < QUEUE_DEPTH);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q      <= '0;
      drain_buffer_q <= '0;
      drain_pair_q   <= '0;
      drain_bin_q    <= 1'b1;
      drain_loop_q   <= '0;
    end else if (start) begin
      pending_q      <= '0;
      drain_buffer_q <= '0;
      drain_pair_q   <= last_pair;
      drain_bin_q    <= 1'b1;
      drain_loop_q   <= '0;
    end else begin
      if (pair_done_q != (drain_issue && drain_pair_end)) begin
        pending_q <= pair_done_q ? pending_q + 1'b1 : pending_q - 1'b1;
      end
      if (drain_issue) begin
        drain_loop_q <= (drain_loop_q == last_loop) ? '0 : drain_loop_q + 1'b1;
        if (drain_loop_q == last_loop) begin
          drain_bin_q <= !drain_bin_q;
        end
        if (drain_pair_end) begin
          drain_pair_q <= drain_pair_q - 1'b1;
          drain_buffer_q <= (drain_buffer_q == NCI_BUFFER_W'(NCI_BUFFERS - 1)) ?
                            '0 : drain_buffer_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nci_feed_buffer_free <= 1'b0;
      drain_valid_q        <= '0;
    end else begin
      nci_feed_buffer_free <= drain_issue && drain_pair_end;
      drain_valid_q        <= {drain_valid_q[0], drain_issue};
    end
  end

  always_ff @(posedge clk) begin
    drain_cell_q[0].power     <= '0;
    drain_cell_q[0].row       <= MAP_ROW_W'({drain_pair_q, drain_bin_q});
    drain_cell_q[0].dbin      <= DBIN_W'(drain_loop_q);
    drain_cell_q[0].row_first <= (drain_loop_q == '0);
    drain_cell_q[0].row_last  <= (drain_loop_q == last_loop);
    drain_cell_q[0].map_last  <= (drain_pair_q == '0) && drain_pair_end;
    drain_cell_q[1]           <= drain_cell_q[0];
    drain_buffer_pipe_q       <= drain_buffer_q;
    drain_bank_q              <= drain_bank;
  end

  // The buffer and bank of a drained word are picked one-hot, so each pick bit gates one word.
  always_ff @(posedge clk) begin
    for (int buffer = 0; buffer < NCI_BUFFERS; buffer++) begin
      for (int bank = 0; bank < 2; bank++) begin
        drain_pick_q[buffer][bank] <= (drain_buffer_pipe_q == NCI_BUFFER_W'(buffer))
                                   && (drain_bank_q == 1'(bank));
      end
    end
  end

  always_comb begin
    drain_data = '0;
    for (int buffer = 0; buffer < NCI_BUFFERS; buffer++) begin
      for (int bank = 0; bank < 2; bank++) begin
        drain_data = drain_data | (buffer_data[buffer][bank] & {NCI_W{drain_pick_q[buffer][bank]}});
      end
    end
  end

  // P = min(A >> NCI_SHIFT, 2^24 - 1), shifted in one cycle and clamped in the next
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_valid_q <= 1'b0;
      cell_valid_q  <= 1'b0;
    end else begin
      shift_valid_q <= drain_valid_q[1];
      cell_valid_q  <= shift_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (drain_valid_q[1]) begin
      shift_sum_q  <= drain_data >> nci_shift;
      shift_cell_q <= drain_cell_q[1];
    end
  end

  always_ff @(posedge clk) begin
    if (shift_valid_q) begin
      cell_q <= shift_cell_q;
      cell_q.power <= (shift_sum_q > NCI_W'((1 << RD_W) - 1)) ? RD_W'((1 << RD_W) - 1) :
                      shift_sum_q[RD_W-1:0];
    end
  end

  ctg_fifo_sync #(
      .WIDTH(CELL_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (cell_valid_q),
      .in_ready (queue_in_ready),
      .in_data  (cell_q),
      .out_valid(queue_out_valid),
      .out_ready(queue_out_ready),
      .out_data (queue_out_data),
      .level    (queue_level)
  );

  // OUTPUT BUFFER
  // Two entries hold cells for ctg_cfar. The port's ready moves only the read pointer, the
  // entry flags and the done flop, and the queue is popped while the entry to write is free,
  // so the ready never reaches the queue. During an abort queued cells are dropped, and only
  // the cells already presented stay until they are taken.
  assign queue_out_ready = out_room || abort;

  ctg_skid_buffer #(
      .WIDTH($bits(ctg_rd_cell_t))
  ) u_out_buffer (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (queue_out_valid && !abort),
      .in_ready (out_room),
      .in_data  (queue_out_data),
      .out_valid(dfft_cfar_cell_valid),
      .out_ready(dfft_cfar_cell_ready),
      .out_data (dfft_cfar_cell),
      .held     (out_held)
  );

  assign out_pop      = dfft_cfar_cell_valid && dfft_cfar_cell_ready;

  // Drain reads are issued only with room in the queue, which the checker asserts.
  assign unused_flags = ^{queue_in_ready, tag_n3.first};

  // COMPLETION
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= 1'b0;
    end else begin
      done_q <= out_pop && dfft_cfar_cell.map_last;
    end
  end

  assign nci_done = done_q;
  assign nci_idle = (drain_valid_q == '0) && !shift_valid_q && !cell_valid_q && (queue_level == '0) &&
                    (out_held == '0) &&
                    !valid_n1 && !valid_n2 && !valid_n3 && !pair_done_q;

endmodule
