// Streams committed packets from the packet buffer to the AXI4-Stream port.
module ctg_out_sender
  import ctg_pkg::*;
#(
    parameter  int unsigned BUFFER_BEATS   = 2048,
    parameter  int unsigned PREFETCH_DEPTH = 8,
    localparam int unsigned ADDR_W         = $clog2(BUFFER_BEATS),
    localparam int unsigned PTR_W          = ADDR_W + 1
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         discard,                // sink packets not yet begun
    input  logic       [      PTR_W-1:0] packer_sender_commit,
    output logic       [      PTR_W-1:0] sender_packer_read,
    output logic                         sender_buffer_rd_en,
    output logic       [     ADDR_W-1:0] sender_buffer_rd_addr,
    input  logic       [AXIS_DATA_W-1:0] buffer_sender_rd_data,
    output logic                         m_axis_tvalid,
    input  logic                         m_axis_tready,
    output logic       [AXIS_DATA_W-1:0] m_axis_tdata,
    output logic       [AXIS_KEEP_W-1:0] m_axis_tkeep,
    output logic                         m_axis_tlast,
    output logic                         out_seq_chirp_done,
    output logic                         out_seq_chirp_drop,
    output ctg_chirp_t                   out_seq_chirp,
    output logic                         sender_idle
);

  localparam int unsigned BEAT_BYTES = AXIS_DATA_W / 8;
  localparam int unsigned HEADER_BEATS = 3;
  localparam int unsigned READ_LATENCY = 2;
  localparam int unsigned CREDIT_W = $clog2(PREFETCH_DEPTH + 1);
  localparam int unsigned LEVEL_W = $clog2(PREFETCH_DEPTH + 1);
  localparam int unsigned LENGTH_W = 9;
  localparam int unsigned PRIME_LEVEL = 4;

  // Header flag bits
  localparam int unsigned FLAG_CHIRP_OVERRUN = 0;
  localparam int unsigned FLAG_IFM_HIT = 1;
  localparam int unsigned FLAG_LAST_PACKET = 3;
  localparam int unsigned FLAG_FIRST_OF_FRAME = 4;
  localparam int unsigned FLAG_LAST_OF_FRAME = 5;
  localparam int unsigned FLAG_FRAME_OVERRUN = 6;
  localparam int unsigned FLAG_SAMPLES_LOST = 7;

  typedef logic [BEAT_BYTES-1:0][7:0] beat_t;

  typedef struct packed {
    logic  report;  // last beat of the chirp's last packet
    logic  last;
    beat_t data;
  } stream_beat_t;

  logic         [       PTR_W-1:0] read_q;
  logic         [    CREDIT_W-1:0] outstanding_q;
  logic         [READ_LATENCY-1:0] read_stage_q;
  logic                            read_issue;

  logic                            prefetch_valid;
  beat_t                           prefetch_data;
  logic         [     LEVEL_W-1:0] prefetch_level;
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                            prefetch_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                            load_ok;
  logic                            pop;

  // Packet parse
  logic         [    LENGTH_W-1:0] beat_index_q;
  logic         [    LENGTH_W-1:0] last_index_q;
  logic                            send_q;
  logic                            chirp_discard_q;
  logic         [             7:0] flags_q;
  beat_t                           chirp_beat_q;
  logic         [             7:0] generation_q;
  logic                            no_buffer_q;
  logic                            packet_start;
  logic                            pop_send;
  logic                            pop_last;
  logic         [             6:0] pop_pairs;
  logic         [             2:0] pop_exponent_beats;

  // Stream buffer
  logic                            stream_ready;
  logic                            stream_valid;
  stream_beat_t                    stream_in;
  stream_beat_t                    stream_out;
  logic         [             1:0] stream_held;

  logic                            report_beat;
  logic                            report_wait;
  logic                            report_done;
  logic                            report_drop;
  logic                            done_pending_q;
  logic                            done_q;
  logic                            drop_q;
  ctg_chirp_t                      header_chirp;
  ctg_chirp_t                      report_chirp_q;

  // BUFFER READS
  // A read is issued only with a free prefetch entry, counting reads still in the
  // buffer pipeline, so the prefetch FIFO never refuses a beat.
  assign read_issue = (read_q != packer_sender_commit)
                      && (outstanding_q < CREDIT_W'(PREFETCH_DEPTH));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= '0;
    end else if (read_issue) begin
      read_q <= read_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else if (read_issue != pop) begin
      outstanding_q <= read_issue ? outstanding_q + 1'b1 : outstanding_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_stage_q <= '0;
    end else begin
      read_stage_q <= {read_stage_q[READ_LATENCY-2:0], read_issue};
    end
  end

  assign sender_buffer_rd_en   = read_issue;
  assign sender_buffer_rd_addr = read_q[ADDR_W-1:0];
  assign sender_packer_read    = read_q;

  // PREFETCH
  ctg_fifo_sync #(
      .WIDTH(AXIS_DATA_W),
      .DEPTH(PREFETCH_DEPTH)
  ) u_prefetch (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .in_valid(read_stage_q[READ_LATENCY-1]),
      .in_ready(prefetch_ready),
      .in_data(buffer_sender_rd_data),
      .out_valid(prefetch_valid),
      .out_ready(pop),
      .out_data(prefetch_data),
      .level(prefetch_level)
  );

  // PACKET PARSE
  // Each beat is parsed as it leaves the prefetch FIFO. The header gives the packet length
  // in beat 2 and the chirp status for the reports, so no side queue is kept.
  assign load_ok = stream_ready;
  assign packet_start = (beat_index_q == '0);

  // The prefetch FIFO needs a cycle to restart from its RAM once nearly drained, so a packet
  // starts only with PRIME_LEVEL beats queued. Reads never pause inside a committed packet,
  // which then keeps tvalid high to tlast.
  // A chirp's last beat that is sunk waits while the last beat of a sent chirp is still in
  // the stream buffer, so reports keep chirp order and the report register is not reloaded
  // before the done pulse.
  assign pop = prefetch_valid && load_ok && !report_wait
               && (!packet_start || (prefetch_level >= LEVEL_W'(PRIME_LEVEL)));

  assign pop_send = packet_start ? !(discard || chirp_discard_q) : send_q;
  assign pop_last = (beat_index_q > LENGTH_W'(HEADER_BEATS - 1)) && (beat_index_q == last_index_q);
  assign report_beat = pop_last && flags_q[FLAG_LAST_PACKET];
  assign report_wait = report_beat && !send_q && done_pending_q;

  assign pop_pairs = prefetch_data[3][7:1];
  assign pop_exponent_beats = 3'((pop_pairs + 7'(BEAT_BYTES - 1)) >> 4);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_index_q <= '0;
    end else if (pop) begin
      beat_index_q <= pop_last ? '0 : beat_index_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      send_q <= 1'b0;
    end else if (pop && packet_start) begin
      send_q <= pop_send;
    end
  end

  // Once a packet of a chirp is sunk, the rest of that chirp is sunk too.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chirp_discard_q <= 1'b0;
    end else if (pop && pop_last) begin
      chirp_discard_q <= !pop_send && !flags_q[FLAG_LAST_PACKET];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flags_q <= '0;
    end else if (pop && packet_start) begin
      flags_q <= prefetch_data[15];
    end
  end

  always_ff @(posedge clk) begin
    if (pop && (beat_index_q == LENGTH_W'(1))) begin
      chirp_beat_q <= prefetch_data;
    end
  end

  always_ff @(posedge clk) begin
    if (pop && (beat_index_q == LENGTH_W'(2))) begin
      generation_q <= prefetch_data[4];
      no_buffer_q  <= prefetch_data[8][0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_index_q <= '0;
    end else if (pop && (beat_index_q == LENGTH_W'(2))) begin
      last_index_q <= LENGTH_W'(HEADER_BEATS - 1) + LENGTH_W'(pop_exponent_beats)
                      + {pop_pairs, 2'b00};
    end
  end

  // STREAM PORT
  // Beats leave through a two-entry buffer, so the port's ready moves only the buffer's read
  // side and flags. A popped beat is offered in the next cycle, as from a single register.
  assign stream_in.report = report_beat;
  assign stream_in.last   = pop_last;
  assign stream_in.data   = prefetch_data;

  ctg_skid_buffer #(
      .WIDTH($bits(stream_beat_t))
  ) u_stream (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (pop && pop_send),
      .in_ready (stream_ready),
      .in_data  (stream_in),
      .out_valid(stream_valid),
      .out_ready(m_axis_tready),
      .out_data (stream_out),
      .held     (stream_held)
  );

  assign m_axis_tvalid = stream_valid;
  assign m_axis_tdata  = stream_out.data;
  assign m_axis_tkeep  = '1;
  assign m_axis_tlast  = stream_out.last;

  // REPORTS
  // Bytes 16 to 31 sit in beat 1 and bytes 36 and 40 in beat 2, all in network order.
  always_comb begin
    header_chirp = '0;
    for (int b = 0; b < 4; b++) begin
      header_chirp.desc.frame[8*(3-b)+:8] = chirp_beat_q[b];
    end
    header_chirp.desc.loop    = chirp_beat_q[5];
    header_chirp.desc.slot    = SLOT_W'(chirp_beat_q[6]);
    header_chirp.desc.profile = PROFILE_W'(chirp_beat_q[7]);
    for (int b = 0; b < 8; b++) begin
      header_chirp.desc.timestamp[8*(7-b)+:8] = chirp_beat_q[8+b];
    end
    header_chirp.desc.generation     = generation_q;
    header_chirp.desc.first_of_frame = flags_q[FLAG_FIRST_OF_FRAME];
    header_chirp.desc.last_of_frame  = flags_q[FLAG_LAST_OF_FRAME];
    header_chirp.desc.frame_overrun  = flags_q[FLAG_FRAME_OVERRUN];
    header_chirp.ifm_hit             = flags_q[FLAG_IFM_HIT];
    header_chirp.chirp_overrun       = flags_q[FLAG_CHIRP_OVERRUN];
    header_chirp.samples_lost        = flags_q[FLAG_SAMPLES_LOST];
    header_chirp.no_buffer           = no_buffer_q;
  end

  // The chirp status is taken when the chirp's last beat is popped, sent or sunk. A sent
  // chirp is reported once that beat is accepted at the port, and at most one such beat is
  // in the stream buffer, because a packet is longer than the buffer.
  assign report_done = stream_valid && m_axis_tready && stream_out.report;
  assign report_drop = pop && !pop_send && report_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_pending_q <= 1'b0;
    end else if ((pop && pop_send && report_beat) || report_done) begin
      done_pending_q <= !report_done;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= 1'b0;
      drop_q <= 1'b0;
    end else begin
      done_q <= report_done;
      drop_q <= report_drop;
    end
  end

  always_ff @(posedge clk) begin
    if (pop && report_beat) begin
      report_chirp_q <= header_chirp;
    end
  end

  assign out_seq_chirp_done = done_q;
  assign out_seq_chirp_drop = drop_q;
  assign out_seq_chirp = report_chirp_q;

  // IDLE
  assign sender_idle = (read_q == packer_sender_commit) && (outstanding_q == '0)
                       && (stream_held == '0) && !done_q && !drop_q;

endmodule
