// ADC sources and frame composition for the receiver bench

#include "rx_sources.h"

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <stdexcept>

namespace rxtb {

namespace {

constexpr double kPi = 3.14159265358979323846;

}  // namespace

// Channel source

ChannelSource::ChannelSource(const al_channel::Config& config, int64_t offset) : channel_(config), offset_(offset) {
  t_first_ = channel_.truth().t_first;
}

void ChannelSource::replace_chips(std::vector<int8_t> chips, int64_t t_first) {
  chips_ = std::move(chips);
  t_first_ = t_first;
  replaced_ = true;
}

al_channel::Complex ChannelSource::composed(int64_t k) const {
  const al_channel::Config& c = channel_.config();
  double t = channel_.true_time(k);
  size_t end = std::min(cut_, chips_.size());
  al_channel::Complex sum{0.0, 0.0};
  for (const al_channel::Path& p : c.paths) {
    double shift = c.tau + p.delay;

    // Chips whose pulse support holds t
    double base = t - shift - static_cast<double>(t_first_);
    int64_t first = static_cast<int64_t>(std::floor((base - al_channel::kPulseEndUnits) / al_channel::kChipUnits));
    int64_t last = static_cast<int64_t>(std::ceil((base - al_channel::kPulseStartUnits) / al_channel::kChipUnits));
    double value = 0.0;
    for (int64_t n = std::max<int64_t>(first, 0); n <= last && n < static_cast<int64_t>(end); n++) {
      int8_t chip = chips_[static_cast<size_t>(n)];
      if (chip == 0) continue;
      double u = base - static_cast<double>(al_channel::kChipUnits * n);
      if (u <= al_channel::kPulseStartUnits || u >= al_channel::kPulseEndUnits) continue;
      value += chip * al_channel::pulse_units(c.desc.shape, u);
    }
    sum += p.gain * value;
  }

  // Carrier offset from the first chip
  double turns = c.carrier_ppm * 1e-6 * al_channel::kCarrierCyclesPerUnit * (t - static_cast<double>(t_first_));
  double angle = 2.0 * kPi * turns + c.carrier_phase;
  return sum * al_channel::Complex(std::cos(angle), std::sin(angle));
}

void ChannelSource::word(int64_t time, AdcWord& i, AdcWord& q) {
  int64_t offset = time - offset_ - channel_.config().adc_start;
  if (offset % al_channel::kSampleUnits != 0) throw std::logic_error("ADC word off the channel's sample grid");
  int64_t k0 = offset / al_channel::kSampleUnits;
  for (int lane = 0; lane < al_channel::kAdcLanes; lane++) {
    int64_t k = k0 + lane;
    al_channel::Complex x;
    if (replaced_) {
      x = composed(k);
    } else if (cut_ != SIZE_MAX) {
      x = channel_.signal_of(k, 0, std::min(cut_, channel_.truth().chips.size()));
    } else {
      x = channel_.signal(k);
    }
    x += channel_.noise(k);
    channel_.quantise(x, i[static_cast<size_t>(lane)], q[static_cast<size_t>(lane)]);
  }
}

// Data symbols

int SymbolMapper::draw() {
  int s = ((state >> 13) ^ (state >> 14)) & 1;
  state = static_cast<uint16_t>(((state << 1) | s) & 0x7FFF);
  return s;
}

void SymbolMapper::map(const std::vector<std::array<uint8_t, 2>>& pairs, int chips_per_symbol,
                       std::vector<int8_t>& out) {
  int half = chips_per_symbol / 2;
  for (const auto& pair : pairs) {
    size_t base = out.size();
    out.resize(base + static_cast<size_t>(chips_per_symbol), 0);
    size_t start = base + static_cast<size_t>(pair[0] ? half : 0);
    int length = chips_per_symbol / 4;

    // Hop slot in the 62.4 MHz mode
    if (burst_mode == 0) {
      length = chips_per_symbol / 8;
      start += static_cast<size_t>(draw() * length);
    }
    for (int n = 0; n < length; n++) {
      int s = draw();
      out[start + static_cast<size_t>(n)] = ((pair[1] ^ s) == 0) ? 1 : -1;
    }
  }
}

// Composed beacons

std::vector<int8_t> compose_chips(const Composed& c) {
  std::vector<int8_t> chips;
  std::vector<int8_t> symbol = al::preamble_symbol(c.desc.code_index);
  if (symbol.empty()) throw std::invalid_argument("compose: code index out of range");

  // Preamble and SFD
  int repetitions = c.preamble_symbols > 0 ? c.preamble_symbols : c.desc.preamble_len;
  for (int r = 0; r < repetitions; r++) chips.insert(chips.end(), symbol.begin(), symbol.end());
  if (!c.sfd) return chips;
  for (int s = 0; s < 8; s++) {
    int sign = ((c.desc.sfd >> s) & 1) ? -1 : 1;
    for (int8_t chip : symbol) chips.push_back(static_cast<int8_t>(sign * chip));
  }

  // PHR as one shortened codeword of four data symbols
  std::vector<uint8_t> phr;
  for (int i = 0; i < 4; i++) phr.push_back(static_cast<uint8_t>((c.phr_bits >> (6 * i)) & 0x3F));
  std::vector<uint8_t> parity = al::rs_parity(phr);
  phr.insert(phr.end(), parity.begin(), parity.end());
  for (int index : c.corrupt_phr) {
    if (index >= 0 && static_cast<size_t>(index) < phr.size()) phr[static_cast<size_t>(index)] ^= 0x3F;
  }
  SymbolMapper mapper;
  mapper.state = c.desc.scr_seed;
  mapper.burst_mode = c.desc.burst_mode;
  mapper.map(al::conv_encode(phr), c.phr_chips, chips);
  if (c.phr_only || c.psdu.empty()) return chips;

  // Payload, with chosen coded symbols inverted
  std::vector<uint8_t> coded = al::payload_symbols(c.psdu);
  for (int index : c.corrupt_symbols) {
    if (index >= 0 && static_cast<size_t>(index) < coded.size()) coded[static_cast<size_t>(index)] ^= 0x3F;
  }
  mapper.map(al::conv_encode(coded), c.payload_chips, chips);
  return chips;
}

std::shared_ptr<ChannelSource> make_beacon(al::Desc d, const std::vector<uint8_t>& txbuf, uint8_t seq,
                                           int64_t t_first, int64_t adc_start, const Air& air) {
  constexpr int64_t kWrap = int64_t{1} << 40;

  // Place the frame by the at-time rule on the 40-bit circle
  int64_t t_r = t_first + static_cast<int64_t>(al::frame_span_units(d));
  int64_t wrapped = ((t_r % kWrap) + kWrap) % kWrap;
  int64_t offset = t_r - wrapped;
  d.timing = al::kAtTime;
  d.sched_time = static_cast<uint64_t>(((wrapped - d.antd) % kWrap + kWrap) % kWrap);

  al_channel::Config c;
  c.desc = d;
  c.seq = seq;
  c.txbuf = txbuf;
  c.send_frame = air.send_frame;
  c.tau = air.tau;
  c.paths = air.paths;
  c.carrier_ppm = air.carrier_ppm;
  c.carrier_phase = air.carrier_phase;
  c.clock_ppm = air.clock_ppm;
  c.noise = air.noise;
  c.ebn0_db = air.ebn0_db;
  c.adc_rms = air.adc_rms;
  c.adc_start = adc_start - offset;
  c.seed = air.seed;
  return std::make_shared<ChannelSource>(c, offset);
}

std::vector<uint8_t> payload_bytes(uint64_t seed, size_t count) {
  std::vector<uint8_t> bytes;
  for (size_t b = 0; b < count; b++) {
    uint64_t bits = al_channel::splitmix64(seed * 1024 + b);
    bytes.push_back(static_cast<uint8_t>(bits >> 56));
  }
  return bytes;
}

}  // namespace rxtb
