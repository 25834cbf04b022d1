// Reference model command line

#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <iostream>
#include <sstream>
#include <string>
#include <vector>

#include "al_model.h"

namespace {

using Args = std::vector<std::string>;

struct Failure {
  std::string message;
};

[[noreturn]] void fail(const std::string& message) { throw Failure{message}; }

uint64_t parse_number(const std::string& key, const std::string& text) {
  char* end = nullptr;
  uint64_t value = std::strtoull(text.c_str(), &end, 0);
  if (text.empty() || *end != '\0') fail("bad number for " + key + ": " + text);
  return value;
}

// Read a hex string, two digits per byte, ignoring spaces and commas
std::vector<uint8_t> parse_hex(const Args& args, size_t from) {
  std::string digits;
  for (size_t i = from; i < args.size(); i++) {
    for (char c : args[i]) {
      if (c != ' ' && c != ',') digits.push_back(c);
    }
  }
  if (digits.size() % 2) fail("odd number of hex digits");
  std::vector<uint8_t> bytes;
  for (size_t i = 0; i < digits.size(); i += 2) {
    std::string pair = digits.substr(i, 2);
    char* end = nullptr;
    long value = std::strtol(pair.c_str(), &end, 16);
    if (*end != '\0') fail("bad hex digits: " + pair);
    bytes.push_back(static_cast<uint8_t>(value));
  }
  return bytes;
}

std::string to_hex(const std::vector<uint8_t>& bytes) {
  std::string text;
  char buf[3];
  for (uint8_t b : bytes) {
    std::snprintf(buf, sizeof buf, "%02x", b);
    text += buf;
  }
  return text;
}

// Descriptor, sequence number and TX buffer from key=value words
struct Frame {
  al::Desc desc;
  uint8_t seq = 0;
  std::vector<uint8_t> txbuf = std::vector<uint8_t>(1024, 0);
  std::string table;
  uint64_t t_dec = 0;
  int phase = -1;
  al::AfeState afe;
  bool slot_on = false;
  long bytes = -1;
};

void parse_triple(const std::string& key, const std::string& text, uint64_t out[3]) {
  std::istringstream in(text);
  std::string part;
  for (int e = 0; e < 3; e++) {
    if (!std::getline(in, part, ',')) fail(key + " needs three values");
    out[e] = parse_number(key, part);
  }
}

Frame parse_frame(const Args& args, size_t from) {
  Frame f;
  al::Desc& d = f.desc;
  for (size_t i = from; i < args.size(); i++) {
    size_t eq = args[i].find('=');
    if (eq == std::string::npos) fail("expected key=value: " + args[i]);
    std::string key = args[i].substr(0, eq);
    std::string text = args[i].substr(eq + 1);
    uint64_t triple[3];
    if (key == "txbuf") {
      std::vector<uint8_t> bytes = parse_hex({text}, 0);
      if (bytes.size() > 1024) fail("txbuf over 1024 bytes");
      std::copy(bytes.begin(), bytes.end(), f.txbuf.begin());
    } else if (key == "table") {
      f.table = text;
    } else if (key == "lead" || key == "lag" || key == "high" || key == "high_cycles") {
      parse_triple(key, text, triple);
      for (int e = 0; e < 3; e++) {
        if (key == "lead") d.lead[e] = static_cast<uint16_t>(triple[e]);
        if (key == "lag") d.lag[e] = static_cast<uint16_t>(triple[e]);
        if (key == "high") f.afe.high[e] = triple[e] != 0;
        if (key == "high_cycles") f.afe.high_cycles[e] = static_cast<int>(triple[e]);
      }
    } else {
      uint64_t v = parse_number(key, text);
      int iv = static_cast<int>(v);
      if (key == "timing") d.timing = iv;
      else if (key == "sched_time") d.sched_time = v;
      else if (key == "slot_offset") d.slot_offset = static_cast<uint32_t>(v);
      else if (key == "buffer") d.buffer = iv;
      else if (key == "psdu_len") d.psdu_len = iv;
      else if (key == "auto_hdr") d.auto_hdr = v != 0;
      else if (key == "tag_id") d.tag_id = static_cast<uint16_t>(v);
      else if (key == "sym_len") d.sym_len = iv;
      else if (key == "burst_mode") d.burst_mode = iv;
      else if (key == "preamble_len") d.preamble_len = iv;
      else if (key == "code_index") d.code_index = iv;
      else if (key == "sfd") d.sfd = static_cast<uint8_t>(v);
      else if (key == "sts_mode") d.sts_mode = iv;
      else if (key == "sts_segments") d.sts_segments = iv;
      else if (key == "shape") d.shape = iv;
      else if (key == "gain") d.gain = iv;
      else if (key == "antd") d.antd = static_cast<uint16_t>(v);
      else if (key == "scr_seed") d.scr_seed = static_cast<uint16_t>(v);
      else if (key.size() == 8 && key.compare(0, 7, "sts_key") == 0 && key[7] >= '0' && key[7] <= '3')
        d.sts_key[static_cast<size_t>(key[7] - '0')] = static_cast<uint32_t>(v);
      else if (key.size() == 7 && key.compare(0, 6, "sts_iv") == 0 && key[6] >= '0' && key[6] <= '2')
        d.sts_iv[static_cast<size_t>(key[6] - '0')] = static_cast<uint32_t>(v);
      else if (key == "slot_on") f.slot_on = v != 0;
      else if (key == "bytes") f.bytes = static_cast<long>(v);
      else if (key == "seq") f.seq = static_cast<uint8_t>(v);
      else if (key == "t_dec") f.t_dec = v;
      else if (key == "phase") f.phase = iv & 15;
      else fail("unknown key: " + key);
    }
  }
  return f;
}

std::string chip_string(const std::vector<int8_t>& chips) {
  std::string text(chips.size(), '0');
  for (size_t i = 0; i < chips.size(); i++) text[i] = chips[i] > 0 ? '+' : (chips[i] < 0 ? '-' : '0');
  return text;
}

std::vector<int8_t> checked_chips(const Frame& f) {
  if (!al::desc_valid(f.desc, true)) fail("descriptor refused by the push check");
  return al::frame_chips(f.desc, f.txbuf.data(), f.seq);
}

void load_table(const Frame& f) {
  if (f.table.empty()) fail("table=PATH is required");
  if (!al::load_coef_table(f.table.c_str())) fail("cannot load " + f.table);
}

// Slot timer settings, slot index and write time from key=value words
std::string run_slot(const Args& args) {
  al::SlotConfig c;
  uint64_t k = 0;
  uint64_t t_write = 0;
  for (size_t i = 1; i < args.size(); i++) {
    size_t eq = args[i].find('=');
    if (eq == std::string::npos) fail("expected key=value: " + args[i]);
    std::string key = args[i].substr(0, eq);
    std::string text = args[i].substr(eq + 1);
    if (key == "corr") {
      char* end = nullptr;
      long long value = std::strtoll(text.c_str(), &end, 0);
      if (text.empty() || *end != '\0' || value < INT32_MIN || value > INT32_MAX) fail("bad corr: " + text);
      c.corr = static_cast<int32_t>(value);
      continue;
    }
    uint64_t v = parse_number(key, text);
    if (key == "start") c.start = v;
    else if (key == "period") c.period = static_cast<uint32_t>(v);
    else if (key == "jitter") c.jitter = v != 0;
    else if (key == "width") c.jitter_width = static_cast<int>(v);
    else if (key == "seed") c.jitter_seed = static_cast<uint16_t>(v);
    else if (key == "k") k = v;
    else if (key == "t") t_write = v;
    else fail("unknown key: " + key);
  }
  if (args[0] == "slot-valid") return al::slot_enable_valid(c, t_write) ? "1" : "0";
  return std::to_string(al::slot_start(c, k)) + " " + std::to_string(al::slot_jitter(c, k));
}

// Run one command, one line of output
std::string run(const Args& args) {
  if (args.empty()) fail("no command");
  const std::string& cmd = args[0];

  if (cmd == "crc16") {
    std::vector<uint8_t> bytes = parse_hex(args, 1);
    char buf[8];
    std::snprintf(buf, sizeof buf, "%04x", al::crc16(bytes.data(), bytes.size()));
    return buf;
  }
  if (cmd == "rs-parity") {
    std::vector<uint8_t> data = parse_hex(args, 1);
    if (data.empty() || data.size() > 55) fail("rs-parity takes 1 to 55 symbols");
    for (uint8_t m : data) {
      if (m > 63) fail("symbol above 63");
    }
    return to_hex(al::rs_parity(data));
  }
  if (cmd == "payload") return to_hex(al::payload_symbols(parse_hex(args, 1)));
  if (cmd == "conv") {
    std::string text;
    for (const auto& pair : al::conv_encode(parse_hex(args, 1))) {
      text.push_back(static_cast<char>('0' + pair[0]));
      text.push_back(static_cast<char>('0' + pair[1]));
    }
    return text;
  }
  if (cmd == "aes") {
    std::vector<uint8_t> bytes = parse_hex(args, 1);
    if (bytes.size() != 32) fail("aes takes a 16-byte key and a 16-byte block");
    std::array<uint8_t, 16> key, block;
    std::copy(bytes.begin(), bytes.begin() + 16, key.begin());
    std::copy(bytes.begin() + 16, bytes.end(), block.begin());
    std::array<uint8_t, 16> out = al::aes128_encrypt(key, block);
    return to_hex(std::vector<uint8_t>(out.begin(), out.end()));
  }
  if (cmd == "pn") {
    if (args.size() != 3) fail("pn takes a seed and a chip count");
    return chip_string(al::pn_chips(static_cast<uint16_t>(parse_number("seed", args[1])),
                                    static_cast<size_t>(parse_number("count", args[2]))));
  }
  if (cmd == "slot" || cmd == "slot-valid") return run_slot(args);
  if (cmd == "preamble") {
    if (args.size() != 2) fail("preamble takes a code index");
    return chip_string(al::preamble_symbol(static_cast<int>(parse_number("code", args[1]))));
  }

  Frame f = parse_frame(args, 1);
  if (cmd == "valid") return al::desc_valid(f.desc, f.slot_on) ? "1" : "0";
  if (cmd == "phr") {
    char buf[16];
    std::snprintf(buf, sizeof buf, "%06x ", al::phr_bits(f.desc));
    return buf + to_hex(al::phr_symbols(f.desc));
  }
  if (cmd == "psdu") return to_hex(al::psdu_bytes(f.desc, f.txbuf.data(), f.seq));
  if (cmd == "frame-chips") {
    std::vector<int8_t> chips = checked_chips(f);
    auto sections = al::section_chips(f.desc);
    std::ostringstream out;
    out << "rmarker=" << al::rmarker_chip_index(f.desc) << " sections=" << sections[0] << ',' << sections[1] << ','
        << sections[2] << ',' << sections[3] << " layout=";
    const char* separator = "";
    for (const al::SectionSpan& span : al::frame_layout(f.desc)) {
      out << separator << al::section_name(span.section) << ':' << span.count;
      separator = ",";
    }
    out << " chips=" << chip_string(chips);
    return out.str();
  }
  if (cmd == "sts-keystream") {
    size_t bytes = f.bytes >= 0 ? static_cast<size_t>(f.bytes) : 512 * static_cast<size_t>(al::sts_segment_count(f.desc));
    return to_hex(al::sts_keystream(f.desc, bytes));
  }
  if (cmd == "sts-chips") return chip_string(al::sts_chips(f.desc));
  if (cmd == "airtime") {
    if (!al::desc_valid(f.desc, true)) fail("descriptor refused by the push check");
    return std::to_string(al::airtime_units(f.desc));
  }
  if (cmd == "shape") {
    load_table(f);
    std::vector<int8_t> chips = checked_chips(f);
    // Take the phase of an at-time frame unless one is given
    int phase = f.phase;
    if (phase < 0) phase = static_cast<int>(al::t_first_from_t_r(f.desc, al::t_r_at_time(f.desc)) & 15);
    std::vector<int8_t> samples = al::shape_frame(chips, phase, f.desc.shape, f.desc.gain);
    std::ostringstream out;
    for (size_t i = 0; i < samples.size(); i++) out << (i ? " " : "") << static_cast<int>(samples[i]);
    return out.str();
  }
  if (cmd == "coef") {
    load_table(f);
    std::ostringstream out;
    for (int shape = 0; shape < 2; shape++) {
      for (int phase = 0; phase < 16; phase++) {
        for (int tap = 0; tap < 32; tap++) out << (shape || phase || tap ? " " : "") << al::coef(shape, phase, tap);
      }
    }
    return out.str();
  }
  if (cmd == "late") {
    std::ostringstream out;
    out << "late=" << al::is_late(f.desc, f.t_dec, f.afe) << " need=" << al::lead_need(f.desc, f.afe);
    return out.str();
  }
  if (cmd == "timing") {
    uint64_t t_r = f.desc.timing == al::kImmediate ? al::t_r_immediate(f.desc, f.t_dec, f.afe) : al::t_r_at_time(f.desc);
    std::ostringstream out;
    out << "t_r=" << t_r << " t_first=" << al::t_first_from_t_r(f.desc, t_r);
    return out.str();
  }
  fail("unknown command: " + cmd);
}

Args split(const std::string& line) {
  Args words;
  std::istringstream in(line);
  std::string word;
  while (in >> word) words.push_back(word);
  return words;
}

}  // namespace

int main(int argc, char** argv) {
  Args args(argv + 1, argv + argc);
  if (args.empty()) {
    std::fprintf(stderr,
                 "usage: al_model_cli COMMAND ...\n"
                 "  crc16 HEX | rs-parity HEX | payload HEX | conv HEX | preamble CODE\n"
                 "  aes KEY_HEX BLOCK_HEX | pn SEED COUNT\n"
                 "  valid|phr|psdu|frame-chips|late|timing|airtime KEY=VALUE ...\n"
                 "  sts-keystream|sts-chips KEY=VALUE ... (sts_key0..3, sts_iv0..2, bytes)\n"
                 "  slot|slot-valid start= period= corr= jitter= width= seed= k= t=\n"
                 "  shape|coef table=PATH KEY=VALUE ...\n"
                 "  batch (one command a line on standard input)\n");
    return 2;
  }

  // Batch mode answers one line per input line, in order
  if (args[0] == "batch") {
    std::string line;
    int line_no = 0;
    while (std::getline(std::cin, line)) {
      line_no++;
      try {
        std::cout << run(split(line)) << '\n';
      } catch (const Failure& f) {
        std::cerr << "al_model_cli: line " << line_no << ": " << f.message << '\n';
        return 1;
      }
    }
    return 0;
  }

  try {
    std::cout << run(args) << '\n';
  } catch (const Failure& f) {
    std::cerr << "al_model_cli: " << f.message << '\n';
    return 1;
  }
  return 0;
}
