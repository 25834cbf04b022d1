// Channel model command line

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <stdexcept>
#include <string>
#include <vector>

#include "channel.h"

namespace {

const char* const kUsage =
    "usage: channel_cli [key=value ...]\n"
    "frame:   psdu_len sym_len burst_mode preamble_len code_index sfd shape antd scr_seed\n"
    "         sched_time auto_hdr tag_id seq txbuf=HEX payload_seed=N frame=0|1\n"
    "channel: tau paths=DELAY:RE:IM[,...] carrier_ppm carrier_phase clock_ppm\n"
    "         ebn0 (noise on) adc_rms seed\n"
    "window:  start words out=PATH format=adc|float\n";

struct Failure : std::runtime_error {
  using std::runtime_error::runtime_error;
};

double parse_real(const std::string& key, const std::string& text) {
  char* end = nullptr;
  double value = std::strtod(text.c_str(), &end);
  if (text.empty() || *end != '\0') throw Failure("bad number for " + key + ": " + text);
  return value;
}

int64_t parse_whole(const std::string& key, const std::string& text) {
  char* end = nullptr;
  long long value = std::strtoll(text.c_str(), &end, 0);
  if (text.empty() || *end != '\0') throw Failure("bad number for " + key + ": " + text);
  return value;
}

std::vector<uint8_t> parse_hex(const std::string& text) {
  if (text.size() % 2) throw Failure("odd number of hex digits");
  std::vector<uint8_t> bytes;
  for (size_t i = 0; i < text.size(); i += 2) {
    std::string pair = text.substr(i, 2);
    char* end = nullptr;
    long value = std::strtol(pair.c_str(), &end, 16);
    if (*end != '\0') throw Failure("bad hex digits: " + pair);
    bytes.push_back(static_cast<uint8_t>(value));
  }
  return bytes;
}

std::vector<al_channel::Path> parse_paths(const std::string& text) {
  std::vector<al_channel::Path> paths;
  size_t from = 0;
  while (from <= text.size()) {
    size_t comma = text.find(',', from);
    std::string item = text.substr(from, comma == std::string::npos ? std::string::npos : comma - from);
    size_t first = item.find(':');
    size_t second = item.find(':', first == std::string::npos ? first : first + 1);
    if (first == std::string::npos || second == std::string::npos) throw Failure("path needs DELAY:RE:IM: " + item);
    al_channel::Path p;
    p.delay = parse_real("paths", item.substr(0, first));
    p.gain = {parse_real("paths", item.substr(first + 1, second - first - 1)),
              parse_real("paths", item.substr(second + 1))};
    paths.push_back(p);
    if (comma == std::string::npos) break;
    from = comma + 1;
  }
  return paths;
}

std::string hex_of(const std::vector<uint8_t>& bytes) {
  std::string text;
  char digits[3];
  for (uint8_t b : bytes) {
    std::snprintf(digits, sizeof digits, "%02x", b);
    text += digits;
  }
  return text;
}

int run(int argc, char** argv) {
  al_channel::Config c;
  c.desc.timing = al::kAtTime;
  bool have_time = false;
  bool have_start = false;
  int64_t start = 0;
  int64_t words = -1;
  int64_t payload_seed = -1;
  std::string out_path;
  std::string format = "adc";

  // Read the key=value words
  for (int a = 1; a < argc; a++) {
    std::string word = argv[a];
    if (word == "-h" || word == "--help") {
      std::fputs(kUsage, stdout);
      return 0;
    }
    size_t eq = word.find('=');
    if (eq == std::string::npos) throw Failure("expected key=value: " + word);
    std::string key = word.substr(0, eq);
    std::string value = word.substr(eq + 1);
    al::Desc& d = c.desc;
    if (key == "psdu_len") d.psdu_len = static_cast<int>(parse_whole(key, value));
    else if (key == "sym_len") d.sym_len = static_cast<int>(parse_whole(key, value));
    else if (key == "burst_mode") d.burst_mode = static_cast<int>(parse_whole(key, value));
    else if (key == "preamble_len") d.preamble_len = static_cast<int>(parse_whole(key, value));
    else if (key == "code_index") d.code_index = static_cast<int>(parse_whole(key, value));
    else if (key == "sfd") d.sfd = static_cast<uint8_t>(parse_whole(key, value));
    else if (key == "shape") d.shape = static_cast<int>(parse_whole(key, value));
    else if (key == "antd") d.antd = static_cast<uint16_t>(parse_whole(key, value));
    else if (key == "scr_seed") d.scr_seed = static_cast<uint16_t>(parse_whole(key, value));
    else if (key == "auto_hdr") d.auto_hdr = parse_whole(key, value) != 0;
    else if (key == "tag_id") d.tag_id = static_cast<uint16_t>(parse_whole(key, value));
    else if (key == "sched_time") {
      d.sched_time = static_cast<uint64_t>(parse_whole(key, value));
      have_time = true;
    } else if (key == "seq") c.seq = static_cast<uint8_t>(parse_whole(key, value));
    else if (key == "txbuf") c.txbuf = parse_hex(value);
    else if (key == "payload_seed") payload_seed = parse_whole(key, value);
    else if (key == "frame") c.send_frame = parse_whole(key, value) != 0;
    else if (key == "tau") c.tau = parse_real(key, value);
    else if (key == "paths") c.paths = parse_paths(value);
    else if (key == "carrier_ppm") c.carrier_ppm = parse_real(key, value);
    else if (key == "carrier_phase") c.carrier_phase = parse_real(key, value);
    else if (key == "clock_ppm") c.clock_ppm = parse_real(key, value);
    else if (key == "ebn0") {
      c.ebn0_db = parse_real(key, value);
      c.noise = true;
    } else if (key == "adc_rms") c.adc_rms = parse_real(key, value);
    else if (key == "seed") c.seed = static_cast<uint64_t>(parse_whole(key, value));
    else if (key == "start") {
      start = parse_whole(key, value);
      have_start = true;
    } else if (key == "words") words = parse_whole(key, value);
    else if (key == "out") out_path = value;
    else if (key == "format") format = value;
    else throw Failure("unknown key: " + key);
  }
  if (format != "adc" && format != "float") throw Failure("format is adc or float");

  // Payload bytes from a seed
  if (payload_seed >= 0) {
    c.txbuf.clear();
    for (int b = 0; b < 1024; b++) {
      uint64_t bits = al_channel::splitmix64(static_cast<uint64_t>(payload_seed) * 1024 + static_cast<uint64_t>(b));
      c.txbuf.push_back(static_cast<uint8_t>(bits >> 56));
    }
  }

  // Place the first chip at 2^20 units and open the window 50 words before the signal
  if (!have_time) c.desc.sched_time = al::frame_span_units(c.desc) + (uint64_t{1} << 20);
  c.adc_start = 0;
  if (!have_start) {
    al_channel::Channel probe(c);
    start = al_channel::kWordUnits * (probe.first_signal_word() - 50);
  }
  c.adc_start = start;
  al_channel::Channel ch(c);
  const al_channel::Truth& truth = ch.truth();
  if (words < 0) words = std::max<int64_t>(ch.last_signal_word() + 50, 1);

  std::FILE* out = out_path.empty() ? stdout : std::fopen(out_path.c_str(), "w");
  if (!out) throw Failure("cannot write " + out_path);
  std::fprintf(stderr, "channel: %lld words from time %lld to %s\n", static_cast<long long>(words),
               static_cast<long long>(start), out_path.empty() ? "standard output" : out_path.c_str());

  // Header of expected values
  std::fprintf(out, "# format %s\n", format.c_str());
  std::fprintf(out, "# adc_start %lld\n", static_cast<long long>(c.adc_start));
  std::fprintf(out, "# words %lld\n", static_cast<long long>(words));
  std::fprintf(out, "# t_first %lld\n", static_cast<long long>(truth.t_first));
  std::fprintf(out, "# t_r %lld\n", static_cast<long long>(truth.t_r));
  std::fprintf(out, "# arrival %.6f\n", truth.arrival);
  std::fprintf(out, "# arrival_rx %.6f\n", truth.arrival_rx);
  std::fprintf(out, "# last_chip_rx %.6f\n", truth.last_chip_rx);
  std::fprintf(out, "# signal_end_rx %.6f\n", truth.signal_end_rx);
  std::fprintf(out, "# psdu_len %d\n", c.desc.psdu_len);
  std::fprintf(out, "# psdu %s\n", truth.psdu.empty() ? "-" : hex_of(truth.psdu).c_str());
  std::fprintf(out, "# gain %.17g\n", truth.gain);
  std::fprintf(out, "# eb %.17g\n", truth.eb);
  std::fprintf(out, "# n0 %.17g\n", truth.n0);
  std::fprintf(out, "# preamble_power %.17g\n", truth.preamble_power);

  // One line a word: time, I of lanes 0 to 4, Q of lanes 0 to 4
  if (format == "adc") {
    for (int64_t m = 0; m < words; m++) {
      al_channel::Word w = ch.word(m);
      std::fprintf(out, "%lld", static_cast<long long>(w.time));
      for (int lane = 0; lane < al_channel::kAdcLanes; lane++) std::fprintf(out, " %d", w.i[lane]);
      for (int lane = 0; lane < al_channel::kAdcLanes; lane++) std::fprintf(out, " %d", w.q[lane]);
      std::fprintf(out, "\n");
    }
    const al_channel::Stats& s = ch.stats();
    std::fprintf(out, "# clamped %llu %llu of %llu\n", static_cast<unsigned long long>(s.clamped_high),
                 static_cast<unsigned long long>(s.clamped_low), static_cast<unsigned long long>(s.samples));
  } else {
    // One line a sample: index, then the unquantised sample before the ADC gain
    for (int64_t k = 0; k < words * al_channel::kAdcLanes; k++) {
      al_channel::Complex x = ch.sample(k);
      std::fprintf(out, "%lld %.17g %.17g\n", static_cast<long long>(k), x.real(), x.imag());
    }
  }
  if (out != stdout) std::fclose(out);
  return 0;
}

}  // namespace

int main(int argc, char** argv) {
  try {
    return run(argc, argv);
  } catch (const std::exception& e) {
    std::fprintf(stderr, "channel_cli: %s\n", e.what());
    return 1;
  }
}
