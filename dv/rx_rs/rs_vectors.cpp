// RS reference vectors for the Python cross-check

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <numeric>
#include <random>
#include <vector>

#include "rs_ref.h"

namespace {

void write_symbols(FILE* out, const std::vector<uint8_t>& symbols) {
  for (uint8_t s : symbols) std::fprintf(out, " %d", s);
}

}  // namespace

int main(int argc, char** argv) {
  if (argc != 3) {
    std::fprintf(stderr, "usage: rs_vectors COUNT FILE\n");
    return 2;
  }
  const int count = std::atoi(argv[1]);
  FILE* out = std::fopen(argv[2], "w");
  if (!out) {
    std::perror(argv[2]);
    return 2;
  }
  std::mt19937 rng(0x52530001);
  int decoded = 0;
  int failed = 0;

  // Each line: kind, k, the input symbols, then the reference's answer
  for (int index = 0; index < count; index++) {
    int k = 1 + static_cast<int>(rng() % rs_ref::kMaxData);
    if (index % 11 == 0) k = 4;
    int n = k + rs_ref::kParity;
    std::vector<uint8_t> data(k);
    for (auto& d : data) d = rng() & 63;
    std::vector<uint8_t> word = rs_ref::encode(data);
    std::fprintf(out, "E %d", k);
    write_symbols(out, data);
    std::fprintf(out, " |");
    write_symbols(out, word);
    std::fprintf(out, "\n");

    // Errors at distinct random positions with nonzero values
    int errors = std::min(n, static_cast<int>(index % 9));
    std::vector<int> order(n);
    std::iota(order.begin(), order.end(), 0);
    std::shuffle(order.begin(), order.end(), rng);
    for (int e = 0; e < errors; e++) word[order[e]] ^= static_cast<uint8_t>(1 + rng() % 63);
    rs_ref::Result result = rs_ref::decode(word, k);
    (result.fail ? failed : decoded)++;
    std::fprintf(out, "D %d", k);
    write_symbols(out, word);
    std::fprintf(out, " | %d %d |", result.fail ? 1 : 0, result.corrections);
    write_symbols(out, result.data);
    std::fprintf(out, "\n");
  }
  std::fclose(out);
  std::printf("rs_vectors: %d blocks, %d decoded, %d failed, written to %s\n", count, decoded, failed, argv[2]);
  return 0;
}
