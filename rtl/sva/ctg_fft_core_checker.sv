// Block framing, hint bound and fixed latency of the streaming FFT core.
module ctg_fft_core_checker
  import ctg_fft_pkg::*;
#(
    parameter int unsigned LOG2_MIN = 4,
    parameter int unsigned LOG2_MAX = 10,
    parameter int unsigned LATENCY  = 1
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              in_valid,
    input logic                              in_first,
    input logic            [     SIZE_W-1:0] in_log2_size,
    input logic            [   SAMPLE_W-2:0] in_magnitude,
    input ctg_fft_sample_t [            1:0] in_data,
    input logic                              out_valid,
    input logic                              out_first,
    input logic                              out_last,
    input logic            [     SIZE_W-1:0] out_log2_size,
    input logic signed     [BLOCK_EXP_W-1:0] out_block_exponent
);

  // The reset only disables the properties here and is never sampled by a flop.
  /* verilator lint_off SYNCASYNCNET */

  int unsigned                 in_left;  // pairs still to come in the current input block
  int unsigned                 out_left;
  logic            [LEN_W-1:0] hint_length;
  longint unsigned             cycle;
  longint unsigned             starts                                                     [$];

  function automatic logic [LEN_W-1:0] sample_length(input logic signed [SAMPLE_W-1:0] value);
    logic [SAMPLE_W-2:0] folded;
    folded = value[SAMPLE_W-1] ? ~value[SAMPLE_W-2:0] : value[SAMPLE_W-2:0];
    return bit_length(MAG_W'(folded));
  endfunction

  function automatic logic [LEN_W-1:0] max_length(input logic [LEN_W-1:0] a,
                                                  input logic [LEN_W-1:0] b);
    return (a > b) ? a : b;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_left     <= 0;
      out_left    <= 0;
      hint_length <= '0;
      cycle       <= 0;
      starts.delete();
    end else begin
      cycle <= cycle + 1;
      if (in_valid) begin
        if (in_first) begin
          in_left     <= (1 << (in_log2_size - 1)) - 1;
          hint_length <= bit_length(MAG_W'(in_magnitude));
          starts.push_back(cycle);
        end else begin
          in_left <= in_left - 1;
        end
      end
      if (out_valid) begin
        if (out_first) begin
          out_left <= (1 << (out_log2_size - 1)) - 1;
          if (starts.size() == 0) begin
            $error("fft core: a block left that never entered");
          end else begin
            if (cycle - starts[0] != longint'(LATENCY)) begin
              $error("fft core: block latency %0d, expected %0d", cycle - starts[0], LATENCY);
            end
            void'(starts.pop_front());
          end
        end else begin
          out_left <= out_left - 1;
        end
      end
    end
  end

  // INPUT FRAMING
  a_size_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid && in_first |-> (in_log2_size >= SIZE_W'(LOG2_MIN)) && (in_log2_size <= SIZE_W'(LOG2_MAX)))
  else $error("fft core: block size out of range");

  a_block_gapless :
  assert property (@(posedge clk) disable iff (!rst_n) (in_left != 0) |-> in_valid && !in_first)
  else $error("fft core: input block interrupted");

  a_block_starts :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && (in_left == 0) |-> in_first)
  else $error("fft core: pair outside a block");

  // The hint must cover every sample of its block
  logic [LEN_W-1:0] block_length;

  assign block_length = in_first ? bit_length(MAG_W'(in_magnitude)) : hint_length;

  logic [LEN_W-1:0] pair_length;

  assign pair_length = max_length(
      max_length(
          sample_length(in_data[0].re), sample_length(in_data[0].im)
      ),
      max_length(
          sample_length(in_data[1].re), sample_length(in_data[1].im))
  );

  a_hint_bound :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> pair_length <= block_length)
  else $error("fft core: sample larger than the block hint");

  // OUTPUT FRAMING
  a_output_gapless :
  assert property (@(posedge clk) disable iff (!rst_n) (out_left != 0) |-> out_valid && !out_first)
  else $error("fft core: output block interrupted");

  a_output_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid |-> out_last == ((out_first ? (1 << (out_log2_size - 1)) - 1 : out_left - 1) == 0))
  else $error("fft core: last flag misplaced");

  a_exponent_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && out_last |-> (out_block_exponent >= BLOCK_EXP_W'(EXP_MIN))
      && (out_block_exponent <= BLOCK_EXP_W'(9)))
  else $error("fft core: block exponent out of range");

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind ctg_fft_core ctg_fft_core_checker #(
    .LOG2_MIN(LOG2_MIN),
    .LOG2_MAX(LOG2_MAX),
    .LATENCY (LATENCY)
) u_fft_core_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .in_valid          (in_valid),
    .in_first          (in_first),
    .in_log2_size      (in_log2_size),
    .in_magnitude      (in_magnitude),
    .in_data           (in_data),
    .out_valid         (out_valid),
    .out_first         (out_first),
    .out_last          (out_last),
    .out_log2_size     (out_log2_size),
    .out_block_exponent(out_block_exponent)
);
