// CFAR over the range-Doppler map with a cross window, local maximum and the detection list.
module ctg_cfar
  import ctg_pkg::*;
  import ctg_cfar_pkg::*;
#(
    parameter int unsigned REACH = REACH_MAX,  // fewer only for a reduced synthesis run
    localparam int unsigned SLOTS = 2 * REACH + 1
) (
    input logic clk,
    input logic rst_n,

    // SEQUENCING
    input  ctg_be_cfg_t seq_be_cfg,
    input  logic        seq_cfar_start,
    input  logic        seq_be_abort,
    output logic        cfar_seq_done,
    output logic        cfar_seq_busy,
    output logic        cfar_seq_idle,

    // TABLE 3
    input  logic                      seq_cfar_table_req,
    input  logic                      seq_cfar_table_write,
    input  logic [WEIGHT_INDEX_W-1:0] seq_cfar_table_index,
    input  logic [ CFAR_WEIGHT_W-1:0] seq_cfar_table_wdata,
    output logic                      cfar_seq_table_rvalid,
    output logic [ CFAR_WEIGHT_W-1:0] cfar_seq_table_rdata,

    // RD CELLS
    input  logic         dfft_cfar_cell_valid,
    output logic         dfft_cfar_cell_ready,
    input  ctg_rd_cell_t dfft_cfar_cell,

    // LIST
    output logic           [LIST_COUNT_W-1:0] cfar_out_count,
    output logic           [ OVERWRITE_W-1:0] cfar_out_overwrites,
    input  logic                              out_cfar_rd_valid,
    input  logic           [LIST_INDEX_W-1:0] out_cfar_rd_index,
    output logic                              cfar_out_rd_valid,
    output ctg_detection_t                    cfar_out_rd_entry
);

  typedef enum logic [2:0] {
    STATE_IDLE  = 3'd0,
    STATE_LOAD  = 3'd1,  // weight ring
    STATE_RUN   = 3'd2,  // cells arriving
    STATE_FLUSH = 3'd3,  // last rows tested without input
    STATE_DRAIN = 3'd4
  } state_e;

  state_e state_q;
  ctg_cfar_frame_t frame;
  ctg_cfar_frame_t frame_q;
  logic [5:0] range_reach;
  logic [5:0] doppler_reach;
  logic [CFAR_WIN_W-1:0] reach_q;
  logic [5:0] lag_rows;

  logic [DBIN_W-1:0] bin_q;
  logic [DBIN_W-1:0] bin_next;
  logic rotate_valid;  // stage 1, dropped by an abort
  logic column_valid;  // stage 2, dropped by an abort
  logic parity_q;
  logic period_zero_q;
  logic [LINE_SLOT_W-1:0] cut_slot_q;
  logic [LINE_SLOT_W-1:0] write_slot_q;
  logic signed [TEST_ROW_W-1:0] test_row_q;
  logic signed [TEST_ROW_W-1:0] last_row;
  logic cell_take;
  logic step_valid;
  logic row_end;
  logic arrival_end;
  logic final_step;
  ctg_cfar_step_t step;
  ctg_cfar_step_t [STAGES-1:1] step_q;
  logic ring_ready;

  logic [SLOTS-1:0][RD_W-1:0] slot_power;
  ctg_cfar_column_t column;
  logic peak;
  logic [CFAR_EST_W-1:0] range_estimate;
  logic range_pass;
  logic [CFAR_EST_W-1:0] doppler_estimate;
  logic doppler_pass;
  logic [STAGE_DECIDE:STAGE_NEIGHBOURS+1][RD_W-1:0] power_q;
  logic [STAGE_DECIDE:STAGE_PEAK+1] peak_q;
  logic [STAGE_DECIDE:STAGE_DOPPLER_EST+1][CFAR_EST_W-1:0] doppler_estimate_q;
  logic [STAGE_DECIDE:STAGE_DOPPLER_PASS+1] doppler_pass_q;
  logic [STAGE_DECIDE:STAGE_RANGE_EST+1][CFAR_EST_W-1:0] range_estimate_q;
  logic [LIST_COUNT_W-1:0] list_depth_q;

  logic cell_pass;
  ctg_detection_t cell_entry;
  logic previous_valid_q;
  logic previous_pass_q;
  ctg_detection_t previous_entry_q;
  logic list_write_q;
  ctg_detection_t list_entry_q;
  logic done_q;
  logic busy_q;
  logic reads_open_q;
  ctg_rd_cell_t unused_cell;
  logic unused_cfg;

  // Port registers
  logic [2:0] abort_q;  // scan control, pipeline, decision and status
  logic start_q;
  logic [CFAR_WIN_W-1:0] range_guard_q;  // for the weight ring
  logic [CFAR_WIN_W-1:0] range_train_q;
  logic [CFAR_WIN_W-1:0] doppler_guard_q;  // for the frame settings
  logic [CFAR_WIN_W-1:0] doppler_train_q;
  logic cell_valid_q;
  ctg_rd_cell_t cell_q;

  // PORT REGISTERS
  // The abort is registered once per group it clears, and a cell is registered before the
  // scan takes it, so the abort, the cell valid and the cell's power each load a few flops.
  // The unit is ready in every cycle of RUN, and the state leaves RUN only on a registered
  // cell, so the cell stage never holds a cell back.
  for (genvar copy = 0; copy < 3; copy++) begin : g_abort_copy
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        abort_q[copy] <= 1'b0;
      end else begin
        abort_q[copy] <= seq_be_abort;
      end
    end
  end

  // The frame starts from the registered start, a cycle after the port. Busy rises and the
  // list reads close on the port's start itself, so the unit is never seen idle in between.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q <= 1'b0;
    end else begin
      start_q <= seq_cfar_start;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cell_valid_q <= 1'b0;
    end else begin
      cell_valid_q <= dfft_cfar_cell_valid && dfft_cfar_cell_ready;
    end
  end

  always_ff @(posedge clk) begin
    cell_q <= dfft_cfar_cell;
  end

  // FRAME SETTINGS
  assign range_reach = 6'(seq_be_cfg.range_guard) + 6'(seq_be_cfg.range_train);
  assign doppler_reach = 6'(doppler_guard_q) + 6'(doppler_train_q);

  // The test trails the input by max(Gr + Tr, 2) + 1 rows. Two rows is the least that
  // keeps rows i - 1 and i - 2 whole for the local maximum across the wrap.
  assign lag_rows = (seq_be_cfg.range_mode != ARM_OFF && range_reach > 6'd2) ? range_reach : 6'd2;

  always_comb begin
    frame.range_on        = seq_be_cfg.range_mode != ARM_OFF;
    frame.doppler_on      = seq_be_cfg.doppler_mode != DOPPLER_ARM_OFF;
    frame.range_mode      = seq_be_cfg.range_mode;
    frame.doppler_mode    = seq_be_cfg.doppler_mode;
    frame.lag_rows        = CFAR_WIN_W'(lag_rows);
    frame.rows            = seq_be_cfg.bin_count;
    frame.last_bin        = DBIN_W'((9'd1 << seq_be_cfg.log2_chirps) - 1'b1);
    frame.lead_in_offset  = DBIN_W'(doppler_reach);
    frame.lead_out_offset = DBIN_W'(doppler_guard_q);
    frame.lag_in_offset   = ~DBIN_W'(doppler_guard_q);
    frame.lag_out_offset  = ~DBIN_W'(doppler_reach);
    frame.lead_first      = DBIN_W'(doppler_guard_q) + 1'b1;
    frame.lead_last       = DBIN_W'(doppler_reach);
    frame.lag_first       = frame.last_bin - DBIN_W'(doppler_reach) + 1'b1;
    frame.lag_last        = frame.last_bin - DBIN_W'(doppler_guard_q);
    frame.os_index        = OS_INDEX_W'(seq_be_cfg.os_rank - 1'b1);
    frame.range_scale     = seq_be_cfg.range_scale;
    frame.doppler_scale   = seq_be_cfg.doppler_scale;
  end

  // The frame settings and the scan counters load in every idle cycle, the start cycle
  // among them, so the start port does not select some 250 flops. The settings hold from the
  // cycle before the start.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_q <= '0;
      reach_q <= '0;
    end else if (state_q == STATE_IDLE) begin
      frame_q <= frame;
      reach_q <= CFAR_WIN_W'(range_reach);
    end
  end

  // The weight ring loads from its own copy of the range window, and the Doppler offsets of
  // the frame settings come from a copy of the Doppler window. Both hold from the back
  // end's start like every setting.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      range_guard_q   <= '0;
      range_train_q   <= '0;
      doppler_guard_q <= '0;
      doppler_train_q <= '0;
    end else begin
      range_guard_q   <= seq_be_cfg.range_guard;
      range_train_q   <= seq_be_cfg.range_train;
      doppler_guard_q <= seq_be_cfg.doppler_guard;
      doppler_train_q <= seq_be_cfg.doppler_train;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_depth_q <= LIST_COUNT_W'(1);
    end else if (start_q) begin
      list_depth_q <= seq_be_cfg.list_depth;
    end
  end

  // CONTROL
  assign last_row = $signed(TEST_ROW_W'(frame_q.rows)) - ROW_ONE;
  assign row_end = bin_q == frame_q.last_bin;
  assign arrival_end = row_end && test_row_q == $signed(TEST_ROW_W'(frame_q.lag_rows)) + ROW_ONE;
  assign final_step = test_row_q < 0;
  assign cell_take = state_q == STATE_RUN && cell_valid_q && !abort_q[0];
  assign step_valid = cell_take || (state_q == STATE_FLUSH && !abort_q[0]);

  // Cells of an aborted frame are taken and dropped.
  assign dfft_cfar_cell_ready = state_q == STATE_RUN || abort_q[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= STATE_IDLE;
    end else if (abort_q[0]) begin
      state_q <= STATE_IDLE;
    end else if (start_q) begin
      state_q <= STATE_LOAD;
    end else begin
      case (state_q)
        STATE_LOAD: begin
          if (ring_ready) begin
            state_q <= STATE_RUN;
          end
        end
        STATE_RUN: begin
          if (cell_take && arrival_end) begin
            state_q <= STATE_FLUSH;
          end
        end
        STATE_FLUSH: begin
          if (final_step) begin
            state_q <= STATE_DRAIN;
          end
        end
        STATE_DRAIN: begin
          if (step_q[STAGE_LIST].valid && step_q[STAGE_LIST].final_step) begin
            state_q <= STATE_IDLE;
          end
        end
        default: begin
        end
      endcase
    end
  end

  // STEP COUNTERS
  // Row period p writes input row R - 1 - p into slot p + lag + 1 and tests row
  // R + lag - p, held in slot p (modulo 33). The write slot loads on the start, because
  // settings seen while idle need not be valid and the slot must stay inside the 33.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bin_q         <= '0;
      parity_q      <= 1'b0;
      period_zero_q <= 1'b1;
      cut_slot_q    <= '0;
      test_row_q    <= '0;
    end else if (state_q == STATE_IDLE) begin
      bin_q         <= '0;
      parity_q      <= 1'b0;
      period_zero_q <= 1'b1;
      cut_slot_q    <= '0;
      test_row_q    <= TEST_ROW_W'(seq_be_cfg.bin_count) + TEST_ROW_W'(lag_rows);
    end else if (step_valid) begin
      if (row_end) begin
        bin_q         <= '0;
        parity_q      <= !parity_q;
        period_zero_q <= 1'b0;
        cut_slot_q    <= (cut_slot_q == LINE_SLOT_W'(SLOTS - 1)) ? '0 : cut_slot_q + 1'b1;
        test_row_q    <= test_row_q - ROW_ONE;
      end else begin
        bin_q <= bin_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_slot_q <= '0;
    end else if (start_q) begin
      write_slot_q <= LINE_SLOT_W'(lag_rows) + 1'b1;
    end else if (step_valid && row_end) begin
      write_slot_q <= (write_slot_q == LINE_SLOT_W'(SLOTS - 1)) ? '0 : write_slot_q + 1'b1;
    end
  end

  // Value of bin_q in the next cycle, for the registered address copies of the line buffers
  always_comb begin
    if (state_q == STATE_IDLE) begin
      bin_next = '0;
    end else if (step_valid) begin
      bin_next = row_end ? '0 : bin_q + 1'b1;
    end else begin
      bin_next = bin_q;
    end
  end

  always_comb begin
    step.valid        = step_valid;
    step.final_step   = final_step;
    step.rotate       = bin_q == '0 && !period_zero_q;
    step.bin          = bin_q;
    step.bin_first    = bin_q == '0;
    step.bin_second   = bin_q == DBIN_W'(1);
    step.parity       = parity_q;
    step.cut_slot     = cut_slot_q;
    step.cell_valid   = test_row_q >= 0 && test_row_q <= last_row;
    step.row          = MAP_ROW_W'(test_row_q);
    step.lead_dropped = frame_q.range_on && test_row_q + $signed(TEST_ROW_W'(reach_q)) > last_row;
    step.lag_dropped  = frame_q.range_on && test_row_q < $signed(TEST_ROW_W'(reach_q));
    step.has_up       = test_row_q < last_row;
    step.has_down     = test_row_q > 0;
  end

  // Every stage moves each cycle. An abort empties the pipeline.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= '0;
    end else begin
      step_q[1] <= step;
      for (int k = 2; k < STAGES; k++) begin
        step_q[k] <= step_q[k-1];
      end
      if (abort_q[1]) begin
        for (int k = 1; k < STAGES; k++) begin
          step_q[k].valid <= 1'b0;
        end
      end
    end
  end

  assign rotate_valid = step_q[STAGE_ROTATE].valid && !abort_q[1];
  assign column_valid = step_q[STAGE_COLUMN].valid && !abort_q[1];

  // LINE BUFFERS
  ctg_cfar_lines #(
      .SLOTS(SLOTS)
  ) u_lines (
      .clk            (clk),
      .rst_n          (rst_n),
      .step_valid     (step_valid),
      .step_bin       (bin_q),
      .step_bin_next  (bin_next),
      .write_valid    (cell_take),
      .write_slot     (write_slot_q),
      .write_power    (cell_q.power),
      .rotate_valid   (rotate_valid),
      .rotate_cut_slot(step_q[STAGE_ROTATE].cut_slot),
      .slot_power     (slot_power),
      .column         (column)
  );

  // RANGE ARM
  ctg_cfar_range #(
      .REACH(REACH)
  ) u_range (
      .clk                  (clk),
      .rst_n                (rst_n),
      .seq_cfar_table_req   (seq_cfar_table_req),
      .seq_cfar_table_write (seq_cfar_table_write),
      .seq_cfar_table_index (seq_cfar_table_index),
      .seq_cfar_table_wdata (seq_cfar_table_wdata),
      .cfar_seq_table_rvalid(cfar_seq_table_rvalid),
      .cfar_seq_table_rdata (cfar_seq_table_rdata),
      .ring_load            (start_q),
      .range_guard          (range_guard_q),
      .range_train          (range_train_q),
      .ring_ready           (ring_ready),
      .frame                (frame_q),
      .step_rotate          (step_valid && step.rotate),
      .rotate_valid         (rotate_valid),
      .slot_power           (slot_power),
      .sum_step             (step_q[STAGE_RANGE_SUM]),
      .test_power           (power_q[STAGE_RANGE_PASS-1]),
      .range_estimate       (range_estimate),
      .range_pass           (range_pass)
  );

  // DOPPLER ARM
  ctg_cfar_doppler #(
      .SORT_CELLS(2 * REACH)
  ) u_doppler (
      .clk             (clk),
      .rst_n           (rst_n),
      .frame           (frame_q),
      .column_step     (step_q[STAGE_COLUMN]),
      .column_valid    (column_valid),
      .neighbour_step  (step_q[STAGE_NEIGHBOURS]),
      .next_row_power  (column.down),
      .engine_step     (step_q[STAGE_DOPPLER_ENGINE]),
      .early_step      (step_q[STAGE_DOPPLER_ENGINE-1]),
      .early_valid     (step_q[STAGE_DOPPLER_ENGINE-1].valid && !abort_q[1]),
      .test_power      (power_q[STAGE_DOPPLER_PASS-1]),
      .doppler_estimate(doppler_estimate),
      .doppler_pass    (doppler_pass)
  );

  // LOCAL MAXIMUM
  ctg_cfar_peak u_peak (
      .clk           (clk),
      .rst_n         (rst_n),
      .column_valid  (column_valid),
      .column_first  (step_q[STAGE_COLUMN].bin_first),
      .column_second (step_q[STAGE_COLUMN].bin_second),
      .neighbour_step(step_q[STAGE_NEIGHBOURS]),
      .column        (column),
      .peak          (peak)
  );

  // STAGE ALIGNMENT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      power_q            <= '0;
      peak_q             <= '0;
      doppler_estimate_q <= '0;
      doppler_pass_q     <= '0;
      range_estimate_q   <= '0;
    end else begin
      power_q <= {power_q[STAGE_DECIDE-1:STAGE_NEIGHBOURS+1], column.cut};
      peak_q <= {peak_q[STAGE_DECIDE-1:STAGE_PEAK+1], peak};
      doppler_estimate_q <= {
        doppler_estimate_q[STAGE_DECIDE-1:STAGE_DOPPLER_EST+1], doppler_estimate
      };
      doppler_pass_q <= {doppler_pass_q[STAGE_DECIDE-1:STAGE_DOPPLER_PASS+1], doppler_pass};
      range_estimate_q <= {range_estimate_q[STAGE_DECIDE-1:STAGE_RANGE_EST+1], range_estimate};
    end
  end

  // DECISION
  // A cell is reported once the next step has brought its right-hand column, so each
  // step decides the cell of the step before.
  assign cell_pass = (!frame_q.range_on || range_pass) && (!frame_q.doppler_on || doppler_pass_q[STAGE_DECIDE]);

  always_comb begin
    cell_entry.row = step_q[STAGE_DECIDE].row;
    cell_entry.dbin = step_q[STAGE_DECIDE].bin;
    cell_entry.power = power_q[STAGE_DECIDE];
    cell_entry.estimate     = frame_q.doppler_on ? doppler_estimate_q[STAGE_DECIDE]
                            : frame_q.range_on ? range_estimate_q[STAGE_DECIDE] : '0;
    cell_entry.lead_dropped = step_q[STAGE_DECIDE].lead_dropped;
    cell_entry.lag_dropped = step_q[STAGE_DECIDE].lag_dropped;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      previous_valid_q <= 1'b0;
      previous_pass_q  <= 1'b0;
      previous_entry_q <= '0;
      list_write_q     <= 1'b0;
      list_entry_q     <= '0;
    end else if (start_q || abort_q[2]) begin
      previous_valid_q <= 1'b0;
      list_write_q     <= 1'b0;
    end else begin
      list_write_q <= step_q[STAGE_DECIDE].valid && previous_valid_q && previous_pass_q
          && peak_q[STAGE_DECIDE];
      if (step_q[STAGE_DECIDE].valid) begin
        previous_valid_q <= step_q[STAGE_DECIDE].cell_valid;
        previous_pass_q  <= cell_pass;
        previous_entry_q <= cell_entry;
        list_entry_q     <= previous_entry_q;
      end
    end
  end

  // LIST
  // The list clears a cycle after the registered start, with M already registered. Reads
  // are closed from the start on, and the first write comes many cycles later.
  logic list_clear_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_clear_q <= 1'b0;
    end else begin
      list_clear_q <= start_q;
    end
  end

  ctg_cfar_list u_list (
      .clk                (clk),
      .rst_n              (rst_n),
      .clear              (list_clear_q),
      .depth              (list_depth_q),
      .write_valid        (list_write_q),
      .write_entry        (list_entry_q),
      .reads_open         (reads_open_q),
      .out_cfar_rd_valid  (out_cfar_rd_valid),
      .out_cfar_rd_index  (out_cfar_rd_index),
      .cfar_out_rd_valid  (cfar_out_rd_valid),
      .cfar_out_rd_entry  (cfar_out_rd_entry),
      .cfar_out_count     (cfar_out_count),
      .cfar_out_overwrites(cfar_out_overwrites)
  );

  // STATUS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q       <= 1'b0;
      busy_q       <= 1'b0;
      reads_open_q <= 1'b0;
    end else begin
      done_q <= !abort_q[2] && step_q[STAGE_LIST].valid && step_q[STAGE_LIST].final_step;
      busy_q <= abort_q[2] ? 1'b0 : seq_cfar_start ? 1'b1 : done_q ? 1'b0 : busy_q;
      // An abort in LIST leaves the list readable, so the writer can finish its bursts.
      if (seq_cfar_start) begin
        reads_open_q <= 1'b0;
      end else if (done_q) begin
        reads_open_q <= 1'b1;
      end
    end
  end

  assign cfar_seq_done = done_q;
  assign cfar_seq_busy = busy_q;
  assign cfar_seq_idle = state_q == STATE_IDLE && !busy_q;

  // The unit keeps its own scan counters, so the cell's position fields reach the checker only.
  assign unused_cell = cell_q;
  assign unused_cfg = ^seq_be_cfg;

endmodule
