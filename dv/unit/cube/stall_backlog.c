/* Write-buffer backlog of ctg_cube under a 20 us write stall at a random point of each chirp
 * period, at the default sizes. Usage: stall_backlog FRAMES [CHIRPS_PER_FRAME] */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

enum {
  PERIOD = 9408,       /* core cycles per default chirp */
  STALL = 7680,        /* 20 us of core_clk */
  RECORDS = 256,       /* records per default chirp */
  RECORD_GAP = 16,     /* cycles between records of a chirp */
  DRAIN_CYCLES = 3,    /* write cycles per record */
  BINS = 32            /* histogram bins of 64 records */
};

static unsigned long long state;

static unsigned next_random(void) {
  state ^= state << 13;
  state ^= state >> 7;
  state ^= state << 17;
  return (unsigned)(state >> 11);
}

int main(int argc, char **argv) {
  const int frames = argc > 1 ? atoi(argv[1]) : 100;
  const int chirps = argc > 2 ? atoi(argv[2]) : 768;
  const long cycles = (long)(chirps + 2) * PERIOD;
  char *stalled = malloc(cycles);
  int histogram[BINS] = {0};
  int worst = 0;
  int over_512 = 0;
  int over_1024 = 0;

  for (int frame = 1; frame <= frames; ++frame) {
    state = 0x9E3779B97F4A7C15ull * frame + 1;
    memset(stalled, 0, cycles);
    for (int chirp = 0; chirp < chirps + 2; ++chirp) {
      const long start = (long)chirp * PERIOD + next_random() % PERIOD;
      for (long t = start; t < start + STALL && t < cycles; ++t) stalled[t] = 1;
    }
    int backlog = 0;
    int largest = 0;
    int progress = 0;
    for (long t = 0; t < cycles; ++t) {
      const long chirp = t / PERIOD;
      const long offset = t % PERIOD;
      if (chirp < chirps && offset % RECORD_GAP == 0 && offset / RECORD_GAP < RECORDS) ++backlog;
      if (backlog > largest) largest = backlog;
      if (!stalled[t] && backlog > 0 && ++progress == DRAIN_CYCLES) {
        --backlog;
        progress = 0;
      }
    }
    histogram[largest / 64 < BINS ? largest / 64 : BINS - 1]++;
    if (largest > worst) worst = largest;
    over_512 += largest > 512;
    over_1024 += largest > 1024;
  }
  printf("%d frames of %d chirps: largest backlog %d records, %d frames over 512, %d over 1024\n",
         frames, chirps, worst, over_512, over_1024);
  for (int bin = 0; bin < BINS; ++bin) {
    if (histogram[bin]) printf("  %4d to %4d records: %d frames\n", 64 * bin, 64 * bin + 63, histogram[bin]);
  }
  free(stalled);
  return 0;
}
