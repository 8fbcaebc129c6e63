// Angle correction: decode, channel calibration and TDM Doppler phase per slot, into the z rows.
module ctg_aoa_correct
  import ctg_pkg::*;
  import ctg_aoa_pkg::*;
#(
    parameter int unsigned RECEIVERS = NUM_RX,  // receivers 0 to RECEIVERS - 1 of a slot
    localparam int unsigned MANTISSA_W = 2 * RECEIVERS * MANT_W
) (
    input logic              clk,
    input logic              rst_n,
    input logic              start,
    input logic              stop,
    input logic [SLOT_W-1:0] num_slots,
    input logic [       3:0] log2_chirps,

    // TABLES 4 AND 7
    input  logic                                  table_cal_req,    // any receiver
    input  logic                                  table_cal_write,
    input  ctg_aoa_cal_access_t  [ RECEIVERS-1:0] table_cal_rx,
    input  ctg_aoa_step_access_t                  table_step,
    output logic                                  table_rvalid,
    output logic                 [AOA_WORD_W-1:0] table_rdata,

    // FROM THE FETCH
    input  logic                              fetch_slot_valid,
    input  logic             [MANTISSA_W-1:0] fetch_slot_mantissas,
    input  logic             [    GEXP_W-1:0] fetch_slot_exponent,
    output logic                              correct_slot_take,
    input  logic                              fetch_pending_valid,
    input  ctg_aoa_pending_t                  fetch_pending,
    output logic                              correct_pending_take,

    // Z ROWS
    output logic                                correct_z_wr_en,
    output logic             [Z_ROW_ADDR_W-1:0] correct_z_wr_addr,
    output ctg_aoa_complex_t [ 2*RECEIVERS-1:0] correct_z_wr_data,
    output logic                                correct_beam_ready,
    output logic             [      BANK_W-1:0] correct_beam_bank,
    output logic             [LIST_INDEX_W-1:0] correct_beam_index,
    input  logic                                beam_correct_release,
    input  logic             [      BANK_W-1:0] beam_correct_bank,
    output logic                                correct_idle
);

  localparam int unsigned STAGES = 10;

  typedef struct packed {
    logic                    valid;
    logic [SLOT_W-1:0]       slot;
    logic                    last;
    logic [BANK_W-1:0]       bank;
    logic [LIST_INDEX_W-1:0] index;
  } slot_meta_t;

  // Pipeline registers are packed arrays of signed words, so synthesis keeps them as flops.
  typedef logic signed [Z_W-1:0] sample_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [CAL_SUM_W-1:0] cal_sum_t;
  typedef logic signed [Z_W+TWIDDLE_W-1:0] rotate_product_t;
  typedef logic signed [ROTATE_SUM_W-1:0] rotate_sum_t;
  typedef logic signed [TWIDDLE_W-1:0] twiddle_t;

  // Bank claims
  logic [BANKS-1:0] claimed_q;
  logic [BANK_W-1:0] fill_bank_q;
  logic filling_q;  // a detection has slots in the pipeline
  logic [SLOT_W-1:0] take_slot_q;
  logic take;
  logic take_last;

  // Stages
  slot_meta_t [STAGES:1] meta_q;
  logic [MANTISSA_W-1:0] mantissas_s1_q;
  logic [RECEIVERS-1:0][GEXP_W-1:0] exponent_s1_q;  // one copy per receiver
  logic signed [DS_W-1:0] doppler_s1_q;
  logic signed [DS_W-1:0] doppler_s0;

  sample_t [RECEIVERS-1:0] x_i_s2_q;
  sample_t [RECEIVERS-1:0] x_q_s2_q;
  logic [TURN_W-1:0] turn_s2_q;
  logic [7:0] turn_sine_s2_q;  // remainder within the quadrant

  logic [RECEIVERS-1:0][AOA_WORD_W-1:0] cal_rdata;
  product_t [RECEIVERS-1:0] cal_ii_s3_q;
  product_t [RECEIVERS-1:0] cal_qq_s3_q;
  product_t [RECEIVERS-1:0] cal_iq_s3_q;
  product_t [RECEIVERS-1:0] cal_qi_s3_q;
  logic [1:0] quadrant_s3_q;
  logic [ctg_fft_twiddle_pkg::TWIDDLE_VALUE_W-1:0] cos_s3_q;
  logic [ctg_fft_twiddle_pkg::TWIDDLE_VALUE_W-1:0] sin_s3_q;

  cal_sum_t [RECEIVERS-1:0] cal_i_s4_q;
  cal_sum_t [RECEIVERS-1:0] cal_q_s4_q;
  logic signed [TWIDDLE_W-1:0] twiddle_i_s4_q;
  logic signed [TWIDDLE_W-1:0] twiddle_q_s4_q;

  cal_sum_t [RECEIVERS-1:0] cal_i_s5_q;
  cal_sum_t [RECEIVERS-1:0] cal_q_s5_q;
  logic signed [TWIDDLE_W-1:0] twiddle_i_s5_q;
  logic signed [TWIDDLE_W-1:0] twiddle_q_s5_q;

  sample_t [RECEIVERS-1:0] c_i_s6_q;
  sample_t [RECEIVERS-1:0] c_q_s6_q;
  twiddle_t [RECEIVERS-1:0] twiddle_i_s6_q;  // one copy per receiver
  twiddle_t [RECEIVERS-1:0] twiddle_q_s6_q;

  rotate_product_t [RECEIVERS-1:0] rot_ii_s7_q;
  rotate_product_t [RECEIVERS-1:0] rot_qq_s7_q;
  rotate_product_t [RECEIVERS-1:0] rot_iq_s7_q;
  rotate_product_t [RECEIVERS-1:0] rot_qi_s7_q;

  rotate_sum_t [RECEIVERS-1:0] rot_i_s8_q;
  rotate_sum_t [RECEIVERS-1:0] rot_q_s8_q;
  rotate_sum_t [RECEIVERS-1:0] rot_i_s9_q;
  rotate_sum_t [RECEIVERS-1:0] rot_q_s9_q;

  ctg_aoa_complex_t [RECEIVERS-1:0] z_s10_q;
  ctg_aoa_complex_t [RECEIVERS-1:0] z_even_q;

  // Phase steps
  logic [STEP_W-1:0] step_q[NUM_SLOTS];

  // Table reads
  logic [2:0] table_cal_pipe_q;
  logic [RECEIVERS-1:0] table_pick_q;  // one-hot receiver of a calibration read
  logic table_step_read_q;
  logic [STEP_W-1:0] table_step_q;

  function automatic sample_t saturate(input logic signed [ROTATE_SUM_W-1:0] value);
    if (value > ROTATE_SUM_W'(32767)) return 16'sh7fff;
    if (value < -ROTATE_SUM_W'(32768)) return 16'sh8000;
    return value[Z_W-1:0];
  endfunction

  // TAKE
  // A detection's slots enter only when its z bank is free, and the whole detection goes
  // to one bank.
  assign take_last = take_slot_q == num_slots - 1'b1;
  assign take = !stop && fetch_slot_valid && fetch_pending_valid
      && (filling_q || !claimed_q[fill_bank_q]);
  assign correct_slot_take = take;
  assign correct_pending_take = take && take_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      claimed_q   <= '0;
      fill_bank_q <= '0;
      filling_q   <= 1'b0;
      take_slot_q <= '0;
    end else if (start || stop) begin
      claimed_q   <= '0;
      fill_bank_q <= '0;
      filling_q   <= 1'b0;
      take_slot_q <= '0;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        if (take && !filling_q && fill_bank_q == BANK_W'(b)) begin
          claimed_q[b] <= 1'b1;
        end else if (beam_correct_release && beam_correct_bank == BANK_W'(b)) begin
          claimed_q[b] <= 1'b0;
        end
      end
      if (take) begin
        filling_q   <= !take_last;
        take_slot_q <= take_last ? '0 : take_slot_q + 1'b1;
        if (take_last) begin
          fill_bank_q <= fill_bank_q + 1'b1;
        end
      end
    end
  end

  // STAGE 1: SIGNED DOPPLER BIN
  // Bins from Nc / 2 up are the negative frequencies.
  assign doppler_s0 = fetch_pending.dbin[log2_chirps-1]
      ? DS_W'(fetch_pending.dbin) - (DS_W'(1) << log2_chirps) : DS_W'(fetch_pending.dbin);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_q <= '0;
    end else if (stop) begin
      meta_q <= '0;
    end else begin
      meta_q[1] <= '{
          valid: take,
          slot: take_slot_q,
          last: take_last,
          bank: fill_bank_q,
          index: fetch_pending.index
      };
      for (int s = 2; s <= STAGES; s++) begin
        meta_q[s] <= meta_q[s-1];
      end
    end
  end

  // The stage-1 words load in every cycle and are used only behind a stage-1 valid, so the
  // take does not enable 300 flops.
  always_ff @(posedge clk) begin
    mantissas_s1_q <= fetch_slot_mantissas;
    doppler_s1_q   <= doppler_s0;
  end

  // Each receiver shifts by its own copy of the exponent, kept apart in synthesis.
  for (genvar r = 0; r < RECEIVERS; r++) begin : g_exponent
    (* keep *)
    always_ff @(posedge clk) begin
      exponent_s1_q[r] <= (fetch_slot_exponent > GEXP_W'(8)) ? GEXP_W'(8) : fetch_slot_exponent;
    end
  end

  // STAGE VALID COPIES
  // Every receiver has a registered copy of the stage valids for its I part and one for its
  // Q part, from stage 1 to stage 10, with the odd-slot flag at stage 10. One valid per
  // stage would enable up to 2,176 flops. Each copy sits in its own kept block, since
  // synthesis merges equal flops otherwise.
  localparam int unsigned PARTS = 2;  // I and Q

  logic [RECEIVERS-1:0][PARTS-1:0][STAGES:1] load;
  logic [RECEIVERS-1:0][PARTS-1:0] odd;

  for (genvar r = 0; r < RECEIVERS; r++) begin : g_load
    for (genvar h = 0; h < PARTS; h++) begin : g_part
      logic [STAGES:1] load_q;
      logic odd_q;

      (* keep *)
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          load_q <= '0;
          odd_q  <= 1'b0;
        end else if (stop) begin
          load_q <= '0;
          odd_q  <= 1'b0;
        end else begin
          load_q <= {load_q[STAGES-1:1], take};
          odd_q  <= meta_q[STAGES-1].slot[0];
        end
      end

      assign load[r][h] = load_q;
      assign odd[r][h]  = odd_q;
    end
  end

  // CALIBRATION TABLE
  // One RAM per receiver, row t for slot t, so a slot reads its 16 entries at once. A table
  // access comes with its own registered copy per receiver.
  for (genvar r = 0; r < RECEIVERS; r++) begin : g_cal
    ctg_ram_sp #(
        .WIDTH(AOA_WORD_W),
        .DEPTH(NUM_SLOTS),
        .READ_LATENCY(2)
    ) u_cal (
        .clk  (clk),
        .en   (table_cal_rx[r].req || take),
        .we   (table_cal_rx[r].req && table_cal_rx[r].write),
        .addr (table_cal_rx[r].req ? table_cal_rx[r].row : take_slot_q),
        .wdata(table_cal_rx[r].wdata),
        .rdata(cal_rdata[r])
    );
  end

  // STAGE 2: DECODE AND PHASE
  // q = ((ds STEP) mod 2^16) >> 6, the low 16 bits of the product. The cosine and sine
  // lookups each have their own copy of q.
  always_ff @(posedge clk) begin
    if (meta_q[1].valid) begin
      logic [STEP_W-1:0] step;
      logic [STEP_W-1:0] product;
      step = step_q[meta_q[1].slot];
      product = STEP_W'(doppler_s1_q) * step;
      turn_s2_q <= TURN_W'(product >> (STEP_W - TURN_W));
    end
  end

  (* keep *)
  always_ff @(posedge clk) begin
    if (meta_q[1].valid) begin
      logic [STEP_W-1:0] step;
      logic [STEP_W-1:0] product;
      step = step_q[meta_q[1].slot];
      product = STEP_W'(doppler_s1_q) * step;
      turn_sine_s2_q <= 8'(product >> (STEP_W - TURN_W));
    end
  end

  for (genvar r = 0; r < RECEIVERS; r++) begin : g_decode
    always_ff @(posedge clk) begin
      if (load[r][0][1]) begin
        x_i_s2_q[r] <= sample_t'($signed(mantissas_s1_q[16*r+:8])) <<< exponent_s1_q[r];
      end
      if (load[r][1][1]) begin
        x_q_s2_q[r] <= sample_t'($signed(mantissas_s1_q[16*r+8+:8])) <<< exponent_s1_q[r];
      end
    end
  end

  // STAGE 3: CALIBRATION PRODUCTS AND TWIDDLE LOOKUP
  always_ff @(posedge clk) begin
    if (meta_q[2].valid) begin
      quadrant_s3_q <= turn_s2_q[9:8];
      cos_s3_q <= ctg_fft_twiddle_pkg::twiddle_cos(9'(turn_s2_q[7:0]));
      sin_s3_q <= ctg_fft_twiddle_pkg::twiddle_cos(9'd256 - 9'(turn_sine_s2_q));
    end
  end

  for (genvar r = 0; r < RECEIVERS; r++) begin : g_calibrate
    logic signed [COEF_W-1:0] cal_i;
    logic signed [COEF_W-1:0] cal_q;

    assign cal_i = cal_rdata[r][COEF_W-1:0];
    assign cal_q = cal_rdata[r][AOA_WORD_W-1:COEF_W];

    always_ff @(posedge clk) begin
      if (load[r][0][2]) begin
        cal_ii_s3_q[r] <= x_i_s2_q[r] * cal_i;
        cal_iq_s3_q[r] <= x_i_s2_q[r] * cal_q;
      end
      if (load[r][1][2]) begin
        cal_qq_s3_q[r] <= x_q_s2_q[r] * cal_q;
        cal_qi_s3_q[r] <= x_q_s2_q[r] * cal_i;
      end
    end
  end

  // STAGE 4: CALIBRATION SUMS AND TWIDDLE SIGNS
  // exp(-2 pi j q / 1,024) by quadrant. The FFT uses the first three quadrants only, so the
  // fourth is added here.
  always_ff @(posedge clk) begin
    if (meta_q[3].valid) begin
      logic signed [TWIDDLE_W-1:0] cosine;
      logic signed [TWIDDLE_W-1:0] sine;
      cosine = TWIDDLE_W'(cos_s3_q);
      sine   = TWIDDLE_W'(sin_s3_q);
      unique case (quadrant_s3_q)
        2'd0: begin
          twiddle_i_s4_q <= cosine;
          twiddle_q_s4_q <= -sine;
        end
        2'd1: begin
          twiddle_i_s4_q <= -sine;
          twiddle_q_s4_q <= -cosine;
        end
        2'd2: begin
          twiddle_i_s4_q <= -cosine;
          twiddle_q_s4_q <= sine;
        end
        default: begin
          twiddle_i_s4_q <= sine;
          twiddle_q_s4_q <= cosine;
        end
      endcase
    end
  end

  for (genvar r = 0; r < RECEIVERS; r++) begin : g_cal_sum
    always_ff @(posedge clk) begin
      if (load[r][0][3]) begin
        cal_i_s4_q[r] <= CAL_SUM_W'(cal_ii_s3_q[r]) - CAL_SUM_W'(cal_qq_s3_q[r]);
      end
      if (load[r][1][3]) begin
        cal_q_s4_q[r] <= CAL_SUM_W'(cal_iq_s3_q[r]) + CAL_SUM_W'(cal_qi_s3_q[r]);
      end
    end
  end

  // STAGE 5: CALIBRATION ROUNDING
  always_ff @(posedge clk) begin
    if (meta_q[4].valid) begin
      twiddle_i_s5_q <= twiddle_i_s4_q;
      twiddle_q_s5_q <= twiddle_q_s4_q;
    end
  end

  for (genvar r = 0; r < RECEIVERS; r++) begin : g_cal_round
    always_ff @(posedge clk) begin
      if (load[r][0][4]) begin
        cal_i_s5_q[r] <= cal_i_s4_q[r] + CAL_SUM_W'(1 << 13);
      end
      if (load[r][1][4]) begin
        cal_q_s5_q[r] <= cal_q_s4_q[r] + CAL_SUM_W'(1 << 13);
      end
    end
  end

  // STAGE 6: CALIBRATED SAMPLE
  // Each receiver takes its own copy of the twiddle, because one copy would feed 32
  // multipliers.
  for (genvar r = 0; r < RECEIVERS; r++) begin : g_calibrated
    (* keep *)
    always_ff @(posedge clk) begin
      if (load[r][0][5]) begin
        twiddle_i_s6_q[r] <= twiddle_i_s5_q;
        c_i_s6_q[r] <= saturate(ROTATE_SUM_W'(cal_i_s5_q[r] >>> 14));
      end
      if (load[r][1][5]) begin
        twiddle_q_s6_q[r] <= twiddle_q_s5_q;
        c_q_s6_q[r] <= saturate(ROTATE_SUM_W'(cal_q_s5_q[r] >>> 14));
      end
    end
  end

  // STAGE 7: ROTATION PRODUCTS
  for (genvar r = 0; r < RECEIVERS; r++) begin : g_rotate
    always_ff @(posedge clk) begin
      if (load[r][0][6]) begin
        rot_ii_s7_q[r] <= c_i_s6_q[r] * twiddle_i_s6_q[r];
        rot_iq_s7_q[r] <= c_i_s6_q[r] * twiddle_q_s6_q[r];
      end
      if (load[r][1][6]) begin
        rot_qq_s7_q[r] <= c_q_s6_q[r] * twiddle_q_s6_q[r];
        rot_qi_s7_q[r] <= c_q_s6_q[r] * twiddle_i_s6_q[r];
      end
    end
  end

  // STAGES 8 TO 10: ROTATION SUMS, ROUNDING AND CORRECTED SAMPLE
  for (genvar r = 0; r < RECEIVERS; r++) begin : g_rotate_sum
    always_ff @(posedge clk) begin
      if (load[r][0][7]) begin
        rot_i_s8_q[r] <= ROTATE_SUM_W'(rot_ii_s7_q[r]) - ROTATE_SUM_W'(rot_qq_s7_q[r]);
      end
      if (load[r][1][7]) begin
        rot_q_s8_q[r] <= ROTATE_SUM_W'(rot_iq_s7_q[r]) + ROTATE_SUM_W'(rot_qi_s7_q[r]);
      end
      if (load[r][0][8]) begin
        rot_i_s9_q[r] <= rot_i_s8_q[r] + ROTATE_SUM_W'(1 << 15);
      end
      if (load[r][1][8]) begin
        rot_q_s9_q[r] <= rot_q_s8_q[r] + ROTATE_SUM_W'(1 << 15);
      end
      if (load[r][0][STAGES-1]) begin
        z_s10_q[r].i <= saturate(rot_i_s9_q[r] >>> 16);
      end
      if (load[r][1][STAGES-1]) begin
        z_s10_q[r].q <= saturate(rot_q_s9_q[r] >>> 16);
      end
    end
  end

  // Z ROWS
  // Slots 2c and 2c + 1 share row c. An odd slot count leaves the upper lanes of the last
  // row zero, so those MAC lanes add nothing. The even sample waits per part on the part's
  // own stage-10 copies.
  for (genvar r = 0; r < RECEIVERS; r++) begin : g_z_row
    always_ff @(posedge clk) begin
      if (load[r][0][STAGES] && !odd[r][0]) begin
        z_even_q[r].i <= z_s10_q[r].i;
      end
      if (load[r][1][STAGES] && !odd[r][1]) begin
        z_even_q[r].q <= z_s10_q[r].q;
      end
    end

    assign correct_z_wr_data[r].i = odd[r][0] ? z_even_q[r].i : z_s10_q[r].i;
    assign correct_z_wr_data[r].q = odd[r][1] ? z_even_q[r].q : z_s10_q[r].q;
    assign correct_z_wr_data[RECEIVERS+r].i = odd[r][0] ? z_s10_q[r].i : '0;
    assign correct_z_wr_data[RECEIVERS+r].q = odd[r][1] ? z_s10_q[r].q : '0;
  end

  assign correct_z_wr_en = meta_q[STAGES].valid && (meta_q[STAGES].slot[0] || meta_q[STAGES].last);
  assign correct_z_wr_addr = Z_ROW_ADDR_W'(meta_q[STAGES].slot[SLOT_W-1:1]) + bank_row(
      meta_q[STAGES].bank
  );

  assign correct_beam_ready = meta_q[STAGES].valid && meta_q[STAGES].last;
  assign correct_beam_bank = meta_q[STAGES].bank;
  assign correct_beam_index = meta_q[STAGES].index;

  // PHASE STEP TABLE
  always_ff @(posedge clk) begin
    if (table_step.req && table_step.write && table_step.slot < SLOT_W'(NUM_SLOTS)) begin
      step_q[table_step.slot] <= table_step.wdata;
    end
  end

  // TABLE READS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_cal_pipe_q  <= '0;
      table_step_read_q <= 1'b0;
    end else begin
      table_cal_pipe_q  <= {table_cal_pipe_q[1:0], table_cal_req && !table_cal_write};
      table_step_read_q <= table_step.req && !table_step.write;
    end
  end

  always_ff @(posedge clk) begin
    if (table_cal_req) begin
      for (int r = 0; r < RECEIVERS; r++) begin
        table_pick_q[r] <= table_cal_rx[r].req;
      end
    end
    if (table_step.req) begin
      table_step_q <= step_q[table_step.slot];
    end
  end

  // The calibration word is taken from its RAM two cycles after the request.
  logic [AOA_WORD_W-1:0] table_cal_q;
  logic [AOA_WORD_W-1:0] table_cal_picked;

  ctg_onehot_pick #(
      .WIDTH  (AOA_WORD_W),
      .SOURCES(RECEIVERS)
  ) u_table_pick (
      .sources(cal_rdata),
      .pick   (table_pick_q),
      .picked (table_cal_picked)
  );

  always_ff @(posedge clk) begin
    if (table_cal_pipe_q[1]) begin
      table_cal_q <= table_cal_picked;
    end
  end

  assign table_rvalid = table_cal_pipe_q[2] || table_step_read_q;
  assign table_rdata  = table_cal_pipe_q[2] ? table_cal_q : AOA_WORD_W'(table_step_q);

  always_comb begin
    correct_idle = 1'b1;
    for (int s = 1; s <= STAGES; s++) begin
      if (meta_q[s].valid) correct_idle = 1'b0;
    end
  end

endmodule
