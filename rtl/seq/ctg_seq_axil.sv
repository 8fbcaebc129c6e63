// AXI4-Lite slave that hands the register map one access at a time.
module ctg_seq_axil
  import ctg_pkg::*;
  import ctg_seq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // AXI4-LITE SLAVE
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [     STRB_W-1:0] s_axil_wstrb,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    output logic [            1:0] s_axil_bresp,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,

    // REGISTER MAP
    output logic                              axil_write_pending,
    output logic                              axil_regs_valid,
    output ctg_seq_access_t                   axil_regs_access,
    input  logic                              regs_axil_done,
    input  logic            [AXIL_DATA_W-1:0] regs_axil_rdata,
    input  logic            [            1:0] regs_axil_resp
);

  typedef enum logic [1:0] {
    SLAVE_IDLE       = 2'd0,
    SLAVE_ACCESS     = 2'd1,
    SLAVE_WRITE_RESP = 2'd2,
    SLAVE_READ_RESP  = 2'd3
  } slave_state_e;

  slave_state_e                      state_q;
  logic                              open_q;
  logic                              aw_held_q;
  logic            [AXIL_ADDR_W-1:0] aw_addr_q;
  logic                              w_held_q;
  logic            [AXIL_DATA_W-1:0] w_data_q;
  logic            [     STRB_W-1:0] w_strb_q;
  logic                              ar_held_q;
  logic            [AXIL_ADDR_W-1:0] ar_addr_q;
  ctg_seq_access_t                   access_q;
  logic            [AXIL_DATA_W-1:0] rdata_q;
  logic            [            1:0] resp_q;

  logic                              slave_idle;
  logic                              aw_take;
  logic                              w_take;
  logic                              ar_take;
  logic                              write_issue;
  logic                              read_issue;

  // CHANNEL ACCEPT
  // The port stays closed in the first cycle after reset release. A read is not taken while
  // part of a write is held, so accesses are performed in the order they arrived, and a read
  // and a write that arrive together are performed write first.
  assign slave_idle = state_q == SLAVE_IDLE;
  assign s_axil_awready = open_q && slave_idle && !aw_held_q;
  assign s_axil_wready = open_q && slave_idle && !w_held_q;
  assign s_axil_arready = open_q && slave_idle && !ar_held_q && !aw_held_q && !w_held_q;

  assign aw_take = s_axil_awvalid && s_axil_awready;
  assign w_take = s_axil_wvalid && s_axil_wready;
  assign ar_take = s_axil_arvalid && s_axil_arready;

  assign write_issue = slave_idle && aw_held_q && w_held_q;
  assign read_issue = slave_idle && ar_held_q && !write_issue;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
    end else begin
      open_q <= 1'b1;
    end
  end

  // HOLDING REGISTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held_q <= 1'b0;
    end else if (aw_take || write_issue) begin
      aw_held_q <= aw_take;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_addr_q <= '0;
    end else if (aw_take) begin
      aw_addr_q <= s_axil_awaddr;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_held_q <= 1'b0;
    end else if (w_take || write_issue) begin
      w_held_q <= w_take;
    end
  end

  // The data and strobes load in every cycle the channel is ready, so the value of the
  // handshake cycle is the one kept, and the valid from the SoC loads the held flag alone.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_data_q <= '0;
      w_strb_q <= '0;
    end else if (s_axil_wready) begin
      w_data_q <= s_axil_wdata;
      w_strb_q <= s_axil_wstrb;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_held_q <= 1'b0;
    end else if (ar_take || read_issue) begin
      ar_held_q <= ar_take;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_addr_q <= '0;
    end else if (ar_take) begin
      ar_addr_q <= s_axil_araddr;
    end
  end

  // ACCESS TO THE REGISTER MAP
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_q <= '0;
    end else if (write_issue) begin
      access_q.write <= 1'b1;
      access_q.addr  <= aw_addr_q;
      access_q.data  <= w_data_q;
      access_q.strb  <= w_strb_q;
    end else if (read_issue) begin
      access_q.write <= 1'b0;
      access_q.addr  <= ar_addr_q;
      access_q.data  <= '0;
      access_q.strb  <= '0;
    end
  end

  // A write counts as accepted from its first handshake until it has been performed.
  assign axil_write_pending = aw_held_q || w_held_q || (state_q == SLAVE_ACCESS && access_q.write);
  assign axil_regs_valid = state_q == SLAVE_ACCESS;
  assign axil_regs_access = access_q;

  // STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SLAVE_IDLE;
    end else begin
      unique case (state_q)
        SLAVE_IDLE: begin
          if (write_issue || read_issue) begin
            state_q <= SLAVE_ACCESS;
          end
        end
        SLAVE_ACCESS: begin
          if (regs_axil_done) begin
            state_q <= access_q.write ? SLAVE_WRITE_RESP : SLAVE_READ_RESP;
          end
        end
        SLAVE_WRITE_RESP: begin
          if (s_axil_bready) begin
            state_q <= SLAVE_IDLE;
          end
        end
        SLAVE_READ_RESP: begin
          if (s_axil_rready) begin
            state_q <= SLAVE_IDLE;
          end
        end
        default: begin
          state_q <= SLAVE_IDLE;
        end
      endcase
    end
  end

  // RESPONSE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdata_q <= '0;
      resp_q  <= AXI_RESP_OKAY;
    end else if (axil_regs_valid && regs_axil_done) begin
      rdata_q <= regs_axil_rdata;
      resp_q  <= regs_axil_resp;
    end
  end

  assign s_axil_bvalid = state_q == SLAVE_WRITE_RESP;
  assign s_axil_bresp  = resp_q;
  assign s_axil_rvalid = state_q == SLAVE_READ_RESP;
  assign s_axil_rdata  = rdata_q;
  assign s_axil_rresp  = resp_q;

endmodule
