// Types shared by the ctg_cube modules.
package ctg_cube_pkg;

  import ctg_pkg::*;

  // SIZES
  localparam int unsigned BUFFER_RECORDS = 1024;  // 64 KB of records
  localparam int unsigned FE_BACKLOG_RECORDS = 64;  // above this, no new read requests
  localparam int unsigned OUTSTANDING_MAX = 64;  // front-end write bursts in flight
  localparam int unsigned BE_OUTSTANDING_MAX = 64;  // back-end write bursts in flight per client
  localparam int unsigned READ_OUTSTANDING_MAX = 16;
  localparam int unsigned READ_COUNT_W = $clog2(READ_OUTSTANDING_MAX + 1);
  localparam int unsigned BURST_BEATS_MAX = 8;
  localparam int unsigned ORDER_DEPTH = 4;  // granted bursts whose data is still to go
  localparam int unsigned INDEX_W = 21;  // record index (p S + t) Nc + k
  localparam int unsigned OUTSTANDING_W = 8;  // per-client outstanding bursts
  localparam int unsigned NUM_CLIENTS = 4;
  localparam int unsigned RECORD_SHIFT = 6;  // 64-byte records
  localparam int unsigned BEAT_BYTES = AXI_DATA_W / 8;

  // AXI encodings
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [3:0] AXI_CACHE_MODIFIABLE = 4'b0011;
  localparam logic [2:0] AXI_SIZE_BYTE = 3'd0;
  localparam logic [2:0] AXI_SIZE_BEAT = 3'd5;
  localparam logic [7:0] AXI_LEN_RECORD = 8'd1;
  localparam logic [7:0] AXI_LEN_SINGLE = 8'd0;
  localparam int unsigned PAGE_BEATS = 128;  // 4 KB of 32-byte beats

  // One record in the write buffer
  typedef struct packed {
    logic [RECORD_W-1:0] data;
    logic [7:0]          exponents;
    logic [INDEX_W-1:0]  index;
    logic                buffer;      // 1 for cube buffer B
    logic                frame_last;  // last record of the frame
  } ctg_cube_entry_t;

  // Tag kept per front-end write burst until its response
  typedef struct packed {
    logic buffer;
    logic frame_last;
  } ctg_cube_tag_t;

  // Write address channel entry
  typedef struct packed {
    ctg_client_e           client;
    logic [AXI_ADDR_W-1:0] addr;
    logic [7:0]            len;
    logic [2:0]            size;
    ctg_cube_tag_t         tag;
  } ctg_cube_aw_t;

  // Write data channel entry
  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } ctg_cube_w_t;

  // Read burst on its way to the address channel
  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic [2:0]            len;
  } ctg_cube_ar_t;

endpackage
