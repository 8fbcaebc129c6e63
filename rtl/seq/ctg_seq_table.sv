// Indirect table port toward the range window (table 0) and the interference taper (table 1).
module ctg_seq_table
  import ctg_pkg::*;
  import ctg_seq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // REGISTER MAP
    input  logic                    regs_table_addr_write,
    input  logic [            23:0] regs_table_addr_data,
    input  logic [             2:0] regs_table_addr_strb,
    output logic [ AXIL_DATA_W-1:0] table_regs_addr,
    input  logic                    regs_table_access,
    input  logic                    regs_table_write,
    input  logic [TABLE_WORD_W-1:0] regs_table_wdata,
    output logic                    table_regs_done,
    output logic [ AXIL_DATA_W-1:0] table_regs_rdata,
    output logic [             1:0] table_regs_resp,
    output logic                    table_refused,

    // RANGE WINDOW IN CTG_RFFT
    output logic                      seq_rfft_table_req,
    output logic                      seq_rfft_table_write,
    output logic [WINDOW_INDEX_W-1:0] seq_rfft_table_index,
    output logic [  TABLE_WORD_W-1:0] seq_rfft_table_wdata,
    input  logic                      rfft_seq_busy,
    input  logic                      rfft_seq_table_rvalid,
    input  logic [  TABLE_WORD_W-1:0] rfft_seq_table_rdata,

    // TAPER IN CTG_IFM
    output logic                     seq_ifm_table_req,
    output logic                     seq_ifm_table_write,
    output logic [TAPER_INDEX_W-1:0] seq_ifm_table_index,
    output logic [ TABLE_WORD_W-1:0] seq_ifm_table_wdata,
    input  logic                     ifm_seq_busy,
    input  logic                     ifm_seq_table_rvalid,
    input  logic [ TABLE_WORD_W-1:0] ifm_seq_table_rdata
);

  logic [ TABLE_INDEX_W-1:0] index_q;
  logic [TABLE_SELECT_W-1:0] select_q;
  logic                      req_q;
  logic                      req_owner_q;
  logic                      req_write_q;
  logic [WINDOW_INDEX_W-1:0] req_index_q;
  logic [  TABLE_WORD_W-1:0] req_wdata_q;
  logic                      waiting_q;
  logic                      done_q;
  logic [  TABLE_WORD_W-1:0] rdata_q;
  logic [               1:0] resp_q;
  logic                      refused_q;

  logic                      window_hit;
  logic                      taper_hit;
  logic                      owner_busy;
  logic                      issue;
  logic                      read_return;
  logic [  TABLE_WORD_W-1:0] read_data;

  // TABLE_ADDR
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index_q <= '0;
    end else if (regs_table_addr_write && regs_table_addr_strb[1:0] != '0) begin
      index_q[7:0]  <= regs_table_addr_strb[0] ? regs_table_addr_data[7:0] : index_q[7:0];
      index_q[15:8] <= regs_table_addr_strb[1] ? regs_table_addr_data[15:8] : index_q[15:8];
    end else if (issue) begin
      index_q <= index_q + TABLE_INDEX_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_q <= '0;
    end else if (regs_table_addr_write && regs_table_addr_strb[2]) begin
      select_q <= regs_table_addr_data[23:16];
    end
  end

  assign table_regs_addr = {8'h00, select_q, index_q};

  // ACCESS CHECK
  // INDEX stays put on every refused access.
  assign window_hit = select_q == TABLE_RANGE_WINDOW && index_q < TABLE_INDEX_W'(WINDOW_ENTRIES);
  assign taper_hit = select_q == TABLE_IFM_TAPER && index_q < TABLE_INDEX_W'(TAPER_ENTRIES);
  assign owner_busy = window_hit ? rfft_seq_busy : ifm_seq_busy;
  assign issue = regs_table_access && (window_hit || taper_hit) && !owner_busy;

  // REQUEST TO THE OWNER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q <= 1'b0;
    end else begin
      req_q <= issue;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_owner_q <= 1'b0;
      req_write_q <= 1'b0;
      req_index_q <= '0;
      req_wdata_q <= '0;
    end else if (issue) begin
      req_owner_q <= taper_hit;
      req_write_q <= regs_table_write;
      req_index_q <= index_q[WINDOW_INDEX_W-1:0];
      req_wdata_q <= regs_table_wdata;
    end
  end

  assign seq_rfft_table_req = req_q && !req_owner_q;
  assign seq_rfft_table_write = req_write_q;
  assign seq_rfft_table_index = req_index_q;
  assign seq_rfft_table_wdata = req_wdata_q;
  assign seq_ifm_table_req = req_q && req_owner_q;
  assign seq_ifm_table_write = req_write_q;
  assign seq_ifm_table_index = req_index_q[TAPER_INDEX_W-1:0];
  assign seq_ifm_table_wdata = req_wdata_q;

  // READ RETURN
  assign read_return = waiting_q && (req_owner_q ? ifm_seq_table_rvalid : rfft_seq_table_rvalid);
  assign read_data = req_owner_q ? ifm_seq_table_rdata : rfft_seq_table_rdata;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q <= 1'b0;
    end else if (issue || read_return) begin
      waiting_q <= issue && !regs_table_write;
    end
  end

  // RESPONSE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q    <= 1'b0;
      refused_q <= 1'b0;
    end else begin
      done_q    <= (regs_table_access && !(issue && !regs_table_write)) || read_return;
      refused_q <= regs_table_access && (window_hit || taper_hit) && owner_busy;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdata_q <= '0;
      resp_q  <= AXI_RESP_OKAY;
    end else if (read_return) begin
      rdata_q <= read_data;
      resp_q  <= AXI_RESP_OKAY;
    end else if (regs_table_access) begin
      rdata_q <= '0;
      resp_q  <= issue ? AXI_RESP_OKAY : AXI_RESP_SLVERR;
    end
  end

  assign table_regs_done  = done_q;
  assign table_regs_rdata = AXIL_DATA_W'(rdata_q);
  assign table_regs_resp  = resp_q;
  assign table_refused    = refused_q;

endmodule
