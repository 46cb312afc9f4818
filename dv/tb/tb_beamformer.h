// Upstream beamformer model and input stream driver

#ifndef MFRB_TB_BEAMFORMER_H
#define MFRB_TB_BEAMFORMER_H

#include <cstdint>
#include <deque>
#include <functional>
#include <random>
#include <string>
#include <vector>

#include "mfrb_state.h"

struct StreamBeat {
  uint8_t bytes[16];
  bool last;
};

// Header faults the beamformer can put into a packet
enum class Fault {
  kNone,
  kTlastOnHeader,
  kBadMagic,
  kBadVersion,
  kBadBeam,
  kBadChannels,
  kEarlyTlast,
  kMissingTlast,
};

const char* fault_name(Fault fault);

struct Packet {
  uint32_t beam = 0;
  uint64_t seq = 0;
  uint16_t flags = 0;
  std::vector<uint8_t> data;
  std::vector<StreamBeat> beats;

  void checkpoint(StateFile& file) { transfer_all(file, beam, seq, flags, data, beats); }
};

// Per-beam noise and interference settings
struct BeamNoise {
  double mean = 96.0;
  double sigma = 12.0;
};

enum class Rfi { kNone, kNarrowband, kBroadband, kZeroDm, kSaturate };

class Beamformer {
 public:
  Beamformer(uint32_t num_beams, uint32_t num_channels, uint64_t seed);

  BeamNoise& noise(uint32_t beam) { return noise_[beam]; }

  // Spectrum content
  std::vector<uint8_t> spectrum(uint32_t beam, Rfi rfi = Rfi::kNone);

  // Packet framing, with an optional fault
  Packet packet(uint32_t beam, uint64_t seq, const std::vector<uint8_t>& data,
                uint16_t flags = 0, Fault fault = Fault::kNone);
  Packet spectrum_packet(uint32_t beam, uint64_t seq, Rfi rfi = Rfi::kNone, uint16_t flags = 0);

  std::mt19937_64& rng() { return rng_; }
  uint32_t uniform(uint32_t low, uint32_t high);
  bool chance(uint32_t percent) { return uniform(0, 99) < percent; }

  void checkpoint(StateFile& file) {
    transfer_all(file, num_beams_, num_channels_, rng_, noise_, narrow_first_);
  }

 private:
  uint32_t num_beams_;
  uint32_t num_channels_;
  std::mt19937_64 rng_;
  std::vector<BeamNoise> noise_;
  uint32_t narrow_first_ = 0;
};

// Drives s_axis from a queue of packets
class StreamDriver {
 public:
  using BeatSink = std::function<void(const StreamBeat&)>;

  StreamDriver(uint64_t seed, BeatSink on_beat);

  void push(const Packet& packet) { queue_.push_back(packet); }
  bool idle() const { return queue_.empty() && !in_packet_; }
  bool in_packet() const { return in_packet_; }
  size_t queued() const { return queue_.size(); }
  // The beat shown for the coming edge is the first beat of a packet
  bool showing_header() const { return in_packet_ && valid_ && beat_index_ == 0; }
  // The header of the open packet has been taken and its last beat has not
  bool mid_packet() const { return in_packet_ && beat_index_ > 0; }

  // Traffic shape
  uint32_t valid_gap_percent = 10;
  uint32_t packet_gap_max = 3;
  uint32_t packet_spacing = 0;
  bool paused = false;

  // Present the beat for the coming edge
  void drive(bool& tvalid, uint32_t* tdata, bool& tlast);
  // Account for the edge just taken
  void edge(bool tvalid, bool tready);

  void abort_packet();
  // Drop the open packet while it is still at the front, then the rest
  void clear() {
    abort_packet();
    queue_.clear();
  }

  uint64_t beats_sent() const { return beats_sent_; }
  uint64_t packets_sent() const { return packets_sent_; }
  uint64_t held_cycles() const { return held_cycles_; }

  // The beat sink is wiring and stays as the harness set it
  void checkpoint(StateFile& file) {
    transfer_all(file, valid_gap_percent, packet_gap_max, packet_spacing, paused, rng_, queue_,
                 in_packet_, beat_index_, valid_, idle_wait_, since_start_, beats_sent_,
                 packets_sent_, held_cycles_);
  }

 private:
  std::mt19937_64 rng_;
  BeatSink on_beat_;
  std::deque<Packet> queue_;
  bool in_packet_ = false;
  size_t beat_index_ = 0;
  bool valid_ = false;
  uint32_t idle_wait_ = 0;
  uint64_t since_start_ = 0;
  uint64_t beats_sent_ = 0;
  uint64_t packets_sent_ = 0;
  uint64_t held_cycles_ = 0;
};

#endif
