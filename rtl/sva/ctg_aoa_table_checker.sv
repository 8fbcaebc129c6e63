// Checks of the angle unit's table copies and of the RAM port they share with the datapath.
module ctg_aoa_table_checker
  import ctg_pkg::*;
  import ctg_aoa_pkg::*;
#(
    parameter int unsigned MACS = LANES
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     seq_aoa_table_req,
    input logic                                     seq_aoa_table_write,
    input logic                  [AOA_SELECT_W-1:0] seq_aoa_table_select,
    input logic                  [ AOA_INDEX_W-1:0] seq_aoa_table_index,
    input logic                  [  AOA_WORD_W-1:0] seq_aoa_table_wdata,
    input logic                                     table_steer_req,
    input logic                                     table_steer_write,
    input ctg_aoa_steer_access_t [        MACS-1:0] table_steer_lane,
    input logic                                     table_cal_req,
    input logic                                     table_cal_write,
    input ctg_aoa_cal_access_t   [      MACS/2-1:0] table_cal_rx,
    input ctg_aoa_step_access_t                     table_step,
    input logic                                     correct_take,
    input logic                                     correct_idle,
    input logic                                     beam_idle
);

  // The reset only disables the properties here and is never sampled by a flop.
  /* verilator lint_off SYNCASYNCNET */

  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned RX_W = $clog2(NUM_RX);

  logic                                    steer_hit;
  logic                                    cal_hit;
  logic                                    step_hit;
  logic [STEER_ROW_W-1:0]                  steer_row;
  logic [  CAL_ROW_W-1:0]                  cal_row;
  logic [       MACS-1:0]                  lane_hit;
  logic [     MACS/2-1:0]                  rx_hit;
  logic [       MACS-1:0]                  lane_req;
  logic [     MACS/2-1:0]                  rx_req;
  // The port one and two cycles before
  logic [            1:0]                  write_q;
  logic [            1:0][STEER_ROW_W-1:0] steer_row_q;
  logic [            1:0][  CAL_ROW_W-1:0] cal_row_q;
  logic [            1:0][     SLOT_W-1:0] slot_q;
  logic [            1:0][ AOA_WORD_W-1:0] wdata_q;
  logic                                    write_2q;
  logic [STEER_ROW_W-1:0]                  steer_row_2q;
  logic [  CAL_ROW_W-1:0]                  cal_row_2q;
  logic [     SLOT_W-1:0]                  slot_2q;
  logic [ AOA_WORD_W-1:0]                  wdata_2q;

  assign steer_hit = seq_aoa_table_req && (seq_aoa_table_select == AOA_TABLE_STEERING_LOW
      || seq_aoa_table_select == AOA_TABLE_STEERING_HIGH);
  assign cal_hit = seq_aoa_table_req && seq_aoa_table_select == AOA_TABLE_CALIBRATION;
  assign step_hit = seq_aoa_table_req && seq_aoa_table_select == AOA_TABLE_PHASE_STEP;
  assign steer_row = STEER_ROW_W'(seq_aoa_table_index / 32)
      + ((seq_aoa_table_select == AOA_TABLE_STEERING_HIGH) ? STEER_ROW_W'(STEER_TABLE_ROWS) : '0);
  assign cal_row = seq_aoa_table_index[RX_W+:CAL_ROW_W];

  always_ff @(posedge clk) begin
    write_q     <= {write_q[0], seq_aoa_table_write};
    steer_row_q <= {steer_row_q[0], steer_row};
    cal_row_q   <= {cal_row_q[0], cal_row};
    slot_q      <= {slot_q[0], seq_aoa_table_index[SLOT_W-1:0]};
    wdata_q     <= {wdata_q[0], seq_aoa_table_wdata};
  end

  assign write_2q     = write_q[1];
  assign steer_row_2q = steer_row_q[1];
  assign cal_row_2q   = cal_row_q[1];
  assign slot_2q      = slot_q[1];
  assign wdata_2q     = wdata_q[1];

  // COPIES
  // Every RAM sees the port's access exactly two cycles late, and no other.
  for (genvar l = 0; l < MACS; l++) begin : g_lane
    assign lane_hit[l] = steer_hit && seq_aoa_table_index[LANE_W-1:0] == LANE_W'(lane_channel(
        l, MACS
    ));
    assign lane_req[l] = table_steer_lane[l].req;

    a_steer_copy :
    assert property (@(posedge clk) disable iff (!rst_n) lane_req[l] == $past(
        lane_hit[l], 2
    ) && (!lane_req[l] || table_steer_lane[l].write == write_2q &&
          table_steer_lane[l].row == steer_row_2q && table_steer_lane[l].wdata == wdata_2q))
    else $error("steering RAM copy of a table access differs from the port");
  end

  for (genvar r = 0; r < MACS / 2; r++) begin : g_rx
    assign rx_hit[r] = cal_hit && seq_aoa_table_index[RX_W-1:0] == RX_W'(r);
    assign rx_req[r] = table_cal_rx[r].req;

    a_cal_copy :
    assert property (@(posedge clk) disable iff (!rst_n) rx_req[r] == $past(
        rx_hit[r], 2
    ) && (!rx_req[r] || table_cal_rx[r].write == write_2q && table_cal_rx[r].row == cal_row_2q &&
          table_cal_rx[r].wdata == wdata_2q))
    else $error("calibration RAM copy of a table access differs from the port");
  end

  a_step_copy :
  assert property (@(posedge clk) disable iff (!rst_n) table_step.req == $past(
      step_hit, 2
  ) && (!table_step.req || table_step.write == write_2q && table_step.slot == slot_2q &&
        table_step.wdata == wdata_2q[STEP_W-1:0]))
  else $error("phase step copy of a table access differs from the port");

  // A build of fewer MACs has no RAM for some entries, and their accesses still raise the
  // flags, so a read is answered with zero.
  a_read_flags :
  assert property (@(posedge clk) disable iff (!rst_n) table_steer_req == $past(
      steer_hit, 2
  ) && table_cal_req == $past(
      cal_hit, 2
  ) && (!table_steer_req || table_steer_write == write_2q) &&
      (!table_cal_req || table_cal_write == write_2q))
  else $error("table read flag differs from the port");

  // SHARED RAM PORTS
  // A table access lands two cycles after ctg_seq_table let it through with the unit idle.
  // A phase started in between has not taken its first slot yet, so the steering and
  // calibration RAM ports and the phase steps are still free.
  a_tables_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_req != '0 || rx_req != '0 || table_step.req
      |-> correct_idle && !correct_take && beam_idle)
  else $error("table access at a RAM while the datapath uses it");

  /* verilator lint_on SYNCASYNCNET */

endmodule
