// Write channel arbiter of ctg_cube with a fixed client priority per burst.
module ctg_cube_write_arb
  import ctg_pkg::*;
  import ctg_cube_pkg::*;
#(
    parameter int unsigned CLIENTS = 3
) (
    input  logic                       clk,
    input  logic                       rst_n,
    // CLIENT BURSTS, LOWEST INDEX FIRST
    input  logic         [CLIENTS-1:0] client_aw_valid,
    input  logic         [CLIENTS-1:0] client_aw_allowed,
    output logic         [CLIENTS-1:0] client_aw_ready,
    input  ctg_cube_aw_t [CLIENTS-1:0] client_aw,
    input  logic         [CLIENTS-1:0] client_w_valid,
    output logic         [CLIENTS-1:0] client_w_ready,
    input  ctg_cube_w_t  [CLIENTS-1:0] client_w,
    output logic                       grant,
    output ctg_cube_aw_t               grant_aw,
    output logic                       arb_idle,
    // AXI4 WRITE CHANNELS
    output logic                       aw_valid,
    input  logic                       aw_ready,
    output ctg_cube_aw_t               aw_entry,
    output logic                       w_valid,
    input  logic                       w_ready,
    output ctg_cube_w_t                w_entry
);

  localparam int unsigned CLIENT_W = $clog2(CLIENTS);
  localparam int unsigned ORDER_LEVEL_W = $clog2(ORDER_DEPTH + 1);

  logic                            aw_in_ready;
  logic        [              1:0] aw_held;
  logic        [      CLIENTS-1:0] eligible;
  logic        [      CLIENTS-1:0] pick;
  logic        [     CLIENT_W-1:0] pick_index;
  logic                            order_in_ready;
  logic                            order_out_valid;
  logic        [     CLIENT_W-1:0] order_out_client;
  logic        [ORDER_LEVEL_W-1:0] order_level;
  logic                            beat_valid;
  logic                            beat_ready;
  ctg_cube_w_t                     beat;
  logic                            beat_take;

  // GRANT
  // The order queue entry is made with the grant, so each burst's beats are due from that
  // cycle whether or not the slave has taken its address.
  assign eligible = client_aw_valid & client_aw_allowed;
  assign grant    = aw_in_ready && order_in_ready && (eligible != '0);

  always_comb begin
    pick       = '0;
    pick_index = '0;
    for (int c = CLIENTS - 1; c >= 0; c--) begin
      if (eligible[c]) begin
        pick       = CLIENTS'(1) << c;
        pick_index = CLIENT_W'(c);
      end
    end
  end

  assign client_aw_ready = grant ? pick : '0;
  assign grant_aw = client_aw[pick_index];

  // ADDRESS BUFFER
  // The address leaves through a two-entry buffer, so AWREADY reaches only its entry flags
  // and pointers, and the grant sees a ready taken from flops.
  ctg_skid_buffer #(
      .WIDTH($bits(ctg_cube_aw_t))
  ) u_aw_buffer (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .in_valid(grant),
      .in_ready(aw_in_ready),
      .in_data(grant_aw),
      .out_valid(aw_valid),
      .out_ready(aw_ready),
      .out_data(aw_entry),
      .held(aw_held)
  );

  // DATA IN ADDRESS ORDER
  ctg_cube_queue #(
      .WIDTH(CLIENT_W),
      .DEPTH(ORDER_DEPTH)
  ) u_order (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(grant),
      .in_ready(order_in_ready),
      .in_data(pick_index),
      .out_valid(order_out_valid),
      .out_ready(beat_take && beat.last),
      .out_data(order_out_client),
      .level(order_level)
  );

  assign beat_valid = order_out_valid && client_w_valid[order_out_client];
  assign beat       = client_w[order_out_client];
  assign beat_take  = beat_valid && beat_ready;

  for (genvar c = 0; c < CLIENTS; c++) begin : g_w_ready
    assign client_w_ready[c] = order_out_valid && (order_out_client == CLIENT_W'(c)) && beat_ready;
  end

  // DATA OUTPUT BUFFER
  // Beats leave through a two-entry buffer, so WREADY reaches only its state and never a data
  // enable.
  logic [1:0] w_held;

  ctg_skid_buffer #(
      .WIDTH($bits(ctg_cube_w_t))
  ) u_w_buffer (
      .clk(clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .in_valid(beat_valid),
      .in_ready(beat_ready),
      .in_data(beat),
      .out_valid(w_valid),
      .out_ready(w_ready),
      .out_data(w_entry),
      .held(w_held)
  );

  assign arb_idle = (aw_held == '0) && (order_level == '0) && (w_held == '0);

endmodule
