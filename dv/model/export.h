#pragma once

#include <cstdio>
#include <string>
#include <vector>

#include "../scene/scene.h"
#include "backend.h"
#include "frame_model.h"
#include "timing.h"

namespace ctg::model {

// Pins from the scene generator's segments, zero outside them
PinSource pins_from_segments(const std::vector<scene::Segment>& segments);

// Chirps of a schedule in the scene generator's form
std::vector<scene::Chirp> scene_chirps(const std::vector<FrameSchedule>& frames);

// Text schedule: one frame line, then its chirp lines
void write_schedule(const std::string& path, const std::vector<FrameSchedule>& frames);

// Binary exports, little endian, each file opened with an 8-byte magic.
//
// CTGDEC01 and CTGFIN01 (decimated and blanked samples): u32 lanes,
// u32 chirps, u32 N, then per chirp u32 frame, chirp, loop, slot, i64 ramp
// cycle, and int16 [N][lane][I, Q].
// CTGFFT02 (range FFT output): the same header, then per chirp its header
// and int32 [lane][bin][I, Q, exponent] in natural bin order, each bin with
// its own exponent e_k.
// CTGPKT01 (stream packets): u32 count, then per packet u32 length and its
// bytes.
// CTGCUB01 (cube writes): u32 count, then per write u64 address, u32
// length and its bytes.
// CTGBEF01 (back end, one entry per frame): u32 frames, then per frame u32
// frame, buffer, R, S, Nc, found, kept and overwritten, the 32-byte list
// header, int16 z [p][t][d][b][r][I, Q], the Doppler records [p][t][d] of
// 64 bytes, their exponent bytes [p][t][d], u64 A [i][d], u32 P [i][d], and
// the kept detection records of 32 bytes in list order.
class BackendExport {
 public:
  explicit BackendExport(const std::string& path);
  ~BackendExport();
  void add(const BackendConfig& config, unsigned buffer, const FrameFacts& facts, const BackendResult& result);
  void close();

 private:
  void put(const void* data, size_t bytes);
  template <typename T>
  void put_value(T value) { put(&value, sizeof(value)); }

  std::FILE* file_ = nullptr;
  std::string path_;
  uint32_t count_ = 0;
};

class ExportFile {
 public:
  enum class Kind { kDecimated, kBlanked, kFft, kPackets, kCube };
  ExportFile(const std::string& path, Kind kind);
  ~ExportFile();
  void add(const ChirpResult& result);
  void close();

 private:
  void put(const void* data, size_t bytes);
  template <typename T>
  void put_value(T value) { put(&value, sizeof(value)); }

  std::FILE* file_ = nullptr;
  std::string path_;
  Kind kind_;
  uint32_t count_ = 0;
  uint32_t points_ = 0;
};

}  // namespace ctg::model
