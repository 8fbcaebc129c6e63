// Look-ahead register holding the chirp the sequencer starts next.
module ctg_tmg_plan
  import ctg_pkg::*;
  import ctg_tmg_pkg::*;
(
    input  logic                          adc_clk,
    input  logic                          adc_rst_n,
    input  ctg_tmg_cfg_t                  receiver_plan_pending,
    input  logic                          receiver_pending_ready,
    input  ctg_tmg_cfg_t                  sequencer_plan_working,
    input  logic                          sequencer_plan_in_frame,
    input  logic           [  SLOT_W-1:0] sequencer_plan_slot,
    input  logic           [  LOOP_W-1:0] sequencer_plan_loop,
    input  logic                          sequencer_plan_last,
    input  logic           [  LFSR_W-1:0] sequencer_plan_next_frame,
    input  logic           [DITHER_W-1:0] sequencer_plan_dither,
    output ctg_tmg_chirp_t                plan_sequencer_chirp
);

  logic                              new_frame;
  logic                              use_pending;
  // verilator lint_off UNUSEDSIGNAL
  // The frame-level fields of the selected configuration are read by the sequencer.
  ctg_tmg_cfg_t                      cfg;
  // verilator lint_on UNUSEDSIGNAL
  logic                              slot_wrap;
  logic           [      SLOT_W-1:0] slot;
  logic           [      LOOP_W-1:0] loop;
  logic           [      LOOP_W-1:0] last_loop;
  logic           [    DITHER_W-1:0] new_dither;
  logic           [    DITHER_W-1:0] dither;
  ctg_tx_slot_t                      slot_cfg;
  ctg_profile_t                      profile;
  logic           [     SHIFT_W-1:0] window_shift;
  logic           [WINDOW_END_W-1:0] window_len;
  ctg_tmg_chirp_t                    chirp_next;
  ctg_tmg_chirp_t                    chirp_q;

  // SOURCE CONFIGURATION
  // The first chirp of a frame is planned from a usable pending copy, and the sequencer
  // adopts that copy when it starts the frame.
  assign new_frame   = !sequencer_plan_in_frame || sequencer_plan_last;
  assign use_pending = new_frame && receiver_pending_ready;
  assign cfg         = use_pending ? receiver_plan_pending : sequencer_plan_working;

  // SLOT AND LOOP
  assign slot_wrap   = (sequencer_plan_slot == (cfg.num_slots - 1'b1));
  assign last_loop   = LOOP_W'((1 << cfg.log2_chirps) - 1);

  always_comb begin
    if (new_frame) begin
      slot = '0;
      loop = '0;
    end else if (slot_wrap) begin
      slot = '0;
      loop = sequencer_plan_loop + 1'b1;
    end else begin
      slot = sequencer_plan_slot + 1'b1;
      loop = sequencer_plan_loop;
    end
  end

  // DITHER
  ctg_tmg_dither u_dither (
      .enable(cfg.dither_en),
      .seed  (cfg.dither_seed),
      .frame (sequencer_plan_next_frame),
      .dither(new_dither)
  );

  assign dither       = new_frame ? new_dither : sequencer_plan_dither;

  // PROFILE
  assign slot_cfg     = cfg.slot[slot];
  assign profile      = cfg.profile[slot_cfg.profile];
  assign window_shift = SHIFT_W'(cfg.log2_fft) + SHIFT_W'(cfg.decim);
  assign window_len   = WINDOW_END_W'(1) << window_shift;

  always_comb begin
    chirp_next.adopt      = use_pending;
    chirp_next.slot       = slot;
    chirp_next.loop       = loop;
    chirp_next.profile    = slot_cfg.profile;
    chirp_next.first      = new_frame;
    chirp_next.last       = (loop == last_loop) && (slot == (cfg.num_slots - 1'b1));
    chirp_next.dither     = dither;
    chirp_next.idle_len   = IDLE_LEN_W'(profile.idle) + IDLE_LEN_W'(dither);
    chirp_next.tx_lead    = profile.tx_lead;
    chirp_next.ramp_len   = profile.ramp_len;
    chirp_next.adc_start  = profile.adc_start;
    chirp_next.window_end = WINDOW_END_W'(profile.adc_start) + window_len;
    chirp_next.tx_en      = slot_cfg.tx_en;
    chirp_next.phase      = slot_cfg.phase;
  end

  // REGISTER
  // Recomputed every cycle from registered inputs. An idle adoption is planned from the same
  // copy a cycle before it happens, so the register is never stale when a frame starts.
  always_ff @(posedge adc_clk or negedge adc_rst_n) begin
    if (!adc_rst_n) begin
      chirp_q <= '0;
    end else begin
      chirp_q <= chirp_next;
    end
  end

  assign plan_sequencer_chirp = chirp_q;

endmodule
