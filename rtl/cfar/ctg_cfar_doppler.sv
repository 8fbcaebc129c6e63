// Doppler arm: the row under test in four copies, running side sums, the OS window and the arm test.
module ctg_cfar_doppler
  import ctg_pkg::*;
  import ctg_cfar_pkg::*;
#(
    parameter int unsigned SORT_CELLS = OS_CELLS  // fewer only for a reduced synthesis run
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  ctg_cfar_frame_t                  frame,
    input  ctg_cfar_step_t                   column_step,       // stage 2
    input  logic                             column_valid,      // stage 2, dropped by an abort
    input  ctg_cfar_step_t                   neighbour_step,    // stage 3
    input  logic            [      RD_W-1:0] next_row_power,    // stage 3, row i - 1 at bin c
    input  ctg_cfar_step_t                   engine_step,       // stage 6
    input  ctg_cfar_step_t                   early_step,        // stage 5
    input  logic                             early_valid,       // stage 5, dropped by an abort
    input  logic            [      RD_W-1:0] test_power,        // stage 9
    output logic            [CFAR_EST_W-1:0] doppler_estimate,  // stage 8
    output logic                             doppler_pass       // stage 10
);

  localparam int unsigned COPIES = 4;
  localparam int unsigned LEAD_IN = 0;
  localparam int unsigned LEAD_OUT = 1;
  localparam int unsigned LAG_IN = 2;
  localparam int unsigned LAG_OUT = 3;
  localparam int unsigned FILL_DELAY = STAGE_DOPPLER_ENGINE - STAGE_NEIGHBOURS;
  localparam int unsigned SORT_COPIES = 2;  // operand copies, one per half of the window
  localparam int unsigned HALVES = DOPPLER_ROWS;
  localparam int unsigned ROW_ADDR_W = $clog2(HALVES) + DBIN_W;

  logic [COPIES-1:0][DBIN_W-1:0] address;
  logic [COPIES-1:0][DBIN_W-1:0] address_q;
  logic [COPIES-1:0][RD_W-1:0] cell_power;
  logic [COPIES-1:0][RD_W-1:0] row_power;
  logic [COPIES-1:0][HALVES-1:0] write_enable_q;  // [copy][macro]
  logic [COPIES-1:0][HALVES-1:0][ROW_ADDR_W-1:0] write_address_q;
  logic fill_lead;
  logic fill_lag;
  logic [FILL_DELAY-2:0][RD_W-1:0] fill_power_q;
  logic [SORT_COPIES-1:0][RD_W-1:0] build_power_q;
  logic [FILL_DELAY-1:0] fill_lead_q;
  logic [FILL_DELAY-1:0] fill_lag_q;
  logic data_valid_q;
  logic [2*SORT_COPIES:0] data_valid_2q;  // one copy per operand pair
  logic [SORT_COPIES-1:0][RD_W-1:0] remove_low_q;
  logic [SORT_COPIES-1:0][RD_W-1:0] remove_high_q;
  logic [SORT_COPIES-1:0][RD_W-1:0] insert_low_q;
  logic [SORT_COPIES-1:0][RD_W-1:0] insert_high_q;
  logic signed [DOPPLER_DIFF_W-1:0] lead_change_q;
  logic signed [DOPPLER_DIFF_W-1:0] lag_change_q;
  logic [SIDE_W-1:0] lead_q;
  logic [SIDE_W-1:0] lag_q;
  logic [SIDE_W-1:0] next_lead_q;
  logic [SIDE_W-1:0] next_lag_q;
  logic os_mode;
  logic engine_load;
  logic engine_update;
  logic [RD_W-1:0] rank_value;
  logic sums_valid_q;
  logic estimate_valid_q;
  logic [CFAR_EST_W-1:0] sum_estimate;
  logic [CFAR_EST_W-1:0] estimate_q;
  logic threshold_valid_q;
  logic [TEST_PRODUCT_W-1:0] threshold_q;
  logic pass_q;

  // BUFFER ADDRESSES
  // Moving from cell d to d + 1 brings in bins d + Gd + Td + 1 and d - Gd on the two
  // sides and takes out bins d + Gd + 1 and d - Gd - Td, all modulo Nc.
  assign address[LEAD_IN]  = (column_step.bin + frame.lead_in_offset) & frame.last_bin;
  assign address[LEAD_OUT] = (column_step.bin + frame.lead_out_offset) & frame.last_bin;
  assign address[LAG_IN]   = (column_step.bin + frame.lag_in_offset) & frame.last_bin;
  assign address[LAG_OUT]  = (column_step.bin + frame.lag_out_offset) & frame.last_bin;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      address_q <= '0;
    end else if (column_step.valid) begin
      address_q <= address;
    end
  end

  // ROW BUFFER
  // Half "parity" of each copy holds the row under test and the other half takes the next
  // row, the half being the top address bit. The wrapper folds two words into a macro row,
  // so the low write address bit drives 48 mask pins of every macro it reaches. Each half
  // sits in its own macro, and the RAM takes a copy of the write enable and address per
  // macro, registered from the stage before and kept apart in synthesis, so every such flop
  // drives one macro.
  for (genvar n = 0; n < COPIES; n++) begin : g_copy
    for (genvar h = 0; h < HALVES; h++) begin : g_macro
      (* keep *)
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          write_enable_q[n][h]  <= 1'b0;
          write_address_q[n][h] <= '0;
        end else begin
          write_enable_q[n][h] <= column_valid;
          if (column_valid) begin
            write_address_q[n][h] <= {!column_step.parity, column_step.bin};
          end
        end
      end
    end

    ctg_ram_1r1w #(
        .WIDTH        (RD_W),
        .DEPTH        (HALVES * CHIRPS_MAX),
        .READ_LATENCY (1),
        .ADDR_COPIES  (HALVES),
        .ENABLE_COPIES(HALVES)
    ) u_row (
        .clk    (clk),
        .wr_en  (write_enable_q[n]),
        .wr_addr(write_address_q[n]),
        .wr_data(next_row_power),
        .rd_en  ({HALVES{neighbour_step.valid}}),
        .rd_addr({HALVES{neighbour_step.parity, address_q[n]}}),
        .rd_data(row_power[n])
    );

    // The RAM output holds its last read, so the register loads every cycle.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cell_power[n] <= '0;
      end else begin
        cell_power[n] <= row_power[n];
      end
    end
  end

  // NEXT-ROW SIDES AT D = 0
  assign fill_lead = neighbour_step.bin >= frame.lead_first && neighbour_step.bin <= frame.lead_last;
  assign fill_lag = neighbour_step.bin >= frame.lag_first && neighbour_step.bin <= frame.lag_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_power_q <= '0;
      fill_lead_q  <= '0;
      fill_lag_q   <= '0;
    end else begin
      fill_power_q <= {fill_power_q[FILL_DELAY-3:0], next_row_power};
      fill_lead_q  <= {fill_lead_q[FILL_DELAY-2:0], fill_lead};
      fill_lag_q   <= {fill_lag_q[FILL_DELAY-2:0], fill_lag};
    end
  end

  // The last stage of the fill power is kept twice, once per half of the next-row window.
  for (genvar c = 0; c < SORT_COPIES; c++) begin : g_build
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        build_power_q[c] <= '0;
      end else begin
        build_power_q[c] <= fill_power_q[FILL_DELAY-2];
      end
    end
  end

  // CELLS IN AND OUT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_valid_q <= 1'b0;
    end else begin
      data_valid_q <= neighbour_step.valid;
    end
  end

  for (genvar c = 0; c <= 2 * SORT_COPIES; c++) begin : g_data_valid
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        data_valid_2q[c] <= 1'b0;
      end else begin
        data_valid_2q[c] <= data_valid_q;
      end
    end
  end

  // The ordered pairs are kept once per half of the window, so each copy feeds about
  // seventeen comparisons. The keep stops synthesis from merging the copies.
  for (genvar c = 0; c < SORT_COPIES; c++) begin : g_pair
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        remove_low_q[c]  <= '0;
        remove_high_q[c] <= '0;
      end else if (data_valid_2q[2*c]) begin
        remove_low_q[c]  <= (cell_power[LEAD_OUT] < cell_power[LAG_OUT]) ? cell_power[LEAD_OUT] : cell_power[LAG_OUT];
        remove_high_q[c] <= (cell_power[LEAD_OUT] < cell_power[LAG_OUT]) ? cell_power[LAG_OUT] : cell_power[LEAD_OUT];
      end
    end

    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        insert_low_q[c]  <= '0;
        insert_high_q[c] <= '0;
      end else if (data_valid_2q[2*c+1]) begin
        insert_low_q[c]  <= (cell_power[LEAD_IN] < cell_power[LAG_IN]) ? cell_power[LEAD_IN] : cell_power[LAG_IN];
        insert_high_q[c] <= (cell_power[LEAD_IN] < cell_power[LAG_IN]) ? cell_power[LAG_IN] : cell_power[LEAD_IN];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_change_q <= '0;
      lag_change_q  <= '0;
    end else if (data_valid_2q[2*SORT_COPIES]) begin
      lead_change_q <= DOPPLER_DIFF_W'(cell_power[LEAD_IN]) - DOPPLER_DIFF_W'(cell_power[LEAD_OUT]);
      lag_change_q <= DOPPLER_DIFF_W'(cell_power[LAG_IN]) - DOPPLER_DIFF_W'(cell_power[LAG_OUT]);
    end
  end

  // RUNNING SIDE SUMS
  // The sides of d = 0 are summed while the row enters the buffer, and every later
  // cell adds the change of its step.
  assign engine_load   = engine_step.valid && engine_step.bin_first;
  assign engine_update = engine_step.valid && !engine_step.bin_first;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_q <= '0;
      lag_q  <= '0;
    end else if (engine_load) begin
      lead_q <= next_lead_q;
      lag_q  <= next_lag_q;
    end else if (engine_update) begin
      lead_q <= lead_q + SIDE_W'(lead_change_q);
      lag_q  <= lag_q + SIDE_W'(lag_change_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_lead_q <= '0;
      next_lag_q  <= '0;
    end else if (engine_load) begin
      next_lead_q <= '0;
      next_lag_q  <= '0;
    end else if (engine_step.valid) begin
      if (fill_lead_q[FILL_DELAY-1]) begin
        next_lead_q <= next_lead_q + SIDE_W'(build_power_q[0]);
      end
      if (fill_lag_q[FILL_DELAY-1]) begin
        next_lag_q <= next_lag_q + SIDE_W'(build_power_q[1]);
      end
    end
  end

  // ORDERED WINDOW
  assign os_mode = frame.doppler_mode == DOPPLER_ARM_OS;

  // The sorter registers its controls once per place, so they are formed from stage 5.
  ctg_cfar_sorter #(
      .COPIES(SORT_COPIES),
      .CELLS (SORT_CELLS)
  ) u_sorter (
      .clk(clk),
      .rst_n(rst_n),
      .load_next(os_mode && early_valid && early_step.bin_first),
      .update_next(os_mode && early_valid && !early_step.bin_first),
      .remove_low(remove_low_q),
      .remove_high(remove_high_q),
      .insert_low(insert_low_q),
      .insert_high(insert_high_q),
      .build_next (os_mode && early_valid && !early_step.bin_first
                   && (fill_lead_q[FILL_DELAY-2] || fill_lag_q[FILL_DELAY-2])),
      .build_value(build_power_q),
      .rank_index(frame.os_index),
      .rank_value(rank_value)
  );

  // ESTIMATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sums_valid_q     <= 1'b0;
      estimate_valid_q <= 1'b0;
    end else begin
      sums_valid_q     <= engine_step.valid;
      estimate_valid_q <= sums_valid_q;
    end
  end

  always_comb begin
    case (frame.doppler_mode)
      DOPPLER_ARM_GO: sum_estimate = CFAR_EST_W'((lead_q > lag_q) ? lead_q : lag_q);
      DOPPLER_ARM_SO: sum_estimate = CFAR_EST_W'((lead_q < lag_q) ? lead_q : lag_q);
      default:        sum_estimate = CFAR_EST_W'(lead_q) + CFAR_EST_W'(lag_q);
    endcase
  end

  // The rank leaves the sorter a cycle after the sums, at this same stage.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      estimate_q <= '0;
    end else if (sums_valid_q) begin
      estimate_q <= sum_estimate;
    end
  end

  assign doppler_estimate = os_mode ? CFAR_EST_W'(rank_value) : estimate_q;

  // ARM TEST
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      threshold_q       <= '0;
      threshold_valid_q <= 1'b0;
    end else begin
      threshold_valid_q <= estimate_valid_q;
      if (estimate_valid_q) begin
        threshold_q <= TEST_PRODUCT_W'(doppler_estimate) * TEST_PRODUCT_W'(frame.doppler_scale);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_q <= 1'b0;
    end else if (threshold_valid_q) begin
      pass_q <= TEST_PRODUCT_W'({test_power, 8'h00}) > threshold_q;
    end
  end

  assign doppler_pass = pass_q;

  // Fields of the shared step and settings that this arm does not use
  logic unused_frame;
  logic unused_column_step;
  logic unused_neighbour_step;
  logic unused_engine_step;
  logic unused_early_step;

  assign unused_frame = ^frame;
  assign unused_column_step = ^column_step;
  assign unused_neighbour_step = ^neighbour_step;
  assign unused_engine_step = ^engine_step;
  assign unused_early_step = ^early_step;

endmodule
