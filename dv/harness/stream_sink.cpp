#include "stream_sink.h"

#include <algorithm>
#include <cstring>

namespace ctg::harness {

#if !defined(CTG_BUILD_FULL)

namespace {

uint64_t get_be(const std::vector<uint8_t>& bytes, size_t offset, unsigned width) {
  uint64_t value = 0;
  for (unsigned b = 0; b < width; ++b) value = (value << 8) | bytes[offset + b];
  return value;
}

}  // namespace

PacketHeader PacketHeader::parse(const std::vector<uint8_t>& bytes) {
  PacketHeader header;
  if (bytes.size() < kBytes) return header;
  header.mac_dst = get_be(bytes, 0, 6);
  header.mac_src = get_be(bytes, 6, 6);
  header.ethertype = uint16_t(get_be(bytes, 12, 2));
  header.version = bytes[14];
  header.flags = bytes[15];
  header.frame = uint32_t(get_be(bytes, 16, 4));
  header.loop = uint16_t(get_be(bytes, 20, 2));
  header.slot = bytes[22];
  header.profile = bytes[23];
  header.timestamp = get_be(bytes, 24, 8);
  header.first_bin = uint16_t(get_be(bytes, 32, 2));
  header.bins = uint16_t(get_be(bytes, 34, 2));
  header.generation = bytes[36];
  header.index = bytes[37];
  header.bin_count = uint16_t(get_be(bytes, 38, 2));
  header.chirp_flags = bytes[40];
  return header;
}

std::string PacketHeader::describe() const {
  return format("frame %u loop %u slot %u profile %u gen %u packet %u flags 0x%02x/0x%02x bins %u+%u ts %llu", frame,
                loop, slot, profile, generation, index, flags, chirp_flags, first_bin, bins,
                (unsigned long long)timestamp);
}

StreamSink::StreamSink(Sim& sim, Top* top) : sim_(sim), top_(top) {
  sim_.on_core_sample([this] { sample(); });
  sim_.on_core_rise([this] { rise(); });
  top_->m_axis_tready = 0;
}

void StreamSink::set_reset(bool asserted) {
  in_reset_ = asserted;
  if (asserted) {
    if (!current_.bytes.empty()) {
      current_.truncated = true;
      packets_.push_back(current_);
      current_ = StreamPacket{};
    }
    waiting_ = false;
    stalled_this_packet_ = false;
  }
}

void StreamSink::stall(int64_t core_cycles) {
  stall_until_ = std::max(stall_until_, sim_.core_cycle() + 1 + core_cycles);
  ++stalls_done_;
  ready_ = false;
  top_->m_axis_tready = 0;
  sim_.touch();
}

void StreamSink::sample() {
  fire_ = false;
  const bool valid = top_->m_axis_tvalid;
  const int64_t cycle = sim_.core_cycle();
  if (in_reset_) {
    if (valid && sim_.checking()) sim_.report().error(format("stream: tvalid high while core_rst_n is low (cycle %lld)", (long long)cycle));
    return;
  }
  uint8_t beat[16];
  for (int b = 0; b < 16; ++b) beat[b] = uint8_t(get_field(top_->m_axis_tdata, 8 * b, 8));
  const bool last = top_->m_axis_tlast;

  // Valid holds with stable data until taken, and never falls in a packet
  if (waiting_ && (!valid || std::memcmp(beat, waiting_beat_, 16) != 0 || last != waiting_last_))
    sim_.report().error(format("stream: tvalid, tdata or tlast changed before tready (cycle %lld)", (long long)cycle));
  if (!valid && !current_.bytes.empty())
    sim_.report().error(format("stream: tvalid low inside a packet (cycle %lld)", (long long)cycle));
  if (valid && (top_->m_axis_tkeep & 0xffff) != 0xffff)
    sim_.report().error(format("stream: tkeep 0x%04x is not all ones (cycle %lld)", unsigned(top_->m_axis_tkeep),
                               (long long)cycle));

  fire_ = valid && ready_;
  waiting_ = valid && !ready_;
  std::memcpy(beat_, beat, 16);
  std::memcpy(waiting_beat_, beat, 16);
  last_ = last;
  waiting_last_ = last;
}

void StreamSink::finish_packet() {
  StreamPacket& packet = current_;
  const PacketHeader header = packet.header();
  const unsigned pairs = header.bins / 2;
  const size_t expected = PacketHeader::kBytes + 16 * ((pairs + 15) / 16) + 64 * size_t(pairs);
  if (packet.bytes.size() != expected)
    sim_.report().error(format("stream: packet of %zu bytes, its header (%u bins) gives %zu: %s", packet.bytes.size(),
                               header.bins, expected, header.describe().c_str()));
  packets_.push_back(std::move(packet));
  current_ = StreamPacket{};
}

void StreamSink::rise() {
  const int64_t cycle = sim_.core_cycle();
  if (fire_) {
    if (current_.bytes.empty()) current_.first_cycle = cycle - 1;
    current_.bytes.insert(current_.bytes.end(), beat_, beat_ + 16);
    current_.last_cycle = cycle - 1;
    if (last_) {
      finish_packet();
      stalled_this_packet_ = false;
    }
  }

  // Chirp stall starts when a chirp's first packet is presented
  if (!in_reset_ && chirp_stall_ > 0 && current_.bytes.empty() && !stalled_this_packet_ && top_->m_axis_tvalid) {
    const uint8_t flags = uint8_t(get_field(top_->m_axis_tdata, 8 * 15, 8));
    if (flags & PacketHeader::kFirstPacket) {
      stall_until_ = cycle + chirp_stall_;
      stalled_this_packet_ = true;
      ++stalls_done_;
    }
  }

  if (in_reset_) {
    ready_ = false;
  } else if (cycle < stall_until_) {
    ready_ = false;
  } else {
    ready_ = ready_percent_ >= 100 || unsigned(sim_.random()() % 100) < ready_percent_;
  }
  top_->m_axis_tready = ready_;
  sim_.touch();
}

#endif

}  // namespace ctg::harness
