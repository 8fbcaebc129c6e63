#include "backlog.h"

#include <algorithm>
#include <array>
#include <map>
#include <memory>
#include <tuple>
#include <unordered_map>

namespace ctg::tests {

namespace reg = harness::reg;

// WATCH

void BacklogWatch::poll_once() {
  harness::AxilHandle number = device_.host.post_read(reg::kFrameNumber, -1, true);
  harness::AxilHandle status = device_.host.post_read(reg::kFrameStatus, -1, true);
  harness::AxilHandle chirps = device_.host.post_read(reg::kFrameChirps, -1, true);
  harness::AxilHandle skipped = device_.host.post_read(reg::kSkippedChirps, -1, true);
  harness::AxilHandle again = device_.host.post_read(reg::kFrameNumber, -1, true);
  device_.host.wait(again);
  for (const harness::AxilHandle& access : {number, status, chirps, skipped, again})
    if (access->dropped || access->response != reg::kOkay) return;
  polls_.push_back(Poll{skipped->address_cycle, skipped->response_cycle, skipped->data});
  const int64_t since = last_read_;
  last_read_ = number->address_cycle;

  // A frame end read whole, with FRAME_NUMBER unchanged around it
  if (!(status->data & reg::kFrameValid) || number->data != again->data) return;
  if (!ends_.empty() && number->data == last_number_ && status->data == last_status_) return;
  last_number_ = number->data;
  last_status_ = status->data;
  ends_.push_back(End{since, again->response_cycle, number->data, status->data, chirps->data});
}

void BacklogWatch::run(const std::function<bool()>& done, int64_t max_core_cycles) {
  Sim& sim = device_.sim();
  const int64_t limit = sim.core_cycle() + max_core_cycles;
  while (!done() && sim.core_cycle() < limit) poll_once();
}

void BacklogWatch::run_for(int64_t core_cycles) {
  Sim& sim = device_.sim();
  const int64_t limit = sim.core_cycle() + core_cycles;
  run([&] { return sim.core_cycle() >= limit; }, core_cycles + 1000);
}

bool BacklogWatch::ended(uint32_t number, uint8_t generation) const {
  for (const End& end : ends_)
    if (end.number == number && (end.status & reg::kFrameGenMask) == generation) return true;
  return false;
}

int BacklogWatch::skipped_at(int64_t ramp_cycle, int64_t next_ramp_cycle) const {
  const Poll* before = nullptr;
  const Poll* after = nullptr;
  for (const Poll& poll : polls_) {
    if (poll.last_cycle <= ramp_cycle) before = &poll;
    if (!after && poll.first_cycle >= ramp_cycle + kCountLatency) after = &poll;
  }
  if (!after || after->last_cycle >= next_ramp_cycle) return -1;
  if (!before) return after->skipped == 0 ? 0 : -1;
  if (after->skipped < before->skipped) return -1;
  return int(after->skipped - before->skipped);
}

// DELIVERIES

namespace {

int64_t core_of_adc(Sim& sim, int64_t adc_cycle) { return sim.core_cycle_at(sim.adc_edge(adc_cycle)); }

bool same_records(const std::vector<model::Record>& first, const std::vector<model::Record>& second) {
  if (first.size() != second.size()) return false;
  for (size_t r = 0; r < first.size(); ++r)
    if (first[r].bytes != second[r].bytes || first[r].exponents != second[r].exponents) return false;
  return true;
}

bool all_zero(const std::vector<model::Record>& records) {
  for (const model::Record& record : records) {
    if (record.exponents != 0) return false;
    for (uint8_t byte : record.bytes)
      if (byte != 0) return false;
  }
  return true;
}

std::string chirp_name(const model::ChirpEvent& event) {
  return format("%u.%u.%u", event.frame, event.loop, event.slot);
}

#if !defined(CTG_BUILD_FULL)

// Records of a chirp from its packets, in packet order
std::vector<model::Record> packet_records(const std::vector<std::vector<uint8_t>>& packets) {
  std::vector<model::Record> records;
  for (const std::vector<uint8_t>& bytes : packets) {
    const unsigned pairs = harness::PacketHeader::parse(bytes).bins / 2;
    const size_t first = harness::PacketHeader::kBytes + 16 * ((pairs + 15) / 16);
    if (bytes.size() < first + size_t(model::kRecordBytes) * pairs) return {};
    for (unsigned p = 0; p < pairs; ++p) {
      model::Record record;
      record.exponents = bytes[harness::PacketHeader::kBytes + p];
      const size_t offset = first + size_t(model::kRecordBytes) * p;
      std::copy(bytes.begin() + long(offset), bytes.begin() + long(offset + model::kRecordBytes), record.bytes.begin());
      records.push_back(record);
    }
  }
  return records;
}

#endif

}  // namespace

#if !defined(CTG_BUILD_FULL)

void collect_packets(TestContext& ctx, Device& device, std::vector<SeenFrame>& frames, size_t first_packet) {
  std::map<ChirpKey, std::pair<size_t, size_t>> chirps;
  for (size_t f = 0; f < frames.size(); ++f)
    for (size_t c = 0; c < frames[f].schedule.chirps.size(); ++c) {
      const model::ChirpEvent& event = frames[f].schedule.chirps[c];
      chirps[ChirpKey{event.frame, event.loop, event.slot, event.timestamp}] = {f, c};
    }

  std::map<std::pair<size_t, size_t>, bool> truncated;
  size_t strays = 0;
  const std::vector<harness::StreamPacket>& packets = device.stream.packets();
  for (size_t k = first_packet; k < packets.size(); ++k) {
    const harness::PacketHeader header = packets[k].header();
    auto it = chirps.find(ChirpKey{header.frame, header.loop, header.slot, header.timestamp});
    if (it == chirps.end()) {
      if (strays++ < 4) ctx.note("packet of no chirp of the run: " + header.describe());
      continue;
    }
    SeenChirp& seen = frames[it->second.first].chirps[it->second.second];
    seen.packets.push_back(packets[k].bytes);
    seen.delivered_cycle = std::max(seen.delivered_cycle, packets[k].last_cycle);
    if (packets[k].truncated) truncated[it->second] = true;
  }
  ctx.check(strays == 0, format("%zu packets belong to no chirp of the run", strays));

  for (size_t f = 0; f < frames.size(); ++f) {
    const unsigned count = model::Packetizer::packets_per_chirp(frames[f].config);
    for (size_t c = 0; c < frames[f].chirps.size(); ++c) {
      SeenChirp& seen = frames[f].chirps[c];
      if (seen.packets.empty()) continue;
      bool whole = seen.packets.size() == count && !truncated.count({f, c});
      for (size_t k = 0; whole && k < seen.packets.size(); ++k)
        whole = harness::PacketHeader::parse(seen.packets[k]).index == k;
      seen.delivered = whole;
      seen.partial = !whole;
      if (whole) seen.records = packet_records(seen.packets);
    }
  }
}

#else

void collect_writes(TestContext& ctx, Device& device, std::vector<SeenFrame>& frames, int64_t last_cycle) {
  Sim& sim = device.sim();
  const std::vector<harness::WriteBurst>& bursts = device.memory.bursts();
  size_t front_bytes = 0;
  size_t placed = 0;
  for (const harness::WriteBurst& burst : bursts)
    if (burst.id == reg::kClientFrontEnd && burst.address_cycle < last_cycle) front_bytes += burst.bytes.size();
  for (size_t f = 0; f < frames.size(); ++f) {
    SeenFrame& frame = frames[f];
    if (frame.end == FrameEnd::kDropped) continue;
    const model::Config& config = frame.config;
    const unsigned buffer = model::CubeWriter::buffer(frame.schedule.frame);

    // The frame holds its buffer until the next frame that takes it
    const int64_t from = core_of_adc(sim, frame.schedule.start);
    int64_t to = std::min(last_cycle, frame.window_end);
    for (size_t g = f + 1; g < frames.size(); ++g)
      if (frames[g].end != FrameEnd::kDropped && model::CubeWriter::buffer(frames[g].schedule.frame) == buffer) {
        to = std::min(to, core_of_adc(sim, frames[g].schedule.start));
        break;
      }

    // Every byte of every chirp of the frame, and what the window wrote there
    struct Slot {
      unsigned chirp;
      unsigned count = 0;
      uint8_t value = 0;
    };
    std::unordered_map<uint64_t, Slot> slots;
    const unsigned pairs = config.bin_count / 2;
    for (unsigned c = 0; c < frame.schedule.chirps.size(); ++c) {
      const model::ChirpEvent& event = frame.schedule.chirps[c];
      for (unsigned p = 0; p < pairs; ++p) {
        const uint64_t record = model::CubeWriter::record_address(config, buffer, p, event.slot, event.loop);
        for (unsigned b = 0; b < unsigned(model::kRecordBytes); ++b) slots[record + b] = Slot{c};
        slots[model::CubeWriter::exponent_address(config, buffer, p, event.slot, event.loop)] = Slot{c};
      }
    }
    for (const harness::WriteBurst& burst : bursts) {
      if (burst.id != reg::kClientFrontEnd || burst.address_cycle < from || burst.address_cycle >= to) continue;
      for (size_t b = 0; b < burst.bytes.size(); ++b) {
        auto it = slots.find(burst.bytes[b]);
        if (it == slots.end()) continue;
        ++placed;
        ++it->second.count;
        it->second.value = burst.data[b];
      }
    }

    // Chirps whole, missing or cut
    std::vector<unsigned> written(frame.chirps.size(), 0);
    std::vector<unsigned> twice(frame.chirps.size(), 0);
    for (const auto& [address, slot] : slots) {
      (void)address;
      written[slot.chirp] += slot.count > 0;
      twice[slot.chirp] += slot.count > 1;
    }
    const unsigned bytes = pairs * (model::kRecordBytes + 1);
    for (unsigned c = 0; c < frame.chirps.size(); ++c) {
      SeenChirp& seen = frame.chirps[c];
      ctx.check(twice[c] == 0,
                format("frame %u chirp %u: %u bytes written more than once", frame.schedule.frame, c, twice[c]));
      if (written[c] == 0) continue;
      seen.delivered = written[c] == bytes;
      seen.partial = !seen.delivered;
      if (!seen.delivered) continue;
      const model::ChirpEvent& event = frame.schedule.chirps[c];
      seen.records.assign(pairs, model::Record{});
      for (unsigned p = 0; p < pairs; ++p) {
        const uint64_t record = model::CubeWriter::record_address(config, buffer, p, event.slot, event.loop);
        for (unsigned b = 0; b < unsigned(model::kRecordBytes); ++b) seen.records[p].bytes[b] = slots[record + b].value;
        seen.records[p].exponents =
            slots[model::CubeWriter::exponent_address(config, buffer, p, event.slot, event.loop)].value;
      }
    }
  }
  ctx.check(placed == front_bytes, format("%zu of %zu front-end bytes written outside the chirps of the frame "
                                          "that held the buffer",
                                          front_bytes - placed, front_bytes));
}

#endif

void place_skips(TestContext& ctx, Device& device, const BacklogWatch& watch, std::vector<SeenFrame>& frames) {
  Sim& sim = device.sim();
  std::vector<std::pair<size_t, size_t>> order;
  std::vector<int64_t> ramps;
  for (size_t f = 0; f < frames.size(); ++f)
    for (size_t c = 0; c < frames[f].issued; ++c) {
      order.push_back({f, c});
      ramps.push_back(core_of_adc(sim, frames[f].schedule.chirps[c].ramp));
    }
  size_t unplaced = 0;
  for (size_t k = 0; k < order.size(); ++k) {
    const int64_t next = k + 1 < ramps.size() ? ramps[k + 1] : ramps[k] + 1000000;
    const int count = watch.skipped_at(ramps[k], next);
    SeenChirp& seen = frames[order[k].first].chirps[order[k].second];
    if (count < 0 || count > 1) {
      if (unplaced++ < 4)
        ctx.note(format("SKIPPED_CHIRPS around the ramp of chirp %s (core cycle %lld) %s",
                        chirp_name(frames[order[k].first].schedule.chirps[order[k].second]).c_str(),
                        (long long)ramps[k], count < 0 ? "not read on both sides" : "rose by more than one"));
      continue;
    }
    seen.skipped = count == 1;
  }
  ctx.check(unplaced == 0, format("%zu chirps whose skip could not be placed", unplaced));
}

void attach_ends(TestContext& ctx, const BacklogWatch& watch, std::vector<SeenFrame>& frames) {
  for (SeenFrame& frame : frames) {
    unsigned count = 0;
    for (const BacklogWatch::End& end : watch.ends()) {
      if (end.number != frame.schedule.frame || (end.status & reg::kFrameGenMask) != frame.schedule.generation ||
          end.cycle < frame.reports_from || end.cycle >= frame.reports_to)
        continue;
      if (count++ == 0) {
        frame.end_seen = true;
        frame.report = end;
        frame.end = (end.status & reg::kFrameDropped)   ? FrameEnd::kDropped
                    : (end.status & reg::kFrameAborted) ? FrameEnd::kAborted
                                                        : FrameEnd::kDone;
      } else {
        ctx.check(false, format("frame %u ended twice: FRAME_STATUS 0x%04x, then 0x%04x", frame.schedule.frame,
                                frame.report.status, end.status));
      }
    }
  }
}

void mark_cut_window(Device& device, SeenFrame& frame) {
  if (frame.issued == 0) return;
  const model::ChirpEvent& event = frame.schedule.chirps[frame.issued - 1];
  int64_t length = 0;
  while (length < int64_t(event.window_len) && device.mmic.at(event.window + length).adc_window) ++length;
  frame.last_window = length < int64_t(event.window_len) ? length : -1;
}

std::vector<SeenFrame> seen_frames(const model::Config& config, const std::vector<model::FrameSchedule>& frames) {
  std::vector<SeenFrame> seen;
  for (const model::FrameSchedule& frame : frames) {
    SeenFrame entry;
    entry.config = config;
    entry.schedule = frame;
    entry.chirps.resize(frame.chirps.size());
    entry.issued = unsigned(frame.chirps.size());
    seen.push_back(std::move(entry));
  }
  return seen;
}

// MODEL WALK

namespace {

// Chirp flags of a head-build chirp from its first packet
struct PacketFlags {
  bool lost = false;
  bool no_buffer = false;
  std::string text;
};

PacketFlags packet_flags(const SeenChirp& seen) {
  PacketFlags flags;
#if !defined(CTG_BUILD_FULL)
  if (seen.packets.empty()) return flags;
  const harness::PacketHeader header = harness::PacketHeader::parse(seen.packets.front());
  flags.lost = header.flags & harness::PacketHeader::kSamplesLost;
  flags.no_buffer = header.chirp_flags & harness::PacketHeader::kNoBuffer;
  flags.text = format(", flags 0x%02x/0x%02x", header.flags, header.chirp_flags);
#else
  (void)seen;
#endif
  return flags;
}

// Running state of one lane: its average and the hits of the frame so far,
// packed as average << 16 | hits so that sets sort as integers
using LaneState = uint32_t;
using LaneSet = std::vector<LaneState>;
using LaneSets = std::array<LaneSet, model::kLanes>;

constexpr size_t kMaxLaneStates = 200000;

LaneState lane_state(uint16_t average, uint16_t hits) { return (uint32_t(average) << 16) | hits; }
uint16_t average_of(LaneState state) { return uint16_t(state >> 16); }
uint16_t hits_of(LaneState state) { return uint16_t(state & 0xffff); }

void settle(LaneSet& set) {
  std::sort(set.begin(), set.end());
  set.erase(std::unique(set.begin(), set.end()), set.end());
}

// A lane set built from many candidates, one bitmap of averages for each
// hit count, which is cheaper than sorting them all
class LaneSetBuilder {
 public:
  void add(LaneState state) {
    std::vector<uint64_t>& bits = maps_[hits_of(state)];
    if (bits.empty()) bits.assign(1024, 0);
    const uint16_t average = average_of(state);
    bits[average >> 6] |= uint64_t(1) << (average & 63);
  }
  LaneSet take() {
    LaneSet set;
    for (const auto& [hits, bits] : maps_)
      for (size_t word = 0; word < bits.size(); ++word)
        for (uint64_t rest = bits[word]; rest != 0; rest &= rest - 1)
          set.push_back(lane_state(uint16_t(64 * word + unsigned(__builtin_ctzll(rest))), hits));
    maps_.clear();
    std::sort(set.begin(), set.end());
    return set;
  }

 private:
  std::map<uint16_t, std::vector<uint64_t>> maps_;
};

// One chirp of the walk: its decimated samples, the delivered records and
// the lane outputs already compared, by blanked input
class ChirpStep {
 public:
  // Hit counts are kept up to hit_cap, 1 where only their presence is seen
  ChirpStep(const model::Config& config, const model::LaneBlock& samples, const std::vector<model::Record>& records,
            uint16_t hit_cap)
      : config_(config),
        samples_(samples),
        records_(records),
        input_(samples.points),
        output_(model::RangeFft::empty(config)),
        hit_cap_(hit_cap) {}

  // Detection of one lane over its first samples from one starting average:
  // the hits, and the average after each sample when asked
  void run(int lane, uint16_t average, unsigned samples, std::vector<int64_t>& hits,
           std::vector<uint16_t>* averages) const {
    hits.clear();
    if (averages) averages->resize(samples);
    for (unsigned n = 0; n < samples; ++n) {
      if (config_.ifm_enable &&
          model::InterferenceMitigator::step(
              config_, average, model::InterferenceMitigator::envelope(samples_.re(n, lane), samples_.im(n, lane))))
        hits.push_back(n);
      if (averages) (*averages)[n] = average;
    }
  }

  // The state a lane leaves after its first kept samples and the closing
  // zero, or after the whole chirp when kept is N, from the average after
  // sample kept - 1 and the hits among the kept samples
  LaneState after(LaneState start, unsigned kept, uint16_t average, size_t hits) const {
    const uint16_t count = uint16_t(std::min<size_t>(hit_cap_, size_t(hits_of(start)) + hits));
    if (kept == 0 || !config_.ifm_enable) return start;
    if (kept < samples_.points) model::InterferenceMitigator::step(config_, average, 0);
    return lane_state(average, count);
  }

  // One lane's output, from its first kept samples blanked around the given
  // hits, against the delivered records: mantissas at the delivered
  // exponents, values within 8 bits below exponent 8, and for each bin
  // whether a value misses 8 bits one exponent lower
  struct LaneCheck {
    bool agrees = false;
    std::vector<char> above_lower;
  };
  const LaneCheck& check(int lane, unsigned kept, const std::vector<int64_t>& hits) {
    auto key = std::make_tuple(lane, kept, hits);
    auto it = checks_.find(key);
    if (it != checks_.end()) return it->second;
    LaneCheck& result = checks_[key];
    const unsigned points = samples_.points;
    for (unsigned n = 0; n < points; ++n) {
      input_.re(n, lane) = n < kept ? samples_.re(n, lane) : 0;
      input_.im(n, lane) = n < kept ? samples_.im(n, lane) : 0;
    }
    if (config_.ifm_enable)
      model::InterferenceMitigator::blank(config_, input_, lane, std::min(kept + 1, points), hits);
    model::RangeFft::lane(config_, input_, lane, output_);
    result.above_lower.assign(2 * records_.size(), 0);
    result.agrees = true;
    for (size_t p = 0; p < records_.size() && result.agrees; ++p) {
      const model::Record& record = records_[p];
      for (unsigned half = 0; half < 2; ++half) {
        const unsigned bin = unsigned(2 * p + half);
        const unsigned exponent = std::min((record.exponents >> (4 * half)) & 0xfu, 8u);
        const int32_t re = output_.bins.re(bin, lane);
        const int32_t im = output_.bins.im(bin, lane);
        const bool same = int8_t(record.bytes[32 * half + 2 * lane]) == model::BfpCodec::mantissa(re, exponent) &&
                          int8_t(record.bytes[32 * half + 2 * lane + 1]) == model::BfpCodec::mantissa(im, exponent);
        const bool fit = exponent == 8 || (model::BfpCodec::fits(re, exponent) && model::BfpCodec::fits(im, exponent));
        result.agrees = result.agrees && same && fit;
        result.above_lower[bin] =
            exponent > 0 && (!model::BfpCodec::fits(re, exponent - 1) || !model::BfpCodec::fits(im, exponent - 1));
      }
    }
    return result;
  }

  unsigned points() const { return samples_.points; }

 private:
  const model::Config& config_;
  const model::LaneBlock& samples_;
  const std::vector<model::Record>& records_;
  model::LaneBlock input_;
  model::RangeOutput output_;
  uint16_t hit_cap_;
  std::map<std::tuple<int, unsigned, std::vector<int64_t>>, LaneCheck> checks_;
};

size_t hits_before(const std::vector<int64_t>& hits, unsigned kept) {
  return size_t(std::lower_bound(hits.begin(), hits.end(), int64_t(kept)) - hits.begin());
}

// Every exponent of the delivered records is the smallest that fits
bool exponents_smallest(const std::vector<model::Record>& records, const std::vector<std::vector<char>>& above) {
  for (size_t p = 0; p < records.size(); ++p)
    for (unsigned half = 0; half < 2; ++half) {
      const unsigned exponent = std::min((records[p].exponents >> (4 * half)) & 0xfu, 8u);
      if (exponent == 0) continue;
      bool needed = false;
      for (const std::vector<char>& lane : above) needed = needed || lane[2 * p + half];
      if (!needed) return false;
    }
  return true;
}

// A set of running states with the counts of the frame and the run that
// every one of them shares
struct Branch {
  LaneSets lanes;
  unsigned no_buffer = 0;  // chirps of the frame so far
  unsigned samples_lost = 0;
  unsigned overrun = 0;
  unsigned run_overrun = 0;  // of the run so far
  unsigned run_lost = 0;
  std::vector<BacklogTally> tallies;
  std::vector<model::FrameResult> frames;
  std::string choices;

  Branch() {
    for (LaneSet& lane : lanes) lane.assign(1, lane_state(0, 0));
  }
  bool same_counts(const Branch& other) const {
    return no_buffer == other.no_buffer && samples_lost == other.samples_lost && overrun == other.overrun &&
           run_overrun == other.run_overrun && run_lost == other.run_lost;
  }
  size_t states() const {
    size_t largest = 0;
    for (const LaneSet& lane : lanes) largest = std::max(largest, lane.size());
    return largest;
  }
};

// Branches with the same counts become one, their lane states joined
void merge_into(std::vector<Branch>& branches, Branch&& branch) {
  for (Branch& kept : branches) {
    if (!kept.same_counts(branch)) continue;
    for (int lane = 0; lane < model::kLanes; ++lane) {
      kept.lanes[lane].insert(kept.lanes[lane].end(), branch.lanes[lane].begin(), branch.lanes[lane].end());
      settle(kept.lanes[lane]);
    }
    return;
  }
  branches.push_back(std::move(branch));
}

// What a frame's report allows of its chirps, when the report was read
struct Budget {
  bool known = false;
  unsigned no_buffer = 0;
  unsigned samples_lost = 0;
};

// The lane states a chirp leaves when its first kept samples reached the
// unit, for every kept count in a list. With check set, the delivered
// records must agree with the model for that K in every lane. The chirp's
// IFM_HIT flag, when known (0 or 1), must agree too.
struct Outcome {
  bool possible = false;
  LaneSets lanes;
  std::string why;
};

Outcome arrive(ChirpStep& step, const Branch& branch, const std::vector<unsigned>& kept_list, bool check,
               const std::vector<model::Record>& records, int hit_flag) {
  Outcome outcome;
  const unsigned points = step.points();
  std::vector<int64_t> hits;
  std::vector<uint16_t> averages;

  // Records that say nothing of K: every K of the list, lane by lane
  if (!check) {
    const unsigned longest = kept_list.empty() ? 0 : *std::max_element(kept_list.begin(), kept_list.end());
    bool some_hit = false;
    LaneSetBuilder builder;
    for (int lane = 0; lane < model::kLanes; ++lane) {
      LaneSet& joined = outcome.lanes[lane];
      for (LaneState start : branch.lanes[lane]) {
        step.run(lane, average_of(start), std::min(longest, points), hits, &averages);
        for (unsigned kept : kept_list) {
          const size_t count = hits_before(hits, kept);
          if (hit_flag == 0 && count > 0) continue;
          some_hit = some_hit || count > 0;
          const uint16_t average = kept == 0 ? average_of(start) : averages[std::min(kept, points) - 1];
          builder.add(step.after(start, std::min(kept, points), average, count));
        }
      }
      joined = builder.take();
      if (joined.empty()) {
        outcome.why = format("lane %d has no state without a hit", lane);
        return outcome;
      }
    }
    if (hit_flag == 1 && !some_hit) {
      outcome.why = "IFM_HIT set and no lane hits";
      return outcome;
    }
    outcome.possible = true;
    return outcome;
  }

  // Records to compare: K by K, every lane agreeing for the same K
  for (unsigned kept : kept_list) {
    LaneSets lanes;
    std::vector<std::vector<char>> above;
    bool possible = true;
    bool some_hit = false;
    for (int lane = 0; lane < model::kLanes && possible; ++lane) {
      std::vector<char> lane_above(2 * records.size(), 0);
      for (LaneState start : branch.lanes[lane]) {
        step.run(lane, average_of(start), std::min(kept, points), hits, &averages);
        if (hit_flag == 0 && !hits.empty()) continue;
        const ChirpStep::LaneCheck& result = step.check(lane, std::min(kept, points), hits);
        if (!result.agrees) continue;
        for (size_t b = 0; b < lane_above.size(); ++b) lane_above[b] = char(lane_above[b] | result.above_lower[b]);
        some_hit = some_hit || !hits.empty();
        const uint16_t average = kept == 0 ? average_of(start) : averages.back();
        lanes[lane].push_back(step.after(start, std::min(kept, points), average, hits.size()));
      }
      if (lanes[lane].empty()) {
        possible = false;
        outcome.why = format("K %u: lane %d matches the records from no running state", kept, lane);
      }
      above.push_back(std::move(lane_above));
    }
    if (possible && !exponents_smallest(records, above)) {
      possible = false;
      outcome.why = format("K %u: an exponent is larger than the values need", kept);
    }
    if (possible && hit_flag == 1 && !some_hit) {
      possible = false;
      outcome.why = format("K %u: IFM_HIT set and no lane hits", kept);
    }
    if (!possible) continue;
    outcome.possible = true;
    for (int lane = 0; lane < model::kLanes; ++lane)
      outcome.lanes[lane].insert(outcome.lanes[lane].end(), lanes[lane].begin(), lanes[lane].end());
  }
  for (LaneSet& lane : outcome.lanes) settle(lane);
  return outcome;
}

std::vector<unsigned> kept_range(unsigned first, unsigned last) {
  std::vector<unsigned> list;
  for (unsigned kept = first; kept <= last; ++kept) list.push_back(kept);
  return list;
}

// K values at which the lane-0 output agrees with the records for some
// running state, which keeps the search near one lane's cost per K
std::vector<unsigned> lane_zero_cuts(ChirpStep& step, const Branch& branch) {
  const unsigned points = step.points();
  std::vector<std::vector<int64_t>> patterns;
  std::vector<int64_t> hits;
  for (LaneState start : branch.lanes[0]) {
    step.run(0, average_of(start), points, hits, nullptr);
    patterns.push_back(hits);
  }
  std::sort(patterns.begin(), patterns.end());
  patterns.erase(std::unique(patterns.begin(), patterns.end()), patterns.end());

  std::vector<unsigned> found;
  std::vector<int64_t> prefix;
  std::vector<int64_t> last;
  for (unsigned kept = 0; kept < points; ++kept) {
    bool tried = false;
    for (const std::vector<int64_t>& pattern : patterns) {
      prefix.assign(pattern.begin(), pattern.begin() + long(hits_before(pattern, kept)));
      if (tried && prefix == last) continue;
      tried = true;
      last = prefix;
      if (step.check(0, kept, prefix).agrees) {
        found.push_back(kept);
        break;
      }
    }
  }
  return found;
}

// A head-build frame aborted while its chirps are still sent counts in
// FRAME_CHIRPS only those whose last packet left before its end, which
// fell between two reads
bool late_chirps_agree(const SeenFrame& frame) {
  if (frame.end != FrameEnd::kAborted) return false;
  unsigned low[2] = {0, 0};
  unsigned high[2] = {0, 0};
  for (const SeenChirp& seen : frame.chirps) {
    if (!seen.delivered || seen.delivered_cycle < 0) continue;
    const PacketFlags flags = packet_flags(seen);
    const bool surely = seen.delivered_cycle < frame.report.since;
    const bool maybe = seen.delivered_cycle < frame.report.cycle;
    for (int kind = 0; kind < 2; ++kind) {
      const bool flagged = kind == 0 ? flags.no_buffer : flags.lost;
      low[kind] += flagged && surely ? 1 : 0;
      high[kind] += flagged && maybe ? 1 : 0;
    }
  }
  const unsigned no_buffer = frame.report.chirps & 0xffff;
  const unsigned lost = frame.report.chirps >> 16;
  return no_buffer >= low[0] && no_buffer <= high[0] && lost >= low[1] && lost <= high[1];
}

}  // namespace

uint32_t frame_chirps_word(const model::FrameResult& result) {
  return uint32_t(result.no_buffer_chirps) | (uint32_t(result.samples_lost_chirps) << 16);
}

uint32_t frame_status_mask(const SeenFrame& frame) {
  if (frame.end != FrameEnd::kAborted) return 0xffff & ~reg::kFrameIfmHit;
  return 0xffff & ~(reg::kFrameChirpOverrun | reg::kFrameFrameOverrun | reg::kFrameIfmHit);
}

uint32_t expected_frame_status(const SeenFrame& frame, const model::FrameResult& result, model::Build build) {
  const uint32_t buffer = build == model::Build::kFull && (result.buffer & 1u) ? reg::kFrameBufferB : 0u;
  uint32_t status = uint32_t(result.generation) | buffer | reg::kFrameValid;
  if (frame.end == FrameEnd::kDropped) return status | reg::kFrameDropped;
  if (frame.end == FrameEnd::kAborted) status |= reg::kFrameAborted;
  if (result.chirp_overrun) status |= reg::kFrameChirpOverrun;
  if (result.frame_overrun) status |= reg::kFrameFrameOverrun;
  if (result.ifm_hit) status |= reg::kFrameIfmHit;
  return status;
}

void BacklogTally::add(const BacklogTally& other) {
  overrun_chirps += other.overrun_chirps;
  lost_beat_chirps += other.lost_beat_chirps;
  closing_chirps += other.closing_chirps;
  skipped_chirps += other.skipped_chirps;
  skipping_frames += other.skipping_frames;
  unseen_chirps += other.unseen_chirps;
  dropped_frames += other.dropped_frames;
  aborted_frames += other.aborted_frames;
}

BacklogTally BacklogResult::total(size_t first_frame) const {
  BacklogTally sum;
  for (size_t f = first_frame; f < tallies.size(); ++f) sum.add(tallies[f]);
  return sum;
}

BacklogResult solve_backlog(TestContext& ctx, model::Build build, const std::vector<SeenFrame>& frames,
                            const model::PinSource& pins, const uint16_t* final_hits) {
  BacklogResult outcome;

  // Frames whose last chirp passed the unit
  int last_passed = -1;
  for (size_t f = 0; f < frames.size(); ++f) {
    const SeenFrame& frame = frames[f];
    const bool passed =
        frame.end == FrameEnd::kDone || (frame.end == FrameEnd::kDropped && frame.issued == frame.chirps.size() &&
                                         !frame.chirps.empty() && !frame.chirps[0].skipped);
    if (passed) last_passed = int(f);
  }

  model::AdcFrontEnd adc;
  std::vector<Branch> branches(1);
  for (size_t f = 0; f < frames.size(); ++f) {
    const SeenFrame& frame = frames[f];
    const model::Config& config = frame.config;
    const unsigned points = config.fft_size();
    Budget budget;
    if (frame.end_seen && build == model::Build::kFull) {
      budget.known = true;
      budget.no_buffer = frame.report.chirps & 0xffff;
      budget.samples_lost = frame.report.chirps >> 16;
    }
    for (Branch& branch : branches) {
      branch.no_buffer = branch.samples_lost = branch.overrun = 0;
      branch.tallies.emplace_back();
      for (LaneSet& lane : branch.lanes) {
        for (LaneState& state : lane) state = lane_state(average_of(state), 0);
        settle(lane);
      }
    }

    // A full-build frame dropped on a held buffer still sends its chirps
    // through the front end
    const bool held = frame.end == FrameEnd::kDropped && frame.issued > 0 && !frame.chirps[0].skipped;

    // Hit counts are seen in IFM_HITS for the last frame through the unit
    // only, and as IFM_HIT elsewhere
    const bool counted = final_hits && int(f) == last_passed;
    const uint16_t hit_cap = counted ? 65535 : 1;

    // The full build tells no chirp that lost beats and found no buffer half
    // from one that did either, and such a chirp can have kept any K. The
    // frame is walked without that arrival first, and with it when nothing
    // else explains the frame.
    const std::vector<Branch> at_start = branches;
    const model::AdcFrontEnd adc_at_start = adc;
    auto walk = [&](bool allow_both, bool report) -> bool {
      for (unsigned c = 0; c < frame.issued; ++c) {
        const model::ChirpEvent& event = frame.schedule.chirps[c];
        const SeenChirp& seen = frame.chirps[c];

        // A window cut by ABORT or an ADC reset moves the DC estimate by its
        // open cycles only. None of its beats is written after the stop, so
        // it never closes in interference mitigation, whose flush returns
        // the averages to where the chirp found them.
        if (c + 1 == frame.issued && frame.last_window >= 0) {
          adc.window(config, event.window, unsigned(frame.last_window), pins);
          if (seen.delivered || seen.partial) {
            if (report)
              ctx.check(false, format("chirp %s delivered after its window was cut to %lld cycles",
                                      chirp_name(event).c_str(), (long long)frame.last_window));
            return false;
          }
          for (Branch& branch : branches) branch.tallies.back().unseen_chirps += seen.skipped ? 0 : 1;
          continue;
        }
        const model::LaneBlock samples = adc.chirp(config, event.window, pins);
        ChirpStep step(config, samples, seen.records, hit_cap);
        const std::vector<unsigned> whole_only(1, points);

        // Chirps that crossed and never reached the memory or the stream.
        // With a frame dropped on a held buffer they pass the unit, whole or
        // after losing beats at any K, which nothing shows. A chirp that an
        // abort or ADC reset discards may have passed the unit before the
        // flush, at any K, or not (K = 0 leaves the averages as they were),
        // so both are kept. Either kind can raise FIFO_OVERFLOW and
        // CHIRP_OVERRUN unseen.
        if (!seen.delivered) {
          if (seen.skipped) continue;
          const bool unseen = held || frame.end == FrameEnd::kAborted;
          for (Branch& branch : branches) {
            branch.tallies.back().unseen_chirps += unseen ? 1 : 0;
            if (!unseen) continue;
            const Outcome passed = arrive(step, branch, kept_range(0, points), false, seen.records, -1);
            branch.lanes = passed.lanes;
          }
          continue;
        }

        // Flags the head build carries per chirp
        const PacketFlags flags = packet_flags(seen);
        int hit_flag = -1;
#if !defined(CTG_BUILD_FULL)
        if (!seen.packets.empty())
          hit_flag =
              (harness::PacketHeader::parse(seen.packets.front()).flags & harness::PacketHeader::kIfmHit) ? 1 : 0;
#endif
        const bool zero = all_zero(seen.records);

        // Packets of the head build beyond the records, for a status
        auto packets_agree = [&](model::ChirpStatus status) {
          if (build != model::Build::kHead) return true;
          status.ifm_hit = hit_flag == 1;
          status.chirp_overrun = status.samples_lost || status.no_buffer;
          const std::vector<model::Packet> packets = model::Packetizer::chirp(config, status, seen.records);
          if (packets.size() != seen.packets.size()) return false;
          for (size_t k = 0; k < packets.size(); ++k)
            if (packets[k].bytes != seen.packets[k]) return false;
          return true;
        };
        model::ChirpStatus status;
        status.frame = event.frame;
        status.loop = event.loop;
        status.slot = event.slot;
        status.profile = event.profile;
        status.timestamp = event.timestamp;
        status.generation = event.generation;
        status.first_of_frame = event.first_of_frame;
        status.last_of_frame = event.last_of_frame || seen.skipped;
        status.frame_overrun = event.frame_overrun;

        std::vector<Branch> next;
        std::string tried;
        for (const Branch& branch : branches) {
          auto add = [&](const LaneSets& lanes, bool no_buffer, bool lost, bool closing, const std::string& name) {
            Branch grown = branch;
            grown.lanes = lanes;
            grown.no_buffer += no_buffer ? 1 : 0;
            grown.samples_lost += lost ? 1 : 0;
            grown.overrun += no_buffer || lost ? 1 : 0;
            grown.run_overrun += no_buffer || lost ? 1 : 0;
            grown.run_lost += lost && !closing ? 1 : 0;
            BacklogTally& tally = grown.tallies.back();
            tally.overrun_chirps += no_buffer || lost ? 1 : 0;
            tally.lost_beat_chirps += lost && !closing ? 1 : 0;
            tally.closing_chirps += closing ? 1 : 0;
            if (!name.empty()) grown.choices += format(" %s:%s", chirp_name(event).c_str(), name.c_str());
            if (budget.known && (grown.no_buffer > budget.no_buffer || grown.samples_lost > budget.samples_lost))
              return;
            merge_into(next, std::move(grown));
          };

          // The closing chirp of a refused descriptor: one zero sample
          if (seen.skipped) {
            tried = "closing chirp";
            model::ChirpStatus closing = status;
            closing.samples_lost = true;
            if (zero && hit_flag != 1 && packets_agree(closing)) add(branch.lanes, false, true, true, "closing");

            // A closing chirp that finds no buffer half carries NO_BUFFER as well
            closing.no_buffer = true;
            if (zero && hit_flag != 1 && packets_agree(closing)) add(branch.lanes, true, true, true, "closing+NB");
            continue;
          }

          const bool head = build == model::Build::kHead;
          const bool may_lose = head ? flags.lost : (!budget.known || budget.samples_lost > 0);
          const bool may_drop = head ? flags.no_buffer : (!budget.known || budget.no_buffer > 0);
          const bool whole_allowed = head ? !flags.lost && !flags.no_buffer : true;
          tried.clear();
          std::string why;

          // Whole
          if (whole_allowed) {
            tried += "whole";
            model::ChirpStatus plain = status;
            const Outcome whole = arrive(step, branch, whole_only, true, seen.records, hit_flag);
            if (whole.possible && packets_agree(plain)) add(whole.lanes, false, false, false, "");
            why = whole.why;
          }

          // No buffer half: zero records, the whole chirp through the unit
          if (may_drop && zero && (!head || !flags.lost)) {
            tried += tried.empty() ? "no buffer half" : ", no buffer half";
            model::ChirpStatus dropped = status;
            dropped.no_buffer = true;
            const Outcome passed = arrive(step, branch, whole_only, false, seen.records, hit_flag);
            if (passed.possible && packets_agree(dropped)) add(passed.lanes, true, false, false, "NB");
          }

          // Lost beats from K on, K searched on lane 0 first
          if (may_lose && (!head || !flags.no_buffer)) {
            tried += format("%slost beats with K from 0 to %u", tried.empty() ? "" : ", ", points - 1);
            model::ChirpStatus lost = status;
            lost.samples_lost = true;
            const std::vector<unsigned> cuts = lane_zero_cuts(step, branch);
            const Outcome cut = arrive(step, branch, cuts, true, seen.records, hit_flag);
            if (cut.possible && packets_agree(lost)) {
              std::string kept;
              for (unsigned k : cuts) kept += format("%s%u", kept.empty() ? "" : ",", k);
              add(cut.lanes, false, true, false,
                  "K" + (cuts.size() > 4 ? format("%u-%u", cuts.front(), cuts.back()) : kept));
            }
            if (!cut.why.empty()) why = cut.why;
          }

          // Both: zero records whatever K was
          const bool both = head ? flags.lost && flags.no_buffer
                                 : allow_both && budget.known && budget.no_buffer > 0 && budget.samples_lost > 0;
          if (both && zero) {
            tried += tried.empty() ? "lost beats and no buffer half" : ", lost beats and no buffer half";
            model::ChirpStatus lost = status;
            lost.samples_lost = true;
            lost.no_buffer = true;
            const Outcome passed = arrive(step, branch, kept_range(0, points - 1), false, seen.records, hit_flag);
            if (passed.possible && packets_agree(lost)) add(passed.lanes, true, true, false, "K?+NB");
          }
          if (next.empty() && !why.empty()) tried += " (" + why + ")";
        }

        if (next.empty()) {
          if (!report) return false;
          ctx.note(format("chirp %s%s: records %s; tried %s", chirp_name(event).c_str(), flags.text.c_str(),
                          zero ? "all zero" : "not all zero", tried.c_str()));
          if (!branches.empty() && !branches.front().choices.empty())
            ctx.note("arrivals so far:" + branches.front().choices);
          ctx.check(false, format("chirp %s delivered as no arrival of the model gives it", chirp_name(event).c_str()));
          return false;
        }

        // Counts beyond those read at the end cannot come back down
        size_t largest = 0;
        for (Branch& branch : next) {
          for (int lane = 0; counted && lane < model::kLanes; ++lane) {
            LaneSet& set = branch.lanes[lane];
            set.erase(std::remove_if(set.begin(), set.end(),
                                     [&](LaneState state) { return hits_of(state) > final_hits[lane]; }),
                      set.end());
          }
          largest = std::max(largest, branch.states());
        }
        if (largest > kMaxLaneStates) {
          if (!report) return false;
          ctx.check(false, format("chirp %s leaves %zu running states in one lane, more than the %zu the walk keeps",
                                  chirp_name(event).c_str(), largest, kMaxLaneStates));
          return false;
        }
        branches = std::move(next);
      }

      // The frame's report
      std::vector<Branch> next;
      std::string why;
      for (Branch& branch : branches) {
        model::FrameResult result =
            frame.end == FrameEnd::kDropped ? model::FrameModel::dropped_frame(frame.schedule) : model::FrameResult{};
        if (frame.end != FrameEnd::kDropped) {
          result.frame = frame.schedule.frame;
          result.generation = frame.schedule.generation;
          result.buffer = model::CubeWriter::buffer(frame.schedule.frame);
          result.timestamp = frame.schedule.timestamp;
          result.frame_overrun = frame.schedule.overrun;
          result.chirp_overrun = branch.overrun > 0;
          result.no_buffer_chirps = uint16_t(branch.no_buffer);
          result.samples_lost_chirps = uint16_t(branch.samples_lost);
          result.ifm_hit = frame.end_seen && (frame.report.status & reg::kFrameIfmHit);
        }
        bool agrees = true;
        if (frame.end_seen && frame.end != FrameEnd::kLost) {
          const uint32_t mask = frame_status_mask(frame);
          agrees = (frame.report.status & mask) == (expected_frame_status(frame, result, build) & mask) &&
                   (frame.report.chirps == frame_chirps_word(result) || late_chirps_agree(frame));
          if (!agrees)
            why = format("FRAME_STATUS 0x%04x and FRAME_CHIRPS 0x%08x, the model gives 0x%04x and 0x%08x",
                         frame.report.status, frame.report.chirps, expected_frame_status(frame, result, build),
                         frame_chirps_word(result));

          // IFM_HIT of a done frame: no lane hit, or some lane did
          if (agrees && frame.end == FrameEnd::kDone) {
            bool some = false;
            for (LaneSet& lane : branch.lanes) {
              if (!(frame.report.status & reg::kFrameIfmHit))
                lane.erase(std::remove_if(lane.begin(), lane.end(), [](LaneState state) { return hits_of(state) > 0; }),
                           lane.end());
              agrees = agrees && !lane.empty();
              for (LaneState state : lane) some = some || hits_of(state) > 0;
            }
            if ((frame.report.status & reg::kFrameIfmHit) && !some) agrees = false;
            if (!agrees)
              why = format("IFM_HIT %d in FRAME_STATUS and no running state agrees",
                           (frame.report.status & reg::kFrameIfmHit) != 0);
          }
        }

        // IFM_HITS as read at the end
        if (agrees && counted) {
          for (int lane = 0; lane < model::kLanes; ++lane) {
            LaneSet& set = branch.lanes[lane];
            set.erase(std::remove_if(set.begin(), set.end(),
                                     [&](LaneState state) { return hits_of(state) != final_hits[lane]; }),
                      set.end());
            if (set.empty() && agrees) {
              agrees = false;
              why = format("IFM_HITS[%d] %u, which no running state gives", lane, final_hits[lane]);
            }
          }
          if (agrees)
            for (int lane = 0; lane < model::kLanes; ++lane) result.ifm_hits[lane] = final_hits[lane];
        }
        branch.frames.push_back(result);
        if (agrees) next.push_back(std::move(branch));
      }
      if (next.empty()) {
        if (!report) return false;
        ctx.note(format("frame %u: %s", frame.schedule.frame, why.c_str()));
        ctx.check(false, format("frame %u's report differs from the model", frame.schedule.frame));
        return false;
      }
      branches = std::move(next);
      return true;
    };

    const bool head = build == model::Build::kHead;
    bool walked = walk(head, head);
    if (!walked && !head) {
      branches = at_start;
      adc = adc_at_start;
      walked = walk(true, true);
    }
    if (!walked) return outcome;

    if (frame.adc_reset_after) adc.reset();
    if (frame.core_reset_after)
      for (Branch& branch : branches)
        for (LaneSet& lane : branch.lanes) lane.assign(1, lane_state(0, 0));
  }

  // The first branch that explains the run, and the tallies the walk does
  // not choose
  const Branch& branch = branches.front();
  outcome.explained = true;
  outcome.branches = branches.size();
  outcome.states = branch.states();
  outcome.frames = branch.frames;
  outcome.choices = branch.choices;
  outcome.last_passed = last_passed;
  outcome.tallies = branch.tallies;
  for (size_t f = 0; f < frames.size(); ++f) {
    const SeenFrame& frame = frames[f];
    BacklogTally& tally = outcome.tallies[f];
    for (unsigned c = 0; c < frame.issued; ++c) tally.skipped_chirps += frame.chirps[c].skipped ? 1 : 0;
    tally.skipping_frames = tally.skipped_chirps > 0 ? 1 : 0;
    tally.dropped_frames = frame.end == FrameEnd::kDropped ? 1 : 0;
    tally.aborted_frames = frame.end == FrameEnd::kAborted ? 1 : 0;
  }
  return outcome;
}

// CHECKS

BacklogResult check_backlog(TestContext& ctx, Device& device, const std::vector<SeenFrame>& frames, model::Build build,
                            bool hits) {
  // Skips follow the descriptor crossing: none, the whole frame, or a
  // refused chirp (closed by its closing chirp) and every chirp after it
  size_t broken = 0;
  for (const SeenFrame& frame : frames) {
    unsigned first_skip = frame.issued;
    for (unsigned c = 0; c < frame.issued; ++c)
      if (frame.chirps[c].skipped) {
        first_skip = c;
        break;
      }
    std::string fault;
    for (unsigned c = first_skip; c < frame.issued && fault.empty(); ++c)
      if (!frame.chirps[c].skipped) fault = format("chirp %u crossed after a skipped chirp", c);
    if (first_skip == 0 && frame.issued > 0) {
      for (unsigned c = 0; c < frame.issued && fault.empty(); ++c)
        if (frame.chirps[c].delivered || frame.chirps[c].partial) fault = format("skipped chirp %u delivered", c);
      if (fault.empty() && frame.end_seen && frame.end != FrameEnd::kDropped)
        fault = "skipped whole but not ended as dropped";
    } else if (first_skip < frame.issued) {
      if (!frame.chirps[first_skip].delivered && frame.end == FrameEnd::kDone)
        fault = format("refused at chirp %u and no closing chirp delivered", first_skip);
      for (unsigned c = first_skip + 1; c < frame.issued && fault.empty(); ++c)
        if (frame.chirps[c].delivered || frame.chirps[c].partial) fault = format("skipped chirp %u delivered", c);
    }
    if (frame.end == FrameEnd::kDropped && first_skip != 0 && build == model::Build::kHead && fault.empty())
      fault = "dropped without being skipped whole";
    if (frame.end == FrameEnd::kDone)
      for (unsigned c = 0; c < std::min(first_skip, frame.issued) && fault.empty(); ++c)
        if (!frame.chirps[c].delivered) fault = format("chirp %u of a done frame not delivered whole", c);
    if (!fault.empty() && broken++ < 6) ctx.note(format("frame %u: %s", frame.schedule.frame, fault.c_str()));
  }
  ctx.check(broken == 0, format("%zu frames break the rules of the descriptor crossing", broken));

  // Frames dropped with every chirp crossing need the other frame on their
  // buffer still running at their start
  Sim& sim = device.sim();
  for (size_t f = 0; f < frames.size(); ++f) {
    const SeenFrame& frame = frames[f];
    const bool crossed = frame.issued > 0 && !frame.chirps[0].skipped;
    if (frame.end != FrameEnd::kDropped || !crossed || build == model::Build::kHead) continue;
    const int64_t start = core_of_adc(sim, frame.schedule.first_ramp);
    bool holder = false;
    for (size_t g = 0; g < f; ++g)
      if (frames[g].end != FrameEnd::kDropped && ((frames[g].schedule.frame ^ frame.schedule.frame) & 1u) == 0)
        holder = !frames[g].end_seen || frames[g].report.cycle + 200 >= start;
    ctx.check(holder,
              format("frame %u dropped with its chirps crossing, while its buffer was free", frame.schedule.frame));
  }

  std::string ends;
  for (size_t f = 0; f < frames.size(); ++f) {
    const SeenFrame& frame = frames[f];
    if (!frame.end_seen) {
      ends += format(" %u.%u:not seen", frame.schedule.generation, frame.schedule.frame);
      continue;
    }
    ends += format(" %u.%u:0x%04x/0x%08x", frame.schedule.generation, frame.schedule.frame, frame.report.status,
                   frame.report.chirps);
  }
  ctx.note("frame ends (generation.number:FRAME_STATUS/FRAME_CHIRPS):" + ends);
  std::string chirps;
  for (const SeenFrame& frame : frames) {
    std::string marks;
    for (unsigned c = 0; c < frame.chirps.size(); ++c) {
      const SeenChirp& seen = frame.chirps[c];
      marks += c >= frame.issued ? '-'
               : seen.delivered  ? (seen.skipped ? 'c' : 'd')
               : seen.partial    ? 'p'
               : seen.skipped    ? 's'
                                 : 'x';
    }
    chirps += format(" %u.%u:%s", frame.schedule.generation, frame.schedule.frame, marks.c_str());
  }
  ctx.note("chirps (d delivered, c closing, s skipped, x crossed and not delivered, p part written, - not issued):" +
           chirps);

  uint16_t final_hits[model::kLanes] = {};
  for (int lane = 0; hits && lane < model::kLanes; ++lane)
    final_hits[lane] = uint16_t(device.host.read(reg::kIfmHits + 4 * lane) & 0xffff);
  const BacklogResult result =
      solve_backlog(ctx, build, frames, device.adc.source().pins(), hits ? final_hits : nullptr);
  if (!result.explained) return result;
  const BacklogTally total = result.total();
  unsigned hit_sum = 0;
  for (int lane = 0; lane < model::kLanes; ++lane) hit_sum += final_hits[lane];
  ctx.note(
      format("model walk: %u chirps with CHIRP_OVERRUN, %u closing chirps, %u skipped in %u frames, %u dropped "
             "and %u aborted frames, %u interference hits in the last frame through the unit; %zu sets of "
             "counts explain the run, the first with up to %zu running states in a lane",
             total.overrun_chirps, total.closing_chirps, total.skipped_chirps, total.skipping_frames,
             total.dropped_frames, total.aborted_frames, hit_sum, result.branches, result.states));
  ctx.note("arrivals (frame.loop.slot:K kept, NB no buffer half):" +
           (result.choices.empty() ? std::string(" none") : result.choices));
  return result;
}

void check_backlog_counts(TestContext& ctx, Device& device, const BacklogResult& result, size_t first_frame) {
  const BacklogTally total = result.total(first_frame);
  const uint32_t overruns = read_err_count(device, reg::err::kChirpOverrun);
  const uint32_t overflows = read_err_count(device, reg::err::kFifoOverflow);
  const uint32_t dropped = read_err_count(device, reg::err::kFrameDropped);
  const uint32_t aborted = read_err_count(device, reg::err::kFrameAborted);
  const uint32_t skipped = device.host.read(reg::kSkippedChirps);
  ctx.note(
      format("ERR_COUNT CHIRP_OVERRUN %u, FIFO_OVERFLOW %u, FRAME_DROPPED %u, FRAME_ABORTED %u; SKIPPED_CHIRPS "
             "%u",
             overruns, overflows, dropped, aborted, skipped));
  // Chirps that crossed and were not delivered may overrun unseen
  const unsigned unseen = total.unseen_chirps;
  ctx.check(overruns >= total.overrun_chirps && overruns <= total.overrun_chirps + unseen,
            format("ERR_COUNT[CHIRP_OVERRUN] %u, %u chirps delivered with CHIRP_OVERRUN and %u that crossed unseen",
                   overruns, total.overrun_chirps, unseen));
  const unsigned wanted = total.skipping_frames + total.lost_beat_chirps;
  ctx.check(overflows >= wanted && overflows <= wanted + unseen,
            format("ERR_COUNT[FIFO_OVERFLOW] %u, expected %u (%u frames skipping chirps, %u chirps that lost beats) "
                   "and up to %u more from chirps that crossed unseen",
                   overflows, wanted, total.skipping_frames, total.lost_beat_chirps, unseen));
  ctx.check(dropped == total.dropped_frames,
            format("ERR_COUNT[FRAME_DROPPED] %u, %u frames dropped", dropped, total.dropped_frames));
  ctx.check(aborted == total.aborted_frames,
            format("ERR_COUNT[FRAME_ABORTED] %u, %u frames aborted", aborted, total.aborted_frames));
  ctx.check(skipped == total.skipped_chirps,
            format("SKIPPED_CHIRPS %u, %u chirps skipped at their ramp starts", skipped, total.skipped_chirps));
}

void backlog_mitigation(model::Config& config) {
  config.ifm_enable = true;
  config.ifm_avg_shift = 4;
  config.ifm_factor = 0x30;
  config.ifm_min = 512;
  config.ifm_guard = 2;
  config.ifm_taper_len = 4;
  const uint16_t taper[4] = {4096, 12288, 20480, 28672};
  for (int k = 0; k < model::kTaperEntries; ++k) config.taper[k] = k < 4 ? taper[k] : 32768;
}

model::Config short_chirp_config(std::mt19937_64& random) {
  model::Config config = reduced_config(random);
  config.num_slots = 1;
  for (model::Profile& profile : config.profile) {
    profile.adc_start = 1;
    profile.ramp_len = uint16_t(config.fft_size() + 4);
    profile.idle = 40;
    profile.tx_lead = 8;
  }
  config.dither_en = false;
  config.range_shift = config.log2_fft;
  backlog_mitigation(config);
  config.frame_period = uint32_t(frame_length(config, 0) + 64);
  return config;
}

std::vector<SeenFrame> numbered_before(const model::Config& config, const std::vector<model::FrameSchedule>& frames,
                                       int64_t adc_cycle) {
  std::vector<SeenFrame> seen;
  for (SeenFrame& frame : seen_frames(config, frames)) {
    if (frame.schedule.first_ramp >= adc_cycle) break;
    frame.issued = 0;
    while (frame.issued < frame.chirps.size() && frame.schedule.chirps[frame.issued].ramp < adc_cycle) ++frame.issued;
    seen.push_back(std::move(frame));
  }
  return seen;
}

void spread_interferer(scene::Scene& scene, uint32_t first, uint32_t step, uint32_t chirps) {
  if (scene.interferers.empty()) return;
  std::vector<uint32_t>& hit = scene.interferers.front().chirps;
  hit.clear();
  for (uint32_t c = first; c < chirps; c += step) hit.push_back(c);
}

}  // namespace ctg::tests
