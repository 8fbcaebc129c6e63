// Asynchronous FIFO with gray pointers and a registered read port.
module ctg_fifo_async #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned LOG2_DEPTH = 3,
    localparam int unsigned DEPTH = 1 << LOG2_DEPTH,
    localparam int unsigned PTR_W = LOG2_DEPTH + 1
) (
    input  logic             wr_clk,
    input  logic             wr_rst_n,
    input  logic             wr_valid,
    output logic             wr_ready,
    input  logic [WIDTH-1:0] wr_data,
    output logic             wr_overflow,
    input  logic             rd_clk,
    input  logic             rd_rst_n,
    output logic             rd_valid,
    input  logic             rd_ready,
    output logic [WIDTH-1:0] rd_data
);

  // Both clocks must keep running while either reset is asserted.
  //
  // A reset of either side flushes the FIFO. The side sees the reset through a
  // synchronizer, closes its port and stops its pointer, then clears the pointer only once
  // it has seen the other side closed, so the other side never samples a pointer that moves
  // by more than one gray step. Neither side opens before both pointers are clear and the
  // reset has ended. The surviving side therefore changes rd_valid or wr_ready only at its
  // own clock edges. The side in reset drops its port at once, and a word it accepted in
  // the cycles before its reset was seen may be lost. Pointer flops are reset
  // asynchronously only while both resets are asserted.

  logic                  rst_both_n;

  logic [           1:0] wr_state;
  logic                  wr_open;
  logic                  wr_clear;
  logic [     PTR_W-1:0] wr_bin_q;
  logic [     PTR_W-1:0] wr_bin_next;
  logic [     PTR_W-1:0] wr_gray_q;
  logic [     PTR_W-1:0] wr_rd_gray_sync;
  logic [     PTR_W-1:0] wr_rd_bin_q;
  logic                  wr_full;
  logic                  wr_push;

  logic [           1:0] rd_state;
  logic                  rd_open;
  logic                  rd_clear;
  logic [     PTR_W-1:0] rd_bin_q;
  logic [     PTR_W-1:0] rd_bin_next;
  logic [     PTR_W-1:0] rd_gray_q;
  logic [     PTR_W-1:0] rd_wr_gray_sync;
  logic [     PTR_W-1:0] rd_wr_bin_next;
  logic [LOG2_DEPTH-1:0] rd_addr_step;
  logic [LOG2_DEPTH-1:0] rd_addr_next;
  logic                  rd_open_next;
  logic                  rd_avail_q;
  logic                  rd_avail_next;
  logic                  rd_more_hold;
  logic                  rd_more_step;
  logic                  rd_out_valid_q;
  logic                  rd_out_valid_next;
  logic [     DEPTH-1:0] rd_slot_next;
  logic [     WIDTH-1:0] rd_out_data_q;
  logic                  rd_pop;
  logic                  rd_load;
  logic                  unused_wr_open_next;

  // READ COPIES
  // Every group of up to COPY_BITS bits of the output register loads from its own copies of
  // the read-side state, so the load enable of the wide register is formed from flops of its
  // group only instead of from one net across the whole width.
  localparam int unsigned COPY_BITS = 32;
  localparam int unsigned COPIES = (WIDTH + COPY_BITS - 1) / COPY_BITS;

  logic [COPIES-1:0]            rd_avail_copy_q;
  logic [COPIES-1:0]            rd_out_valid_copy_q;
  logic [COPIES-1:0][DEPTH-1:0] rd_slot_copy_q;

  logic [ DEPTH-1:0][WIDTH-1:0] storage_q;

  function automatic logic [PTR_W-1:0] gray_to_bin(logic [PTR_W-1:0] gray);
    logic [PTR_W-1:0] bin;
    bin[PTR_W-1] = gray[PTR_W-1];
    for (int i = PTR_W - 2; i >= 0; i--) begin
      bin[i] = bin[i+1] ^ gray[i];
    end
    return bin;
  endfunction

  // Releases with whichever reset ends first, at an arbitrary point of the other clock.
  // Every flop on it then holds its reset value at D, apart from synchronizer inputs.
  assign rst_both_n = wr_rst_n | rd_rst_n;

  // WRITE SIDE GATE
  ctg_cross_gate u_wr_gate (
      .clk(wr_clk),
      .rst_both_n(rst_both_n),
      .own_rst_n(wr_rst_n),
      .foreign_rst_n(rd_rst_n),
      .foreign_state(rd_state),
      .state(wr_state),
      .open(wr_open),
      .open_next(unused_wr_open_next),
      .clear(wr_clear)
  );

  // WRITE POINTER
  assign wr_full     = (wr_bin_q ^ wr_rd_bin_q) == {1'b1, {LOG2_DEPTH{1'b0}}};
  assign wr_ready    = wr_open && !wr_full && wr_rst_n;
  assign wr_push     = wr_valid && wr_ready;
  assign wr_overflow = wr_valid && !wr_ready && wr_rst_n;
  assign wr_bin_next = wr_clear ? '0 : wr_bin_q + 1'b1;

  always_ff @(posedge wr_clk or negedge rst_both_n) begin
    if (!rst_both_n) begin
      wr_bin_q  <= '0;
      wr_gray_q <= '0;
    end else if (wr_clear || wr_push) begin
      wr_bin_q  <= wr_bin_next;
      wr_gray_q <= wr_bin_next ^ (wr_bin_next >> 1);
    end
  end

  // READ POINTER IN THE WRITE DOMAIN
  ctg_sync_2ff #(
      .WIDTH(PTR_W),
      .RESET_VALUE('0)
  ) u_wr_rd_gray_sync (
      .clk(wr_clk),
      .rst_n(rst_both_n),
      .in_async(rd_gray_q),
      .out_sync(wr_rd_gray_sync)
  );

  always_ff @(posedge wr_clk or negedge rst_both_n) begin
    if (!rst_both_n) begin
      wr_rd_bin_q <= '0;
    end else begin
      wr_rd_bin_q <= wr_open ? gray_to_bin(wr_rd_gray_sync) : '0;
    end
  end

  // STORAGE
  always_ff @(posedge wr_clk) begin
    if (wr_push) begin
      storage_q[wr_bin_q[LOG2_DEPTH-1:0]] <= wr_data;
    end
  end

  // READ SIDE GATE
  ctg_cross_gate u_rd_gate (
      .clk(rd_clk),
      .rst_both_n(rst_both_n),
      .own_rst_n(rd_rst_n),
      .foreign_rst_n(wr_rst_n),
      .foreign_state(wr_state),
      .state(rd_state),
      .open(rd_open),
      .open_next(rd_open_next),
      .clear(rd_clear)
  );

  // WRITE POINTER IN THE READ DOMAIN
  ctg_sync_2ff #(
      .WIDTH(PTR_W),
      .RESET_VALUE('0)
  ) u_rd_wr_gray_sync (
      .clk(rd_clk),
      .rst_n(rst_both_n),
      .in_async(wr_gray_q),
      .out_sync(rd_wr_gray_sync)
  );

  assign rd_wr_bin_next = rd_open ? gray_to_bin(rd_wr_gray_sync) : '0;

  // READ POINTER
  // The output register loads only while it is empty, so the read side gives at most one
  // word every two read cycles. Every user writes at the ADC clock, at most one word in 7.68
  // core cycles, so the rate costs no throughput there. In return no load, pointer or copy
  // of the read side depends on rd_ready in the cycle it changes, and rd_ready reaches only
  // the output valid flag and its copies, one flop per group of COPY_BITS bits.
  //
  // rd_avail_q is set while the side is open and holds a word. It is compared a cycle ahead
  // for both next read pointers, so the load needs no pointer compare and only selects one
  // result. A clear happens only in a closed state that never opens in the next cycle.
  assign rd_valid = rd_out_valid_q && rd_open && rd_rst_n;
  assign rd_pop = rd_valid && rd_ready;
  assign rd_load = rd_avail_q && !rd_out_valid_q;
  assign rd_bin_next = rd_clear ? '0 : rd_bin_q + 1'b1;
  assign rd_addr_step = rd_bin_q[LOG2_DEPTH-1:0] + 1'b1;
  assign rd_addr_next = rd_clear ? '0 : (rd_load ? rd_addr_step : rd_bin_q[LOG2_DEPTH-1:0]);
  assign rd_more_hold = rd_bin_q != rd_wr_bin_next;
  assign rd_more_step = PTR_W'(rd_bin_q + 1'b1) != rd_wr_bin_next;
  assign rd_avail_next = rd_open_next && (rd_load ? rd_more_step : rd_more_hold);

  always_ff @(posedge rd_clk or negedge rst_both_n) begin
    if (!rst_both_n) begin
      rd_bin_q  <= '0;
      rd_gray_q <= '0;
    end else if (rd_clear || rd_load) begin
      rd_bin_q  <= rd_bin_next;
      rd_gray_q <= rd_bin_next ^ (rd_bin_next >> 1);
    end
  end

  always_ff @(posedge rd_clk or negedge rst_both_n) begin
    if (!rst_both_n) begin
      rd_avail_q <= 1'b0;
    end else begin
      rd_avail_q <= rd_avail_next;
    end
  end

  // OUTPUT REGISTER
  always_comb begin
    rd_out_valid_next = rd_out_valid_q;
    if (!rd_open) begin
      rd_out_valid_next = 1'b0;
    end else if (rd_load) begin
      rd_out_valid_next = 1'b1;
    end else if (rd_pop) begin
      rd_out_valid_next = 1'b0;
    end
  end

  always_ff @(posedge rd_clk or negedge rst_both_n) begin
    if (!rst_both_n) begin
      rd_out_valid_q <= 1'b0;
    end else begin
      rd_out_valid_q <= rd_out_valid_next;
    end
  end

  for (genvar w = 0; w < DEPTH; w++) begin : g_slot
    assign rd_slot_next[w] = rd_addr_next == LOG2_DEPTH'(w);
  end

  for (genvar c = 0; c < COPIES; c++) begin : g_copy
    localparam int unsigned LOW = c * COPY_BITS;
    localparam int unsigned BITS = (WIDTH - LOW < COPY_BITS) ? WIDTH - LOW : COPY_BITS;

    logic            group_load;
    logic [BITS-1:0] picked;

    (* keep *)
    always_ff @(posedge rd_clk or negedge rst_both_n) begin
      if (!rst_both_n) begin
        rd_avail_copy_q[c]     <= 1'b0;
        rd_out_valid_copy_q[c] <= 1'b0;
        rd_slot_copy_q[c]      <= DEPTH'(1);
      end else begin
        rd_avail_copy_q[c]     <= rd_avail_next;
        rd_out_valid_copy_q[c] <= rd_out_valid_next;
        rd_slot_copy_q[c]      <= rd_slot_next;
      end
    end

    // Equal to rd_load, from this group's copies.
    assign group_load = rd_avail_copy_q[c] && !rd_out_valid_copy_q[c];

    always_comb begin
      picked = '0;
      for (int unsigned w = 0; w < DEPTH; w++) begin
        picked = picked | (storage_q[w][LOW+:BITS] & {BITS{rd_slot_copy_q[c][w]}});
      end
    end

    always_ff @(posedge rd_clk) begin
      if (group_load) begin
        rd_out_data_q[LOW+:BITS] <= picked;
      end
    end
  end

  assign rd_data = rd_out_data_q;

endmodule
