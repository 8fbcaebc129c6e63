// Builds stream packets of compressed records in the packet buffer.
module ctg_out_packer
  import ctg_pkg::*;
#(
    parameter  int unsigned BUFFER_BEATS = 2048,
    localparam int unsigned ADDR_W       = $clog2(BUFFER_BEATS),
    localparam int unsigned PTR_W        = ADDR_W + 1
) (
    input logic clk,
    input logic rst_n,
    // Only the stream and range fields of the banks are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input ctg_fe_cfg_t cfg_bank0,
    input ctg_fe_cfg_t cfg_bank1,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic bfp_out_chirp_valid,
    output logic bfp_out_chirp_ready,
    input ctg_chirp_t bfp_out_chirp,
    input logic bfp_out_record_valid,
    output logic bfp_out_record_ready,
    // Records are counted here, so their flags and pair index only reach the checker.
    /* verilator lint_off UNUSEDSIGNAL */
    input ctg_record_t bfp_out_record,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic packer_buffer_wr_en,
    output logic [ADDR_W-1:0] packer_buffer_wr_addr,
    output logic [AXIS_DATA_W-1:0] packer_buffer_wr_data,
    output logic [PTR_W-1:0] packer_sender_commit,  // beats committed, as a wrapping count
    input logic [PTR_W-1:0] sender_packer_read,  // beats read out, as a wrapping count
    output logic packer_idle
);

  localparam int unsigned BEAT_BYTES = AXIS_DATA_W / 8;
  localparam int unsigned HEADER_BEATS = 3;
  localparam int unsigned HEADER_BYTES = HEADER_BEATS * BEAT_BYTES;
  localparam int unsigned RECORD_BEATS = RECORD_BYTES / BEAT_BYTES;
  localparam int unsigned BEAT_W = $clog2(RECORD_BEATS);
  localparam int unsigned PAIRS_MAX = 64;
  localparam int unsigned PAIRS_W = 7;
  localparam int unsigned INDEX_W = $clog2(PAIRS_MAX);
  localparam int unsigned LENGTH_W = 9;  // a packet is at most 263 beats
  localparam int unsigned LEFT_W = COUNT_W - 1;
  localparam logic [7:0] HEADER_VERSION = 8'd1;

  typedef enum logic [2:0] {
    PACK_CHIRP,
    PACK_BANK,
    PACK_PLAN,
    PACK_ROOM,
    PACK_RECORD,
    PACK_EXPONENT,
    PACK_HEADER,
    PACK_COMMIT
  } pack_state_e;

  typedef logic [BEAT_BYTES-1:0][7:0] beat_t;

  pack_state_e                state_q;
  pack_state_e                state_next;

  // Chirp fields, taken with the status
  ctg_chirp_t                 chirp_q;
  /* verilator lint_off UNUSEDSIGNAL */
  ctg_fe_cfg_t                bank;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [        47:0] mac_dst_q;
  logic        [        47:0] mac_src_q;
  logic        [        15:0] ethertype_q;
  logic        [ PAIRS_W-1:0] packet_pairs_q;
  logic        [ COUNT_W-1:0] bin_count_q;

  // Packet plan
  logic        [  LEFT_W-1:0] pairs_left_q;
  logic        [ COUNT_W-1:0] packet_bin_q;
  logic        [         7:0] packet_index_q;
  logic                       first_packet_q;
  logic        [ PAIRS_W-1:0] pairs_q;
  logic        [         2:0] exponent_beats_q;
  logic        [LENGTH_W-1:0] length_q;
  logic                       last_packet_q;
  logic        [ PAIRS_W-1:0] plan_pairs;
  logic        [         2:0] plan_exponent_beats;

  // Fill
  localparam int unsigned EXPONENT_GROUPS = PAIRS_MAX / BEAT_BYTES;
  localparam int unsigned GROUP_SHIFT = $clog2(BEAT_BYTES);

  logic  [        INDEX_W-1:0]      record_index_q;
  logic  [         BEAT_W-1:0]      beat_q;
  logic  [         ADDR_W-1:0]      write_offset;
  logic  [         ADDR_W-1:0]      write_addr;
  logic  [      PAIRS_MAX-1:0][7:0] exponent_bytes_q;
  logic  [EXPONENT_GROUPS-1:0][7:0] exponent_copy_q;
  logic  [          PTR_W-1:0]      commit_q;
  logic  [          PTR_W-1:0]      used;
  logic                             room;
  logic                             chirp_take;
  logic                             record_take;
  logic                             record_done;
  logic                             exponent_done;
  logic                             header_done;

  // Buffer write port
  logic                             write_en;
  logic  [    AXIS_DATA_W-1:0]      write_data;
  logic                             ram_wr_en_q;
  logic  [         ADDR_W-1:0]      ram_wr_addr_q;
  logic  [    AXIS_DATA_W-1:0]      ram_wr_data_q;

  logic  [   HEADER_BYTES-1:0][7:0] header;
  beat_t                            record_beat;
  beat_t                            exponent_beat;
  beat_t                            header_beat;
  logic  [                7:0]      flags;

  // HANDSHAKES
  assign bfp_out_chirp_ready = (state_q == PACK_CHIRP);
  assign chirp_take = bfp_out_chirp_valid && bfp_out_chirp_ready;
  assign bfp_out_record_ready = (state_q == PACK_RECORD) && (beat_q == BEAT_W'(RECORD_BEATS - 1));
  assign record_take = bfp_out_record_valid && bfp_out_record_ready;

  // STATE
  assign record_done = record_take && (record_index_q == INDEX_W'(pairs_q - 1'b1));
  assign exponent_done = (state_q == PACK_EXPONENT) && (beat_q == BEAT_W'(exponent_beats_q - 1'b1));
  assign header_done = (state_q == PACK_HEADER) && (beat_q == BEAT_W'(HEADER_BEATS - 1));

  always_comb begin
    state_next = state_q;
    case (state_q)
      PACK_CHIRP:    if (chirp_take) state_next = PACK_BANK;
      PACK_BANK:     state_next = PACK_PLAN;
      PACK_PLAN:     state_next = PACK_ROOM;
      PACK_ROOM:     if (room) state_next = PACK_RECORD;
      PACK_RECORD:   if (record_done) state_next = PACK_EXPONENT;
      PACK_EXPONENT: if (exponent_done) state_next = PACK_HEADER;
      PACK_HEADER:   if (header_done) state_next = PACK_COMMIT;
      PACK_COMMIT:   state_next = last_packet_q ? PACK_CHIRP : PACK_PLAN;
      default:       state_next = PACK_CHIRP;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= PACK_CHIRP;
    end else begin
      state_q <= state_next;
    end
  end

  // CHIRP FIELDS
  // The status loads in every cycle the packer waits for it, so the value of the take is
  // kept and the valid from ctg_bfp loads only the state. The bank is read a cycle later,
  // selected by the registered generation. ctg_seq does not rewrite a bank while a chirp of
  // its parity is still to be reported, so the bank holds through that cycle.
  assign bank = chirp_q.desc.generation[0] ? cfg_bank1 : cfg_bank0;

  always_ff @(posedge clk) begin
    if (state_q == PACK_CHIRP) begin
      chirp_q <= bfp_out_chirp;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == PACK_BANK) begin
      mac_dst_q   <= bank.out.mac_dst;
      mac_src_q   <= bank.out.mac_src;
      ethertype_q <= bank.out.ethertype;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packet_pairs_q <= '0;
      bin_count_q    <= '0;
    end else if (state_q == PACK_BANK) begin
      packet_pairs_q <= bank.out.packet_pairs;
      bin_count_q    <= bank.rfft.bin_count;
    end
  end

  // PACKET PLAN
  assign plan_pairs          = (pairs_left_q < LEFT_W'(packet_pairs_q)) ? PAIRS_W'(pairs_left_q)
                                                                        : packet_pairs_q;
  assign plan_exponent_beats = 3'((plan_pairs + PAIRS_W'(BEAT_BYTES - 1)) >> 4);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pairs_q          <= '0;
      exponent_beats_q <= '0;
      length_q         <= '0;
      last_packet_q    <= 1'b0;
    end else if (state_q == PACK_PLAN) begin
      pairs_q <= plan_pairs;
      exponent_beats_q <= plan_exponent_beats;
      length_q <= LENGTH_W'(HEADER_BEATS) + LENGTH_W'(plan_exponent_beats) + {plan_pairs, 2'b00};
      last_packet_q <= (pairs_left_q <= LEFT_W'(packet_pairs_q));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pairs_left_q   <= '0;
      packet_bin_q   <= '0;
      packet_index_q <= '0;
      first_packet_q <= 1'b0;
    end else if (state_q == PACK_BANK) begin
      pairs_left_q   <= bank.rfft.bin_count[COUNT_W-1:1];
      packet_bin_q   <= COUNT_W'(bank.rfft.first_bin);
      packet_index_q <= '0;
      first_packet_q <= 1'b1;
    end else if (state_q == PACK_COMMIT) begin
      pairs_left_q   <= pairs_left_q - LEFT_W'(pairs_q);
      packet_bin_q   <= packet_bin_q + COUNT_W'({pairs_q, 1'b0});
      packet_index_q <= packet_index_q + 1'b1;
      first_packet_q <= 1'b0;
    end
  end

  // ROOM
  // The whole packet is reserved before its first record is taken.
  assign used = commit_q - sender_packer_read;
  assign room = (used + PTR_W'(length_q)) <= PTR_W'(BUFFER_BEATS);

  // FILL COUNTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
    end else if (state_q != state_next) begin
      beat_q <= '0;
    end else if (write_en) begin
      beat_q <= beat_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_index_q <= '0;
    end else if (state_q == PACK_PLAN) begin
      record_index_q <= '0;
    end else if (record_take) begin
      record_index_q <= record_index_q + 1'b1;
    end
  end

  // The write address is formed from the counters and the packet's place in the buffer, so
  // it does not step with the record valid. Records follow the header and exponent beats,
  // four beats each.
  always_comb begin
    write_offset = ADDR_W'(beat_q);
    case (state_q)
      PACK_RECORD: begin
        write_offset = ADDR_W'(HEADER_BEATS) + ADDR_W'(exponent_beats_q)
            + ADDR_W'({record_index_q, beat_q});
      end
      PACK_EXPONENT: begin
        write_offset = ADDR_W'(HEADER_BEATS) + ADDR_W'(beat_q);
      end
      default: ;
    endcase
  end

  assign write_addr = commit_q[ADDR_W-1:0] + write_offset;

  // EXPONENT BYTES
  // Cleared for every packet, so the bytes past the last record are the zero padding.
  // A record is held from its first beat to its take, which comes in the first cycle of
  // beat 3, so the byte is written in that cycle from copies of the port loaded a cycle
  // earlier. The record valid and the exponent port then reach no byte enable, and each
  // copy feeds one exponent beat of bytes.
  for (genvar g = 0; g < EXPONENT_GROUPS; g++) begin : g_exponent_copy
    (* keep *)
    always_ff @(posedge clk) begin
      exponent_copy_q[g] <= bfp_out_record.exponents;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == PACK_PLAN) begin
      exponent_bytes_q <= '0;
    end else if (bfp_out_record_ready) begin
      exponent_bytes_q[record_index_q] <= exponent_copy_q[record_index_q[INDEX_W-1:GROUP_SHIFT]];
    end
  end

  // HEADER
  assign flags = {
    chirp_q.samples_lost,
    chirp_q.desc.frame_overrun,
    chirp_q.desc.last_of_frame,
    chirp_q.desc.first_of_frame,
    last_packet_q,
    first_packet_q,
    chirp_q.ifm_hit,
    chirp_q.chirp_overrun
  };

  // Multi-byte fields go out in network order, so byte 0 holds the most significant byte.
  always_comb begin
    header = '0;
    for (int b = 0; b < 6; b++) begin
      header[b]   = mac_dst_q[8*(5-b)+:8];
      header[6+b] = mac_src_q[8*(5-b)+:8];
    end
    header[12] = ethertype_q[15:8];
    header[13] = ethertype_q[7:0];
    header[14] = HEADER_VERSION;
    header[15] = flags;
    for (int b = 0; b < 4; b++) begin
      header[16+b] = chirp_q.desc.frame[8*(3-b)+:8];
    end
    header[21] = chirp_q.desc.loop;
    header[22] = 8'(chirp_q.desc.slot);
    header[23] = 8'(chirp_q.desc.profile);
    for (int b = 0; b < 8; b++) begin
      header[24+b] = chirp_q.desc.timestamp[8*(7-b)+:8];
    end
    header[32] = 8'(packet_bin_q >> 8);
    header[33] = packet_bin_q[7:0];
    header[35] = {pairs_q, 1'b0};
    header[36] = chirp_q.desc.generation;
    header[37] = packet_index_q;
    header[38] = 8'(bin_count_q >> 8);
    header[39] = bin_count_q[7:0];
    header[40] = 8'(chirp_q.no_buffer);
  end

  // BUFFER WRITES
  assign record_beat   = bfp_out_record.data[AXIS_DATA_W*beat_q+:AXIS_DATA_W];
  assign exponent_beat = exponent_bytes_q[BEAT_BYTES*beat_q+:BEAT_BYTES];
  assign header_beat   = header[BEAT_BYTES*beat_q+:BEAT_BYTES];

  always_comb begin
    write_en   = 1'b0;
    write_data = header_beat;
    case (state_q)
      PACK_RECORD: begin
        write_en   = bfp_out_record_valid;
        write_data = record_beat;
      end
      PACK_EXPONENT: begin
        write_en   = 1'b1;
        write_data = exponent_beat;
      end
      PACK_HEADER: begin
        write_en = 1'b1;
      end
      default: ;
    endcase
  end

  // The buffer inputs are registered here and again on the falling edge in ctg_out, which
  // keeps the write edge. The commit follows the last header write by a cycle, so the sender
  // never reads a beat still on its way. Address and data load in every cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_wr_en_q <= 1'b0;
    end else begin
      ram_wr_en_q <= write_en;
    end
  end

  always_ff @(posedge clk) begin
    ram_wr_addr_q <= write_addr;
    ram_wr_data_q <= write_data;
  end

  // COMMIT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_q <= '0;
    end else if (state_q == PACK_COMMIT) begin
      commit_q <= commit_q + PTR_W'(length_q);
    end
  end

  assign packer_buffer_wr_en   = ram_wr_en_q;
  assign packer_buffer_wr_addr = ram_wr_addr_q;
  assign packer_buffer_wr_data = ram_wr_data_q;
  assign packer_sender_commit  = commit_q;
  assign packer_idle           = (state_q == PACK_CHIRP);

endmodule
