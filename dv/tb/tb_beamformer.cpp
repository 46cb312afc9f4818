// Upstream beamformer model and input stream driver

#include "tb_beamformer.h"

#include <algorithm>
#include <cmath>

#include "../../sw/mfrb_regs.h"

const char* fault_name(Fault fault) {
  switch (fault) {
    case Fault::kNone: return "none";
    case Fault::kTlastOnHeader: return "tlast on header";
    case Fault::kBadMagic: return "bad magic";
    case Fault::kBadVersion: return "bad version";
    case Fault::kBadBeam: return "bad beam";
    case Fault::kBadChannels: return "bad channel count";
    case Fault::kEarlyTlast: return "early tlast";
    case Fault::kMissingTlast: return "missing tlast";
  }
  return "?";
}

Beamformer::Beamformer(uint32_t num_beams, uint32_t num_channels, uint64_t seed)
    : num_beams_(num_beams), num_channels_(num_channels), rng_(seed), noise_(num_beams) {}

uint32_t Beamformer::uniform(uint32_t low, uint32_t high) {
  return std::uniform_int_distribution<uint32_t>(low, high)(rng_);
}

std::vector<uint8_t> Beamformer::spectrum(uint32_t beam, Rfi rfi) {
  std::normal_distribution<double> gauss(noise_[beam].mean, noise_[beam].sigma);
  std::vector<double> level(num_channels_);
  for (double& v : level) v = gauss(rng_);

  // Add interference on top of the noise
  switch (rfi) {
    case Rfi::kNone:
      break;
    case Rfi::kNarrowband: {
      uint32_t width = uniform(1, 4);
      uint32_t first = uniform(0, num_channels_ - width);
      double amplitude = uniform(60, 160);
      for (uint32_t c = first; c < first + width; c++) level[c] += amplitude;
      break;
    }
    case Rfi::kBroadband: {
      double amplitude = uniform(40, 150);
      for (double& v : level) v += amplitude;
      break;
    }
    case Rfi::kZeroDm: {
      double offset = double(uniform(0, 120)) - 60.0;
      for (double& v : level) v += offset;
      break;
    }
    case Rfi::kSaturate:
      for (double& v : level) v = chance(50) ? 255.0 + uniform(0, 80) : -double(uniform(0, 80));
      break;
  }

  std::vector<uint8_t> out(num_channels_);
  for (uint32_t c = 0; c < num_channels_; c++) {
    out[c] = uint8_t(std::clamp<long>(std::lround(level[c]), 0, 255));
  }
  return out;
}

Packet Beamformer::packet(uint32_t beam, uint64_t seq, const std::vector<uint8_t>& data,
                          uint16_t flags, Fault fault) {
  Packet p;
  p.beam = beam;
  p.seq = seq;
  p.flags = flags;
  p.data = data;

  // Header fields
  uint32_t magic = MFRB_HDR_MAGIC;
  uint32_t version = MFRB_HDR_VERSION;
  uint32_t beam_field = beam;
  uint32_t channels = num_channels_;
  if (fault == Fault::kBadMagic) magic ^= 1u << uniform(0, 15);
  if (fault == Fault::kBadVersion) version = uniform(2, 255);
  if (fault == Fault::kBadBeam) beam_field = uniform(num_beams_, 255);
  if (fault == Fault::kBadChannels) channels = chance(50) ? num_channels_ * 2 : uniform(0, num_channels_ - 1);

  StreamBeat header{};
  header.bytes[0] = uint8_t(magic);
  header.bytes[1] = uint8_t(magic >> 8);
  header.bytes[2] = uint8_t(version);
  header.bytes[3] = uint8_t(beam_field);
  for (int i = 0; i < 6; i++) header.bytes[4 + i] = uint8_t(seq >> (8 * i));
  uint16_t ignored = uint16_t(uniform(0, 0xFFFF) & ~MFRB_UFLAG_BAD);
  uint16_t flag_field = uint16_t(flags | (chance(20) ? ignored : 0));
  header.bytes[10] = uint8_t(flag_field);
  header.bytes[11] = uint8_t(flag_field >> 8);
  header.bytes[12] = uint8_t(channels);
  header.bytes[13] = uint8_t(channels >> 8);
  header.bytes[14] = uint8_t(uniform(0, 255));
  header.bytes[15] = uint8_t(uniform(0, 255));
  header.last = fault == Fault::kTlastOnHeader;
  p.beats.push_back(header);
  if (header.last) return p;

  // Data beats, channel c in byte c mod 16 of beat c / 16
  uint32_t beats = num_channels_ / 16;
  for (uint32_t i = 0; i < beats; i++) {
    StreamBeat beat{};
    for (uint32_t b = 0; b < 16; b++) beat.bytes[b] = data[i * 16 + b];
    beat.last = i + 1 == beats;
    p.beats.push_back(beat);
  }

  // Length faults, and sometimes a wrong length behind a bad header as well
  bool header_fault = fault == Fault::kBadMagic || fault == Fault::kBadVersion ||
                      fault == Fault::kBadBeam || fault == Fault::kBadChannels;
  Fault length = fault;
  if (header_fault && chance(30)) length = chance(50) ? Fault::kEarlyTlast : Fault::kMissingTlast;
  if (length == Fault::kEarlyTlast) {
    uint32_t keep = uniform(1, beats - 1);
    p.beats.resize(1 + keep);
    p.beats.back().last = true;
  } else if (length == Fault::kMissingTlast) {
    p.beats.back().last = false;
    uint32_t extra = uniform(1, 6);
    for (uint32_t i = 0; i < extra; i++) {
      StreamBeat beat{};
      for (uint8_t& byte : beat.bytes) byte = uint8_t(uniform(0, 255));
      beat.last = i + 1 == extra;
      p.beats.push_back(beat);
    }
  }
  return p;
}

Packet Beamformer::spectrum_packet(uint32_t beam, uint64_t seq, Rfi rfi, uint16_t flags) {
  return packet(beam, seq, spectrum(beam, rfi), flags);
}

// Stream driver

StreamDriver::StreamDriver(uint64_t seed, BeatSink on_beat)
    : rng_(seed), on_beat_(std::move(on_beat)) {}

void StreamDriver::drive(bool& tvalid, uint32_t* tdata, bool& tlast) {
  since_start_++;

  // Start the next packet when its spacing has passed
  if (!in_packet_ && !queue_.empty() && !paused && idle_wait_ == 0 &&
      since_start_ >= packet_spacing) {
    in_packet_ = true;
    beat_index_ = 0;
    since_start_ = 0;
  }
  if (idle_wait_ > 0) idle_wait_--;

  // Keep valid up once shown, otherwise insert random gaps
  if (in_packet_ && !valid_) {
    valid_ = std::uniform_int_distribution<uint32_t>(0, 99)(rng_) >= valid_gap_percent;
  }
  if (!in_packet_) valid_ = false;

  tvalid = valid_;
  tlast = false;
  for (int w = 0; w < 4; w++) tdata[w] = 0;
  if (!valid_) return;

  const StreamBeat& beat = queue_.front().beats[beat_index_];
  for (int w = 0; w < 4; w++) {
    tdata[w] = uint32_t(beat.bytes[4 * w]) | (uint32_t(beat.bytes[4 * w + 1]) << 8) |
               (uint32_t(beat.bytes[4 * w + 2]) << 16) | (uint32_t(beat.bytes[4 * w + 3]) << 24);
  }
  tlast = beat.last;
}

void StreamDriver::edge(bool tvalid, bool tready) {
  if (!tvalid) return;
  if (!tready) {
    held_cycles_++;
    return;
  }

  const Packet& packet = queue_.front();
  on_beat_(packet.beats[beat_index_]);
  beats_sent_++;
  valid_ = false;
  beat_index_++;
  if (beat_index_ == packet.beats.size()) {
    queue_.pop_front();
    in_packet_ = false;
    packets_sent_++;
    idle_wait_ = std::uniform_int_distribution<uint32_t>(0, packet_gap_max)(rng_);
  }
}

void StreamDriver::abort_packet() {
  if (in_packet_) queue_.pop_front();
  in_packet_ = false;
  valid_ = false;
  beat_index_ = 0;
}
