// Window table in two copies, so a transform reads entries n and n + N/2 in one cycle.
module ctg_window_table #(
    parameter int unsigned DEPTH   = 1024,
    parameter int unsigned WIDTH   = 16,
    parameter int unsigned INDEX_W = $clog2(DEPTH)
) (
    input  logic                          clk,
    input  logic                          rst_n,
    // TABLE PORT
    input  logic                          table_req,
    input  logic                          table_write,
    input  logic [INDEX_W-1:0]            table_index,
    input  logic [  WIDTH-1:0]            table_wdata,
    output logic                          table_rvalid,
    output logic [  WIDTH-1:0]            table_rdata,
    // TRANSFORM READ
    input  logic                          read_valid,
    input  logic [INDEX_W-1:0]            read_index_low,
    input  logic [INDEX_W-1:0]            read_index_high,
    output logic [        1:0][WIDTH-1:0] read_data,        // 3 cycles on
    output logic                          table_collision   // for the bound checkers
);

  logic                            write_entry;
  logic                            read_entry;
  logic [        2:0]              read_entry_q;
  logic [        1:0][  WIDTH-1:0] copy_data;
  logic [        1:0][  WIDTH-1:0] window_q;
  logic [  WIDTH-1:0]              table_rdata_q;
  logic [INDEX_W-1:0]              low_address;

  // One write stage per copy. Index and data load in every cycle, so the request reaches
  // only the two write enables.
  (* keep *)logic [        1:0]              write_q;
  (* keep *)logic [        1:0][INDEX_W-1:0] write_index_q;
  (* keep *)logic [        1:0][  WIDTH-1:0] write_data_q;

  assign write_entry     = table_req && table_write;
  assign read_entry      = table_req && !table_write;
  assign table_collision = read_entry && read_valid;
  assign low_address     = read_valid ? read_index_low : table_index;

  // WRITE STAGE
  // A write lands one cycle after its request. The transform reads the table from the third
  // cycle after busy rises, and a request comes no later than the cycle after that, so the
  // transform still sees it. A table read in the next cycle would return the old word, and
  // ctg_seq never issues one there.
  for (genvar copy = 0; copy < 2; copy++) begin : g_write
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_q[copy] <= 1'b0;
      end else begin
        write_q[copy] <= write_entry;
      end
    end

    always_ff @(posedge clk) begin
      write_index_q[copy] <= table_index;
      write_data_q[copy]  <= table_wdata;
    end
  end

  // COPIES
  ctg_ram_1r1w #(
      .WIDTH       (WIDTH),
      .DEPTH       (DEPTH),
      .READ_LATENCY(2)
  ) u_low_copy (
      .clk    (clk),
      .wr_en  (write_q[0]),
      .wr_addr(write_index_q[0]),
      .wr_data(write_data_q[0]),
      .rd_en  (read_valid || read_entry),
      .rd_addr(low_address),
      .rd_data(copy_data[0])
  );

  ctg_ram_1r1w #(
      .WIDTH       (WIDTH),
      .DEPTH       (DEPTH),
      .READ_LATENCY(2)
  ) u_high_copy (
      .clk    (clk),
      .wr_en  (write_q[1]),
      .wr_addr(write_index_q[1]),
      .wr_data(write_data_q[1]),
      .rd_en  (read_valid),
      .rd_addr(read_index_high),
      .rd_data(copy_data[1])
  );

  // TRANSFORM READ
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_q <= '0;
    end else begin
      window_q <= copy_data;
    end
  end

  assign read_data = window_q;

  // TABLE READ
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_entry_q <= '0;
    end else begin
      read_entry_q <= {read_entry_q[1:0], read_entry};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_rdata_q <= '0;
    end else if (read_entry_q[1]) begin
      table_rdata_q <= copy_data[0];
    end
  end

  assign table_rvalid = read_entry_q[2];
  assign table_rdata  = table_rdata_q;

endmodule
