#pragma once

#include <array>
#include <cstddef>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <stdexcept>
#include <string>
#include <vector>

#include "cpm_modulator.h"
#include "pg_model.h"

class VerilatedContext;
class Vpg_cpm_demod;

namespace tb {

constexpr unsigned kChannels = 16;
constexpr uint64_t kClockKhz = 600000;

constexpr uint32_t kRegId = 0x000;
constexpr uint32_t kRegBuild = 0x004;
constexpr uint32_t kRegIrqEnable = 0x010;
constexpr uint32_t kRegCmd = 0x80;
constexpr uint32_t kRegStatus = 0x84;
constexpr uint32_t kRegEvent = 0x88;
constexpr uint32_t kRegCommitJob = 0x8C;
constexpr uint32_t kRegDropCount = 0x90;
constexpr uint32_t kRegSlipCount = 0x94;
constexpr uint32_t kRegLockCount = 0x98;
constexpr uint32_t kRegLossCount = 0x9C;
constexpr uint32_t kRegFalseCount = 0xA0;
constexpr uint32_t kRegJobCount = 0xA4;
constexpr uint32_t kRegProbeSumLow = 0xA8;
constexpr uint32_t kRegProbeSumHigh = 0xAC;
constexpr uint32_t kRegFifoLevel = 0xB0;
constexpr uint32_t kRegActiveCtrl = 0xC0;
constexpr uint32_t kRegActiveSymrate = 0xC4;
constexpr uint32_t kRegActiveSps = 0xC8;

inline uint32_t channel_base(unsigned channel) { return 0x1000 + 0x100 * channel; }
inline uint32_t profile_base(unsigned profile) { return 0x8000 + 0x400 * profile; }

struct TestFailure : std::runtime_error {
  using std::runtime_error::runtime_error;
};

class SampleSource {
 public:
  virtual ~SampleSource() = default;
  virtual pg::Cplx next() = 0;
};

class NoiseSource : public SampleSource {
 public:
  NoiseSource(uint64_t seed, int amplitude) : random_(seed), amplitude_(amplitude) {}
  pg::Cplx next() override;

 private:
  std::mt19937_64 random_;
  int amplitude_;
};

class ModulatorSource : public SampleSource {
 public:
  explicit ModulatorSource(const pg::CpmSettings &settings) : modulator_(settings) {}
  pg::Cplx next() override;
  const std::vector<int> &symbols() const { return modulator_.symbols(); }

 private:
  pg::CpmModulator modulator_;
};

struct Stream {
  std::shared_ptr<SampleSource> source;
  uint64_t rate_ksps = 0;
  bool flood = false;
  bool paused = false;
  double accumulator = 0.0;
  uint64_t generated = 0;
};

struct Context {
  std::unique_ptr<pg::ChannelModel> model;
  bool keep_unread = false;
  bool placed = false;
  uint64_t start = 0;
  uint64_t fed = 0;
  uint64_t matched = 0;
  uint64_t beats = 0;
  bool flushed = false;
  bool flush_allowed = false;
  bool ended_by_reset = false;
  bool probed = false;
  std::vector<uint8_t> received;
  std::deque<std::pair<uint64_t, pg::Config>> commits;
};

struct Channel {
  std::vector<pg::Cplx> log;
  std::deque<Context> contexts;
  pg::Config active;
  bool checked = true;
  bool counters_known = true;
  uint64_t expected_drops = 0;
  uint64_t slips = 0, locks = 0, losses = 0, false_locks = 0;
  uint64_t beats = 0;
  uint64_t wrong_words = 0;
  uint64_t disabled_at_job = 0;
};

struct OutputBeat {
  uint64_t cycle = 0;
  unsigned id = 0;
  uint32_t data = 0;
  uint64_t user = 0;
};

struct ApbAccess {
  uint64_t cycle = 0;
  uint32_t address = 0;
  bool write = false;
  uint32_t data = 0;
};

struct LoopSettings {
  std::map<std::string, std::string> values;
  bool has(const std::string &key) const { return values.count(key) != 0; }
  uint32_t number(const std::string &key) const;
};

LoopSettings read_loop_file(const std::string &path);
pg::Profile read_profile_file(const std::string &path);

struct CommitResult {
  bool applied = false;
  unsigned reason = 0;
  uint32_t commit_job = 0;
};

struct PendingCommit {
  pg::Config config;
  unsigned predicted = 0;
  uint32_t jobs_at_command = 0;
};

class Bench {
 public:
  Bench(bool coherent, uint64_t seed, uint64_t cycle_budget, bool assertions = true);
  ~Bench();

  bool coherent() const { return coherent_; }
  uint64_t cycle() const { return cycle_; }
  std::mt19937_64 &random() { return random_; }

  void tick();
  void run(uint64_t cycles);
  void reset(unsigned cycles);
  void reset_with_beat(unsigned cycles, unsigned channel, pg::Cplx sample);

  uint32_t apb_read(uint32_t address, bool expect_error = false);
  void apb_write(uint32_t address, uint32_t data, bool expect_error = false, unsigned max_waits = 1);
  uint64_t last_access_cycle() const { return apb_start_cycle_ + 1; }
  unsigned last_apb_waits() const { return last_apb_waits_; }

  void load_profile(unsigned index, const pg::Profile &profile);
  void write_shadow(unsigned channel, const pg::Config &config);
  CommitResult commit(unsigned channel, const pg::Config &config);
  void begin_commit(unsigned channel, const pg::Config &config);
  CommitResult finish_commit(unsigned channel);
  const PendingCommit &pending_commit(unsigned channel) const { return pending_commits_[channel]; }
  // soft reset under traffic, counting the samples dropped while it is pending
  void soft_reset_live(unsigned channel);
  void soft_reset(unsigned channel);
  void clear_counters(unsigned channel);
  void restart_context(unsigned channel, uint64_t start);

  void set_stream(unsigned channel, std::shared_ptr<SampleSource> source, uint64_t rate_ksps);
  void set_flood(unsigned channel, bool flood) { streams_[channel].flood = flood; }
  void pause(unsigned channel);
  void resume(unsigned channel) { streams_[channel].paused = false; }
  void stop_all();
  uint64_t sent(unsigned channel) const { return channels_[channel].log.size(); }

  bool irq() const;
  void set_ready_probability(double probability) {
    ready_probability_ = probability;
    ready_stalls_ = false;
  }
  void hold_ready(const std::string &reason);
  void set_watchdog(uint64_t cycles) { watchdog_limit_ = cycles; }
  // TREADY from a function of the cycle, or back to random with an empty function
  void set_ready_pattern(std::function<bool(uint64_t)> pattern) { ready_pattern_ = std::move(pattern); }

  Channel &channel(unsigned index) { return channels_[index]; }
  const pg::Profile &profile(unsigned index) const { return profiles_[index]; }
  void uncheck(unsigned channel) { channels_[channel].checked = false; }

  void quiesce(uint64_t max_cycles);
  void final_check(unsigned channel);
  uint64_t model_jobs(unsigned channel);
  std::vector<uint8_t> decisions(unsigned channel) const;

  void error(const std::string &message);
  unsigned error_count() const { return errors_; }
  void note(const std::string &message);

  uint64_t out_beats() const { return out_beats_; }
  void record_beats(bool on) { record_beats_ = on; }
  const std::vector<OutputBeat> &beat_record() const { return beat_record_; }
  // cycle of each input beat of one channel, by log entry, and of each APB access as the cycle in
  // which PENABLE rises, recorded from before the channel's first sample
  void record_timing(unsigned channel);
  const std::vector<uint64_t> &arrival_cycles() const { return arrival_cycles_; }
  const std::vector<ApbAccess> &apb_record() const { return apb_record_; }
  uint64_t stall_cycles() const { return stall_cycles_; }

  // reset observation, cycles after rst_n rose
  int ready_low_cycles_after_reset() const { return tready_low_after_reset_; }
  int pready_low_cycles_after_reset() const { return pready_low_after_reset_; }
  // an access set up in the two cycles after rst_n rises, which waits for the reset to end
  bool apb_started_in_reset() const { return apb_start_cycle_ - reset_release_cycle_ < 2; }

 private:
  void drive_source();
  void generate_samples();
  void on_sample(unsigned channel, pg::Cplx sample);
  void on_beat(unsigned id, uint32_t data, uint64_t user);
  bool try_beat(Channel &channel, Context &context, unsigned id, const pg::Beat &beat, std::string *why);
  void feed(Channel &channel, Context &context);
  void advance(Context &context, uint64_t jobs, bool by_decisions);
  void place(Channel &channel, size_t index);
  void close_front(unsigned id);
  void start_context(unsigned channel, const pg::Config &config, bool keep_unread, bool probe);

  bool coherent_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vpg_cpm_demod> top_;
  std::mt19937_64 random_;
  uint64_t cycle_ = 0;
  uint64_t cycle_budget_;
  uint64_t watchdog_limit_ = 400000;
  uint64_t last_progress_ = 0;
  unsigned errors_ = 0;
  unsigned printed_ = 0;

  std::array<Stream, kChannels> streams_;
  std::array<Channel, kChannels> channels_;
  std::array<pg::Profile, 4> profiles_;
  std::deque<std::pair<unsigned, pg::Cplx>> pending_;
  bool source_valid_ = false;
  unsigned source_id_ = 0;
  pg::Cplx source_sample_{};

  // default backpressure, random TREADY with short stalls drawn from their own generator
  double ready_probability_ = 0.9;
  bool ready_stalls_ = true;
  std::mt19937_64 stall_random_;
  uint64_t stall_left_ = 0;
  std::function<bool(uint64_t)> ready_pattern_;
  std::array<PendingCommit, kChannels> pending_commits_;
  std::array<uint64_t, kChannels> access_logs_{};
  bool held_valid_ = false;
  uint32_t held_data_ = 0;
  unsigned held_id_ = 0;
  uint64_t held_user_ = 0;
  uint64_t out_beats_ = 0;
  uint64_t stall_cycles_ = 0;
  bool record_beats_ = false;
  std::vector<OutputBeat> beat_record_;
  bool record_timing_ = false;
  unsigned timed_channel_ = 0;
  std::vector<uint64_t> arrival_cycles_;
  std::vector<ApbAccess> apb_record_;

  bool apb_done_ = false;
  uint32_t apb_rdata_ = 0;
  bool apb_error_ = false;
  unsigned last_apb_waits_ = 0;

  bool in_reset_ = false;
  uint64_t apb_start_cycle_ = 0;
  uint64_t reset_release_cycle_ = 0;
  int tready_low_after_reset_ = -1;
  int pready_low_after_reset_ = -1;
};

}  // namespace tb
