// Indirect table port toward the range window, the taper and, in the full build, the back-end tables.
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
    input  logic [ AXIL_DATA_W-1:0] regs_table_wdata,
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
    input  logic [ TABLE_WORD_W-1:0] ifm_seq_table_rdata,

    // DOPPLER WINDOW IN CTG_DFFT AND RANGE WEIGHTS IN CTG_CFAR (full build)
    input  logic                      be_tables,
    input  logic                      be_table_busy,
    output logic                      seq_dfft_table_req,
    output logic                      seq_dfft_table_write,
    output logic [  DWIN_INDEX_W-1:0] seq_dfft_table_index,
    output logic [  TABLE_WORD_W-1:0] seq_dfft_table_wdata,
    input  logic                      dfft_seq_busy,
    input  logic                      dfft_seq_table_rvalid,
    input  logic [  TABLE_WORD_W-1:0] dfft_seq_table_rdata,
    output logic                      seq_cfar_table_req,
    output logic                      seq_cfar_table_write,
    output logic [WEIGHT_INDEX_W-1:0] seq_cfar_table_index,
    output logic [  TABLE_WORD_W-1:0] seq_cfar_table_wdata,
    input  logic                      cfar_seq_busy,
    input  logic                      cfar_seq_table_rvalid,
    input  logic [  TABLE_WORD_W-1:0] cfar_seq_table_rdata,

    // ANGLE TABLES IN CTG_AOA (full build)
    input  logic                      aoa_table_busy,
    output logic                      seq_aoa_table_req,
    output logic                      seq_aoa_table_write,
    output logic [  AOA_SELECT_W-1:0] seq_aoa_table_select,
    output logic [   AOA_INDEX_W-1:0] seq_aoa_table_index,
    output logic [    AOA_WORD_W-1:0] seq_aoa_table_wdata,
    input  logic                      aoa_seq_busy,
    input  logic                      aoa_seq_table_rvalid,
    input  logic [    AOA_WORD_W-1:0] aoa_seq_table_rdata
);

  logic [ TABLE_INDEX_W-1:0] index_q;
  logic [TABLE_SELECT_W-1:0] select_q;
  logic                      req_q;
  logic [               2:0] req_owner_q;
  logic                      req_write_q;
  logic [  AOA_SELECT_W-1:0] req_select_q;
  logic                      req_wide_q;
  logic [ TABLE_INDEX_W-1:0] req_index_q;
  logic [   AOA_WORD_W-1:0] req_wdata_q;
  logic                      waiting_q;
  logic                      done_q;
  logic [   AOA_WORD_W-1:0] rdata_q;
  logic [               1:0] resp_q;
  logic                      refused_q;

  logic                      window_hit;
  logic                      taper_hit;
  logic                      dwin_hit;
  logic                      weight_hit;
  logic                      table_hit;
  logic                      angle_hit;
  logic                      wide_word;
  logic [               2:0] owner;
  logic                      owner_busy;
  logic                      issue;
  logic                      read_return;
  logic [   AOA_WORD_W-1:0] read_data;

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
  assign dwin_hit = be_tables && select_q == TABLE_DOPPLER_WINDOW
      && index_q < TABLE_INDEX_W'(DWIN_ENTRIES);
  assign weight_hit = be_tables && select_q == TABLE_CFAR_WEIGHT
      && index_q < TABLE_INDEX_W'(WEIGHT_ENTRIES);
  // Tables 4 to 7 all belong to ctg_aoa. Tables 4 to 6 hold 32-bit words, the rest 16 bits.
  always_comb begin
    unique case (select_q)
      8'(TABLE_CALIBRATION):   angle_hit = index_q < TABLE_INDEX_W'(CALIBRATION_ENTRIES);
      8'(TABLE_STEERING_LOW):  angle_hit = index_q < TABLE_INDEX_W'(STEERING_ENTRIES);
      8'(TABLE_STEERING_HIGH): angle_hit = index_q < TABLE_INDEX_W'(STEERING_ENTRIES);
      8'(TABLE_PHASE_STEP):    angle_hit = index_q < TABLE_INDEX_W'(PHASE_STEP_ENTRIES);
      default:                 angle_hit = 1'b0;
    endcase
    angle_hit = angle_hit && be_tables;
  end

  assign wide_word = select_q >= 8'(TABLE_CALIBRATION) && select_q <= 8'(TABLE_STEERING_HIGH);
  assign table_hit = window_hit || taper_hit || dwin_hit || weight_hit || angle_hit;
  assign owner = angle_hit ? 3'd4 : {1'b0, select_q[1:0]};

  // The back-end tables are also refused while ctg_seq starts or runs a DOPPLER phase, so a
  // request never meets a unit that has just been started.
  always_comb begin
    unique case (owner)
      3'd0:    owner_busy = rfft_seq_busy;
      3'd1:    owner_busy = ifm_seq_busy;
      3'd2:    owner_busy = dfft_seq_busy || be_table_busy;
      3'd3:    owner_busy = cfar_seq_busy || be_table_busy;
      default: owner_busy = aoa_seq_busy || aoa_table_busy;
    endcase
  end

  assign issue = regs_table_access && table_hit && !owner_busy;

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
      req_owner_q <= '0;
      req_write_q <= 1'b0;
      req_select_q <= '0;
      req_wide_q <= 1'b0;
      req_index_q <= '0;
      req_wdata_q <= '0;
    end else if (issue) begin
      req_owner_q <= owner;
      req_write_q <= regs_table_write;
      req_select_q <= select_q[AOA_SELECT_W-1:0];
      req_wide_q <= wide_word;
      req_index_q <= index_q;
      req_wdata_q <= wide_word ? regs_table_wdata : AOA_WORD_W'(regs_table_wdata[TABLE_WORD_W-1:0]);
    end
  end

  assign seq_rfft_table_req = req_q && req_owner_q == 3'd0;
  assign seq_rfft_table_write = req_write_q;
  assign seq_rfft_table_index = req_index_q[WINDOW_INDEX_W-1:0];
  assign seq_rfft_table_wdata = req_wdata_q[TABLE_WORD_W-1:0];
  assign seq_ifm_table_req = req_q && req_owner_q == 3'd1;
  assign seq_ifm_table_write = req_write_q;
  assign seq_ifm_table_index = req_index_q[TAPER_INDEX_W-1:0];
  assign seq_ifm_table_wdata = req_wdata_q[TABLE_WORD_W-1:0];
  assign seq_dfft_table_req = req_q && req_owner_q == 3'd2;
  assign seq_dfft_table_write = req_write_q;
  assign seq_dfft_table_index = req_index_q[DWIN_INDEX_W-1:0];
  assign seq_dfft_table_wdata = req_wdata_q[TABLE_WORD_W-1:0];
  assign seq_cfar_table_req = req_q && req_owner_q == 3'd3;
  assign seq_cfar_table_write = req_write_q;
  assign seq_cfar_table_index = req_index_q[WEIGHT_INDEX_W-1:0];
  assign seq_cfar_table_wdata = req_wdata_q[TABLE_WORD_W-1:0];
  assign seq_aoa_table_req = req_q && req_owner_q == 3'd4;
  assign seq_aoa_table_write = req_write_q;
  assign seq_aoa_table_select = req_select_q;
  assign seq_aoa_table_index = req_index_q;
  assign seq_aoa_table_wdata = req_wdata_q;

  // READ RETURN
  always_comb begin
    unique case (req_owner_q)
      3'd0: begin
        read_return = rfft_seq_table_rvalid;
        read_data   = AOA_WORD_W'(rfft_seq_table_rdata);
      end
      3'd1: begin
        read_return = ifm_seq_table_rvalid;
        read_data   = AOA_WORD_W'(ifm_seq_table_rdata);
      end
      3'd2: begin
        read_return = dfft_seq_table_rvalid;
        read_data   = AOA_WORD_W'(dfft_seq_table_rdata);
      end
      3'd3: begin
        read_return = cfar_seq_table_rvalid;
        read_data   = AOA_WORD_W'(cfar_seq_table_rdata);
      end
      default: begin
        read_return = aoa_seq_table_rvalid;
        read_data   = req_wide_q ? aoa_seq_table_rdata
            : AOA_WORD_W'(aoa_seq_table_rdata[TABLE_WORD_W-1:0]);
      end
    endcase
    read_return = waiting_q && read_return;
  end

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
      refused_q <= regs_table_access && table_hit && owner_busy;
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
