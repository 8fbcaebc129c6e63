// Types shared by the submodules of the range FFT unit.
package ctg_rfft_pkg;

  import ctg_pkg::*;

  localparam int unsigned SAMPLE_INDEX_W = LOG2_FFT_N_MAX;
  localparam int unsigned BEAT_COUNT_W = LOG2_FFT_N_MAX + 1;  // saturates at 1,025
  localparam int unsigned HINT_W = SAMPLE_W - 1;
  localparam int unsigned LOG2_FFT_MIN = 7;
  localparam int unsigned WINDOW_W = 16;
  localparam int unsigned WINDOW_UNITY = 32768;
  localparam int unsigned LOG2_SIZE_W = 4;
  localparam int unsigned ENTRY_DEPTH = 8;
  localparam int unsigned JOB_DEPTH = 4;

  // A sample write into the chirp buffer, one copy per lane pair
  typedef struct packed {
    logic                      valid;
    logic                      half;
    logic [SAMPLE_INDEX_W-1:0] index;
  } ctg_rfft_buffer_write_t;

  // A chirp as the input side leaves it in the buffer
  typedef struct packed {
    logic                    dropped;   // discarded on a flush, its status is reported
    logic                    has_half;  // clear when no half was free at the first beat
    logic                    half;
    logic [BEAT_COUNT_W-1:0] count;     // beats received
  } ctg_rfft_entry_t;

  // A chirp as the transform hands it to the output side
  typedef struct packed {
    ctg_chirp_t             chirp;
    logic                   zero;         // no sample was kept, every bin is zero
    logic                   half;         // transpose half
    logic [LOG2_SIZE_W-1:0] log2_size;
    logic [BIN_W-1:0]       first_bin;
    logic [COUNT_W-1:0]     bin_count;
    logic [3:0]             range_shift;
  } ctg_rfft_job_t;

  // Lane maxima are kept for samples below 128, 128 to 255, 256 to 511 and 512 to 1,023,
  // so the hint of a chirp covers its first N samples whatever its length. A unit built
  // for fewer than 128 points keeps a single segment.
  function automatic int unsigned hint_segments(input int unsigned log2_n_max);
    return (log2_n_max > LOG2_FFT_MIN) ? log2_n_max - LOG2_FFT_MIN + 1 : 1;
  endfunction

  function automatic int unsigned width_of(input int unsigned count);
    return (count > 1) ? $clog2(count) : 1;
  endfunction

  function automatic logic [HINT_W-1:0] sample_magnitude(input logic [SAMPLE_W-1:0] value);
    return value[SAMPLE_W-1] ? ~value[HINT_W-1:0] : value[HINT_W-1:0];
  endfunction

endpackage
