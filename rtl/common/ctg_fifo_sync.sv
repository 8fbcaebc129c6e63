// Synchronous first-word-fall-through FIFO with a registered output.
module ctg_fifo_sync #(
    parameter  int unsigned WIDTH   = 32,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned LEVEL_W = $clog2(DEPTH + 1),
    localparam int unsigned ADDR_W  = $clog2(DEPTH)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               clear,
    input  logic               in_valid,
    output logic               in_ready,
    input  logic [  WIDTH-1:0] in_data,
    output logic               out_valid,
    input  logic               out_ready,
    output logic [  WIDTH-1:0] out_data,
    output logic [LEVEL_W-1:0] level
);

  // Words pass through the RAM, its output (the read stage) and the output register. The
  // level counts all three, so the FIFO holds exactly DEPTH words.

  logic [ ADDR_W-1:0] wr_addr_q;
  logic [ ADDR_W-1:0] rd_addr_q;
  logic [LEVEL_W-1:0] ram_count_q;
  logic [LEVEL_W-1:0] level_q;
  logic               read_valid_q;
  logic               out_valid_q;
  logic [  WIDTH-1:0] out_data_q;
  logic [  WIDTH-1:0] ram_rd_data;

  logic               push;
  logic               pop;
  logic               out_load;
  logic               read_free;
  logic               ram_write;
  logic               ram_read;
  logic               bypass;

  if (DEPTH < 2) begin : g_bad_depth
    $error("ctg_fifo_sync: DEPTH must be at least 2");
  end

  // HANDSHAKE
  assign in_ready  = !clear && (level_q != LEVEL_W'(DEPTH));
  assign push      = in_valid && in_ready;
  assign pop       = out_valid_q && out_ready;

  // STAGE CONTROL
  assign out_load  = !out_valid_q || out_ready;
  assign bypass    = push && (ram_count_q == '0) && !read_valid_q && out_load;
  assign ram_write = push && !bypass;
  assign read_free = !read_valid_q || out_load;
  assign ram_read  = (ram_count_q != '0) && read_free && !clear;

  // STORAGE
  ctg_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .READ_LATENCY(1)
  ) u_ram (
      .clk(clk),
      .wr_en(ram_write),
      .wr_addr(wr_addr_q),
      .wr_data(in_data),
      .rd_en(ram_read),
      .rd_addr(rd_addr_q),
      .rd_data(ram_rd_data)
  );

  // POINTERS AND COUNTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_addr_q <= '0;
    end else if (clear) begin
      wr_addr_q <= '0;
    end else if (ram_write) begin
      wr_addr_q <= (wr_addr_q == ADDR_W'(DEPTH - 1)) ? '0 : wr_addr_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_addr_q <= '0;
    end else if (clear) begin
      rd_addr_q <= '0;
    end else if (ram_read) begin
      rd_addr_q <= (rd_addr_q == ADDR_W'(DEPTH - 1)) ? '0 : rd_addr_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_count_q <= '0;
    end else if (clear) begin
      ram_count_q <= '0;
    end else if (ram_write != ram_read) begin
      ram_count_q <= ram_write ? ram_count_q + 1'b1 : ram_count_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_q <= '0;
    end else if (clear) begin
      level_q <= '0;
    end else if (push != pop) begin
      level_q <= push ? level_q + 1'b1 : level_q - 1'b1;
    end
  end

  // READ STAGE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else if (clear) begin
      read_valid_q <= 1'b0;
    end else if (read_free) begin
      read_valid_q <= ram_read;
    end
  end

  // OUTPUT REGISTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (clear) begin
      out_valid_q <= 1'b0;
    end else if (out_load) begin
      out_valid_q <= read_valid_q || bypass;
    end
  end

  always_ff @(posedge clk) begin
    if (out_load && (read_valid_q || bypass)) begin
      out_data_q <= read_valid_q ? ram_rd_data : in_data;
    end
  end

  assign out_valid = out_valid_q;
  assign out_data  = out_data_q;
  assign level     = level_q;

endmodule
