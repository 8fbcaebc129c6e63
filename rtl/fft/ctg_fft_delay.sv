// Fixed delay line of the FFT pipeline, in flops when short and in a RAM when long.
module ctg_fft_delay #(
    parameter int unsigned WIDTH    = 32,
    parameter int unsigned DELAY    = 1,
    parameter int unsigned FLOP_MAX = 8
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] in_data,
    output logic [WIDTH-1:0] out_data
);

  if (DELAY == 0) begin : g_wire
    assign out_data = in_data;

  end else if (DELAY <= FLOP_MAX) begin : g_flops
    logic [WIDTH-1:0] line_q[DELAY];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int unsigned i = 0; i < DELAY; i++) begin
          line_q[i] <= '0;
        end
      end else begin
        line_q[0] <= in_data;
        for (int unsigned i = 1; i < DELAY; i++) begin
          line_q[i] <= line_q[i-1];
        end
      end
    end

    assign out_data = line_q[DELAY-1];

  end else begin : g_ram
    // The RAM holds DELAY - 1 words and is read one entry ahead of the write pointer, so
    // a read never meets the write of the same address. Its two-cycle read adds the rest.
    localparam int unsigned DEPTH = DELAY - 1;
    localparam int unsigned ADDR_W = $clog2(DEPTH);
    localparam int unsigned COUNT_W = $clog2(DELAY + 1);

    logic [ ADDR_W-1:0] write_addr_q;
    logic [ ADDR_W-1:0] read_addr;
    logic [COUNT_W-1:0] fill_q;
    logic               primed;
    logic [  WIDTH-1:0] ram_rd_data;

    assign read_addr = (write_addr_q == ADDR_W'(DEPTH - 1)) ? '0 : write_addr_q + 1'b1;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_addr_q <= '0;
      end else begin
        write_addr_q <= read_addr;
      end
    end

    // Words read before the line has been written once since reset are masked to zero,
    // which also clears the valid flag they carry.
    assign primed = (fill_q == COUNT_W'(DELAY));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fill_q <= '0;
      end else if (!primed) begin
        fill_q <= fill_q + 1'b1;
      end
    end

    ctg_ram_1r1w #(
        .WIDTH       (WIDTH),
        .DEPTH       (DEPTH),
        .READ_LATENCY(2)
    ) u_ram (
        .clk    (clk),
        .wr_en  (1'b1),
        .wr_addr(write_addr_q),
        .wr_data(in_data),
        .rd_en  (1'b1),
        .rd_addr(read_addr),
        .rd_data(ram_rd_data)
    );

    assign out_data = primed ? ram_rd_data : '0;
  end

endmodule
