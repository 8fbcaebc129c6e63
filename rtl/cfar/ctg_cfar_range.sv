// Range arm: the weight table, one weighted tap per line-buffer row and the arm test.
module ctg_cfar_range
  import ctg_pkg::*;
  import ctg_cfar_pkg::*;
#(
    parameter int unsigned REACH = REACH_MAX,  // fewer only for a reduced synthesis run
    localparam int unsigned SLOTS = 2 * REACH + 1
) (
    input logic clk,
    input logic rst_n,

    // TABLE 3
    input  logic                      seq_cfar_table_req,
    input  logic                      seq_cfar_table_write,
    input  logic [WEIGHT_INDEX_W-1:0] seq_cfar_table_index,
    input  logic [ CFAR_WEIGHT_W-1:0] seq_cfar_table_wdata,
    output logic                      cfar_seq_table_rvalid,
    output logic [ CFAR_WEIGHT_W-1:0] cfar_seq_table_rdata,

    // TAP RING
    input  logic                  ring_load,    // a frame starts
    input  logic [CFAR_WIN_W-1:0] range_guard,
    input  logic [CFAR_WIN_W-1:0] range_train,
    output logic                  ring_ready,

    // TEST PIPELINE
    input ctg_cfar_frame_t frame,
    input logic step_rotate,  // stage 0, valid step that moves the ring
    input logic rotate_valid,  // stage 1, dropped by an abort
    input logic [SLOTS-1:0][RD_W-1:0] slot_power,  // stage 2
    input ctg_cfar_step_t sum_step,  // stage 9
    input logic [RD_W-1:0] test_power,  // stage 11
    output logic [CFAR_EST_W-1:0] range_estimate,  // stage 10
    output logic range_pass  // stage 12
);

  localparam int unsigned RING_STEPS = SLOTS;
  localparam int unsigned RING_COUNT_W = 6;
  // The side trees keep the inputs, and so the stages, of the full reach. Terms of absent
  // slots are zero.
  localparam int unsigned TREE_INPUTS = LINE_SLOTS;
  localparam int unsigned PAIRS = (TREE_INPUTS + 1) / 2;
  localparam int unsigned WEIGHT_COPIES = 2;  // request copies, eight weight bits each

  typedef enum logic [1:0] {
    RING_IDLE  = 2'd0,
    RING_WAIT  = 2'd1,
    RING_READ  = 2'd2,
    RING_READY = 2'd3
  } ring_state_e;

  ring_state_e                                            ring_state_q;
  logic          [  RING_COUNT_W-1:0]                     ring_count_q;
  logic                                                   ring_fill_q;
  logic          [               1:0][               1:0] ring_side_q;
  logic          [               2:0]                     table_read_q;
  logic          [ CFAR_WEIGHT_W-1:0]                     table_rdata_q;
  logic          [ CFAR_WEIGHT_W-1:0]                     weight_rdata;
  logic                                                   ring_read;
  logic          [WEIGHT_INDEX_W-1:0]                     ring_index;
  logic          [               1:0]                     ring_side;
  logic          [    CFAR_WIN_W-1:0]                     ring_distance;
  logic          [    CFAR_WIN_W-1:0]                     ring_position;
  logic                                                   ring_in_arm;
  logic                                                   table_read;
  logic          [ WEIGHT_COPIES-1:0]                     weight_wr_en;
  logic          [ WEIGHT_COPIES-1:0]                     weight_rd_en;
  logic          [ WEIGHT_COPIES-1:0][WEIGHT_INDEX_W-1:0] weight_raddr;
  logic          [ WEIGHT_COPIES-1:0]                     table_req_q;
  logic          [ WEIGHT_COPIES-1:0]                     table_write_q;
  logic          [ WEIGHT_COPIES-1:0][WEIGHT_INDEX_W-1:0] table_index_q;
  logic          [ CFAR_WEIGHT_W-1:0]                     table_wdata_q;
  ctg_cfar_tap_t [         SLOTS-1:0]                     ring_q;
  ctg_cfar_tap_t                                          ring_entry;

  logic          [         SLOTS-1:0]                     fill_q;  // copies, one per slot
  logic          [         SLOTS-1:0]                     rotate_q;
  logic          [         SLOTS-1:0]                     tap_valid_q;
  logic          [         SLOTS-1:0][ TAP_PRODUCT_W-1:0] product_q;
  logic          [         SLOTS-1:0]                     product_lead_q;
  logic          [         SLOTS-1:0]                     product_lag_q;
  logic          [               1:0][         PAIRS-1:0] product_valid_q;  // [lead, lag][pair]
  logic          [   TREE_INPUTS-1:0][     ARM_SUM_W-1:0] lead_terms;
  logic          [   TREE_INPUTS-1:0][     ARM_SUM_W-1:0] lag_terms;
  logic          [     ARM_SUM_W-1:0]                     lead_sum;
  logic          [     ARM_SUM_W-1:0]                     lag_sum;
  logic          [        SIDE_W-1:0]                     lead_side;
  logic          [        SIDE_W-1:0]                     lag_side;
  logic          [        SIDE_W-1:0]                     lead_kept;
  logic          [        SIDE_W-1:0]                     lag_kept;
  logic          [    CFAR_EST_W-1:0]                     estimate;
  logic          [    CFAR_EST_W-1:0]                     estimate_q;
  logic                                                   estimate_valid_q;
  logic          [TEST_PRODUCT_W-1:0]                     threshold_q;
  logic                                                   threshold_valid_q;
  logic                                                   pass_q;

  // WEIGHT TABLE
  // A table access is registered once in the unit, with a copy of the request, direction
  // and index for each half of the weight bits, so the port registers of ctg_seq_table
  // drive only these flops. Reads take the same stage as writes, so the port order holds.
  for (genvar c = 0; c < WEIGHT_COPIES; c++) begin : g_table_copy
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        table_req_q[c]   <= 1'b0;
        table_write_q[c] <= 1'b0;
      end else begin
        table_req_q[c]   <= seq_cfar_table_req;
        table_write_q[c] <= seq_cfar_table_write;
      end
    end

    (* keep *)
    always_ff @(posedge clk) begin
      table_index_q[c] <= seq_cfar_table_index;
    end

    assign weight_wr_en[c] = table_req_q[c] && table_write_q[c];
    assign weight_rd_en[c] = ring_read || (table_req_q[c] && !table_write_q[c]);
    assign weight_raddr[c] = ring_read ? ring_index : table_index_q[c];
  end

  always_ff @(posedge clk) begin
    table_wdata_q <= seq_cfar_table_wdata;
  end

  assign table_read = table_req_q[0] && !table_write_q[0];

  ctg_ram_1r1w #(
      .WIDTH        (CFAR_WEIGHT_W),
      .DEPTH        (WEIGHT_ENTRIES),
      .READ_LATENCY (2),
      .ADDR_COPIES  (WEIGHT_COPIES),
      .ENABLE_COPIES(WEIGHT_COPIES)
  ) u_weights (
      .clk    (clk),
      .wr_en  (weight_wr_en),
      .wr_addr(table_index_q),
      .wr_data(table_wdata_q),
      .rd_en  (weight_rd_en),
      .rd_addr(weight_raddr),
      .rd_data(weight_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_read_q <= '0;
    end else begin
      table_read_q <= {table_read_q[1:0], table_read};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_rdata_q <= '0;
    end else if (table_read_q[1]) begin
      table_rdata_q <= weight_rdata;
    end
  end

  assign cfar_seq_table_rvalid = table_read_q[2];
  assign cfar_seq_table_rdata  = table_rdata_q;

  // RING LOAD
  // The ring is filled through its shift path with the taps of row offsets 1 to 16,
  // -16 to -1 and 0, so slot s ends at offset -s as the first row period needs. The
  // reads wait two cycles after the start, past a table access already on its way, which
  // reaches the RAM by the cycle of the start.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_state_q <= RING_IDLE;
      ring_count_q <= '0;
    end else if (ring_load) begin
      ring_state_q <= RING_WAIT;
      ring_count_q <= '0;
    end else begin
      case (ring_state_q)
        RING_WAIT: begin
          ring_count_q <= ring_count_q + 1'b1;
          if (ring_count_q == RING_COUNT_W'(1)) begin
            ring_state_q <= RING_READ;
            ring_count_q <= '0;
          end
        end
        RING_READ: begin
          ring_count_q <= ring_count_q + 1'b1;
          if (ring_count_q == RING_COUNT_W'(RING_STEPS + 1)) begin
            ring_state_q <= RING_READY;
          end
        end
        default: begin
        end
      endcase
    end
  end

  assign ring_read = ring_state_q == RING_READ && ring_count_q < RING_COUNT_W'(RING_STEPS);
  assign ring_ready = ring_state_q == RING_READY;

  // Offset 1 to 16 on the lead side, then 16 down to 0 on the lag side
  assign ring_side[0] = ring_count_q < RING_COUNT_W'(REACH);
  assign ring_side[1] = !ring_side[0] && ring_count_q < RING_COUNT_W'(RING_STEPS - 1);
  assign ring_distance = ring_side[0] ? CFAR_WIN_W'(ring_count_q + 1'b1)
                                      : CFAR_WIN_W'(RING_COUNT_W'(2 * REACH) - ring_count_q);
  assign ring_position = ring_distance - range_guard - 1'b1;
  assign ring_in_arm = ring_distance > range_guard && ring_distance - range_guard <= range_train;
  assign ring_index = ring_side[0] ? WEIGHT_INDEX_W'(LEAD_WEIGHT_BASE) + WEIGHT_INDEX_W'(ring_position)
                                   : WEIGHT_INDEX_W'(ring_position);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_fill_q <= '0;
      ring_side_q <= '0;
    end else begin
      ring_fill_q <= ring_read;
      ring_side_q <= {ring_side_q[0], ring_in_arm ? ring_side : 2'b00};
    end
  end

  assign ring_entry.weight = ring_side_q[1] != '0 ? weight_rdata : '0;
  assign ring_entry.lead   = ring_side_q[1][0];
  assign ring_entry.lag    = ring_side_q[1][1];

  // TAP RING
  // Each row period moves every tap one slot on, following the row under test. Every slot
  // has its own copies of the fill and move controls and of the column valid, kept apart
  // in synthesis, because one copy would drive the enables of all 33 slots.
  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fill_q[s]      <= 1'b0;
        rotate_q[s]    <= 1'b0;
        tap_valid_q[s] <= 1'b0;
      end else begin
        fill_q[s]      <= ring_fill_q;
        rotate_q[s]    <= step_rotate;
        tap_valid_q[s] <= rotate_valid;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ring_q[s] <= '0;
      end else if (fill_q[s]) begin
        ring_q[s] <= (s == 0) ? ring_entry : ring_q[(s+SLOTS-1)%SLOTS];
      end else if (rotate_q[s]) begin
        ring_q[s] <= ring_q[(s+SLOTS-1)%SLOTS];
      end
    end
  end

  // TAP PRODUCTS
  for (genvar s = 0; s < SLOTS; s++) begin : g_tap
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        product_q[s]      <= '0;
        product_lead_q[s] <= 1'b0;
        product_lag_q[s]  <= 1'b0;
      end else if (tap_valid_q[s]) begin
        product_q[s]      <= TAP_PRODUCT_W'(slot_power[s]) * TAP_PRODUCT_W'(ring_q[s].weight);
        product_lead_q[s] <= ring_q[s].lead;
        product_lag_q[s]  <= ring_q[s].lag;
      end
    end

    assign lead_terms[s] = product_lead_q[s] ? ARM_SUM_W'(product_q[s]) : '0;
    assign lag_terms[s]  = product_lag_q[s] ? ARM_SUM_W'(product_q[s]) : '0;
  end

  for (genvar s = SLOTS; s < TREE_INPUTS; s++) begin : g_absent
    assign lead_terms[s] = '0;
    assign lag_terms[s]  = '0;
  end

  // One valid copy per first add of each tree
  for (genvar side = 0; side < 2; side++) begin : g_side_valid
    for (genvar k = 0; k < PAIRS; k++) begin : g_pair
      (* keep *)
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          product_valid_q[side][k] <= 1'b0;
        end else begin
          product_valid_q[side][k] <= tap_valid_q[(2*k<SLOTS)?2*k : 0];
        end
      end
    end
  end

  // SIDE SUMS
  ctg_cfar_adder_tree #(
      .INPUTS(TREE_INPUTS),
      .WIDTH (ARM_SUM_W)
  ) u_lead_tree (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(product_valid_q[0]),
      .in_terms(lead_terms),
      .out_sum (lead_sum)
  );

  ctg_cfar_adder_tree #(
      .INPUTS(TREE_INPUTS),
      .WIDTH (ARM_SUM_W)
  ) u_lag_tree (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(product_valid_q[1]),
      .in_terms(lag_terms),
      .out_sum (lag_sum)
  );

  // EDGE RULE AND MODE
  assign lead_side = SIDE_W'(lead_sum >> CFAR_WEIGHT_W);
  assign lag_side  = SIDE_W'(lag_sum >> CFAR_WEIGHT_W);
  assign lead_kept = sum_step.lead_dropped ? lag_side : lead_side;
  assign lag_kept  = sum_step.lag_dropped ? lead_side : lag_side;

  always_comb begin
    case (frame.range_mode)
      ARM_GO:  estimate = CFAR_EST_W'((lead_kept > lag_kept) ? lead_kept : lag_kept);
      ARM_SO:  estimate = CFAR_EST_W'((lead_kept < lag_kept) ? lead_kept : lag_kept);
      default: estimate = CFAR_EST_W'(lead_kept) + CFAR_EST_W'(lag_kept);
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      estimate_q       <= '0;
      estimate_valid_q <= 1'b0;
    end else begin
      estimate_valid_q <= sum_step.valid;
      if (sum_step.valid) begin
        estimate_q <= estimate;
      end
    end
  end

  assign range_estimate = estimate_q;

  // ARM TEST
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      threshold_q       <= '0;
      threshold_valid_q <= 1'b0;
    end else begin
      threshold_valid_q <= estimate_valid_q;
      if (estimate_valid_q) begin
        threshold_q <= TEST_PRODUCT_W'(estimate_q) * TEST_PRODUCT_W'(frame.range_scale);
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

  assign range_pass = pass_q;

  // Fields of the shared step and settings that this arm does not use
  logic unused_frame;
  logic unused_sum_step;

  assign unused_frame = ^frame;
  assign unused_sum_step = ^sum_step;

endmodule
