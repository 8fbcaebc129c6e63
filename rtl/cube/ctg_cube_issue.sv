// Turns buffered records into AXI write bursts of ctg_cube.
module ctg_cube_issue
  import ctg_pkg::*;
  import ctg_cube_pkg::*;
#(
    parameter ctg_client_e CLIENT = CLIENT_FRONT_END
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  discard,
    // Only the plane bases are needed here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  ctg_cube_cfg_t   [1:0] seq_cube_buffer,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  buffer_issue_valid,
    output logic                  buffer_issue_ready,
    input  ctg_cube_entry_t       buffer_issue_entry,
    output logic                  issue_aw_valid,
    input  logic                  issue_aw_ready,
    output ctg_cube_aw_t          issue_aw_entry,
    output logic                  issue_w_valid,
    input  logic                  issue_w_ready,
    output ctg_cube_w_t           issue_w_entry,
    output logic                  issue_idle
);

  localparam int unsigned AW_STEPS = 2;  // mantissa burst, exponent byte
  localparam int unsigned W_STEPS = 3;  // two mantissa beats, exponent beat
  localparam int unsigned STEP_W = 2;
  localparam int unsigned HALF_W = RECORD_W / 2;

  logic                           record_valid_q;
  logic          [  RECORD_W-1:0] record_data_q;
  logic          [           7:0] record_exponents_q;
  logic          [AXI_ADDR_W-1:0] mant_addr_q;
  logic          [AXI_ADDR_W-1:0] exp_addr_q;
  ctg_cube_tag_t                  record_tag_q;
  logic          [    STEP_W-1:0] aw_step_q;
  logic          [    STEP_W-1:0] w_step_q;

  logic                           aw_push;
  logic                           w_push;
  logic                           aw_finishing;
  logic                           w_finishing;
  logic                           record_finish;
  logic                           record_load;
  logic                           load_buffer;
  logic          [AXI_ADDR_W-1:0] load_mant_base;
  logic          [AXI_ADDR_W-1:0] load_exp_base;

  // RECORD LOAD
  // The current record always completes, so an abort never leaves a burst without data.
  assign aw_push = record_valid_q && (aw_step_q != STEP_W'(AW_STEPS)) && issue_aw_ready;
  assign w_push = record_valid_q && (w_step_q != STEP_W'(W_STEPS)) && issue_w_ready;
  assign aw_finishing = (aw_step_q == STEP_W'(AW_STEPS))
      || ((aw_step_q == STEP_W'(AW_STEPS - 1)) && aw_push);
  assign w_finishing = (w_step_q == STEP_W'(W_STEPS))
      || ((w_step_q == STEP_W'(W_STEPS - 1)) && w_push);
  assign record_finish = record_valid_q && aw_finishing && w_finishing;

  assign buffer_issue_ready = !discard && (!record_valid_q || record_finish);
  assign record_load = buffer_issue_valid && buffer_issue_ready;

  assign load_buffer = buffer_issue_entry.buffer;
  assign load_mant_base = seq_cube_buffer[load_buffer].mant_base[load_buffer];
  assign load_exp_base = seq_cube_buffer[load_buffer].exp_base[load_buffer];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_valid_q <= 1'b0;
    end else if (record_load || record_finish) begin
      record_valid_q <= record_load;
    end
  end

  // ADDRESSES
  always_ff @(posedge clk) begin
    if (record_load) begin
      record_data_q <= buffer_issue_entry.data;
      record_exponents_q <= buffer_issue_entry.exponents;
      mant_addr_q <= load_mant_base + (AXI_ADDR_W'(buffer_issue_entry.index) << RECORD_SHIFT);
      exp_addr_q <= load_exp_base + AXI_ADDR_W'(buffer_issue_entry.index);
      record_tag_q <= '{
          buffer: buffer_issue_entry.buffer,
          frame_last: buffer_issue_entry.frame_last
      };
    end
  end

  // STEP COUNTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_step_q <= '0;
    end else if (record_load) begin
      aw_step_q <= '0;
    end else if (aw_push) begin
      aw_step_q <= aw_step_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_step_q <= '0;
    end else if (record_load) begin
      w_step_q <= '0;
    end else if (w_push) begin
      w_step_q <= w_step_q + 1'b1;
    end
  end

  // WRITE ADDRESS
  // The exponent write goes second and carries the frame-last mark, so the frame is done
  // when its response returns.
  assign issue_aw_valid = record_valid_q && (aw_step_q != STEP_W'(AW_STEPS));

  always_comb begin
    if (aw_step_q == '0) begin
      issue_aw_entry = '{
          client: CLIENT,
          addr: mant_addr_q,
          len: AXI_LEN_RECORD,
          size: AXI_SIZE_BEAT,
          tag: '{buffer: record_tag_q.buffer, frame_last: 1'b0}
      };
    end else begin
      issue_aw_entry = '{
          client: CLIENT,
          addr: exp_addr_q,
          len: AXI_LEN_SINGLE,
          size: AXI_SIZE_BYTE,
          tag: record_tag_q
      };
    end
  end

  // WRITE DATA
  // The exponent byte is repeated on every lane, and the strobe picks the addressed one.
  assign issue_w_valid = record_valid_q && (w_step_q != STEP_W'(W_STEPS));

  always_comb begin
    unique case (w_step_q)
      STEP_W'(0): begin
        issue_w_entry = '{data: record_data_q[HALF_W-1:0], strb: '1, last: 1'b0};
      end
      STEP_W'(1): begin
        issue_w_entry = '{data: record_data_q[RECORD_W-1:HALF_W], strb: '1, last: 1'b1};
      end
      default: begin
        issue_w_entry = '{
            data: {BEAT_BYTES{record_exponents_q}},
            strb: AXI_STRB_W'(1) << exp_addr_q[4:0],
            last: 1'b1
        };
      end
    endcase
  end

  assign issue_idle = !record_valid_q;

endmodule
