// Detection-list writer of the full build: record bursts, then the header.
module ctg_out_list
  import ctg_pkg::*;
#(
    localparam int unsigned CLIENT_COUNT = 4  // write clients of ctg_cube
) (
    input logic clk,
    input logic rst_n,

    // SEQUENCING
    input  ctg_be_cfg_t   seq_be_cfg,
    input  ctg_be_frame_t seq_be_frame,
    input  logic          seq_out_start,
    input  logic          seq_be_abort,
    output logic          out_seq_done,
    output logic          out_seq_idle,

    // LIST IN CTG_CFAR
    input  logic           [LIST_COUNT_W-1:0] cfar_out_count,
    input  logic           [ OVERWRITE_W-1:0] cfar_out_overwrites,
    output logic                              out_cfar_rd_valid,
    output logic           [LIST_INDEX_W-1:0] out_cfar_rd_index,
    input  logic                              cfar_out_rd_valid,
    input  ctg_detection_t                    cfar_out_rd_entry,

    // ANGLE FIELDS IN CTG_AOA
    output logic                          out_aoa_rd_valid,
    output logic       [LIST_INDEX_W-1:0] out_aoa_rd_index,
    input  logic                          aoa_out_rd_valid,
    input  ctg_angle_t                    aoa_out_rd_angle,

    // WRITES THROUGH CTG_CUBE
    output logic                                 out_cube_list_aw_valid,
    input  logic                                 out_cube_list_aw_ready,
    output ctg_cube_list_aw_t                    out_cube_list_aw,
    output logic                                 out_cube_list_w_valid,
    input  logic                                 out_cube_list_w_ready,
    output ctg_cube_list_w_t                     out_cube_list_w,
    input  logic              [CLIENT_COUNT-1:0] cube_seq_write_idle
);

  localparam int unsigned BURST_BEATS_MAX = 8;
  localparam int unsigned BEAT_SHIFT = 5;  // 32-byte beats
  localparam int unsigned PAGE_BEATS = 128;  // 4 KB
  localparam int unsigned PAGE_BEAT_W = 8;
  localparam int unsigned RECORD_FIFO_DEPTH = 8;
  localparam int unsigned RECORD_LEVEL_W = $clog2(RECORD_FIFO_DEPTH + 1);
  localparam int unsigned BURST_FIFO_DEPTH = 4;
  localparam int unsigned BURST_LEVEL_W = $clog2(BURST_FIFO_DEPTH + 1);
  localparam int unsigned BURSTS_AHEAD = 2;
  localparam int unsigned CREDIT_W = RECORD_LEVEL_W + 1;
  localparam int unsigned SETTLE_CYCLES = 4;

  typedef enum logic [2:0] {
    LIST_IDLE    = 3'd0,
    LIST_RECORDS = 3'd1,  // records read, addressed and written
    LIST_SETTLE  = 3'd2,  // every record response back
    LIST_HEADER  = 3'd3,  // header address and beat
    LIST_ANSWER  = 3'd4,  // header response back
    LIST_DRAIN   = 3'd5   // abort: finish the bursts already addressed
  } list_state_e;

  list_state_e                            state_q;
  logic                                   start_q;
  logic                                   abort_q;
  logic              [  LIST_COUNT_W-1:0] count_q;
  logic              [   OVERWRITE_W-1:0] overwrites_q;
  logic              [    AXI_ADDR_W-1:0] base_q;
  logic              [    AXI_ADDR_W-1:0] list_base_q;
  logic              [         BIN_W-1:0] first_bin_q;
  logic              [    AXI_DATA_W-1:0] header;
  logic              [    AXI_DATA_W-1:0] header_q;
  logic                                   list_idle;
  logic                                   low_seen_q;
  logic                                   answered;
  logic              [               2:0] settle_q;

  // Burst addresses
  logic              [    AXI_ADDR_W-1:0] next_addr_q;
  logic              [  LIST_COUNT_W-1:0] address_left_q;  // records not yet addressed
  logic              [   PAGE_BEAT_W-1:0] page_left;
  logic              [               3:0] burst_beats;
  logic                                   aw_valid_q;
  ctg_cube_list_aw_t                      aw_q;
  logic                                   aw_take;
  logic                                   aw_load;
  logic                                   aw_header_q;
  logic                                   burst_push_q;  // record address taken last cycle
  logic                                   records_addressed;

  // Record reads
  logic              [  LIST_COUNT_W-1:0] read_index_q;
  logic              [  LIST_COUNT_W-1:0] read_limit;
  logic              [               2:0] reads_flying_q;
  logic              [      CREDIT_W-1:0] records_held;
  logic                                   read_issue;
  logic                                   record_valid;
  logic                                   record_take;
  ctg_detection_t                         record;
  ctg_angle_t                             angle;
  ctg_angle_t                             angle_in;
  logic                                   entry_valid_q;
  ctg_detection_t                         entry_q;
  ctg_angle_t                             angle_q;
  logic              [RECORD_LEVEL_W-1:0] record_level;
  logic                                   record_in_ready;

  // Beats
  logic                                   burst_valid;
  logic              [               2:0] burst_len;
  logic                                   burst_take;
  logic                                   burst_in_ready;
  logic              [ BURST_LEVEL_W-1:0] burst_level;
  logic              [               2:0] beat_q;
  logic              [  LIST_COUNT_W-1:0] beats_sent_q;
  logic                                   record_beat_valid;
  logic                                   header_beat_valid;
  logic                                   header_sent_q;
  logic              [    AXI_DATA_W-1:0] record_beat;
  logic              [              15:0] range_bin;
  logic                                   drained;

  // Write data buffer
  logic                                   w_room;
  logic                                   w_valid;
  logic              [               1:0] w_held;
  logic                                   w_empty;
  ctg_cube_list_w_t                       beat;

  // FRAME
  // The list starts from the registered start, a cycle after the port, so the start port
  // loads one flop. The settings and the list count hold through that cycle, and the base
  // comes from a registered copy.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q <= 1'b0;
    end else begin
      start_q <= seq_out_start;
    end
  end

  // The writer acts on the registered abort, a cycle after ctg_seq raises it, as ctg_cube
  // does, so the abort port does not select the address registers. A burst addressed in
  // that cycle is completed like every other. DETECTIONS is held back by the port's abort.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_q <= 1'b0;
    end else begin
      abort_q <= seq_be_abort;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_base_q <= '0;
    end else begin
      list_base_q <= seq_be_cfg.list_base;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q      <= '0;
      overwrites_q <= '0;
      base_q       <= '0;
      first_bin_q  <= '0;
    end else if (state_q == LIST_IDLE && start_q) begin
      count_q      <= cfar_out_count;
      overwrites_q <= cfar_out_overwrites;
      base_q       <= list_base_q;
      first_bin_q  <= seq_be_cfg.first_bin;
    end
  end

  // STATE
  // Each burst is counted outstanding in ctg_cube from its acceptance to its response.
  // Once the last address is taken, the client must be seen busy before its idle level
  // is trusted, so a count that has not yet risen cannot end the wait.
  // The drain after an abort tests the burst queue's level and its pending write, not its
  // output register, because a length can sit in the queue's read stage while the output
  // is still empty.
  assign list_idle = cube_seq_write_idle[CLIENT_LIST];
  assign records_addressed = address_left_q == '0 && !aw_valid_q;
  assign drained = !aw_valid_q && !burst_push_q && burst_level == '0 && reads_flying_q == '0
      && w_empty;
  assign answered = list_idle && (low_seen_q || count_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= LIST_IDLE;
    end else begin
      case (state_q)
        LIST_IDLE: begin
          if (start_q && !abort_q) begin
            state_q <= LIST_RECORDS;
          end
        end
        LIST_RECORDS: begin
          if (abort_q) begin
            state_q <= LIST_DRAIN;
          end else if (records_addressed && beats_sent_q == count_q) begin
            state_q <= LIST_SETTLE;
          end
        end
        LIST_SETTLE: begin
          if (abort_q) begin
            state_q <= LIST_DRAIN;
          end else if (answered && settle_q == 3'(SETTLE_CYCLES - 1)) begin
            state_q <= LIST_HEADER;
          end
        end
        LIST_HEADER: begin
          if (abort_q && !aw_valid_q && !aw_header_q) begin
            state_q <= LIST_DRAIN;
          end else if (header_sent_q && aw_header_q && !aw_valid_q) begin
            state_q <= LIST_ANSWER;
          end
        end
        LIST_ANSWER: begin
          if (abort_q || (list_idle && low_seen_q)) begin
            state_q <= LIST_IDLE;
          end
        end
        LIST_DRAIN: begin
          if (drained) begin
            state_q <= LIST_IDLE;
          end
        end
        default: begin
          state_q <= LIST_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_seen_q <= 1'b0;
    end else if (aw_take) begin
      low_seen_q <= 1'b0;
    end else if (!list_idle) begin
      low_seen_q <= 1'b1;
    end
  end

  // ctg_seq marks the frame bad a few cycles after an error response, so the header
  // is formed only once the records have been answered for SETTLE_CYCLES cycles.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= '0;
    end else if (state_q != LIST_SETTLE || !answered) begin
      settle_q <= '0;
    end else if (settle_q != 3'(SETTLE_CYCLES - 1)) begin
      settle_q <= settle_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_seq_done <= 1'b0;
    end else begin
      out_seq_done <= state_q == LIST_ANSWER && !seq_be_abort && !abort_q && list_idle && low_seen_q;
    end
  end

  // A beat of the last burst may still wait in the write buffer after an abort in ANSWER.
  assign out_seq_idle = state_q == LIST_IDLE && !start_q && w_empty;

  // BURST ADDRESSES
  // A burst takes up to eight records and stops at the 4 KB page end.
  assign page_left = PAGE_BEAT_W'(PAGE_BEATS) - PAGE_BEAT_W'(next_addr_q[11:BEAT_SHIFT]);

  always_comb begin
    burst_beats = 4'(BURST_BEATS_MAX);
    if (address_left_q < LIST_COUNT_W'(burst_beats)) begin
      burst_beats = 4'(address_left_q);
    end
    if (page_left < PAGE_BEAT_W'(burst_beats)) begin
      burst_beats = 4'(page_left);
    end
  end

  assign aw_take = aw_valid_q && out_cube_list_aw_ready;
  // An address loads only into an empty register, so the ready of ctg_cube does not reach
  // the address flops. A burst of up to eight beats hides the idle cycle.
  assign aw_load = !aw_valid_q && state_q == LIST_RECORDS && !abort_q && address_left_q != '0
      && 32'(burst_level) + 32'(burst_push_q) + 32'(aw_valid_q) < BURSTS_AHEAD;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q     <= 1'b0;
      aw_q           <= '0;
      aw_header_q    <= 1'b0;
      next_addr_q    <= '0;
      address_left_q <= '0;
    end else if (state_q == LIST_IDLE && start_q) begin
      next_addr_q    <= list_base_q + AXI_ADDR_W'(DET_RECORD_BYTES);
      address_left_q <= cfar_out_count;
      aw_header_q    <= 1'b0;
    end else if (aw_load) begin
      aw_valid_q     <= 1'b1;
      aw_q.addr      <= next_addr_q;
      aw_q.len       <= 3'(burst_beats - 1'b1);
      next_addr_q    <= next_addr_q + (AXI_ADDR_W'(burst_beats) << BEAT_SHIFT);
      address_left_q <= address_left_q - LIST_COUNT_W'(burst_beats);
    end else if (state_q == LIST_HEADER && !aw_valid_q && !aw_header_q && !abort_q) begin
      aw_valid_q  <= 1'b1;
      aw_q.addr   <= base_q;
      aw_q.len    <= '0;
      aw_header_q <= 1'b1;
    end else if (aw_take) begin
      aw_valid_q <= 1'b0;
    end
  end

  assign out_cube_list_aw_valid = aw_valid_q;
  assign out_cube_list_aw       = aw_q;

  // Lengths of the record bursts whose address has been taken
  // The length is written a cycle after its address is taken, from the address register,
  // which still holds the taken burst in that cycle. The ready of ctg_cube then loads one
  // flag instead of the queue's write side.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_push_q <= 1'b0;
    end else begin
      burst_push_q <= aw_take && !aw_header_q;
    end
  end

  ctg_fifo_sync #(
      .WIDTH(3),
      .DEPTH(BURST_FIFO_DEPTH)
  ) u_bursts (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (state_q == LIST_IDLE),
      .in_valid (burst_push_q),
      .in_ready (burst_in_ready),
      .in_data  (aw_q.len),
      .out_valid(burst_valid),
      .out_ready(burst_take),
      .out_data (burst_len),
      .level    (burst_level)
  );

  // RECORD READS
  // A read is issued only with room for its answer, which cannot be held.
  assign read_limit = (state_q == LIST_DRAIN) ? count_q - address_left_q : count_q;
  assign records_held = CREDIT_W'(record_level) + CREDIT_W'(reads_flying_q[0])
                      + CREDIT_W'(reads_flying_q[1]) + CREDIT_W'(reads_flying_q[2]);
  assign read_issue   = (state_q == LIST_RECORDS || state_q == LIST_DRAIN)
      && read_index_q < read_limit && records_held < CREDIT_W'(RECORD_FIFO_DEPTH);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_index_q   <= '0;
      reads_flying_q <= '0;
    end else begin
      reads_flying_q <= {reads_flying_q[1:0], read_issue};
      if (state_q == LIST_IDLE) begin
        read_index_q <= '0;
      end else if (read_issue) begin
        read_index_q <= read_index_q + 1'b1;
      end
    end
  end

  // Both units answer position n two cycles after it is asked, and the answers are
  // registered here before the record queue, so a record is queued three cycles after its
  // read. The valid from ctg_cfar then loads one flop instead of the queue's write enables.
  assign out_cfar_rd_valid = read_issue;
  assign out_cfar_rd_index = LIST_INDEX_W'(read_index_q);
  assign out_aoa_rd_valid  = read_issue;
  assign out_aoa_rd_index  = LIST_INDEX_W'(read_index_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q <= 1'b0;
    end else begin
      entry_valid_q <= cfar_out_rd_valid;
    end
  end

  always_ff @(posedge clk) begin
    entry_q <= cfar_out_rd_entry;
    angle_q <= aoa_out_rd_angle;
  end

  // The angle fields are zero with AOA_CTRL.ENABLE clear, whatever ctg_aoa returns. Every
  // 32-bit group gates with its own registered copy of ENABLE, which holds from the back
  // end's start, so the setting port does not drive all 160 gates.
  localparam int unsigned ANGLE_W = $bits(ctg_angle_t);
  localparam int unsigned ANGLE_GROUP_W = 32;
  localparam int unsigned ANGLE_GROUPS = (ANGLE_W + ANGLE_GROUP_W - 1) / ANGLE_GROUP_W;

  for (genvar g = 0; g < ANGLE_GROUPS; g++) begin : g_angle_group
    localparam int unsigned LOW = g * ANGLE_GROUP_W;
    localparam int unsigned BITS = (ANGLE_W - LOW < ANGLE_GROUP_W) ? ANGLE_W - LOW : ANGLE_GROUP_W;

    logic angles_on_q;

    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        angles_on_q <= 1'b0;
      end else begin
        angles_on_q <= seq_be_cfg.aoa.enable;
      end
    end

    assign angle_in[LOW+:BITS] = angles_on_q ? angle_q[LOW+:BITS] : '0;
  end

  ctg_fifo_sync #(
      .WIDTH($bits(ctg_detection_t) + $bits(ctg_angle_t)),
      .DEPTH(RECORD_FIFO_DEPTH)
  ) u_records (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (state_q == LIST_IDLE),
      .in_valid (entry_valid_q && state_q != LIST_IDLE),
      .in_ready (record_in_ready),
      .in_data  ({angle_in, entry_q}),
      .out_valid(record_valid),
      .out_ready(record_take),
      .out_data ({angle, record}),
      .level    (record_level)
  );

  // RECORD BEATS
  assign range_bin = 16'(first_bin_q) + 16'(record.row);

  always_comb begin
    record_beat         = '0;
    record_beat[15:0]   = range_bin;
    record_beat[31:16]  = 16'(record.dbin);
    record_beat[55:32]  = record.power;
    record_beat[56]     = record.lead_dropped;
    record_beat[57]     = record.lag_dropped;
    record_beat[95:64]  = 32'(record.estimate);
    record_beat[255:96] = angle;
  end

  assign record_beat_valid = burst_valid && record_valid;
  assign record_take = record_beat_valid && w_room && !header_beat_valid;
  assign burst_take = record_take && beat_q == burst_len;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q       <= '0;
      beats_sent_q <= '0;
    end else if (state_q == LIST_IDLE) begin
      beat_q       <= '0;
      beats_sent_q <= '0;
    end else if (record_take) begin
      beat_q       <= burst_take ? '0 : beat_q + 1'b1;
      beats_sent_q <= beats_sent_q + 1'b1;
    end
  end

  // HEADER
  always_comb begin
    header          = '0;
    header[31:0]    = seq_be_frame.frame;
    header[95:32]   = seq_be_frame.timestamp;
    header[111:96]  = 16'(count_q);
    header[119:112] = seq_be_frame.generation;
    header[120]     = seq_be_frame.bad;
    header[121]     = seq_be_frame.chirp_overrun;
    header[122]     = seq_be_frame.frame_overrun;
    header[123]     = overwrites_q != '0;
    header[159:128] = 32'(overwrites_q);
    header[175:160] = 16'(seq_be_cfg.first_bin);
    header[191:176] = 16'(seq_be_cfg.bin_count);
    header[199:192] = 8'(seq_be_cfg.num_slots);
    header[207:200] = 8'(seq_be_cfg.log2_chirps);
  end

  // The header is formed when the record responses are all back, so BAD covers them.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_q <= '0;
    end else if (state_q == LIST_SETTLE) begin
      header_q <= header;
    end
  end

  assign header_beat_valid = state_q == LIST_HEADER && aw_header_q && !aw_valid_q && !header_sent_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_sent_q <= 1'b0;
    end else if (state_q != LIST_HEADER) begin
      header_sent_q <= 1'b0;
    end else if (header_beat_valid && w_room) begin
      header_sent_q <= 1'b1;
    end
  end

  // WRITE DATA
  // Beats leave through a ctg_skid_buffer, whose entries drive the port, so the ready of
  // ctg_cube moves only the buffer's pointers and flags, and beats still leave back to back.
  assign beat.data = header_beat_valid ? header_q : record_beat;
  assign beat.last = header_beat_valid || beat_q == burst_len;
  assign w_valid   = header_beat_valid || record_beat_valid;
  assign w_empty   = w_held == '0;

  ctg_skid_buffer #(
      .WIDTH($bits(ctg_cube_list_w_t))
  ) u_w_buffer (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (w_valid),
      .in_ready (w_room),
      .in_data  (beat),
      .out_valid(out_cube_list_w_valid),
      .out_ready(out_cube_list_w_ready),
      .out_data (out_cube_list_w),
      .held     (w_held)
  );

  // Fields and levels the writer does not use
  logic unused_list;
  assign unused_list = ^{seq_be_cfg, seq_be_frame, aoa_out_rd_valid, burst_in_ready, record_in_ready,
                         cube_seq_write_idle};

endmodule
