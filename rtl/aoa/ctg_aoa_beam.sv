// Beamformer: steering vectors against the z rows on 32 complex MACs, then the beam powers.
module ctg_aoa_beam
  import ctg_pkg::*;
  import ctg_aoa_pkg::*;
#(
    parameter int unsigned MACS = LANES  // lanes of a z row
) (
    input logic               clk,
    input logic               rst_n,
    input logic               start,
    input logic               stop,
    input logic [ SLOT_W-1:0] num_slots,
    input logic [ GRID_W-1:0] az_count,
    input logic [ GRID_W-1:0] el_count,
    input logic [SHIFT_W-1:0] beam_shift,

    // TABLES 5 AND 6
    input  logic                                   table_req,     // any lane
    input  logic                                   table_write,
    input  ctg_aoa_steer_access_t [      MACS-1:0] table_lane,
    output logic                                   table_rvalid,
    output logic                  [AOA_WORD_W-1:0] table_rdata,

    // Z ROWS
    input  logic                                correct_z_wr_en,
    input  logic             [Z_ROW_ADDR_W-1:0] correct_z_wr_addr,
    input  ctg_aoa_complex_t [        MACS-1:0] correct_z_wr_data,
    input  logic                                correct_beam_ready,
    input  logic             [      BANK_W-1:0] correct_beam_bank,
    input  logic             [LIST_INDEX_W-1:0] correct_beam_index,
    output logic                                beam_correct_release,
    output logic             [      BANK_W-1:0] beam_correct_bank,

    // BEAM POWERS
    output logic                                 beam_peak_valid,
    output ctg_aoa_beam_t                        beam_peak,
    output logic          [1:0]                  beam_power_wr_en,
    output logic          [1:0][POWER_ROW_W-1:0] beam_power_wr_row,
    output logic                                 beam_power_wr_pair,
    output logic                                 beam_idle
);

  localparam int unsigned READ_STAGES = 2;  // RAM read and its output register
  localparam int unsigned ACC_STAGE = READ_STAGES + 2 + TREE_LEVELS;  // tree sum registered
  localparam int unsigned STAGES = ACC_STAGE + 6;  // accumulate, round, shift, saturate, square, sum

  if (MACS > (1 << TREE_LEVELS)) begin : g_bad_macs
    $error("ctg_aoa_beam: MACS exceeds the adder tree");
  end

  // Nodes of a tree level, at least one
  function automatic int unsigned tree_nodes(input int unsigned level);
    return (MACS >> level) != 0 ? MACS >> level : 1;
  endfunction

  typedef struct packed {
    logic                    valid;
    logic                    row_first;
    logic                    row_last;
    logic [VECTOR_W-1:0]     vector;
    logic [GRID_W-1:0]       azimuth;
    logic [GRID_W-1:0]       elevation;
    logic                    vector_first;
    logic                    vector_last;
    logic                    bank;
    logic [LIST_INDEX_W-1:0] index;
  } beat_meta_t;

  // Banks ready for the MACs
  logic [BANKS-1:0] ready_q;
  logic [BANKS-1:0][LIST_INDEX_W-1:0] ready_index_q;

  // Sequencer
  logic running_q;
  logic [BANK_W-1:0] bank_q;
  logic padding_q;
  logic [1:0] cycles_q;
  logic [ROW_W-1:0] row_q;
  logic [VECTOR_W-1:0] vector_q;
  logic [GRID_W-1:0] azimuth_q;
  logic [GRID_W-1:0] elevation_q;
  logic [STEER_ROW_W-1:0] steer_row_q;
  logic [STEER_ROW_W-1:0] steer_base_q;
  logic [SLOT_W:0] rows;
  logic [ROW_W-1:0] last_row;
  logic issue;
  logic row_last;
  logic vector_last;
  logic detection_end;
  logic begin_next;

  beat_meta_t [STAGES:1] meta_q;
  beat_meta_t meta_issue;

  // Datapath, packed arrays of signed words so synthesis keeps them as flops
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [TREE_W-1:0] tree_t;

  ctg_aoa_complex_t [MACS-1:0] z_row;
  ctg_aoa_complex_t [MACS-1:0] steer_row;
  logic [MACS-1:0][AOA_WORD_W-1:0] steer_rdata;
  product_t [MACS-1:0] product_ii_q;
  product_t [MACS-1:0] product_qq_q;
  product_t [MACS-1:0] product_iq_q;
  product_t [MACS-1:0] product_qi_q;
  tree_t [TREE_LEVELS:0][MACS-1:0] tree_i_q;
  tree_t [TREE_LEVELS:0][MACS-1:0] tree_q_q;
  logic signed [ACC_W-1:0] acc_i_q;
  logic signed [ACC_W-1:0] acc_q_q;
  logic signed [ROUND_W-1:0] round_i_q;
  logic signed [ROUND_W-1:0] round_q_q;
  logic signed [ROUND_W-1:0] shift_i_q;
  logic signed [ROUND_W-1:0] shift_q_q;
  logic signed [Z_W-1:0] u_i_q;
  logic signed [Z_W-1:0] u_q_q;
  logic [POWER_W-1:0] square_i_q;
  logic [POWER_W-1:0] square_q_q;
  logic [POWER_W-1:0] power_q;

  // Table access
  logic [2:0] table_pipe_q;
  logic [MACS-1:0] table_pick_q;
  logic [AOA_WORD_W-1:0] table_word_q;

  // READY BANKS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= '0;
    end else if (start || stop) begin
      ready_q <= '0;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        if (correct_beam_ready && correct_beam_bank == BANK_W'(b)) begin
          ready_q[b] <= 1'b1;
        end else if (detection_end && bank_q == BANK_W'(b)) begin
          ready_q[b] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < BANKS; b++) begin
      if (correct_beam_ready && correct_beam_bank == BANK_W'(b)) begin
        ready_index_q[b] <= correct_beam_index;
      end
    end
  end

  // SEQUENCER
  // One z row and one steering row are read per cycle, rows 0 to ceil(S / 2) - 1 of each
  // vector. A detection takes at least four cycles, so the neighbour reads of one detection
  // end before the detection after next writes the same power bank.
  assign rows = (SLOT_W + 1)'(num_slots) + 1'b1;
  assign last_row = ROW_W'((rows >> 1) - 1'b1);
  assign row_last = row_q == last_row;
  assign vector_last = (azimuth_q == az_count - 1'b1) && (elevation_q == el_count - 1'b1);
  assign issue = running_q && !padding_q;
  assign detection_end = running_q && (cycles_q == 2'(DETECTION_CYCLES_MIN - 1))
      && (padding_q || (row_last && vector_last));
  assign begin_next = ready_q[bank_q+1'b1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q    <= 1'b0;
      bank_q       <= '0;
      padding_q    <= 1'b0;
      cycles_q     <= '0;
      row_q        <= '0;
      vector_q     <= '0;
      azimuth_q    <= '0;
      elevation_q  <= '0;
      steer_row_q  <= '0;
      steer_base_q <= '0;
    end else if (start || stop) begin
      running_q    <= 1'b0;
      bank_q       <= '0;
      padding_q    <= 1'b0;
      cycles_q     <= '0;
      row_q        <= '0;
      vector_q     <= '0;
      azimuth_q    <= '0;
      elevation_q  <= '0;
      steer_row_q  <= '0;
      steer_base_q <= '0;
    end else if (!running_q) begin
      running_q <= ready_q[bank_q];
    end else begin
      if (cycles_q != 2'(DETECTION_CYCLES_MIN - 1)) begin
        cycles_q <= cycles_q + 1'b1;
      end
      if (detection_end) begin
        running_q    <= begin_next;
        bank_q       <= bank_q + 1'b1;
        padding_q    <= 1'b0;
        cycles_q     <= '0;
        row_q        <= '0;
        vector_q     <= '0;
        azimuth_q    <= '0;
        elevation_q  <= '0;
        steer_row_q  <= '0;
        steer_base_q <= '0;
      end else if (issue) begin
        if (!row_last) begin
          row_q       <= row_q + 1'b1;
          steer_row_q <= steer_row_q + 1'b1;
        end else if (vector_last) begin
          padding_q <= 1'b1;
        end else begin
          row_q        <= '0;
          vector_q     <= vector_q + 1'b1;
          steer_row_q  <= steer_base_q + STEER_ROW_W'(ROWS_MAX);
          steer_base_q <= steer_base_q + STEER_ROW_W'(ROWS_MAX);
          if (azimuth_q == az_count - 1'b1) begin
            azimuth_q   <= '0;
            elevation_q <= elevation_q + 1'b1;
          end else begin
            azimuth_q <= azimuth_q + 1'b1;
          end
        end
      end
    end
  end

  assign beam_correct_release = detection_end;
  assign beam_correct_bank = bank_q;

  assign meta_issue = '{
          valid: issue,
          row_first: row_q == '0,
          row_last: row_last,
          vector: vector_q,
          azimuth: azimuth_q,
          elevation: elevation_q,
          vector_first: vector_q == '0,
          vector_last: vector_last,
          bank: bank_q[0],
          index: ready_index_q[bank_q]
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_q <= '0;
    end else if (stop) begin
      meta_q <= '0;
    end else begin
      meta_q[1] <= meta_issue;
      for (int s = 2; s <= STAGES; s++) begin
        meta_q[s] <= meta_q[s-1];
      end
    end
  end

  // Z ROWS
  ctg_ram_1r1w #(
      .WIDTH(MACS * 2 * Z_W),
      .DEPTH(Z_ROWS),
      .READ_LATENCY(READ_STAGES)
  ) u_z (
      .clk    (clk),
      .wr_en  (correct_z_wr_en),
      .wr_addr(correct_z_wr_addr),
      .wr_data(correct_z_wr_data),
      .rd_en  (issue),
      .rd_addr(Z_ROW_ADDR_W'(row_q) + bank_row(bank_q)),
      .rd_data(z_row)
  );

  // STEERING VECTORS
  // Vector a occupies rows 6 a to 6 a + 5 of every lane. A table access comes with its own
  // registered copy per lane.
  for (genvar l = 0; l < MACS; l++) begin : g_steer
    ctg_ram_sp #(
        .WIDTH(AOA_WORD_W),
        .DEPTH(STEER_ROWS),
        .READ_LATENCY(READ_STAGES)
    ) u_steer (
        .clk  (clk),
        .en   (table_lane[l].req || issue),
        .we   (table_lane[l].req && table_lane[l].write),
        .addr (table_lane[l].req ? table_lane[l].row : steer_row_q),
        .wdata(table_lane[l].wdata),
        .rdata(steer_rdata[l])
    );

    assign steer_row[l] = steer_rdata[l];
  end

  // STAGE VALID COPIES
  // Every word of the MAC datapath loads on its own registered copy of the stage valid,
  // because one valid per stage would enable up to 4,096 flops. The copies form a tree that
  // follows the data: a group copy per eight lanes, a copy per product word, one per Re and
  // Im part of each adder node, and one per part behind the tree. Each copy sits in its own
  // kept block, since synthesis merges equal flops otherwise.
  localparam int unsigned GROUP_LANES = 8;
  localparam int unsigned LANE_GROUPS = (MACS + GROUP_LANES - 1) / GROUP_LANES;
  localparam int unsigned PRODUCT_WORDS = 4;  // ii, qq, iq, qi
  localparam int unsigned PARTS = 2;  // Re and Im
  localparam int unsigned FINISH_STAGES = STAGES - ACC_STAGE - 1;  // round to power

  logic [LANE_GROUPS-1:0] group_load;
  logic [MACS-1:0][PRODUCT_WORDS-1:0] product_load;
  logic [TREE_LEVELS:0][MACS-1:0][PARTS-1:0] tree_load;
  logic [PARTS-1:0] acc_load;
  logic [PARTS-1:0] acc_first;
  logic [PARTS-1:0][FINISH_STAGES-1:0] finish_load;

  for (genvar g = 0; g < LANE_GROUPS; g++) begin : g_group_load
    logic load_q;

    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        load_q <= 1'b0;
      end else begin
        load_q <= issue && !stop;
      end
    end

    assign group_load[g] = load_q;
  end

  for (genvar l = 0; l < MACS; l++) begin : g_product_load
    for (genvar w = 0; w < PRODUCT_WORDS; w++) begin : g_word
      logic load_q;

      (* keep *)
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          load_q <= 1'b0;
        end else begin
          load_q <= group_load[l/GROUP_LANES] && !stop;
        end
      end

      assign product_load[l][w] = load_q;
    end
  end

  for (genvar level = 0; level <= TREE_LEVELS; level++) begin : g_tree_load
    for (genvar n = 0; n < MACS; n++) begin : g_node
      if (n < tree_nodes(level)) begin : g_used
        for (genvar h = 0; h < PARTS; h++) begin : g_part
          logic source;
          logic load_q;

          if (level == 0) begin : g_lane
            assign source = product_load[n][h];
          end else begin : g_child
            assign source = tree_load[level-1][2*n][h];
          end

          (* keep *)
          always_ff @(posedge clk or negedge rst_n) begin
            if (!rst_n) begin
              load_q <= 1'b0;
            end else begin
              load_q <= source && !stop;
            end
          end

          assign tree_load[level][n][h] = load_q;
        end
      end else begin : g_unused
        assign tree_load[level][n] = '0;
      end
    end
  end

  for (genvar h = 0; h < PARTS; h++) begin : g_finish_load
    logic acc_load_q;
    logic acc_first_q;
    logic [FINISH_STAGES-1:0] finish_q;

    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        acc_load_q  <= 1'b0;
        acc_first_q <= 1'b0;
        finish_q    <= '0;
      end else if (stop) begin
        acc_load_q  <= 1'b0;
        acc_first_q <= 1'b0;
        finish_q    <= '0;
      end else begin
        acc_load_q  <= tree_load[TREE_LEVELS][0][h];
        acc_first_q <= meta_q[ACC_STAGE-1].row_first;
        finish_q    <= {finish_q[FINISH_STAGES-2:0], acc_load_q && meta_q[ACC_STAGE].row_last};
      end
    end

    assign acc_load[h]    = acc_load_q;
    assign acc_first[h]   = acc_first_q;
    assign finish_load[h] = finish_q;
  end

  // PRODUCTS
  for (genvar l = 0; l < MACS; l++) begin : g_product
    always_ff @(posedge clk) begin
      if (product_load[l][0]) begin
        product_ii_q[l] <= steer_row[l].i * z_row[l].i;
      end
      if (product_load[l][1]) begin
        product_qq_q[l] <= steer_row[l].q * z_row[l].q;
      end
      if (product_load[l][2]) begin
        product_iq_q[l] <= steer_row[l].i * z_row[l].q;
      end
      if (product_load[l][3]) begin
        product_qi_q[l] <= steer_row[l].q * z_row[l].i;
      end
    end
  end

  // LANE SUMS
  for (genvar l = 0; l < MACS; l++) begin : g_lane_sum
    always_ff @(posedge clk) begin
      if (tree_load[0][l][0]) begin
        tree_i_q[0][l] <= TREE_W'(product_ii_q[l]) - TREE_W'(product_qq_q[l]);
      end
      if (tree_load[0][l][1]) begin
        tree_q_q[0][l] <= TREE_W'(product_iq_q[l]) + TREE_W'(product_qi_q[l]);
      end
    end
  end

  // ADDER TREE
  // A build of fewer MACs keeps all five levels, and a node without a second child passes
  // its first on, so the pipeline stages stay those of the full width.
  for (genvar level = 1; level <= TREE_LEVELS; level++) begin : g_tree
    for (genvar n = 0; n < tree_nodes(level); n++) begin : g_node
      if (2 * n + 1 < tree_nodes(level - 1)) begin : g_pair
        always_ff @(posedge clk) begin
          if (tree_load[level][n][0]) begin
            tree_i_q[level][n] <= tree_i_q[level-1][2*n] + tree_i_q[level-1][2*n+1];
          end
          if (tree_load[level][n][1]) begin
            tree_q_q[level][n] <= tree_q_q[level-1][2*n] + tree_q_q[level-1][2*n+1];
          end
        end
      end else begin : g_single
        always_ff @(posedge clk) begin
          if (tree_load[level][n][0]) begin
            tree_i_q[level][n] <= tree_i_q[level-1][2*n];
          end
          if (tree_load[level][n][1]) begin
            tree_q_q[level][n] <= tree_q_q[level-1][2*n];
          end
        end
      end
    end
  end

  // ACCUMULATE OVER THE ROWS OF A VECTOR
  always_ff @(posedge clk) begin
    if (acc_load[0]) begin
      acc_i_q <= (acc_first[0] ? '0 : acc_i_q) + ACC_W'(tree_i_q[TREE_LEVELS][0]);
    end
    if (acc_load[1]) begin
      acc_q_q <= (acc_first[1] ? '0 : acc_q_q) + ACC_W'(tree_q_q[TREE_LEVELS][0]);
    end
  end

  // ROUND, SHIFT AND SATURATE
  // rnd(y, BEAM_SHIFT) with nothing added for a shift of 0. Each part shifts by its own
  // registered copy of BEAM_SHIFT, because the setting port would otherwise drive both
  // 42-bit shifters. The setting holds from the back end's start, long before the first row.
  logic [PARTS-1:0][SHIFT_W-1:0] shift_copy_q;
  logic [PARTS-1:0][ROUND_W-1:0] half;

  for (genvar h = 0; h < PARTS; h++) begin : g_shift_copy
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        shift_copy_q[h] <= '0;
      end else begin
        shift_copy_q[h] <= beam_shift;
      end
    end

    assign half[h] = (shift_copy_q[h] == '0) ? '0 : ROUND_W'(1) << (shift_copy_q[h] - 1'b1);
  end

  always_ff @(posedge clk) begin
    if (finish_load[0][0]) begin
      round_i_q <= ROUND_W'(acc_i_q) + $signed(half[0]);
    end
    if (finish_load[1][0]) begin
      round_q_q <= ROUND_W'(acc_q_q) + $signed(half[1]);
    end
  end

  always_ff @(posedge clk) begin
    if (finish_load[0][1]) begin
      shift_i_q <= round_i_q >>> shift_copy_q[0];
    end
    if (finish_load[1][1]) begin
      shift_q_q <= round_q_q >>> shift_copy_q[1];
    end
  end

  function automatic logic signed [Z_W-1:0] saturate(input logic signed [ROUND_W-1:0] value);
    if (value > $signed(ROUND_W'(32767))) return 16'sh7fff;
    if (value < -$signed(ROUND_W'(32768))) return 16'sh8000;
    return value[Z_W-1:0];
  endfunction

  always_ff @(posedge clk) begin
    if (finish_load[0][2]) begin
      u_i_q <= saturate(shift_i_q);
    end
    if (finish_load[1][2]) begin
      u_q_q <= saturate(shift_q_q);
    end
  end

  // POWER
  always_ff @(posedge clk) begin
    if (finish_load[0][3]) begin
      square_i_q <= $unsigned(POWER_W'(u_i_q) * POWER_W'(u_i_q));
    end
    if (finish_load[1][3]) begin
      square_q_q <= $unsigned(POWER_W'(u_q_q) * POWER_W'(u_q_q));
    end
  end

  always_ff @(posedge clk) begin
    if (finish_load[0][4]) begin
      power_q <= square_i_q + square_q_q;
    end
  end

  // POWER RAM WRITES
  // A power RAM row holds vectors 2k and 2k + 1 and is written once, with the odd vector or
  // with an even last vector, so the macros see no write mask. The RAM is split by power
  // bank, and each bank has its own registered copy of the write, equal to the last meta
  // stage.
  for (genvar b = 0; b < 2; b++) begin : g_power_write
    logic                   wr_en_q;
    logic [POWER_ROW_W-1:0] wr_row_q;

    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wr_en_q  <= 1'b0;
        wr_row_q <= '0;
      end else if (stop) begin
        wr_en_q  <= 1'b0;
        wr_row_q <= '0;
      end else begin
        wr_en_q  <= meta_q[STAGES-1].valid && meta_q[STAGES-1].row_last
            && meta_q[STAGES-1].bank == 1'(b)
            && (meta_q[STAGES-1].vector[0] || meta_q[STAGES-1].vector_last);
        wr_row_q <= meta_q[STAGES-1].vector[VECTOR_W-1:1];
      end
    end

    assign beam_power_wr_en[b]  = wr_en_q;
    assign beam_power_wr_row[b] = wr_row_q;
  end

  // Odd vector, whose row takes the held even power in its low half
  logic wr_pair_q;

  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_pair_q <= 1'b0;
    end else if (stop) begin
      wr_pair_q <= 1'b0;
    end else begin
      wr_pair_q <= meta_q[STAGES-1].vector[0];
    end
  end

  assign beam_power_wr_pair = wr_pair_q;

  assign beam_peak_valid = meta_q[STAGES].valid && meta_q[STAGES].row_last;
  assign beam_peak = '{
          power: power_q,
          vector: meta_q[STAGES].vector,
          azimuth: meta_q[STAGES].azimuth,
          elevation: meta_q[STAGES].elevation,
          first: meta_q[STAGES].vector_first,
          last: meta_q[STAGES].vector_last,
          bank: meta_q[STAGES].bank,
          index: meta_q[STAGES].index
      };

  // TABLE READS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_pipe_q <= '0;
    end else begin
      table_pipe_q <= {table_pipe_q[1:0], table_req && !table_write};
    end
  end

  // The lane of a read is kept as a one-hot pick, one bit per lane RAM.
  logic [AOA_WORD_W-1:0] table_picked;

  always_ff @(posedge clk) begin
    if (table_req) begin
      for (int l = 0; l < MACS; l++) begin
        table_pick_q[l] <= table_lane[l].req;
      end
    end
    if (table_pipe_q[1]) begin
      table_word_q <= table_picked;
    end
  end

  ctg_onehot_pick #(
      .WIDTH  (AOA_WORD_W),
      .SOURCES(MACS)
  ) u_table_pick (
      .sources(steer_rdata),
      .pick   (table_pick_q),
      .picked (table_picked)
  );

  assign table_rvalid = table_pipe_q[2];
  assign table_rdata  = table_word_q;

  always_comb begin
    beam_idle = !running_q;
    for (int s = 1; s <= STAGES; s++) begin
      if (meta_q[s].valid) beam_idle = 1'b0;
    end
  end

endmodule
