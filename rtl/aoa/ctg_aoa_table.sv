// Angle table port, copied out to every steering RAM, calibration RAM and the phase steps.
module ctg_aoa_table
  import ctg_pkg::*;
  import ctg_aoa_pkg::*;
#(
    parameter int unsigned MACS = LANES,  // steering RAMs
    localparam int unsigned RECEIVERS = MACS / 2  // calibration RAMs
) (
    input logic clk,
    input logic rst_n,

    // TABLES 4 TO 7
    input logic                    seq_aoa_table_req,
    input logic                    seq_aoa_table_write,
    input logic [AOA_SELECT_W-1:0] seq_aoa_table_select,
    input logic [ AOA_INDEX_W-1:0] seq_aoa_table_index,
    input logic [  AOA_WORD_W-1:0] seq_aoa_table_wdata,

    // TWO CYCLES ON
    output logic                                  table_steer_req,    // any lane
    output logic                                  table_steer_write,
    output ctg_aoa_steer_access_t [     MACS-1:0] table_steer_lane,
    output logic                                  table_cal_req,      // any receiver
    output logic                                  table_cal_write,
    output ctg_aoa_cal_access_t   [RECEIVERS-1:0] table_cal_rx,
    output ctg_aoa_step_access_t                  table_step
);

  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned GROUP_LANES = LANES / STEER_GROUPS;
  localparam int unsigned GROUP_LANE_W = $clog2(GROUP_LANES);
  localparam int unsigned GROUP_RX = NUM_RX / CAL_GROUPS;
  localparam int unsigned GROUP_RX_W = $clog2(GROUP_RX);
  localparam int unsigned RX_W = $clog2(NUM_RX);

  logic                                                      steer_hit;
  logic                                                      cal_hit;
  logic                                                      step_hit;
  logic                 [ STEER_ROW_W-1:0]                   steer_row;

  // Group copies
  logic                 [STEER_GROUPS-1:0]                   steer_group_req_q;
  logic                 [STEER_GROUPS-1:0]                   steer_group_write_q;
  logic                 [STEER_GROUPS-1:0][GROUP_LANE_W-1:0] steer_group_lane_q;
  logic                 [STEER_GROUPS-1:0][ STEER_ROW_W-1:0] steer_group_row_q;
  logic                 [STEER_GROUPS-1:0][  AOA_WORD_W-1:0] steer_group_wdata_q;
  logic                 [  CAL_GROUPS-1:0]                   cal_group_req_q;
  logic                 [  CAL_GROUPS-1:0]                   cal_group_write_q;
  logic                 [  CAL_GROUPS-1:0][  GROUP_RX_W-1:0] cal_group_rx_q;
  logic                 [  CAL_GROUPS-1:0][   CAL_ROW_W-1:0] cal_group_row_q;
  logic                 [  CAL_GROUPS-1:0][  AOA_WORD_W-1:0] cal_group_wdata_q;
  ctg_aoa_step_access_t                                      step_group_q;
  logic                                                      steer_any_q;
  logic                                                      steer_any_write_q;
  logic                                                      cal_any_q;
  logic                                                      cal_any_write_q;

  // RAM copies
  logic                 [        MACS-1:0]                   lane_req_q;
  logic                 [        MACS-1:0]                   lane_write_q;
  logic                 [        MACS-1:0][ STEER_ROW_W-1:0] lane_row_q;
  logic                 [        MACS-1:0][  AOA_WORD_W-1:0] lane_wdata_q;
  logic                 [   RECEIVERS-1:0]                   rx_req_q;
  logic                 [   RECEIVERS-1:0]                   rx_write_q;
  logic                 [   RECEIVERS-1:0][   CAL_ROW_W-1:0] rx_row_q;
  logic                 [   RECEIVERS-1:0][  AOA_WORD_W-1:0] rx_wdata_q;
  ctg_aoa_step_access_t                                      step_q;
  logic                                                      steer_req_q;
  logic                                                      steer_write_q;
  logic                                                      cal_req_q;
  logic                                                      cal_write_q;

  // DECODE
  // Entry 192 a + v of tables 5 and 6 is row 6 a + v div 32 of lane v mod 32, and table 6
  // starts at row 1,536. Calibration entry v is row v div 16 of receiver v mod 16.
  assign steer_hit = seq_aoa_table_req && (seq_aoa_table_select == AOA_TABLE_STEERING_LOW
      || seq_aoa_table_select == AOA_TABLE_STEERING_HIGH);
  assign cal_hit = seq_aoa_table_req && seq_aoa_table_select == AOA_TABLE_CALIBRATION;
  assign step_hit = seq_aoa_table_req && seq_aoa_table_select == AOA_TABLE_PHASE_STEP;
  assign steer_row = STEER_ROW_W'(seq_aoa_table_index[AOA_INDEX_W-1:LANE_W])
      + ((seq_aoa_table_select == AOA_TABLE_STEERING_HIGH) ? STEER_ROW_W'(STEER_TABLE_ROWS) : '0);

  // GROUP COPIES
  // The port registers of ctg_seq_table load one copy per group of eight RAMs, and each
  // group copy loads the copies of its eight RAMs, so a flop drives at most eight copies or
  // the pins of one RAM. Row and data registers load in every cycle and are used only with
  // their request bit. A build of fewer MACs has no copies for groups without a RAM.
  for (genvar g = 0; g < STEER_GROUPS; g++) begin : g_steer_group
    if ((g * GROUP_LANES) % (LANES / 2) < RECEIVERS) begin : g_used
      (* keep *)
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          steer_group_req_q[g]   <= 1'b0;
          steer_group_write_q[g] <= 1'b0;
        end else begin
          steer_group_req_q[g]   <= steer_hit && seq_aoa_table_index[LANE_W-1:GROUP_LANE_W]
            == (LANE_W - GROUP_LANE_W)'(g);
          steer_group_write_q[g] <= seq_aoa_table_write;
        end
      end

      (* keep *)
      always_ff @(posedge clk) begin
        steer_group_lane_q[g]  <= seq_aoa_table_index[GROUP_LANE_W-1:0];
        steer_group_row_q[g]   <= steer_row;
        steer_group_wdata_q[g] <= seq_aoa_table_wdata;
      end
    end else begin : g_unused
      assign steer_group_req_q[g]   = 1'b0;
      assign steer_group_write_q[g] = 1'b0;
      assign steer_group_lane_q[g]  = '0;
      assign steer_group_row_q[g]   = '0;
      assign steer_group_wdata_q[g] = '0;
    end
  end

  for (genvar g = 0; g < CAL_GROUPS; g++) begin : g_cal_group
    if (g * GROUP_RX < RECEIVERS) begin : g_used
      (* keep *)
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cal_group_req_q[g]   <= 1'b0;
          cal_group_write_q[g] <= 1'b0;
        end else begin
          cal_group_req_q[g]   <= cal_hit && seq_aoa_table_index[RX_W-1:GROUP_RX_W]
            == (RX_W - GROUP_RX_W)'(g);
          cal_group_write_q[g] <= seq_aoa_table_write;
        end
      end

      (* keep *)
      always_ff @(posedge clk) begin
        cal_group_rx_q[g]    <= seq_aoa_table_index[GROUP_RX_W-1:0];
        cal_group_row_q[g]   <= seq_aoa_table_index[RX_W+:CAL_ROW_W];
        cal_group_wdata_q[g] <= seq_aoa_table_wdata;
      end
    end else begin : g_unused
      assign cal_group_req_q[g]   = 1'b0;
      assign cal_group_write_q[g] = 1'b0;
      assign cal_group_rx_q[g]    = '0;
      assign cal_group_row_q[g]   = '0;
      assign cal_group_wdata_q[g] = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_group_q      <= '0;
      steer_any_q       <= 1'b0;
      steer_any_write_q <= 1'b0;
      cal_any_q         <= 1'b0;
      cal_any_write_q   <= 1'b0;
    end else begin
      step_group_q <= '{
          req: step_hit,
          write: seq_aoa_table_write,
          slot: seq_aoa_table_index[SLOT_W-1:0],
          wdata: seq_aoa_table_wdata[STEP_W-1:0]
      };
      steer_any_q <= steer_hit;
      steer_any_write_q <= seq_aoa_table_write;
      cal_any_q <= cal_hit;
      cal_any_write_q <= seq_aoa_table_write;
    end
  end

  // RAM COPIES
  for (genvar l = 0; l < MACS; l++) begin : g_lane
    localparam int unsigned CHANNEL = lane_channel(l, MACS);
    localparam int unsigned GROUP = CHANNEL / GROUP_LANES;

    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lane_req_q[l]   <= 1'b0;
        lane_write_q[l] <= 1'b0;
      end else begin
        lane_req_q[l]   <= steer_group_req_q[GROUP]
            && steer_group_lane_q[GROUP] == GROUP_LANE_W'(CHANNEL % GROUP_LANES);
        lane_write_q[l] <= steer_group_write_q[GROUP];
      end
    end

    (* keep *)
    always_ff @(posedge clk) begin
      lane_row_q[l]   <= steer_group_row_q[GROUP];
      lane_wdata_q[l] <= steer_group_wdata_q[GROUP];
    end

    assign table_steer_lane[l] = '{
            req: lane_req_q[l],
            write: lane_write_q[l],
            row: lane_row_q[l],
            wdata: lane_wdata_q[l]
        };
  end

  for (genvar r = 0; r < RECEIVERS; r++) begin : g_rx
    localparam int unsigned GROUP = r / GROUP_RX;

    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rx_req_q[r]   <= 1'b0;
        rx_write_q[r] <= 1'b0;
      end else begin
        rx_req_q[r] <= cal_group_req_q[GROUP] && cal_group_rx_q[GROUP] == GROUP_RX_W'(r % GROUP_RX);
        rx_write_q[r] <= cal_group_write_q[GROUP];
      end
    end

    (* keep *)
    always_ff @(posedge clk) begin
      rx_row_q[r]   <= cal_group_row_q[GROUP];
      rx_wdata_q[r] <= cal_group_wdata_q[GROUP];
    end

    assign table_cal_rx[r] = '{
            req: rx_req_q[r],
            write: rx_write_q[r],
            row: rx_row_q[r],
            wdata: rx_wdata_q[r]
        };
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q        <= '0;
      steer_req_q   <= 1'b0;
      steer_write_q <= 1'b0;
      cal_req_q     <= 1'b0;
      cal_write_q   <= 1'b0;
    end else begin
      step_q        <= step_group_q;
      steer_req_q   <= steer_any_q;
      steer_write_q <= steer_any_write_q;
      cal_req_q     <= cal_any_q;
      cal_write_q   <= cal_any_write_q;
    end
  end

  assign table_steer_req   = steer_req_q;
  assign table_steer_write = steer_write_q;
  assign table_cal_req     = cal_req_q;
  assign table_cal_write   = cal_write_q;
  assign table_step        = step_q;

endmodule
