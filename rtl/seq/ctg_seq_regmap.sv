// Register decode, control fields and read-back of the AXI4-Lite map.
module ctg_seq_regmap
  import ctg_pkg::*;
  import ctg_regs_pkg::*;
  import ctg_seq_pkg::*;
#(
    parameter bit FULL = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // SLAVE
    input  logic                              axil_regs_valid,
    input  ctg_seq_access_t                   axil_regs_access,
    output logic                              regs_axil_done,
    output logic            [AXIL_DATA_W-1:0] regs_axil_rdata,
    output logic            [            1:0] regs_axil_resp,

    // SHADOW SET
    output logic                      regs_shadow_write,
    output logic [SHADOW_INDEX_W-1:0] regs_shadow_index,
    output logic [   AXIL_DATA_W-1:0] regs_shadow_data,
    output logic [        STRB_W-1:0] regs_shadow_strb,
    input  logic [   AXIL_DATA_W-1:0] shadow_regs_rdata,
    input  logic                      shadow_regs_exists,

    // COMMIT AND ABORT
    output logic             regs_apply,
    output logic             regs_abort,
    output logic             regs_run,
    input  logic             commit_apply_request,
    input  logic             commit_pending,
    input  logic [GEN_W-1:0] commit_last_taken,
    input  logic [GEN_W-1:0] commit_committed,
    input  logic             abort_busy,

    // ENGINE STATE
    input logic             tmg_regs_running,
    input logic             tmg_regs_configured,
    input logic [GEN_W-1:0] tmg_regs_engine_gen,
    input logic             adc_in_reset,

    // INTERRUPTS AND ERRORS
    output logic                                        regs_irq_status_clear,
    output logic [        NUM_IRQ-1:0]                  regs_irq_status_mask,
    output logic                                        regs_irq_enable_write,
    output logic [        NUM_IRQ-1:0]                  regs_irq_enable_data,
    output logic                                        regs_err_status_clear,
    output logic [        NUM_ERR-1:0]                  regs_err_status_mask,
    output logic [        NUM_ERR-1:0]                  regs_err_count_clear,
    output logic                                        regs_skipped_clear,
    input  logic [        NUM_IRQ-1:0]                  events_irq_status,
    input  logic [        NUM_IRQ-1:0]                  events_irq_enable,
    input  logic [        NUM_ERR-1:0]                  events_err_status,
    input  logic [        NUM_ERR-1:0][ERR_COUNT_W-1:0] events_err_count,
    input  logic [                3:0]                  events_axi_err_info,
    input  logic [SKIPPED_COUNT_W-1:0]                  events_skipped,

    // FRAME REPORTS
    input logic [             15:0] frames_status,
    input logic [      FRAME_W-1:0] frames_number,
    input logic [       TIME_W-1:0] frames_time,
    input logic [CYCLE_COUNT_W-1:0] frames_acq_cycles,
    input logic [  AXIL_DATA_W-1:0] frames_chirps,
    input logic [      FRAME_W-1:0] frames_start_number,
    input logic [        GEN_W-1:0] frames_start_gen,
    input logic                     frames_active,

    // TABLE PORT
    output logic                   regs_table_addr_write,
    output logic [           23:0] regs_table_addr_data,
    output logic [            2:0] regs_table_addr_strb,
    input  logic [AXIL_DATA_W-1:0] table_regs_addr,
    output logic                   regs_table_access,
    output logic                   regs_table_write,
    output logic [AXIL_DATA_W-1:0] regs_table_wdata,
    input  logic                   table_regs_done,
    input  logic [AXIL_DATA_W-1:0] table_regs_rdata,
    input  logic [            1:0] table_regs_resp,

    // INTERFERENCE HITS
    input logic [NUM_RX-1:0][HITS_W-1:0] ifm_regs_hits,

    // CUBE BUFFERS
    output logic       regs_cube_hold,
    output logic       regs_backend_pause,
    output logic       regs_cube_release,
    output logic [1:0] regs_cube_release_mask,
    input  logic [3:0] cube_regs_status,

    // BACK-END REPORTS
    input logic [             10:0] be_regs_status,
    input logic [CYCLE_COUNT_W-1:0] be_regs_doppler_cycles,
    input logic [CYCLE_COUNT_W-1:0] be_regs_aoa_cycles,
    input logic [CYCLE_COUNT_W-1:0] be_regs_list_cycles,
    input logic [CYCLE_COUNT_W-1:0] be_regs_latency_cycles,
    input logic [      FRAME_W-1:0] be_regs_list_frame,
    input logic [ LIST_COUNT_W-1:0] be_regs_list_count,
    input logic [  OVERWRITE_W-1:0] be_regs_list_overwrites
);

  typedef enum logic [5:0] {
    KIND_NONE,
    KIND_ID,
    KIND_BUILD,
    KIND_CTRL,
    KIND_STATUS,
    KIND_GENERATION,
    KIND_IRQ_STATUS,
    KIND_IRQ_ENABLE,
    KIND_ERR_STATUS,
    KIND_ERR_COUNT,
    KIND_AXI_ERR_INFO,
    KIND_SKIPPED_CHIRPS,
    KIND_FRAME_STATUS,
    KIND_FRAME_NUMBER,
    KIND_FRAME_TIME_LO,
    KIND_FRAME_TIME_HI,
    KIND_START_NUMBER,
    KIND_START_GEN,
    KIND_ACQ_CYCLES,
    KIND_FRAME_CHIRPS,
    KIND_TABLE_ADDR,
    KIND_TABLE_DATA,
    KIND_IFM_HITS,
    KIND_CUBE_RELEASE,
    KIND_CUBE_STATUS,
    KIND_BE_STATUS,
    KIND_DOPPLER_CYCLES,
    KIND_AOA_CYCLES,
    KIND_LIST_CYCLES,
    KIND_LATENCY_CYCLES,
    KIND_LIST_FRAME,
    KIND_LIST_COUNT,
    KIND_LIST_OVERWRITES,
    KIND_SHADOW
  } reg_kind_e;

  localparam logic [AXIL_DATA_W-1:0] BUILD_VALUE = {16'h0000, VERSION_VALUE, 7'h00, FULL};

  function automatic reg_kind_e decode(input logic [AXIL_ADDR_W-3:0] word_address,
                                       input logic shadow_exists);
    logic [AXIL_ADDR_W-1:0] word;
    word = {word_address, 2'b00};
    if (word >= AXIL_ADDR_W'(SHADOW_BASE) && word < AXIL_ADDR_W'(SHADOW_BASE + 4 * SHADOW_WORDS)) begin
      return shadow_exists ? KIND_SHADOW : KIND_NONE;
    end
    if (word == REG_ID) return KIND_ID;
    if (word == REG_BUILD) return KIND_BUILD;
    if (word == REG_CTRL) return KIND_CTRL;
    if (word == REG_STATUS) return KIND_STATUS;
    if (word == REG_GENERATION) return KIND_GENERATION;
    if (word == REG_IRQ_STATUS) return KIND_IRQ_STATUS;
    if (word == REG_IRQ_ENABLE) return KIND_IRQ_ENABLE;
    if (word == REG_ERR_STATUS) return KIND_ERR_STATUS;
    if (word >= REG_ERR_COUNT && word < REG_ERR_COUNT + AXIL_ADDR_W'(4 * NUM_ERR)) begin
      return KIND_ERR_COUNT;
    end
    if (FULL && word == REG_AXI_ERR_INFO) return KIND_AXI_ERR_INFO;
    if (word == REG_SKIPPED_CHIRPS) return KIND_SKIPPED_CHIRPS;
    if (word == REG_FRAME_STATUS) return KIND_FRAME_STATUS;
    if (word == REG_FRAME_NUMBER) return KIND_FRAME_NUMBER;
    if (word == REG_FRAME_TIME_LO) return KIND_FRAME_TIME_LO;
    if (word == REG_FRAME_TIME_HI) return KIND_FRAME_TIME_HI;
    if (word == REG_START_NUMBER) return KIND_START_NUMBER;
    if (word == REG_START_GEN) return KIND_START_GEN;
    if (word == REG_ACQ_CYCLES) return KIND_ACQ_CYCLES;
    if (word == REG_FRAME_CHIRPS) return KIND_FRAME_CHIRPS;
    if (word == REG_TABLE_ADDR) return KIND_TABLE_ADDR;
    if (word == REG_TABLE_DATA) return KIND_TABLE_DATA;
    if (word >= REG_IFM_HITS && word < REG_IFM_HITS + AXIL_ADDR_W'(4 * NUM_RX)) begin
      return KIND_IFM_HITS;
    end
    if (FULL && word == REG_CUBE_RELEASE) return KIND_CUBE_RELEASE;
    if (FULL && word == REG_CUBE_STATUS) return KIND_CUBE_STATUS;
    if (FULL && word == REG_BE_STATUS) return KIND_BE_STATUS;
    if (FULL && word == REG_DOPPLER_CYCLES) return KIND_DOPPLER_CYCLES;
    if (FULL && word == REG_AOA_CYCLES) return KIND_AOA_CYCLES;
    if (FULL && word == REG_LIST_CYCLES) return KIND_LIST_CYCLES;
    if (FULL && word == REG_LATENCY_CYCLES) return KIND_LATENCY_CYCLES;
    if (FULL && word == REG_LIST_FRAME) return KIND_LIST_FRAME;
    if (FULL && word == REG_LIST_COUNT) return KIND_LIST_COUNT;
    if (FULL && word == REG_LIST_OVERWRITES) return KIND_LIST_OVERWRITES;
    return KIND_NONE;
  endfunction

  logic                        done_q;
  logic                        table_wait_q;
  logic      [AXIL_DATA_W-1:0] rdata_q;
  logic      [            1:0] resp_q;
  logic                        run_q;
  logic                        cube_hold_q;
  logic                        backend_pause_q;

  logic      [AXIL_ADDR_W-1:0] address;
  logic      [AXIL_DATA_W-1:0] wdata;
  logic      [     STRB_W-1:0] strb;
  reg_kind_e                   kind;
  logic                        perform;
  logic                        write;
  logic                        read;
  logic      [            3:0] err_index;
  logic      [            3:0] lane;

  assign address = axil_regs_access.addr;
  assign wdata = axil_regs_access.data;
  assign strb = axil_regs_access.strb;
  assign regs_shadow_index = SHADOW_INDEX_W'((address - AXIL_ADDR_W'(SHADOW_BASE)) >> 2);
  assign kind = decode(address[AXIL_ADDR_W-1:2], shadow_regs_exists);
  assign err_index = 4'((address - REG_ERR_COUNT) >> 2);
  assign lane = address[5:2];

  // ACCESS CONTROL
  assign perform = axil_regs_valid && !done_q && !table_wait_q;
  assign write = perform && axil_regs_access.write;
  assign read = perform && !axil_regs_access.write;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= 1'b0;
    end else begin
      done_q <= perform && kind != KIND_TABLE_DATA;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_wait_q <= 1'b0;
    end else if (perform || table_regs_done) begin
      table_wait_q <= perform && kind == KIND_TABLE_DATA;
    end
  end

  assign regs_axil_done  = done_q || table_regs_done;
  assign regs_axil_rdata = table_regs_done ? table_regs_rdata : rdata_q;
  assign regs_axil_resp  = table_regs_done ? table_regs_resp : resp_q;

  // CTRL
  // ABORT clears RUN even when the same write sets it.
  logic ctrl_write;

  assign ctrl_write = write && kind == KIND_CTRL && strb[0];
  assign regs_apply = ctrl_write && wdata[CTRL_APPLY];
  assign regs_abort = ctrl_write && wdata[CTRL_ABORT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else if (ctrl_write) begin
      run_q <= wdata[CTRL_RUN] && !wdata[CTRL_ABORT];
    end
  end

  if (FULL) begin : g_cube_hold
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cube_hold_q     <= 1'b0;
        backend_pause_q <= 1'b0;
      end else if (ctrl_write) begin
        cube_hold_q     <= wdata[CTRL_CUBE_HOLD];
        backend_pause_q <= wdata[CTRL_BACKEND_PAUSE];
      end
    end
  end else begin : g_no_cube_hold
    assign cube_hold_q     = 1'b0;
    assign backend_pause_q = 1'b0;
  end

  assign regs_run              = run_q;
  assign regs_cube_hold        = cube_hold_q;
  assign regs_backend_pause    = backend_pause_q;

  // WRITE STROBES TO THE SUBMODULES
  // Write-1 bits act only where their byte strobe is set.
  assign regs_shadow_write     = write && kind == KIND_SHADOW;
  assign regs_shadow_data      = wdata;
  assign regs_shadow_strb      = strb;

  assign regs_irq_status_clear = write && kind == KIND_IRQ_STATUS;
  assign regs_irq_status_mask  = wdata[NUM_IRQ-1:0] & {NUM_IRQ{strb[0]}};
  assign regs_irq_enable_write = write && kind == KIND_IRQ_ENABLE && strb[0];
  assign regs_irq_enable_data  = wdata[NUM_IRQ-1:0];
  assign regs_err_status_clear = write && kind == KIND_ERR_STATUS;
  assign regs_err_status_mask  = wdata[NUM_ERR-1:0] & {{(NUM_ERR - 8) {strb[1]}}, {8{strb[0]}}};

  for (genvar e = 0; e < NUM_ERR; e++) begin : g_count_clear
    assign regs_err_count_clear[e] = write && kind == KIND_ERR_COUNT && strb != '0
        && err_index == 4'(e);
  end

  assign regs_skipped_clear     = write && kind == KIND_SKIPPED_CHIRPS && strb != '0;

  assign regs_table_addr_write  = write && kind == KIND_TABLE_ADDR;
  assign regs_table_addr_data   = wdata[23:0];
  assign regs_table_addr_strb   = strb[2:0];
  assign regs_table_access      = perform && kind == KIND_TABLE_DATA;
  assign regs_table_write       = axil_regs_access.write;
  assign regs_table_wdata       = wdata;

  assign regs_cube_release      = FULL && write && kind == KIND_CUBE_RELEASE && strb[0];
  assign regs_cube_release_mask = wdata[1:0];

  // READ-BACK
  logic [AXIL_DATA_W-1:0] read_value;
  logic [AXIL_DATA_W-1:0] ctrl_value;
  logic [AXIL_DATA_W-1:0] status_value;
  logic                   engine_up;

  // The engine levels are stale while the ADC domain is in reset, so they read as stopped.
  assign engine_up = !adc_in_reset;

  always_comb begin
    ctrl_value                     = '0;
    ctrl_value[CTRL_RUN]           = run_q;
    ctrl_value[CTRL_APPLY]         = commit_apply_request || commit_pending;
    ctrl_value[CTRL_ABORT]         = abort_busy;
    ctrl_value[CTRL_CUBE_HOLD]     = cube_hold_q;
    ctrl_value[CTRL_BACKEND_PAUSE] = backend_pause_q;
  end

  always_comb begin
    status_value                        = '0;
    status_value[STATUS_RUNNING]        = tmg_regs_running && engine_up;
    status_value[STATUS_COMMIT_PENDING] = commit_pending;
    status_value[STATUS_APPLY_QUEUED]   = commit_apply_request;
    status_value[STATUS_ABORT_BUSY]     = abort_busy;
    status_value[STATUS_CONFIGURED]     = tmg_regs_configured && engine_up;
    status_value[STATUS_FRAME_ACTIVE]   = frames_active;
  end

  always_comb begin
    unique case (kind)
      KIND_ID:              read_value = ID_VALUE;
      KIND_BUILD:           read_value = BUILD_VALUE;
      KIND_CTRL:            read_value = ctrl_value;
      KIND_STATUS:          read_value = status_value;
      KIND_GENERATION: begin
        read_value = {8'h00, tmg_regs_engine_gen, commit_committed, commit_last_taken};
      end
      KIND_IRQ_STATUS:      read_value = AXIL_DATA_W'(events_irq_status);
      KIND_IRQ_ENABLE:      read_value = AXIL_DATA_W'(events_irq_enable);
      KIND_ERR_STATUS:      read_value = AXIL_DATA_W'(events_err_status);
      KIND_ERR_COUNT:       read_value = AXIL_DATA_W'(events_err_count[err_index]);
      KIND_AXI_ERR_INFO:    read_value = AXIL_DATA_W'(events_axi_err_info);
      KIND_SKIPPED_CHIRPS:  read_value = AXIL_DATA_W'(events_skipped);
      KIND_FRAME_STATUS:    read_value = AXIL_DATA_W'(frames_status);
      KIND_FRAME_NUMBER:    read_value = frames_number;
      KIND_FRAME_TIME_LO:   read_value = frames_time[31:0];
      KIND_FRAME_TIME_HI:   read_value = frames_time[63:32];
      KIND_START_NUMBER:    read_value = frames_start_number;
      KIND_START_GEN:       read_value = AXIL_DATA_W'(frames_start_gen);
      KIND_ACQ_CYCLES:      read_value = frames_acq_cycles;
      KIND_FRAME_CHIRPS:    read_value = frames_chirps;
      KIND_TABLE_ADDR:      read_value = table_regs_addr;
      KIND_IFM_HITS:        read_value = AXIL_DATA_W'(ifm_regs_hits[lane]);
      KIND_CUBE_STATUS:     read_value = AXIL_DATA_W'(cube_regs_status);
      KIND_BE_STATUS:       read_value = AXIL_DATA_W'(be_regs_status);
      KIND_DOPPLER_CYCLES:  read_value = be_regs_doppler_cycles;
      KIND_AOA_CYCLES:      read_value = be_regs_aoa_cycles;
      KIND_LIST_CYCLES:     read_value = be_regs_list_cycles;
      KIND_LATENCY_CYCLES:  read_value = be_regs_latency_cycles;
      KIND_LIST_FRAME:      read_value = be_regs_list_frame;
      KIND_LIST_COUNT:      read_value = AXIL_DATA_W'(be_regs_list_count);
      KIND_LIST_OVERWRITES: read_value = AXIL_DATA_W'(be_regs_list_overwrites);
      KIND_SHADOW:          read_value = shadow_regs_rdata;
      default:              read_value = '0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdata_q <= '0;
      resp_q  <= AXI_RESP_OKAY;
    end else if (perform) begin
      rdata_q <= read ? read_value : '0;
      resp_q  <= kind == KIND_NONE ? AXI_RESP_DECERR : AXI_RESP_OKAY;
    end
  end

endmodule
