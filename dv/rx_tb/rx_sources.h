// ADC sources and frame composition for the receiver bench

#pragma once

#include <array>
#include <cstdint>
#include <memory>
#include <vector>

#include "channel.h"

namespace rxtb {

using AdcWord = std::array<int8_t, 5>;

// Something the ADC samples: a word of five samples starting at a receiver time
class Source {
 public:
  virtual ~Source() = default;
  virtual void word(int64_t time, AdcWord& i, AdcWord& q) = 0;
};

// A frame through the channel model. The chips can be replaced by a composed frame, whose
// chip 0 is then at t_first, and the signal can be cut at a chip so that the rest is noise.
class ChannelSource : public Source {
 public:
  // Bench times are the channel's times plus offset, a multiple of 2^40
  ChannelSource(const al_channel::Config& config, int64_t offset);
  void word(int64_t time, AdcWord& i, AdcWord& q) override;
  double to_bench(double true_time) const { return channel_.to_rx(true_time) + static_cast<double>(offset_); }
  double to_bench_rx(double rx_time) const { return rx_time + static_cast<double>(offset_); }
  int64_t offset() const { return offset_; }

  void replace_chips(std::vector<int8_t> chips, int64_t t_first);
  void cut_at_chip(size_t chip) { cut_ = chip; }

  al_channel::Channel& channel() { return channel_; }
  const al_channel::Truth& truth() const { return channel_.truth(); }
  const al_channel::Config& config() const { return channel_.config(); }
  int64_t t_first() const { return t_first_; }
  size_t chip_count() const { return replaced_ ? chips_.size() : channel_.truth().chips.size(); }

 private:
  al_channel::Complex composed(int64_t k) const;

  al_channel::Channel channel_;
  int64_t offset_ = 0;
  bool replaced_ = false;
  std::vector<int8_t> chips_;
  int64_t t_first_ = 0;
  size_t cut_ = SIZE_MAX;
};

// Noise and nothing else, or silence
class SilentSource : public Source {
 public:
  void word(int64_t, AdcWord& i, AdcWord& q) override {
    i.fill(0);
    q.fill(0);
  }
};

// Data symbols from encoder output pairs, written from the data-symbol rules of the
// transmitter's specification. The scrambler state is carried from the PHR into the payload.
struct SymbolMapper {
  uint16_t state = 1;
  int burst_mode = 0;
  int draw();
  void map(const std::vector<std::array<uint8_t, 2>>& pairs, int chips_per_symbol, std::vector<int8_t>& out);
};

// A beacon built from its parts, so that a test can send what the transmitter never does:
// a PHR with fields of its choice, a PSDU with a wrong FCS, coded symbols with errors, or a
// preamble of any length and no SFD
struct Composed {
  al::Desc desc;                        // preamble, SFD, code, burst mode, scrambler seed
  int preamble_symbols = 0;             // 0 takes desc.preamble_len
  bool sfd = true;                      // false stops after the preamble
  uint32_t phr_bits = 0;                // 24-bit PHR as sent
  int phr_chips = 512;                  // chips a PHR symbol
  int payload_chips = 128;              // chips a payload symbol
  std::vector<uint8_t> psdu;            // bytes as sent, FCS included
  std::vector<int> corrupt_symbols;     // payload coded symbols to invert before encoding
  std::vector<int> corrupt_phr;         // PHR coded symbols to invert before encoding
  bool phr_only = false;
};
std::vector<int8_t> compose_chips(const Composed& c);

// Propagation, offsets and noise of one beacon
struct Air {
  double tau = 0.0;
  std::vector<al_channel::Path> paths{al_channel::Path{}};
  double carrier_ppm = 0.0;
  double carrier_phase = 0.0;
  double clock_ppm = 0.0;
  bool noise = false;
  double ebn0_db = 10.0;
  double adc_rms = 6.0;
  uint64_t seed = 1;
  bool send_frame = true;
};

// An anchor's beacon whose first chip leaves at bench time t_first, with the two clocks
// agreeing at adc_start (a bench time on the ADC word grid)
std::shared_ptr<ChannelSource> make_beacon(al::Desc d, const std::vector<uint8_t>& txbuf, uint8_t seq,
                                           int64_t t_first, int64_t adc_start, const Air& air);

// Bytes of a payload from a seed
std::vector<uint8_t> payload_bytes(uint64_t seed, size_t count);

}  // namespace rxtb
