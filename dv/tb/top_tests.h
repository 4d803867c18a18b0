#pragma once

#include <cstdint>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "top_bench.h"

namespace tb {

extern std::string cases_dir;
extern const bool coherent_build;

// part of a split test run by this simulation, 1 to part_count, or 0 when the test runs whole
extern unsigned part_index;
extern unsigned part_count;
extern std::string shared_run_file;
extern uint64_t test_seed;

// items of a test handed out to the parts from first_part to part_count, in runs of nearly equal size
std::vector<unsigned> part_share(unsigned items, unsigned first_part = 1);

struct Gmsk {
  pg::Profile profile;
  LoopSettings loop;
};

Gmsk load_gmsk();
std::string sps_key(uint32_t sps);
std::string build_key(const LoopSettings &loop, const std::string &key);
void apply_false_lock(const LoopSettings &loop, pg::Config &config);
void set_ref_floor(pg::Config &config, uint32_t value);
int32_t ref_floor(const pg::Config &config);
unsigned loss_run_length(const pg::Config &config);
unsigned floor_run_length(const pg::Config &config);
pg::Config gmsk_config(const LoopSettings &loop, unsigned profile, uint32_t symrate, uint32_t sps);
uint64_t input_rate(const pg::Config &config);
// The offsets, symbols and noise of a channel are drawn from a generator seeded with the test seed
// and a stream number that the test gives each channel and context. Bench timing does not move them.
uint64_t stimulus_seed(uint64_t stream);
std::shared_ptr<ModulatorSource> modulator(uint32_t sps, double es_n0_db, uint64_t stream);
void start_channel(Bench &bench, unsigned channel, const pg::Config &config, std::shared_ptr<SampleSource> source);
void check_all(Bench &bench, uint64_t drain_cycles);
unsigned count_errors(const std::vector<uint8_t> &received, const std::vector<int> &sent, size_t skip, int *lag_out,
                      size_t *compared);

// top-level tests register themselves from their own files
struct TestCase {
  std::string name;
  uint64_t budget;
  std::function<void(Bench &)> body;
  unsigned parts = 0;
};

std::vector<TestCase> &test_registry();

struct TestRegistration {
  TestRegistration(const std::string &name, uint64_t budget, std::function<void(Bench &)> body, unsigned parts = 0) {
    test_registry().push_back({name, budget, std::move(body), parts});
  }
};

}  // namespace tb
