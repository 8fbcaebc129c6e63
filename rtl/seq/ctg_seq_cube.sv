// Cube buffer ownership and the configuration latched with each buffer (full build).
module ctg_seq_cube
  import ctg_pkg::*;
  import ctg_seq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // FRAMES
    input  logic               frames_cube_start,
    input  logic               frames_cube_start_buffer,
    input  logic               frames_cube_start_parity,
    input  logic               frames_cube_end,
    input  logic               frames_cube_end_buffer,
    input  logic               frames_cube_end_done,
    // Number and generation of the frame that starts, valid with frames_cube_start
    input  logic [FRAME_W-1:0] tmg_cube_frame,
    input  logic [  GEN_W-1:0] tmg_cube_gen,
    output logic [        1:0] cube_frames_held,

    // REGISTER MAP
    input  logic       regs_cube_hold,
    input  logic       regs_cube_release,
    input  logic [1:0] regs_cube_release_mask,
    output logic [3:0] cube_regs_status,

    // BACK END
    input logic [1:0] be_held,
    input logic [1:0] be_release,

    // BANKS
    input  ctg_fe_cfg_t      [1:0] cfg_bank,
    input  ctg_seq_be_bank_t [1:0] be_bank,
    output ctg_cube_cfg_t    [1:0] seq_cube_buffer,
    output ctg_cube_owner_t  [1:0] seq_cube_owner,
    output ctg_be_cfg_t      [1:0] buffer_be_cfg
);

  logic          [1:0]              writing_q;
  logic          [1:0]              kept_q;
  logic          [1:0][FRAME_W-1:0] owner_frame_q;
  logic          [1:0][  GEN_W-1:0] owner_gen_q;
  ctg_cube_cfg_t [1:0]              buffer_cfg_q;
  ctg_be_cfg_t   [1:0]              buffer_be_cfg_q;

  for (genvar b = 0; b < 2; b++) begin : g_buffer
    logic start_here;
    logic end_here;
    logic release_here;

    assign start_here = frames_cube_start && frames_cube_start_buffer == b[0];
    assign end_here = frames_cube_end && frames_cube_end_buffer == b[0];
    assign release_here = (regs_cube_release && regs_cube_release_mask[b]) || !regs_cube_hold;

    // WRITING
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        writing_q[b] <= 1'b0;
      end else if (start_here || end_here) begin
        writing_q[b] <= start_here;
      end
    end

    // FRAME THAT TOOK IT
    // ctg_cube writes a chirp only while the chirp's own frame writes the buffer, so nothing
    // of a dropped frame is written, in whatever order its chirps arrive.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        owner_frame_q[b] <= '0;
        owner_gen_q[b]   <= '0;
      end else if (start_here) begin
        owner_frame_q[b] <= tmg_cube_frame;
        owner_gen_q[b]   <= tmg_cube_gen;
      end
    end

    assign seq_cube_owner[b] = '{
            writing: writing_q[b],
            frame: owner_frame_q[b],
            generation: owner_gen_q[b]
        };

    // KEPT FOR SOFTWARE
    // A release acts on the hold as it stood before the cycle, so one that meets the end of
    // the frame's writes leaves the buffer kept. A frame that goes through the back end is
    // kept once the back end releases it instead.
    logic keep_here;

    assign keep_here = (end_here && frames_cube_end_done && !buffer_be_cfg_q[b].enable)
        || be_release[b];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        kept_q[b] <= 1'b0;
      end else if (keep_here && regs_cube_hold) begin
        kept_q[b] <= 1'b1;
      end else if (release_here) begin
        kept_q[b] <= 1'b0;
      end
    end

    // LATCHED BACK-END PART
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        buffer_cfg_q[b] <= '0;
      end else if (start_here) begin
        buffer_cfg_q[b] <= cfg_bank[frames_cube_start_parity].cube;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        buffer_be_cfg_q[b] <= '0;
      end else if (start_here) begin
        buffer_be_cfg_q[b] <= be_bank[frames_cube_start_parity].cfg;
        buffer_be_cfg_q[b].list_base <= be_bank[frames_cube_start_parity].list_base[b];
      end
    end
  end

  assign cube_frames_held = writing_q | kept_q | be_held;
  assign cube_regs_status = {writing_q, writing_q | kept_q | be_held};
  assign seq_cube_buffer  = buffer_cfg_q;
  assign buffer_be_cfg    = buffer_be_cfg_q;

endmodule
