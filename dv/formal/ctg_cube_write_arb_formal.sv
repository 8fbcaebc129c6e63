// Proof harness of the ctg_cube write arbiter with a one-burst scoreboard.
module ctg_cube_write_arb_formal
  import ctg_pkg::*;
  import ctg_cube_pkg::*;
#(
    parameter  int unsigned CLIENTS  = 3,
    localparam int unsigned CLIENT_W = $clog2(CLIENTS),
    localparam int unsigned OPEN_W   = $clog2(ORDER_DEPTH + 3)
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic [CLIENTS-1:0]                  client_aw_valid,
    input logic [CLIENTS-1:0]                  client_aw_allowed,
    input logic [CLIENTS-1:0][AXI_ADDR_W-1:0]  client_aw_addr,
    input logic [CLIENTS-1:0]                  client_w_valid,
    input logic [CLIENTS-1:0]                  client_w_last,
    input logic                                aw_ready,
    input logic                                w_ready,
    input logic                                track           // picks the burst the scoreboard follows
);

  // Every client's beats carry its own index as data, so the beat on the channel names the
  // burst it belongs to. A beat taken from the wrong client shows at the port as the wrong
  // data of the tracked burst, because the data buffer lies between the clients and the port.

  logic         [CLIENTS-1:0]   client_aw_ready;
  ctg_cube_aw_t [CLIENTS-1:0]   client_aw;
  logic         [CLIENTS-1:0]   client_w_ready;
  ctg_cube_w_t  [CLIENTS-1:0]   client_w;
  logic                         grant;
  ctg_cube_aw_t                 grant_aw;
  logic                         arb_idle;
  logic                         aw_valid;
  ctg_cube_aw_t                 aw_entry;
  logic                         w_valid;
  ctg_cube_w_t                  w_entry;

  logic                         started_q = 1'b0;
  logic                         aw_take;
  logic                         w_take;
  logic                         w_burst_end;
  logic         [OPEN_W-1:0]    w_open_q;
  logic         [1:0]           aw_open_q;
  logic                         aw_track_q;
  logic                         w_track_q;
  logic         [OPEN_W-1:0]    w_ahead_q;
  logic         [1:0]           aw_ahead_q;
  logic         [CLIENT_W-1:0]  track_client_q;
  logic         [AXI_ADDR_W-1:0] track_addr_q;
  logic                         track_start;
  logic                         aw_track_hit;
  logic                         w_track_hit;

  for (genvar c = 0; c < CLIENTS; c++) begin : g_clients
    assign client_aw[c] = '{
        client: ctg_client_e'(c),
        addr: client_aw_addr[c],
        len: AXI_LEN_RECORD,
        size: AXI_SIZE_BEAT,
        tag: '0
    };
    assign client_w[c] = '{data: AXI_DATA_W'(c), strb: '1, last: client_w_last[c]};
  end

  ctg_cube_write_arb #(
      .CLIENTS(CLIENTS)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .client_aw_valid(client_aw_valid),
      .client_aw_allowed(client_aw_allowed),
      .client_aw_ready(client_aw_ready),
      .client_aw(client_aw),
      .client_w_valid(client_w_valid),
      .client_w_ready(client_w_ready),
      .client_w(client_w),
      .grant(grant),
      .grant_aw(grant_aw),
      .arb_idle(arb_idle),
      .aw_valid(aw_valid),
      .aw_ready(aw_ready),
      .aw_entry(aw_entry),
      .w_valid(w_valid),
      .w_ready(w_ready),
      .w_entry(w_entry)
  );

  // RESET IN THE FIRST CYCLE
  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // OPEN BURSTS
  // A burst is open on each channel from its grant until it leaves that channel's buffer,
  // so up to two more than the order queue holds can be open on the data channel.
  assign aw_take     = aw_valid && aw_ready;
  assign w_take      = w_valid && w_ready;
  assign w_burst_end = w_take && w_entry.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_open_q  <= '0;
      aw_open_q <= '0;
    end else begin
      w_open_q  <= w_open_q + OPEN_W'(grant) - OPEN_W'(w_burst_end);
      aw_open_q <= aw_open_q + 2'(grant) - 2'(aw_take);
    end
  end

  // SCOREBOARD
  // The tracked burst is named at its grant by the bursts ahead of it on each channel.
  assign track_start  = grant && track && !aw_track_q && !w_track_q;
  assign aw_track_hit = aw_track_q && aw_take && (aw_ahead_q == '0);
  assign w_track_hit  = w_track_q && w_take && (w_ahead_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_track_q <= 1'b0;
      aw_ahead_q <= '0;
    end else if (track_start) begin
      aw_track_q <= 1'b1;
      aw_ahead_q <= aw_open_q - 2'(aw_take);
    end else if (aw_track_hit) begin
      aw_track_q <= 1'b0;
    end else if (aw_take && (aw_ahead_q != '0)) begin
      aw_ahead_q <= aw_ahead_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_track_q <= 1'b0;
      w_ahead_q <= '0;
    end else if (track_start) begin
      w_track_q <= 1'b1;
      w_ahead_q <= w_open_q - OPEN_W'(w_burst_end);
    end else if (w_track_hit && w_entry.last) begin
      w_track_q <= 1'b0;
    end else if (w_burst_end && (w_ahead_q != '0)) begin
      w_ahead_q <= w_ahead_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (track_start) begin
      track_client_q <= CLIENT_W'(grant_aw.client);
      track_addr_q   <= grant_aw.addr;
    end
  end

  // PROPERTIES
  always_comb begin
    if (started_q && rst_n) begin
      a_aw_in_grant_order : assert (!aw_track_hit ||
          ((aw_entry.client == ctg_client_e'(track_client_q)) && (aw_entry.addr == track_addr_q)));
      a_w_in_aw_order : assert (!w_track_hit || (w_entry.data == AXI_DATA_W'(track_client_q)));
      a_aw_tracked_inside : assert (!aw_track_q || (aw_ahead_q < aw_open_q));
      a_aw_bounded : assert (aw_open_q <= 2'd2);
      a_w_tracked_inside : assert (!w_track_q || (w_ahead_q < w_open_q));
      a_w_after_grant : assert (!w_valid || (w_open_q != '0));
      a_order_bounded : assert (w_open_q <= OPEN_W'(ORDER_DEPTH + 2));
      a_one_aw_ready : assert ((client_aw_ready & (client_aw_ready - 1'b1)) == '0);
      a_one_w_ready : assert ((client_w_ready & (client_w_ready - 1'b1)) == '0);
      a_grant_allowed : assert ((client_aw_ready & ~(client_aw_valid & client_aw_allowed)) == '0);
    end
  end

  // REACHABILITY
  always_comb begin
    if (started_q && rst_n) begin
      c_order_full : cover (w_open_q == OPEN_W'(ORDER_DEPTH));
      c_buffers_full : cover (w_open_q == OPEN_W'(ORDER_DEPTH + 2));
      c_aw_buffer_full : cover (aw_open_q == 2'd2);
      c_tracked_behind : cover (w_track_q && (w_ahead_q == OPEN_W'(3)));
    end
  end

endmodule
