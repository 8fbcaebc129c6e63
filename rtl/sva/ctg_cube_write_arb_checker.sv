// Checker bound to ctg_cube_write_arb.
module ctg_cube_write_arb_checker
  import ctg_pkg::*;
  import ctg_cube_pkg::*;
#(
    parameter  int unsigned CLIENTS  = 3,
    localparam int unsigned CLIENT_W = $clog2(CLIENTS)
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       grant,
    input logic        [CLIENT_W-1:0] pick_index,
    input logic        [ CLIENTS-1:0] client_aw_valid,
    input logic        [ CLIENTS-1:0] client_aw_allowed,
    input logic        [ CLIENTS-1:0] client_aw_ready,
    input logic        [ CLIENTS-1:0] client_w_ready,
    input logic                       aw_valid,
    input logic                       aw_ready,
    input ctg_client_e                aw_client,
    input logic                       beat_valid,         // head beat toward the data buffer
    input logic                       beat_ready,
    input logic                       beat_last
);

  // The reset only disables the properties here and is never sampled by a flop.
  /* verilator lint_off SYNCASYNCNET */

  // GRANT ORDER
  // Granted clients are kept in order. The address channel and the data beats each read them
  // with their own pointer, so both must follow the grants. Beats are followed where they
  // enter the data buffer, whose own checker keeps their order to the port.
  localparam int unsigned ORDER_SLOTS = 8;
  localparam int unsigned ORDER_SLOT_W = $clog2(ORDER_SLOTS);

  logic [    CLIENT_W-1:0] granted_q   [ORDER_SLOTS];
  logic [ORDER_SLOT_W-1:0] grant_ptr_q;
  logic [ORDER_SLOT_W-1:0] aw_ptr_q;
  logic [ORDER_SLOT_W-1:0] w_ptr_q;
  logic                    aw_take;
  logic                    beat_take;

  assign aw_take   = aw_valid && aw_ready;
  assign beat_take = beat_valid && beat_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_ptr_q <= '0;
      aw_ptr_q    <= '0;
      w_ptr_q     <= '0;
    end else begin
      if (grant) grant_ptr_q <= grant_ptr_q + 1'b1;
      if (aw_take) aw_ptr_q <= aw_ptr_q + 1'b1;
      if (beat_take && beat_last) w_ptr_q <= w_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (grant) granted_q[grant_ptr_q] <= pick_index;
  end

  a_aw_in_grant_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    aw_take |-> aw_ptr_q != grant_ptr_q && CLIENT_W'(aw_client) == granted_q[aw_ptr_q])
  else $error("write address out of grant order");

  a_w_in_aw_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_take |-> w_ptr_q != grant_ptr_q
        && client_w_ready == (CLIENTS'(1) << granted_q[w_ptr_q]))
  else $error("write data out of address order or interleaved");

  a_order_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
    ORDER_SLOT_W'(grant_ptr_q - w_ptr_q) <= ORDER_SLOT_W'(ORDER_DEPTH))
  else $error("more granted bursts than the order queue holds");

  a_one_aw_ready :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(client_aw_ready))
  else $error("two clients granted at once");

  a_grant_allowed :
  assert property (@(posedge clk) disable iff (!rst_n)
    (client_aw_ready & ~(client_aw_valid & client_aw_allowed)) == '0)
  else $error("address taken from a client that was not eligible");

  a_w_ready_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
    client_w_ready != '0 |-> w_ptr_q != grant_ptr_q
        && client_w_ready == (CLIENTS'(1) << granted_q[w_ptr_q]))
  else $error("data taken from a client whose burst is not due");

  /* verilator lint_on SYNCASYNCNET */

endmodule
