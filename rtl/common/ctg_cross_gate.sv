// Reset handshake that opens and closes one side of a clock crossing.
module ctg_cross_gate (
    input  logic       clk,
    input  logic       rst_both_n,
    input  logic       own_rst_n,
    input  logic       foreign_rst_n,
    input  logic [1:0] foreign_state,
    output logic [1:0] state,
    output logic       open,
    output logic       open_next,
    output logic       clear
);

  // The states form a gray cycle, so the other side always samples a whole state.
  typedef enum logic [1:0] {
    GATE_OPEN    = 2'b00,
    GATE_CLOSED  = 2'b01,
    GATE_CLEARED = 2'b11,
    GATE_READY   = 2'b10
  } gate_state_e;

  gate_state_e       state_q;
  gate_state_e       state_next;
  logic              own_rst_n_sync;
  logic              foreign_rst_n_sync;
  logic        [1:0] foreign_state_sync;
  logic              reset_seen;
  logic              foreign_closed;
  logic              foreign_cleared;
  logic              foreign_up;

  // RESET LEVELS
  // The own reset is sampled too instead of resetting the state directly, so the state
  // and the pointers behind it only ever change at an edge of the own clock.
  ctg_sync_2ff #(
      .WIDTH(1),
      .RESET_VALUE(1'b0)
  ) u_own_rst_sync (
      .clk(clk),
      .rst_n(rst_both_n),
      .in_async(own_rst_n),
      .out_sync(own_rst_n_sync)
  );

  ctg_sync_2ff #(
      .WIDTH(1),
      .RESET_VALUE(1'b0)
  ) u_foreign_rst_sync (
      .clk(clk),
      .rst_n(rst_both_n),
      .in_async(foreign_rst_n),
      .out_sync(foreign_rst_n_sync)
  );

  // FOREIGN STATE
  ctg_sync_2ff #(
      .WIDTH(2),
      .RESET_VALUE(GATE_CLEARED)
  ) u_state_sync (
      .clk(clk),
      .rst_n(rst_both_n),
      .in_async(foreign_state),
      .out_sync(foreign_state_sync)
  );

  assign reset_seen      = !own_rst_n_sync || !foreign_rst_n_sync;
  assign foreign_closed  = foreign_state_sync[0];
  assign foreign_cleared = foreign_state_sync[1];
  assign foreign_up      = !foreign_state_sync[0];

  // HANDSHAKE
  always_comb begin
    state_next = state_q;
    unique case (state_q)
      GATE_OPEN: begin
        if (reset_seen || foreign_closed) begin
          state_next = GATE_CLOSED;
        end
      end
      GATE_CLOSED: begin
        if (foreign_closed) begin
          state_next = GATE_CLEARED;
        end
      end
      GATE_CLEARED: begin
        if (!reset_seen && foreign_cleared) begin
          state_next = GATE_READY;
        end
      end
      GATE_READY: begin
        if (reset_seen || (foreign_state_sync == GATE_CLOSED)) begin
          state_next = GATE_CLEARED;
        end else if (foreign_up) begin
          state_next = GATE_OPEN;
        end
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_both_n) begin
    if (!rst_both_n) begin
      state_q <= GATE_CLEARED;
    end else begin
      state_q <= state_next;
    end
  end

  assign state     = state_q;
  assign open      = (state_q == GATE_OPEN);
  assign open_next = (state_next == GATE_OPEN);
  assign clear     = (state_q == GATE_CLOSED) && foreign_closed;

endmodule
