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

  // ADDRESS COPIES
  // Each group of up to COPY_BITS data bits reads and writes the RAM through its own copy of
  // the addresses and selects its output through its own copy of the read valid. The
  // counters keep their increment on their own, and the copies load the counters' next
  // values, so one flop never drives the RAM tiles, the read mux and the increment of a
  // deep or wide FIFO together.
  localparam int unsigned COPY_BITS = 32;
  localparam int unsigned COPIES = (WIDTH + COPY_BITS - 1) / COPY_BITS;

  logic [ ADDR_W-1:0]             wr_addr_q;
  logic [ ADDR_W-1:0]             rd_addr_q;
  logic [ ADDR_W-1:0]             wr_addr_next;
  logic [ ADDR_W-1:0]             rd_addr_next;
  logic                           read_valid_next;
  logic [ COPIES-1:0][ADDR_W-1:0] wr_addr_copy_q;
  logic [ COPIES-1:0][ADDR_W-1:0] rd_addr_copy_q;
  logic [ COPIES-1:0]             read_valid_copy_q;
  logic [LEVEL_W-1:0]             ram_count_q;
  logic [LEVEL_W-1:0]             level_q;
  logic                           read_valid_q;
  logic                           out_valid_q;
  logic [  WIDTH-1:0]             out_data_q;
  logic [  WIDTH-1:0]             ram_rd_data;

  logic                           push;
  logic                           pop;
  logic                           out_load;
  logic                           read_free;
  logic                           ram_write;
  logic                           ram_read;
  logic                           bypass;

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
      .READ_LATENCY(1),
      .ADDR_COPIES(COPIES)
  ) u_ram (
      .clk(clk),
      .wr_en(ram_write),
      .wr_addr(wr_addr_copy_q),
      .wr_data(in_data),
      .rd_en(ram_read),
      .rd_addr(rd_addr_copy_q),
      .rd_data(ram_rd_data)
  );

  // POINTERS AND COUNTS
  always_comb begin
    wr_addr_next = wr_addr_q;
    if (clear) begin
      wr_addr_next = '0;
    end else if (ram_write) begin
      wr_addr_next = (wr_addr_q == ADDR_W'(DEPTH - 1)) ? '0 : wr_addr_q + 1'b1;
    end
  end

  always_comb begin
    rd_addr_next = rd_addr_q;
    if (clear) begin
      rd_addr_next = '0;
    end else if (ram_read) begin
      rd_addr_next = (rd_addr_q == ADDR_W'(DEPTH - 1)) ? '0 : rd_addr_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_addr_q <= '0;
      rd_addr_q <= '0;
    end else begin
      wr_addr_q <= wr_addr_next;
      rd_addr_q <= rd_addr_next;
    end
  end

  for (genvar c = 0; c < COPIES; c++) begin : g_copy
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wr_addr_copy_q[c]    <= '0;
        rd_addr_copy_q[c]    <= '0;
        read_valid_copy_q[c] <= 1'b0;
      end else begin
        wr_addr_copy_q[c]    <= wr_addr_next;
        rd_addr_copy_q[c]    <= rd_addr_next;
        read_valid_copy_q[c] <= read_valid_next;
      end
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
  always_comb begin
    read_valid_next = read_valid_q;
    if (clear) begin
      read_valid_next = 1'b0;
    end else if (read_free) begin
      read_valid_next = ram_read;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= read_valid_next;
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

  for (genvar c = 0; c < COPIES; c++) begin : g_out_copy
    localparam int unsigned LOW = c * COPY_BITS;
    localparam int unsigned BITS = (WIDTH - LOW < COPY_BITS) ? WIDTH - LOW : COPY_BITS;

    always_ff @(posedge clk) begin
      if (out_load && (read_valid_q || bypass)) begin
        out_data_q[LOW+:BITS] <= read_valid_copy_q[c] ? ram_rd_data[LOW+:BITS] : in_data[LOW+:BITS];
      end
    end
  end

  assign out_valid = out_valid_q;
  assign out_data  = out_data_q;
  assign level     = level_q;

endmodule
