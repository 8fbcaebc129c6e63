// Indirect table port toward the range window, the taper and the back-end tables.
module ctg_seq_table
  import ctg_pkg::*;
  import ctg_seq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // REGISTER MAP
    input  logic                   regs_table_addr_write,
    input  logic [           23:0] regs_table_addr_data,
    input  logic [            2:0] regs_table_addr_strb,
    output logic [AXIL_DATA_W-1:0] table_regs_addr,
    input  logic                   regs_table_access,
    input  logic                   regs_table_write,
    input  logic [AXIL_DATA_W-1:0] regs_table_wdata,
    output logic                   table_regs_done,
    output logic [AXIL_DATA_W-1:0] table_regs_rdata,
    output logic [            1:0] table_regs_resp,
    output logic                   table_refused,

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
    input  logic                    aoa_table_busy,
    output logic                    seq_aoa_table_req,
    output logic                    seq_aoa_table_write,
    output logic [AOA_SELECT_W-1:0] seq_aoa_table_select,
    output logic [ AOA_INDEX_W-1:0] seq_aoa_table_index,
    output logic [  AOA_WORD_W-1:0] seq_aoa_table_wdata,
    input  logic                    aoa_seq_busy,
    input  logic                    aoa_seq_table_rvalid,
    input  logic [  AOA_WORD_W-1:0] aoa_seq_table_rdata
);

  typedef enum logic [2:0] {
    OWNER_RFFT = 3'd0,
    OWNER_IFM  = 3'd1,
    OWNER_DFFT = 3'd2,
    OWNER_CFAR = 3'd3,
    OWNER_AOA  = 3'd4
  } owner_e;

  localparam int unsigned OWNERS = 5;

  logic   [ TABLE_INDEX_W-1:0] index_q;
  logic   [TABLE_SELECT_W-1:0] select_q;
  logic                        waiting_q;
  logic                        done_q;
  logic   [    AOA_WORD_W-1:0] rdata_q;
  logic   [               1:0] resp_q;
  logic                        refused_q;

  // Requests, one set of registers per owner
  logic   [        OWNERS-1:0] owner_req_q;
  logic   [        OWNERS-1:0] owner_write_q;
  logic   [WINDOW_INDEX_W-1:0] rfft_index_q;
  logic   [  TABLE_WORD_W-1:0] rfft_wdata_q;
  logic   [ TAPER_INDEX_W-1:0] ifm_index_q;
  logic   [  TABLE_WORD_W-1:0] ifm_wdata_q;
  logic   [  DWIN_INDEX_W-1:0] dfft_index_q;
  logic   [  TABLE_WORD_W-1:0] dfft_wdata_q;
  logic   [WEIGHT_INDEX_W-1:0] cfar_index_q;
  logic   [  TABLE_WORD_W-1:0] cfar_wdata_q;
  logic   [  AOA_SELECT_W-1:0] aoa_select_q;
  logic   [   AOA_INDEX_W-1:0] aoa_index_q;
  logic   [    AOA_WORD_W-1:0] aoa_wdata_q;
  owner_e                      read_owner_q;
  logic                        read_wide_q;

  logic                        window_hit;
  logic                        taper_hit;
  logic                        dwin_hit;
  logic                        weight_hit;
  logic                        table_hit;
  logic                        angle_hit;
  logic                        wide_word;
  owner_e                      owner;
  logic                        owner_busy;
  logic                        aim;
  logic                        issue;
  logic   [        OWNERS-1:0] return_valid_q;
  logic                        read_return;
  logic   [    AOA_WORD_W-1:0] read_data;

  // TABLE_ADDR
  // INDEX steps a cycle after the access, from the registered request, and the next access
  // or address write can only follow the response.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index_q <= '0;
    end else if (regs_table_addr_write && regs_table_addr_strb[1:0] != '0) begin
      index_q[7:0]  <= regs_table_addr_strb[0] ? regs_table_addr_data[7:0] : index_q[7:0];
      index_q[15:8] <= regs_table_addr_strb[1] ? regs_table_addr_data[15:8] : index_q[15:8];
    end else if (owner_req_q != '0) begin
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
  assign owner = angle_hit ? OWNER_AOA : owner_e'({1'b0, select_q[1:0]});

  // The back-end tables are also refused while ctg_seq starts or runs a DOPPLER phase, so a
  // request never meets a unit that has just been started.
  always_comb begin
    unique case (owner)
      OWNER_RFFT: owner_busy = rfft_seq_busy;
      OWNER_IFM:  owner_busy = ifm_seq_busy;
      OWNER_DFFT: owner_busy = dfft_seq_busy || be_table_busy;
      OWNER_CFAR: owner_busy = cfar_seq_busy || be_table_busy;
      default:    owner_busy = aoa_seq_busy || aoa_table_busy;
    endcase
  end

  assign aim   = regs_table_access && table_hit;
  assign issue = aim && !owner_busy;

  // REQUEST TO THE OWNER
  // Every owner has its own request registers, so no flop drives the table ports of two
  // units. Only the request flag and INDEX wait for the owner's busy level. The direction,
  // index and data registers load on every access aimed at the owner, refused or not, so
  // the busy inputs do not select them, and an owner reads them only with a request.
  for (genvar o = 0; o < OWNERS; o++) begin : g_owner
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        owner_req_q[o]   <= 1'b0;
        owner_write_q[o] <= 1'b0;
      end else begin
        owner_req_q[o] <= issue && owner == owner_e'(o);
        if (aim && owner == owner_e'(o)) begin
          owner_write_q[o] <= regs_table_write;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rfft_index_q <= '0;
      rfft_wdata_q <= '0;
    end else if (aim && owner == OWNER_RFFT) begin
      rfft_index_q <= index_q[WINDOW_INDEX_W-1:0];
      rfft_wdata_q <= regs_table_wdata[TABLE_WORD_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ifm_index_q <= '0;
      ifm_wdata_q <= '0;
    end else if (aim && owner == OWNER_IFM) begin
      ifm_index_q <= index_q[TAPER_INDEX_W-1:0];
      ifm_wdata_q <= regs_table_wdata[TABLE_WORD_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dfft_index_q <= '0;
      dfft_wdata_q <= '0;
    end else if (aim && owner == OWNER_DFFT) begin
      dfft_index_q <= index_q[DWIN_INDEX_W-1:0];
      dfft_wdata_q <= regs_table_wdata[TABLE_WORD_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfar_index_q <= '0;
      cfar_wdata_q <= '0;
    end else if (aim && owner == OWNER_CFAR) begin
      cfar_index_q <= index_q[WEIGHT_INDEX_W-1:0];
      cfar_wdata_q <= regs_table_wdata[TABLE_WORD_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aoa_select_q <= '0;
      aoa_index_q  <= '0;
      aoa_wdata_q  <= '0;
    end else if (aim && owner == OWNER_AOA) begin
      aoa_select_q <= select_q[AOA_SELECT_W-1:0];
      aoa_index_q <= index_q;
      aoa_wdata_q <= wide_word ? regs_table_wdata : AOA_WORD_W'(regs_table_wdata[TABLE_WORD_W-1:0]);
    end
  end

  // Owner of the read in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_owner_q <= OWNER_RFFT;
      read_wide_q  <= 1'b0;
    end else if (aim) begin
      read_owner_q <= owner;
      read_wide_q  <= wide_word;
    end
  end

  assign seq_rfft_table_req = owner_req_q[OWNER_RFFT];
  assign seq_rfft_table_write = owner_write_q[OWNER_RFFT];
  assign seq_rfft_table_index = rfft_index_q;
  assign seq_rfft_table_wdata = rfft_wdata_q;
  assign seq_ifm_table_req = owner_req_q[OWNER_IFM];
  assign seq_ifm_table_write = owner_write_q[OWNER_IFM];
  assign seq_ifm_table_index = ifm_index_q;
  assign seq_ifm_table_wdata = ifm_wdata_q;
  assign seq_dfft_table_req = owner_req_q[OWNER_DFFT];
  assign seq_dfft_table_write = owner_write_q[OWNER_DFFT];
  assign seq_dfft_table_index = dfft_index_q;
  assign seq_dfft_table_wdata = dfft_wdata_q;
  assign seq_cfar_table_req = owner_req_q[OWNER_CFAR];
  assign seq_cfar_table_write = owner_write_q[OWNER_CFAR];
  assign seq_cfar_table_index = cfar_index_q;
  assign seq_cfar_table_wdata = cfar_wdata_q;
  assign seq_aoa_table_req = owner_req_q[OWNER_AOA];
  assign seq_aoa_table_write = owner_write_q[OWNER_AOA];
  assign seq_aoa_table_select = aoa_select_q;
  assign seq_aoa_table_index = aoa_index_q;
  assign seq_aoa_table_wdata = aoa_wdata_q;

  // READ RETURN
  // Each owner's answer is registered at the port before it is picked, so an owner's valid
  // loads one flop instead of the response registers. A read answers a cycle later.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      return_valid_q <= '0;
    end else begin
      return_valid_q[OWNER_RFFT] <= rfft_seq_table_rvalid;
      return_valid_q[OWNER_IFM]  <= ifm_seq_table_rvalid;
      return_valid_q[OWNER_DFFT] <= dfft_seq_table_rvalid;
      return_valid_q[OWNER_CFAR] <= cfar_seq_table_rvalid;
      return_valid_q[OWNER_AOA]  <= aoa_seq_table_rvalid;
    end
  end

  // The answers are reset like every other flop of the unit, so the reset state of ctg_seq
  // is complete, which the equivalence proof of its mutant row relies on.
  logic [OWNERS-1:0][AOA_WORD_W-1:0] return_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      return_data_q <= '0;
    end else begin
      return_data_q[OWNER_RFFT] <= AOA_WORD_W'(rfft_seq_table_rdata);
      return_data_q[OWNER_IFM]  <= AOA_WORD_W'(ifm_seq_table_rdata);
      return_data_q[OWNER_DFFT] <= AOA_WORD_W'(dfft_seq_table_rdata);
      return_data_q[OWNER_CFAR] <= AOA_WORD_W'(cfar_seq_table_rdata);
      return_data_q[OWNER_AOA]  <= aoa_seq_table_rdata;
    end
  end

  always_comb begin
    read_return = waiting_q && return_valid_q[read_owner_q];
    read_data   = return_data_q[read_owner_q];
    if (read_owner_q == OWNER_AOA && !read_wide_q) begin
      read_data = AOA_WORD_W'(read_data[TABLE_WORD_W-1:0]);
    end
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
