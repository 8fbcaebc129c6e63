// Front-end record intake of ctg_cube with the record index generator.
module ctg_cube_fe_in
  import ctg_pkg::*;
  import ctg_cube_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               active,
    input  logic                               discard,
    // The plane bases are used by ctg_cube_issue.
    /* verilator lint_off UNUSEDSIGNAL */
    input  ctg_cube_cfg_t   [1:0]              seq_cube_buffer,
    /* verilator lint_on UNUSEDSIGNAL */
    input  ctg_cube_owner_t [1:0]              seq_cube_owner,
    input  logic                               bfp_cube_chirp_valid,
    output logic                               bfp_cube_chirp_ready,
    input  ctg_chirp_t                         bfp_cube_chirp,
    input  logic                               bfp_cube_record_valid,
    output logic                               bfp_cube_record_ready,
    // The pair number and first flag are checked by ctg_cube_checker only.
    /* verilator lint_off UNUSEDSIGNAL */
    input  ctg_record_t                        bfp_cube_record,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                               in_buffer_valid,
    input  logic                               in_buffer_ready,
    output ctg_cube_entry_t                    in_buffer_entry,
    output logic                               cube_seq_chirp_done,
    output logic                               cube_seq_chirp_drop,
    output ctg_chirp_t                         cube_seq_chirp,
    output logic            [1:0][FRAME_W-1:0] in_frame_number,
    output logic                               in_idle
);

  logic                     slot_valid_q;
  ctg_chirp_t               slot_chirp_q;
  logic                     chirp_open_q;
  ctg_chirp_t               chirp_q;
  logic                     chirp_buffer_q;
  logic                     chirp_dropped_q;  // its frame does not write the buffer
  logic                     chirp_discard_q;  // an abort flush met it
  logic                     chirp_frame_last_q;
  logic       [INDEX_W-1:0] index_q;
  logic       [INDEX_W-1:0] step_q;
  logic       [        1:0] owner_match;
  logic       [FRAME_W-1:0] frame_number_q                                          [2];
  logic                     report_done_q;
  logic                     report_drop_q;

  logic                     chirp_take;
  logic                     chirp_buffer;
  logic       [        3:0] chirp_log2_chirps;
  logic       [ SLOT_W-1:0] chirp_num_slots;
  logic                     chirp_dropped;
  logic       [INDEX_W-1:0] chirp_index;
  logic       [INDEX_W-1:0] chirp_step;
  logic                     record_skip;
  logic                     record_take;
  logic                     chirp_end;

  // CHIRP SLOT
  // A chirp record is registered before its first use, so the record and its valid load only
  // this stage. The slot loads in every cycle while it is empty, and the next chirp waits in
  // it while the previous one is still open.
  assign bfp_cube_chirp_ready = active && !slot_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= 1'b0;
    end else if (bfp_cube_chirp_ready || chirp_take) begin
      slot_valid_q <= bfp_cube_chirp_ready && bfp_cube_chirp_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_chirp_q <= '0;
    end else if (!slot_valid_q) begin
      slot_chirp_q <= bfp_cube_chirp;
    end
  end

  // CHIRP STATUS
  assign chirp_take = active && slot_valid_q && !chirp_open_q;
  assign chirp_buffer = slot_chirp_q.desc.frame[0];
  assign chirp_log2_chirps = seq_cube_buffer[chirp_buffer].log2_chirps;
  assign chirp_num_slots = seq_cube_buffer[chirp_buffer].num_slots;
  assign chirp_dropped = !owner_match[chirp_buffer];

  // Record (p, t, k) has index (p S + t) Nc + k. Nc is a power of two, so the chirp start
  // t Nc + k and the pair step S Nc are shifts, and later pairs add the step.
  assign chirp_index = (INDEX_W'(slot_chirp_q.desc.slot) << chirp_log2_chirps)
      + INDEX_W'(slot_chirp_q.desc.loop);
  assign chirp_step = INDEX_W'(chirp_num_slots) << chirp_log2_chirps;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chirp_open_q <= 1'b0;
    end else if (chirp_take || chirp_end) begin
      chirp_open_q <= chirp_take;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chirp_q            <= '0;
      chirp_buffer_q     <= 1'b0;
      chirp_dropped_q    <= 1'b0;
      chirp_frame_last_q <= 1'b0;
      step_q             <= '0;
    end else if (chirp_take) begin
      chirp_q            <= slot_chirp_q;
      chirp_buffer_q     <= chirp_buffer;
      chirp_dropped_q    <= chirp_dropped;
      chirp_frame_last_q <= slot_chirp_q.desc.last_of_frame;
      step_q             <= chirp_step;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chirp_discard_q <= 1'b0;
    end else if (chirp_take) begin
      chirp_discard_q <= discard;
    end else if (chirp_open_q && discard) begin
      chirp_discard_q <= 1'b1;
    end
  end

  // RECORDS
  assign record_skip = chirp_dropped_q || chirp_discard_q || discard;
  assign bfp_cube_record_ready = active && chirp_open_q && (record_skip || in_buffer_ready);
  assign record_take = bfp_cube_record_valid && bfp_cube_record_ready;
  assign chirp_end = record_take && bfp_cube_record.last;

  assign in_buffer_valid = active && chirp_open_q && bfp_cube_record_valid && !record_skip;
  assign in_buffer_entry = '{
          data: bfp_cube_record.data,
          exponents: bfp_cube_record.exponents,
          index: index_q,
          buffer: chirp_buffer_q,
          frame_last: chirp_frame_last_q && bfp_cube_record.last
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index_q <= '0;
    end else if (chirp_take) begin
      index_q <= chirp_index;
    end else if (record_take) begin
      index_q <= index_q + step_q;
    end
  end

  // BUFFER OWNERS
  // A chirp is written only while its own frame, by number and generation, writes the
  // buffer. A dropped frame never took the buffer, so its chirps are skipped in whatever
  // order they arrive, and so are chirps that meet a buffer kept for the back end or
  // software. Frame numbers restart after an ADC-domain reset, but the engine then needs a
  // new APPLY, so a chirp of a new run never carries the generation of an older owner.
  for (genvar b = 0; b < 2; b++) begin : g_owner
    assign owner_match[b] = seq_cube_owner[b].writing
        && (seq_cube_owner[b].frame == slot_chirp_q.desc.frame)
        && (seq_cube_owner[b].generation == slot_chirp_q.desc.generation);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        frame_number_q[b] <= '0;
      end else if (chirp_take && (chirp_buffer == b[0]) && !chirp_dropped) begin
        frame_number_q[b] <= slot_chirp_q.desc.frame;
      end
    end

    assign in_frame_number[b] = frame_number_q[b];
  end

  // CHIRP REPORTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_done_q <= 1'b0;
      report_drop_q <= 1'b0;
    end else begin
      report_done_q <= chirp_end && !(chirp_discard_q || discard);
      report_drop_q <= chirp_end && (chirp_discard_q || discard);
    end
  end

  assign cube_seq_chirp_done = report_done_q;
  assign cube_seq_chirp_drop = report_drop_q;
  assign cube_seq_chirp      = chirp_q;
  assign in_idle             = !slot_valid_q && !chirp_open_q;

endmodule
