// Back-end queue, phases, reports and latency of ctg_seq (full build).
module ctg_seq_backend
  import ctg_pkg::*;
  import ctg_seq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // FRAMES DONE IN THE FRONT END
    input logic                 frames_cube_end,
    input logic                 frames_cube_end_buffer,
    input logic                 frames_cube_end_done,
    // lint_off reason: the start cycle and the interference flag stay with the frame report
    /* verilator lint_off UNUSEDSIGNAL */
    input ctg_seq_frame_t       frames_end_record,
    /* verilator lint_on UNUSEDSIGNAL */
    input ctg_be_cfg_t    [1:0] buffer_be_cfg,

    // LAST SAMPLE BEAT OF A FRAME
    input logic      ifm_seq_take,
    // lint_off reason: only the frame-last flag and the buffer bit of a descriptor count here
    /* verilator lint_off UNUSEDSIGNAL */
    input ctg_desc_t ifm_seq_take_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      ifm_seq_take_last,

    // ABORT AND PAUSE
    input  logic abort_busy,
    input  logic regs_backend_pause,
    output logic be_idle,

    // UNITS AND CUBE PORT
    // lint_off reason: the table fields are served by the table port
    /* verilator lint_off UNUSEDSIGNAL */
    input  ctg_seq_be_in_t be_in,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           cube_write_idle,       // write-back client, registered
    input  logic           cube_list_write_idle,
    input  logic           cube_be_write_error,   // unregistered
    input  logic           cube_be_read_error,    // unregistered
    output ctg_be_cfg_t    be_cfg,
    output ctg_be_frame_t  be_frame,
    output logic           be_dfft_start,
    output logic           be_cfar_start,
    output logic           be_aoa_start,
    output logic           be_out_start,
    output logic           be_abort,
    output logic           be_table_busy,
    output logic           be_aoa_table_busy,

    // BUFFERS
    output logic [1:0] be_held,
    output logic [1:0] be_release,

    // REPORTS
    output logic [             10:0] be_status,
    output logic [CYCLE_COUNT_W-1:0] be_doppler_cycles,
    output logic [CYCLE_COUNT_W-1:0] be_aoa_cycles,
    output logic [CYCLE_COUNT_W-1:0] be_list_cycles,
    output logic [CYCLE_COUNT_W-1:0] be_latency_cycles,
    output logic [      FRAME_W-1:0] be_list_frame,
    output logic [ LIST_COUNT_W-1:0] be_list_count,
    output logic [  OVERWRITE_W-1:0] be_list_overwrites,
    output logic                     be_irq_detections,
    output logic                     be_err_list_overflow
);

  localparam int unsigned SETTLE_CYCLES = 3;
  localparam int unsigned SETTLE_W = 2;

  // CORE CYCLE COUNT
  logic [CYCLE_COUNT_W-1:0] cycle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q <= '0;
    end else begin
      cycle_q <= cycle_q + CYCLE_COUNT_W'(1);
    end
  end

  // LAST SAMPLE BEAT
  // The descriptor is taken with the first beat of its chirp, so the next last beat closes
  // that chirp. The stamp of a frame's parity is read when the frame is done.
  logic                          chirp_frame_last_q;
  logic                          chirp_buffer_q;
  logic [1:0]                    stamp_load_q;  // last beat of a frame, per buffer parity
  logic [1:0][CYCLE_COUNT_W-1:0] stamp_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chirp_frame_last_q <= 1'b0;
      chirp_buffer_q     <= 1'b0;
    end else if (ifm_seq_take) begin
      chirp_frame_last_q <= ifm_seq_take_desc.last_of_frame;
      chirp_buffer_q     <= ifm_seq_take_desc.frame[0];
    end
  end

  // The stamp loads from a registered pulse, a cycle after the beat, so the last-beat port
  // drives two flops instead of both stamps' enables. The start takes the cycle back.
  for (genvar b = 0; b < 2; b++) begin : g_stamp
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stamp_load_q[b] <= 1'b0;
      end else begin
        stamp_load_q[b] <= ifm_seq_take_last && chirp_frame_last_q && chirp_buffer_q == b[0];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stamp_q[b] <= '0;
      end else if (stamp_load_q[b]) begin
        stamp_q[b] <= cycle_q;
      end
    end
  end

  // QUEUE
  // One entry per cube buffer, taken in the order the frames were done.
  logic          [1:0]                    queued_q;
  logic                                   head_q;  // older entry when both are queued
  ctg_be_frame_t [1:0]                    entry_q;
  logic          [1:0][CYCLE_COUNT_W-1:0] entry_stamp_q;

  logic                                   done_backend;
  logic                                   enqueue;
  logic                                   done_discard;
  logic                                   start;
  logic                                   start_buffer;
  logic                                   discard_queue;
  ctg_be_frame_t                          done_facts;

  assign done_backend = frames_cube_end && frames_cube_end_done
      && buffer_be_cfg[frames_cube_end_buffer].enable;
  assign enqueue = done_backend && !abort_busy;
  assign done_discard = done_backend && abort_busy;
  assign discard_queue = abort_busy;
  assign start_buffer = (queued_q == 2'b11) ? head_q : queued_q[1];

  always_comb begin
    done_facts               = '0;
    done_facts.frame         = frames_end_record.number;
    done_facts.timestamp     = frames_end_record.timestamp;
    done_facts.generation    = frames_end_record.generation;
    done_facts.buffer        = frames_cube_end_buffer;
    done_facts.bad           = frames_end_record.bad;
    done_facts.chirp_overrun = frames_end_record.chirp_overrun;
    done_facts.frame_overrun = frames_end_record.frame_overrun;
  end

  for (genvar b = 0; b < 2; b++) begin : g_queue
    logic enqueue_here;
    logic dequeue_here;

    assign enqueue_here = enqueue && frames_cube_end_buffer == b[0];
    assign dequeue_here = (start && start_buffer == b[0]) || discard_queue;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        queued_q[b] <= 1'b0;
      end else if (enqueue_here || dequeue_here) begin
        queued_q[b] <= enqueue_here;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_q[b]       <= '0;
        entry_stamp_q[b] <= '0;
      end else if (enqueue_here) begin
        entry_q[b]       <= done_facts;
        entry_stamp_q[b] <= stamp_q[b];
      end
    end
  end

  logic other_stays;

  assign other_stays = queued_q[!frames_cube_end_buffer]
      && !(start && start_buffer == !frames_cube_end_buffer);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= 1'b0;
    end else if (enqueue) begin
      head_q <= other_stays ? !frames_cube_end_buffer : frames_cube_end_buffer;
    end else if (start) begin
      head_q <= !start_buffer;
    end
  end

  // PHASES
  ctg_phase_e                        phase_q;
  logic                              buffer_q;
  ctg_be_cfg_t                       cfg_q;
  ctg_be_frame_t                     frame_q;
  logic          [CYCLE_COUNT_W-1:0] frame_stamp_q;
  logic                              dfft_done_q;
  logic                              cfar_done_q;
  logic                              dfft_seen_q;
  logic                              cfar_seen_q;
  logic                              out_done_q;
  logic                              aoa_done_q;
  logic                              aoa_enter;
  logic                              aoa_end;
  logic          [CYCLE_COUNT_W-1:0] aoa_pending_q;
  logic          [ LIST_COUNT_W-1:0] count_q;
  logic          [  OVERWRITE_W-1:0] overwrites_q;
  logic          [CYCLE_COUNT_W-1:0] phase_cycles_q;
  logic          [CYCLE_COUNT_W-1:0] doppler_pending_q;
  logic          [     SETTLE_W-1:0] settle_q;
  logic                              units_idle_q;

  logic                              doppler_end;
  logic                              list_end;
  logic                              drained;
  logic                              abandon;

  assign start = phase_q == PHASE_IDLE && queued_q != '0 && !abort_busy && !regs_backend_pause;

  // DOPPLER ends once CFAR has tested the last cell and every write-back response is back.
  // The idle level is read from the cycle after ctg_dfft reported done, because its last
  // record may have been taken in the cycle of that report.
  assign doppler_end = phase_q == PHASE_DOPPLER && !abort_busy && dfft_seen_q && cfar_seen_q
      && cube_write_idle;
  assign aoa_enter = doppler_end;
  assign aoa_end = phase_q == PHASE_AOA && !abort_busy && aoa_done_q;
  assign list_end = phase_q == PHASE_LIST && !abort_busy && out_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dfft_done_q  <= 1'b0;
      cfar_done_q  <= 1'b0;
      out_done_q   <= 1'b0;
      aoa_done_q   <= 1'b0;
      units_idle_q <= 1'b0;
    end else begin
      dfft_done_q <= be_in.dfft_done;
      cfar_done_q <= be_in.cfar_done;
      out_done_q <= be_in.out_done;
      aoa_done_q <= be_in.aoa_done;
      units_idle_q <= be_in.dfft_idle && be_in.cfar_idle && be_in.aoa_idle && be_in.out_idle
          && be_in.cube_read_idle
          && cube_write_idle && cube_list_write_idle;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dfft_seen_q <= 1'b0;
      cfar_seen_q <= 1'b0;
    end else if (start) begin
      dfft_seen_q <= 1'b0;
      cfar_seen_q <= 1'b0;
    end else begin
      dfft_seen_q <= dfft_seen_q || dfft_done_q;
      cfar_seen_q <= cfar_seen_q || cfar_done_q;
    end
  end

  // An abort discards the frame in progress once every unit has been idle for a few cycles,
  // so a unit that was started in the cycle the abort arrived has seen both.
  assign drained = settle_q == SETTLE_W'(SETTLE_CYCLES);
  assign abandon = abort_busy && phase_q != PHASE_IDLE && drained;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= '0;
    end else if (!abort_busy || !units_idle_q) begin
      settle_q <= '0;
    end else if (!drained) begin
      settle_q <= settle_q + SETTLE_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= PHASE_IDLE;
    end else if (abandon) begin
      phase_q <= PHASE_IDLE;
    end else begin
      unique case (phase_q)
        PHASE_IDLE:    if (start) phase_q <= PHASE_DOPPLER;
        PHASE_DOPPLER: if (doppler_end) phase_q <= PHASE_AOA;
        PHASE_AOA:     if (aoa_end) phase_q <= PHASE_LIST;
        PHASE_LIST:    if (list_end) phase_q <= PHASE_IDLE;
        default:       phase_q <= PHASE_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_q      <= 1'b0;
      cfg_q         <= '0;
      frame_stamp_q <= '0;
    end else if (start) begin
      buffer_q      <= start_buffer;
      cfg_q         <= buffer_be_cfg[start_buffer];
      frame_stamp_q <= entry_stamp_q[start_buffer] - CYCLE_COUNT_W'(2);
    end
  end

  // Any error of a back-end client marks the frame in progress bad.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_q <= '0;
    end else if (start) begin
      frame_q <= entry_q[start_buffer];
    end else if (phase_q != PHASE_IDLE && (cube_be_write_error || cube_be_read_error)) begin
      frame_q.bad <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q      <= '0;
      overwrites_q <= '0;
    end else if (cfar_done_q) begin
      count_q      <= be_in.cfar_count;
      overwrites_q <= be_in.cfar_overwrites;
    end
  end

  // PHASE CYCLES
  // The count restarts on entry to each phase, and the DOPPLER and AOA counts are kept for
  // the report.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_cycles_q <= '0;
    end else if (start || doppler_end || aoa_end) begin
      phase_cycles_q <= CYCLE_COUNT_W'(1);
    end else if (phase_q != PHASE_IDLE) begin
      phase_cycles_q <= phase_cycles_q + CYCLE_COUNT_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      doppler_pending_q <= '0;
      aoa_pending_q     <= '0;
    end else begin
      if (doppler_end) doppler_pending_q <= phase_cycles_q;
      if (aoa_end) aoa_pending_q <= phase_cycles_q;
    end
  end

  // STARTS
  logic dfft_start_q;
  logic aoa_start_q;
  logic out_start_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dfft_start_q <= 1'b0;
      aoa_start_q  <= 1'b0;
      out_start_q  <= 1'b0;
    end else begin
      dfft_start_q <= start;
      aoa_start_q  <= aoa_enter;
      out_start_q  <= aoa_end;
    end
  end

  // REPORTS
  // The registers take the frame's figures in the cycle after the header's response is
  // seen, and DETECTIONS follows one cycle later. The stamp is kept less one, so the latency
  // up to the DETECTIONS cycle is a single subtraction.
  logic [CYCLE_COUNT_W-1:0] doppler_cycles_q;
  logic [CYCLE_COUNT_W-1:0] aoa_cycles_q;
  logic [CYCLE_COUNT_W-1:0] list_cycles_q;
  logic [CYCLE_COUNT_W-1:0] latency_q;
  logic [      FRAME_W-1:0] list_frame_q;
  logic [ LIST_COUNT_W-1:0] list_count_q;
  logic [  OVERWRITE_W-1:0] list_overwrites_q;
  logic                     irq_q;
  logic                     overflow_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      doppler_cycles_q  <= '0;
      aoa_cycles_q      <= '0;
      list_cycles_q     <= '0;
      latency_q         <= '0;
      list_frame_q      <= '0;
      list_count_q      <= '0;
      list_overwrites_q <= '0;
    end else if (list_end) begin
      doppler_cycles_q  <= doppler_pending_q;
      aoa_cycles_q      <= aoa_pending_q;
      list_cycles_q     <= phase_cycles_q;
      latency_q         <= cycle_q - frame_stamp_q;
      list_frame_q      <= frame_q.frame;
      list_count_q      <= count_q;
      list_overwrites_q <= overwrites_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_q      <= 1'b0;
      overflow_q <= 1'b0;
    end else begin
      irq_q      <= list_end;
      overflow_q <= list_end && overwrites_q != '0;
    end
  end

  // BUFFERS
  for (genvar b = 0; b < 2; b++) begin : g_buffer
    logic active_here;

    assign active_here = phase_q != PHASE_IDLE && buffer_q == b[0];
    assign be_held[b] = queued_q[b] || active_here;
    assign be_release[b] = (active_here && (list_end || abandon))
        || (queued_q[b] && discard_queue)
        || (done_discard && frames_cube_end_buffer == b[0]);
  end

  // OUTPUTS
  assign be_idle = phase_q == PHASE_IDLE && queued_q == '0;
  assign be_cfg = cfg_q;
  assign be_frame = frame_q;
  assign be_dfft_start = dfft_start_q;
  assign be_cfar_start = dfft_start_q;
  assign be_aoa_start = aoa_start_q;
  assign be_out_start = out_start_q;
  assign be_abort = abort_busy;
  assign be_table_busy = phase_q == PHASE_DOPPLER || start;
  assign be_aoa_table_busy = phase_q == PHASE_AOA || aoa_enter;

  assign be_status = {1'b0, queued_q, 3'b000, buffer_q && phase_q != PHASE_IDLE, 2'b00, phase_q};
  assign be_doppler_cycles = doppler_cycles_q;
  assign be_aoa_cycles = aoa_cycles_q;
  assign be_list_cycles = list_cycles_q;
  assign be_latency_cycles = latency_q;
  assign be_list_frame = list_frame_q;
  assign be_list_count = list_count_q;
  assign be_list_overwrites = list_overwrites_q;
  assign be_irq_detections = irq_q;
  assign be_err_list_overflow = overflow_q;

endmodule
