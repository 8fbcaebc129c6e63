// Transform sequencer: pairs chirps with statuses and feeds the lanes to the core.
module ctg_rfft_engine
  import ctg_pkg::*;
  import ctg_fft_pkg::ctg_fft_sample_t;
  import ctg_rfft_pkg::*;
#(
    parameter  int unsigned LANES      = NUM_RX,
    parameter  int unsigned LOG2_N_MAX = LOG2_FFT_N_MAX,
    localparam int unsigned SEGMENTS   = hint_segments(LOG2_N_MAX)
) (
    input logic core_clk,
    input logic core_rst_n,
    input ctg_rfft_cfg_t cfg_rfft0,
    input ctg_rfft_cfg_t cfg_rfft1,
    input logic write_engine_entry_valid,
    output logic write_engine_entry_ready,
    input ctg_rfft_entry_t write_engine_entry,
    input logic [1:0][LANES-1:0][SEGMENTS-1:0][HINT_W-1:0] write_engine_hint,
    input logic ifm_rfft_chirp_valid,
    output logic ifm_rfft_chirp_ready,
    input ctg_chirp_t ifm_rfft_chirp,
    output logic engine_write_release,
    output logic engine_write_release_half,
    output logic engine_buffer_valid,
    output logic engine_buffer_half,
    output logic [$clog2(NUM_RX)-1:0] engine_buffer_lane,
    output logic [SAMPLE_INDEX_W-1:0] engine_buffer_index_low,
    output logic [SAMPLE_INDEX_W-1:0] engine_buffer_index_high,
    output logic [SAMPLE_INDEX_W-1:0] engine_buffer_next_index_low,  // indices of the next cycle
    output logic [SAMPLE_INDEX_W-1:0] engine_buffer_next_index_high,
    input logic [1:0][1:0][SAMPLE_W-1:0] buffer_engine_data,
    output logic engine_window_valid,
    input logic [1:0][WINDOW_W-1:0] window_engine_data,
    output logic engine_core_valid,
    output logic engine_core_first,
    output logic [LOG2_SIZE_W-1:0] engine_core_log2_size,
    output logic [HINT_W-1:0] engine_core_magnitude,
    output ctg_fft_sample_t [1:0] engine_core_data,
    input logic [1:0] transpose_engine_free,
    output logic engine_transpose_claim,
    output logic engine_transpose_half,
    input logic job_engine_room,
    input logic reorder_engine_drained,
    output logic engine_job_valid,
    output ctg_rfft_job_t engine_job,
    output logic rfft_seq_busy,
    output logic rfft_seq_overrun,
    output logic rfft_seq_chirp_drop,
    output ctg_chirp_t rfft_seq_chirp,
    output logic engine_idle
);

  localparam int unsigned LANE_W = $clog2(NUM_RX);
  localparam int unsigned READ_LATENCY = 3;  // buffer and window reads
  localparam int unsigned WAIT_CYCLES = 3;
  localparam int unsigned PRODUCT_W = SAMPLE_W + WINDOW_W + 1;

  typedef enum logic [1:0] {
    ENGINE_IDLE  = 2'd0,
    ENGINE_CLAIM = 2'd1,
    ENGINE_WAIT  = 2'd2,
    ENGINE_RUN   = 2'd3
  } engine_state_e;

  // One pair in flight between the read and the core
  typedef struct packed {
    logic                   valid;
    logic                   first;
    logic                   keep_low;
    logic                   keep_high;
    logic                   window_en;
    logic [LOG2_SIZE_W-1:0] log2_size;
    logic [HINT_W-1:0]      magnitude;
  } issue_t;

  typedef logic signed [SAMPLE_W-1:0] sample_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;

  engine_state_e state_q;
  ctg_rfft_entry_t entry_q;
  ctg_chirp_t chirp_q;
  ctg_rfft_cfg_t cfg_q;
  logic next_half_q;
  logic [1:0] wait_q;
  logic [LANE_W-1:0] lane_q;
  logic [SAMPLE_INDEX_W-2:0] pair_q;
  logic [SAMPLE_INDEX_W-2:0] pair_next;
  logic [LOG2_SIZE_W-1:0] log2_next;
  logic [SAMPLE_INDEX_W-1:0] half_size_next;
  logic busy_q;
  logic [LOG2_SIZE_W-1:0] last_log2_q;
  logic size_ok;
  logic take;
  ctg_rfft_cfg_t chirp_cfg;
  logic [BEAT_COUNT_W-1:0] size;
  logic [SAMPLE_INDEX_W-2:0] pair_last;
  logic late;
  logic claim;
  logic issue;
  logic lane_end;
  logic chirp_end;
  logic [SAMPLE_INDEX_W-1:0] index_low;
  logic [SAMPLE_INDEX_W-1:0] index_high;
  issue_t issue_in;
  issue_t [READ_LATENCY-1:0] issue_q;
  issue_t masked_q;
  issue_t product_q;
  issue_t core_q;
  sample_t [1:0][1:0] masked_data_q;  // [sample][I = 1, Q = 0]
  logic [1:0][WINDOW_W:0] weight_q;
  product_t [1:0][1:0] product_data_q;
  sample_t [1:0][1:0] core_data_q;  // [sample][I = 1, Q = 0]
  logic [SEGMENTS-1:0][1:0][LANES-1:0] hint_pick_q;  // [segment][half][lane]
  logic [SEGMENTS-1:0][HINT_W-1:0] hint_segment;
  logic [SEGMENTS-1:0][HINT_W-1:0] hint_segment_q;
  logic [HINT_W-1:0] hint_magnitude_q;

  // CHIRP PAIRING
  assign chirp_cfg = ifm_rfft_chirp.desc.generation[0] ? cfg_rfft1 : cfg_rfft0;
  assign take = (state_q == ENGINE_IDLE) && write_engine_entry_valid && ifm_rfft_chirp_valid;

  assign write_engine_entry_ready = take;
  assign ifm_rfft_chirp_ready = take;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      entry_q <= '0;
      chirp_q <= '0;
      cfg_q   <= '0;
    end else if (take) begin
      entry_q <= write_engine_entry;
      chirp_q <= ifm_rfft_chirp;
      cfg_q   <= chirp_cfg;
    end
  end

  // CHIRP SIZE AND OVERRUN
  assign size = BEAT_COUNT_W'(1) << cfg_q.log2_fft;
  assign pair_last = (SAMPLE_INDEX_W - 1)'((size >> 1) - 1'b1);
  assign late = !entry_q.has_half || (entry_q.count != size);

  // SEQUENCE
  // Lanes shorter than those before would overtake the reorder, which still reads the
  // longer lanes, so a chirp of a smaller size waits until the reorder has drained.
  assign size_ok = (cfg_q.log2_fft >= last_log2_q) || reorder_engine_drained;
  assign claim = (state_q == ENGINE_CLAIM) && transpose_engine_free[next_half_q] && job_engine_room
      && size_ok;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      last_log2_q <= '0;
    end else if (claim && entry_q.has_half) begin
      last_log2_q <= cfg_q.log2_fft;
    end
  end
  assign issue     = state_q == ENGINE_RUN;
  assign lane_end  = issue && (pair_q == pair_last);
  assign chirp_end = lane_end && (lane_q == LANE_W'(LANES - 1));

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      state_q <= ENGINE_IDLE;
    end else begin
      case (state_q)
        ENGINE_IDLE: begin
          if (take) begin
            state_q <= write_engine_entry.dropped ? ENGINE_IDLE : ENGINE_CLAIM;
          end
        end
        ENGINE_CLAIM: begin
          if (claim) begin
            if (!entry_q.has_half) begin
              state_q <= ENGINE_IDLE;
            end else if (cfg_q.window_en) begin
              state_q <= ENGINE_WAIT;
            end else begin
              state_q <= ENGINE_RUN;
            end
          end
        end
        ENGINE_WAIT: begin
          if (wait_q == 2'(WAIT_CYCLES - 1)) begin
            state_q <= ENGINE_RUN;
          end
        end
        default: begin
          if (chirp_end) begin
            state_q <= ENGINE_IDLE;
          end
        end
      endcase
    end
  end

  // The window is handed to the transform only after a few cycles of busy, so a table
  // access that ctg_seq issued on its registered view of busy lands first.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      wait_q <= '0;
    end else if (state_q == ENGINE_WAIT) begin
      wait_q <= wait_q + 1'b1;
    end else begin
      wait_q <= '0;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      busy_q <= 1'b0;
    end else if (claim && entry_q.has_half && cfg_q.window_en) begin
      busy_q <= 1'b1;
    end else if (chirp_end) begin
      busy_q <= 1'b0;
    end
  end

  assign rfft_seq_busy = busy_q;

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      next_half_q <= 1'b0;
    end else if (claim) begin
      next_half_q <= !next_half_q;
    end
  end

  always_comb begin
    pair_next = pair_q;
    if (claim) begin
      pair_next = '0;
    end else if (issue) begin
      pair_next = lane_end ? '0 : pair_q + 1'b1;
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      lane_q <= '0;
      pair_q <= '0;
    end else begin
      pair_q <= pair_next;
      if (claim) begin
        lane_q <= '0;
      end else if (lane_end) begin
        lane_q <= lane_q + 1'b1;
      end
    end
  end

  // CLAIM, JOB AND REPORTS
  assign engine_transpose_claim = claim;
  assign engine_transpose_half  = next_half_q;
  assign engine_job_valid       = claim;

  always_comb begin
    engine_job                     = '0;
    engine_job.chirp               = chirp_q;
    engine_job.chirp.chirp_overrun = chirp_q.chirp_overrun || late;
    engine_job.chirp.samples_lost  = chirp_q.samples_lost || (entry_q.count != size);
    engine_job.chirp.no_buffer     = chirp_q.no_buffer || !entry_q.has_half;
    engine_job.zero                = !entry_q.has_half;
    engine_job.half                = next_half_q;
    engine_job.log2_size           = cfg_q.log2_fft;
    engine_job.first_bin           = cfg_q.first_bin;
    engine_job.bin_count           = cfg_q.bin_count;
    engine_job.range_shift         = cfg_q.range_shift;
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      rfft_seq_overrun    <= 1'b0;
      rfft_seq_chirp_drop <= 1'b0;
      rfft_seq_chirp      <= '0;
    end else begin
      rfft_seq_overrun    <= claim && late;
      rfft_seq_chirp_drop <= take && write_engine_entry.dropped;
      if (take && write_engine_entry.dropped) begin
        rfft_seq_chirp <= ifm_rfft_chirp;
      end
    end
  end

  // The half is released in the cycle of its last read, and a first beat in that cycle
  // takes it. The RAM latches that read at the end of the cycle, and the new chirp's write
  // of sample 0 lands a cycle later, so the writer never overtakes the reads.
  assign engine_write_release          = chirp_end;
  assign engine_write_release_half     = entry_q.half;

  // READS
  assign index_low                     = SAMPLE_INDEX_W'(pair_q);
  assign index_high                    = SAMPLE_INDEX_W'(pair_q) + SAMPLE_INDEX_W'(size >> 1);

  assign engine_buffer_valid           = issue;
  assign engine_buffer_half            = entry_q.half;
  assign engine_buffer_lane            = lane_q;
  assign engine_buffer_index_low       = index_low;
  assign engine_buffer_index_high      = index_high;
  assign engine_window_valid           = issue && cfg_q.window_en;

  // The buffer loads its row addresses from the indices of the next cycle, so its macros
  // are addressed from flops. The size changes only at a take.
  assign log2_next                     = take ? chirp_cfg.log2_fft : cfg_q.log2_fft;
  assign half_size_next                = SAMPLE_INDEX_W'((BEAT_COUNT_W'(1) << log2_next) >> 1);
  assign engine_buffer_next_index_low  = SAMPLE_INDEX_W'(pair_next);
  assign engine_buffer_next_index_high = SAMPLE_INDEX_W'(pair_next) + half_size_next;

  // Samples past the last beat of a short chirp read as zero
  always_comb begin
    issue_in           = '0;
    issue_in.valid     = issue;
    issue_in.first     = pair_q == '0;
    issue_in.keep_low  = BEAT_COUNT_W'(index_low) < entry_q.count;
    issue_in.keep_high = BEAT_COUNT_W'(index_high) < entry_q.count;
    issue_in.window_en = cfg_q.window_en;
    issue_in.log2_size = cfg_q.log2_fft;
    issue_in.magnitude = '0;
  end

  // HINT
  // The lane's hint reaches the pipeline three cycles after the read, in time for the mask
  // stage. A one-hot pick per segment, half and lane gates one hint word, which keeps the
  // select of 128 words off a single wide mux. The hint of a half holds until the half is
  // released after the last lane, long after that lane's first pair.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      hint_pick_q <= '0;
    end else begin
      for (int unsigned segment = 0; segment < SEGMENTS; segment++) begin
        for (int unsigned half = 0; half < 2; half++) begin
          for (int unsigned lane = 0; lane < LANES; lane++) begin
            hint_pick_q[segment][half][lane] <= (entry_q.half == 1'(half))
                && (lane_q == LANE_W'(lane))
                && (cfg_q.log2_fft >= LOG2_SIZE_W'(LOG2_FFT_MIN + segment));
          end
        end
      end
    end
  end

  always_comb begin
    hint_segment = '0;
    for (int unsigned segment = 0; segment < SEGMENTS; segment++) begin
      for (int unsigned half = 0; half < 2; half++) begin
        for (int unsigned lane = 0; lane < LANES; lane++) begin
          hint_segment[segment] = hint_segment[segment] | (write_engine_hint[half][lane][segment]
              & {HINT_W{hint_pick_q[segment][half][lane]}});
        end
      end
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      hint_segment_q   <= '0;
      hint_magnitude_q <= '0;
    end else begin
      hint_segment_q   <= hint_segment;
      hint_magnitude_q <= or_segments(hint_segment_q);
    end
  end

  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      issue_q <= '0;
    end else begin
      issue_q[0] <= issue_in;
      for (int unsigned i = 1; i < READ_LATENCY; i++) begin
        issue_q[i] <= issue_q[i-1];
      end
    end
  end

  // MASK AND WEIGHT
  // Entries above unity act as unity, so a windowed sample never exceeds its input. Each
  // sample loads on its own kept copy of the valid bit.
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      masked_q <= '0;
    end else begin
      masked_q           <= issue_q[READ_LATENCY-1];
      masked_q.magnitude <= hint_magnitude_q;
    end
  end

  for (genvar s = 0; s < 2; s++) begin : g_mask
    logic mask_load_q;

    (* keep *)
    always_ff @(posedge core_clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        mask_load_q <= 1'b0;
      end else begin
        mask_load_q <= issue_q[READ_LATENCY-2].valid;
      end
    end

    always_ff @(posedge core_clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        masked_data_q[s] <= '0;
        weight_q[s]      <= '0;
      end else if (mask_load_q) begin
        for (int unsigned c = 0; c < 2; c++) begin
          masked_data_q[s][c] <= ((s == 0) ? issue_q[READ_LATENCY-1].keep_low
                                           : issue_q[READ_LATENCY-1].keep_high)
              ? sample_t'(buffer_engine_data[s][c]) : '0;
        end
        if (!issue_q[READ_LATENCY-1].window_en
            || (window_engine_data[s] > WINDOW_W'(WINDOW_UNITY))) begin
          weight_q[s] <= (WINDOW_W + 1)'(WINDOW_UNITY);
        end else begin
          weight_q[s] <= {1'b0, window_engine_data[s]};
        end
      end
    end
  end

  // MULTIPLY AND ROUND HALF UP TO 16 BITS
  always_ff @(posedge core_clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      product_q <= '0;
      core_q    <= '0;
    end else begin
      product_q <= masked_q;
      core_q    <= product_q;
    end
  end

  for (genvar s = 0; s < 2; s++) begin : g_sample
    for (genvar c = 0; c < 2; c++) begin : g_component
      logic product_load_q;
      logic core_load_q;

      (* keep *)
      always_ff @(posedge core_clk or negedge core_rst_n) begin
        if (!core_rst_n) begin
          product_load_q <= 1'b0;
          core_load_q    <= 1'b0;
        end else begin
          product_load_q <= issue_q[READ_LATENCY-1].valid;
          core_load_q    <= masked_q.valid;
        end
      end

      always_ff @(posedge core_clk or negedge core_rst_n) begin
        if (!core_rst_n) begin
          product_data_q[s][c] <= '0;
        end else if (product_load_q) begin
          product_data_q[s][c] <= product_t'(masked_data_q[s][c]) *
              product_t'($signed({1'b0, weight_q[s]}));
        end
      end

      always_ff @(posedge core_clk or negedge core_rst_n) begin
        if (!core_rst_n) begin
          core_data_q[s][c] <= '0;
        end else if (core_load_q) begin
          core_data_q[s][c] <= round_weighted(product_data_q[s][c]);
        end
      end
    end
  end

  assign engine_core_valid     = core_q.valid;
  assign engine_core_first     = core_q.first;
  assign engine_core_log2_size = core_q.log2_size;
  assign engine_core_magnitude = core_q.magnitude;
  for (genvar s = 0; s < 2; s++) begin : g_core_data
    assign engine_core_data[s].re = core_data_q[s][1];
    assign engine_core_data[s].im = core_data_q[s][0];
  end

  // The drop flag is used when the entry is taken, and the read flags before the core
  logic unused_fields;

  assign unused_fields = ^{entry_q.dropped, core_q.keep_low, core_q.keep_high, core_q.window_en};

  assign engine_idle = (state_q == ENGINE_IDLE) && !issue_q[0].valid && !issue_q[1].valid
      && !issue_q[2].valid && !masked_q.valid && !product_q.valid && !core_q.valid;

  function automatic logic [HINT_W-1:0] or_segments(
      input logic [SEGMENTS-1:0][HINT_W-1:0] segments);
    logic [HINT_W-1:0] result;
    result = '0;
    for (int unsigned segment = 0; segment < SEGMENTS; segment++) begin
      result = result | segments[segment];
    end
    return result;
  endfunction

  // floor((x w + 2^14) / 2^15). The top bits only repeat the sign, because w is at most
  // unity, so they are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic sample_t round_weighted(input product_t value);
    product_t rounded;
    rounded = (value + product_t'(1 << 14)) >>> 15;
    return sample_t'(rounded);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
