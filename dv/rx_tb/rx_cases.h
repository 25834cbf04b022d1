// Receiver top-level case lists and shared helpers

#pragma once

#include <cstdint>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "rx_bench.h"
#include "rx_host.h"
#include "rx_sources.h"

namespace rxtb {

struct Case {
  std::string name;
  std::function<void(Bench&)> run;
  std::string covers;
  int64_t time_base = 0;
};

std::vector<Case> directed_cases();
void add_status_cases(std::vector<Case>& list);
void add_host_cases(std::vector<Case>& list);
void add_cover_cases(std::vector<Case>& list);
void add_sync_cases(std::vector<Case>& list);
void add_edge_cases(std::vector<Case>& list);
void add_reset_cases(std::vector<Case>& list);
void add_poll_cases(std::vector<Case>& list);
void add_lock_cases(std::vector<Case>& list);
void add_bus_cases(std::vector<Case>& list);

// Least number of the SFD's symbols and the preamble symbol before it in which a polarity byte's
// pattern differs from an alternative that explains the same symbols
int sfd_distance(uint8_t sfd);

// Link figures over many beacons in noise, outside CI
struct LinkOptions {
  int beacons = 1000;
  int two_path = 200;
  int noise_windows = 1000;
  int shard = 0;
  int shards = 1;
  uint32_t acq = AL_RX_W_ACQ_RESET;  // W_ACQ of every window
  uint32_t cir = 0;                  // W_CIR, 0 takes the reset value
  int mode = -1;                     // rate and burst mode of every beacon, -1 takes all four in turn
  double ebn0_db = 8.0;              // Eb/N0 of the AWGN beacons and the noise-only windows
  double ppm = 0.0;                  // fixed carrier and clock offset, used where ppm_fixed is set
  bool ppm_fixed = false;
  int edge = 0;                      // 512-chip 124.8 MHz beacons at +40 ppm, and as many at -40 ppm
  int long_beacons = 0;              // 1,024-symbol preambles in the 512-chip 124.8 MHz mode, SFD distance 3 or more
  std::vector<double> curve;         // Eb/N0 points of a curve run, each with the beacon count
};
int run_link(Bench& b, const LinkOptions& options);

constexpr int64_t kSym = kSymbolUnits;
constexpr int64_t kLeadTime = 1500 * kUnitsPerCycle;  // from now to a window's T_open
constexpr int kLead = 64;

// Symbol and frame figures
constexpr double kTwoPi = 6.283185307179586;
constexpr int kSymbolSamples = 1016;
constexpr int kChipsPerSymbol = 508;
constexpr int kSfdSymbols = 8;

// Integrations and estimate after reset
constexpr int64_t kAcqSymbols = (AL_RX_W_ACQ_RESET & AL_RX_W_ACQ_SYMBOLS_MASK) >> AL_RX_W_ACQ_SYMBOLS_SHIFT;
constexpr int64_t kVerifySymbols = (AL_RX_W_ACQ_RESET & AL_RX_W_ACQ_VERIFY_MASK) >> AL_RX_W_ACQ_VERIFY_SHIFT;
constexpr int64_t kCirSymbols = (AL_RX_W_CIR_RESET & AL_RX_W_CIR_SYMBOLS_MASK) >> AL_RX_W_CIR_SYMBOLS_SHIFT;

// Lock follows the word that completes the verify integration by about 355 cycles (0.87 symbol)
constexpr double kLockDelaySymbols = 0.87;

// Symbols from the lock symbol to the first symbol raked on the window, the specification's budget
// (Lock to the first rake symbol). Cases print where their events fell, and those that aim at a
// count of raked symbols cover a symbol either side of it.
constexpr int64_t kLockToRake = 29;

al::Desc beacon(int chips, int burst, int preamble, int psdu, int code, uint8_t sfd, uint16_t seed, int shape = 0);
const char* mode_name(const al::Desc& d);

// T_open lies kLeadTime ahead, and the first chip leaves the anchor at T_open + open_to_first, so it
// arrives tau and the path delay later
struct Placement {
  int64_t t_open = 0;
  int64_t t_first = 0;  // anchor time of the first chip
};
Placement place(Bench& b, int64_t open_to_first);
std::shared_ptr<ChannelSource> source_at(Bench& b, const al::Desc& d, uint64_t payload_seed, const Placement& p,
                                         const Air& air);
double sample_phase(const Bench& b, double time);  // units after the latest ADC sample
WindowConfig window_at(const al::Desc& d, const Placement& p, int64_t open_to_first);
uint64_t end_limit(Bench& b, const ChannelSource& s);

// One beacon, start to record
struct Beacon {
  al::Desc desc;
  Air air;
  int64_t open_to_first = 2 * kSym;
  uint16_t antd = 0;
  uint64_t payload_seed = 1;
  int status = AL_RX_OK;
  uint32_t cir = 0;  // W_CIR, 0 takes the reset value
};
Window receive(Host& h, const Beacon& beacon, std::shared_ptr<ChannelSource>* out = nullptr);

double fraction(Bench& b);
uint16_t seed_of(Bench& b);
uint8_t sfd_of(Bench& b);

}  // namespace rxtb
