// Doppler write-back intake of ctg_cube, which forms the record index of each record.
module ctg_cube_wb_in
  import ctg_pkg::*;
  import ctg_cube_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  active,
    input  logic                  seq_be_abort,
    // Only the sizes are needed here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  ctg_cube_cfg_t   [1:0] seq_cube_buffer,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  dfft_cube_wb_valid,
    output logic                  dfft_cube_wb_ready,
    input  ctg_cube_wb_t          dfft_cube_wb,
    output logic                  wb_issue_valid,
    input  logic                  wb_issue_ready,
    output ctg_cube_entry_t       wb_issue_entry,
    output logic                  wb_in_idle
);

  localparam int unsigned INDEX_PRODUCT_W = PAIR_W + SLOT_W;

  logic                                  s1_valid_q;
  // lint_off reason: the pair number is spent in the product of the first stage
  /* verilator lint_off UNUSEDSIGNAL */
  ctg_cube_wb_t                          s1_wb_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            [INDEX_PRODUCT_W-1:0] s1_product_q;
  logic                                  s2_valid_q;
  ctg_cube_entry_t                       s2_entry_q;

  logic                                  wb_take;
  logic                                  s1_advance;
  logic                                  s2_advance;
  logic            [        INDEX_W-1:0] s1_index;

  // HANDSHAKE
  // Records offered during an abort are taken and dropped.
  assign s2_advance = s2_valid_q && wb_issue_ready;
  assign s1_advance = s1_valid_q && (!s2_valid_q || s2_advance);
  assign dfft_cube_wb_ready = active && (!s1_valid_q || s1_advance || seq_be_abort);
  assign wb_take = dfft_cube_wb_valid && dfft_cube_wb_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else if (seq_be_abort) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else begin
      if (wb_take || s1_advance) s1_valid_q <= wb_take;
      if (s1_advance || s2_advance) s2_valid_q <= s1_advance;
    end
  end

  // INDEX
  always_ff @(posedge clk) begin
    if (wb_take) begin
      s1_wb_q <= dfft_cube_wb;
      s1_product_q <= INDEX_PRODUCT_W'(dfft_cube_wb.pair)
          * INDEX_PRODUCT_W'(seq_cube_buffer[dfft_cube_wb.buffer].num_slots);
    end
  end

  assign s1_index = ((INDEX_W'(s1_product_q) + INDEX_W'(s1_wb_q.slot))
      << seq_cube_buffer[s1_wb_q.buffer].log2_chirps) + INDEX_W'(s1_wb_q.loop);

  always_ff @(posedge clk) begin
    if (s1_advance) begin
      s2_entry_q <= '{
          data: s1_wb_q.data,
          exponents: s1_wb_q.exponents,
          index: s1_index,
          buffer: s1_wb_q.buffer,
          frame_last: 1'b0
      };
    end
  end

  assign wb_issue_valid = s2_valid_q;
  assign wb_issue_entry = s2_entry_q;
  assign wb_in_idle     = !s1_valid_q && !s2_valid_q;

endmodule
