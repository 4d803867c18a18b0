#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <map>
#include <random>
#include <sstream>
#include <stdexcept>
#include <string>
#include <vector>

#include "cpm_modulator.h"
#include "pg_cpm_regs.h"
#include "pg_model.h"

namespace {

constexpr uint64_t kClockKhz = 600000;
constexpr unsigned kSymrate = 10000;
constexpr unsigned kSps = 0x4000;

// a drained channel can leave up to one job plus a partly filled macro word unread
constexpr unsigned kUnreadSamples = 13 + 7;

struct Options {
  std::string cases = "dv/tests/cases";
  std::string stimulus;
  std::string expected;
  std::vector<unsigned> channels = {0, 9};
  unsigned symbols = 400;
  unsigned drain = 6000;
  double es_n0_db = 14.0;
  uint64_t seed = 1;
  std::vector<std::string> modes;
  bool coherent = true;
  double freq_offset = 0.002;
  unsigned floor_windows = 0;
  unsigned loss_windows = 0;
};

struct Beat {
  unsigned channel = 0;
  uint32_t data = 0;
  uint64_t user = 0;
};

[[noreturn]] void fail(const std::string &message) { throw std::runtime_error(message); }

std::vector<std::string> data_lines(const std::string &path) {
  std::ifstream in(path);
  if (!in) fail("cannot open " + path);
  std::vector<std::string> lines;
  std::string line;
  while (std::getline(in, line))
    if (!line.empty() && line[0] != '#') lines.push_back(line);
  return lines;
}

pg::Profile read_profile(const std::string &path) {
  pg::Profile profile;
  unsigned count = 0;
  for (const std::string &line : data_lines(path)) {
    std::istringstream fields(line);
    std::string offset, data;
    if (!(fields >> offset >> data)) fail("unparsed line in " + path + ": " + line);
    profile.write(uint32_t(std::stoul(offset, nullptr, 16)), uint32_t(std::stoul(data, nullptr, 16)));
    ++count;
  }
  if (count == 0) fail("empty profile " + path);
  const std::string problem = profile.check();
  if (!problem.empty()) fail("bad profile " + path + ": " + problem);
  return profile;
}

std::map<std::string, uint32_t> read_loop(const std::string &path) {
  std::map<std::string, uint32_t> values;
  for (const std::string &line : data_lines(path)) {
    std::istringstream fields(line);
    std::string key, value;
    if (!(fields >> key >> value)) fail("unparsed line in " + path + ": " + line);
    if (key.rfind("gamma_", 0) == 0 || key.rfind("kp_", 0) == 0 || key.rfind("bt_", 0) == 0 || key == "tap_scale")
      continue;
    values[key] = uint32_t(std::stoul(value, nullptr, 0));
  }
  return values;
}

uint32_t number(const std::map<std::string, uint32_t> &loop, const std::string &key) {
  auto found = loop.find(key);
  if (found == loop.end()) fail("loop file has no key " + key);
  return found->second;
}

uint32_t number_or(const std::map<std::string, uint32_t> &loop, const std::string &key, uint32_t fallback) {
  auto found = loop.find(key);
  return found == loop.end() ? fallback : found->second;
}

// loop files from before the signed band give a magnitude, and its never-value is the widest band
void set_false_band(pg::Config &config, const std::map<std::string, uint32_t> &loop) {
  if (loop.count("threshold_false_high")) {
    config.reg[pg::REG_FALSE_HIGH] = number(loop, "threshold_false_high");
    config.reg[pg::REG_FALSE_LOW] = number(loop, "threshold_false_low");
    return;
  }
  const uint32_t magnitude = number(loop, "threshold_false");
  if (magnitude == 0xFFFFFFFFu) {
    config.reg[pg::REG_FALSE_HIGH] = 0x7FFFFFFFu;
    config.reg[pg::REG_FALSE_LOW] = 0x80000000u;
    return;
  }
  if (magnitude > 0x7FFFFFFFu) fail("threshold_false beyond the signed band");
  config.reg[pg::REG_FALSE_HIGH] = magnitude;
  config.reg[pg::REG_FALSE_LOW] = uint32_t(-int64_t(magnitude));
}

// coherent GMSK settings at four samples per symbol, as the top-level bench programs them
pg::Config gmsk_config(const std::map<std::string, uint32_t> &loop, unsigned profile) {
  pg::Config config;
  config.reg[pg::REG_CTRL] = PG_CTRL_ENABLE_MASK | (profile << PG_CTRL_PROFILE_SHIFT) |
                             (number(loop, "detect_mask") << PG_CTRL_DETECT_MASK_SHIFT) |
                             (number(loop, "ted_mask") << PG_CTRL_TED_MASK_SHIFT) |
                             (number(loop, "ped_mask") << PG_CTRL_PED_MASK_SHIFT) |
                             (number(loop, "fdd_pulse") << PG_CTRL_FDD_PULSE_SHIFT) |
                             (number(loop, "monitor_pulse") << PG_CTRL_MONITOR_PULSE_SHIFT) |
                             PG_CTRL_PHASE_SECOND_ORDER_MASK | (number(loop, "bm_shift") << PG_CTRL_BM_SHIFT_SHIFT);
  config.reg[pg::REG_SYMRATE] = kSymrate;
  config.reg[pg::REG_SPS] = kSps;
  config.reg[pg::REG_GAIN_TIMING_ACQ] = number(loop, "gain_timing_bt0.005_sps4");
  config.reg[pg::REG_GAIN_TIMING_TRK] = number(loop, "gain_timing_bt0.001_sps4");
  config.reg[pg::REG_GAIN_FREQ_ACQ] = number(loop, "gain_freq_bt0.005_sps4");
  config.reg[pg::REG_GAIN_FREQ_TRK] = number(loop, "gain_freq_bt0.001_sps4");
  config.reg[pg::REG_GAIN_PHASE_ACQ] = number(loop, "gain_phase2_bt0.01");
  config.reg[pg::REG_GAIN_PHASE_TRK] = number(loop, "gain_phase2_bt0.01");
  config.reg[pg::REG_GAIN_PHINT_ACQ] = number(loop, "gain_phint2_bt0.01");
  config.reg[pg::REG_GAIN_PHINT_TRK] = number(loop, "gain_phint2_bt0.01");
  config.reg[pg::REG_LOCK_WINDOW] = number(loop, "lock_window") | number_or(loop, "reseed_windows", 1) << 16 |
                                     number_or(loop, "refine_windows", 0) << 20;
  config.reg[pg::REG_FREQ_THRESHOLD] = number(loop, "threshold_freq");
  config.reg[pg::REG_TIMING_THRESHOLD] = number(loop, "threshold_timing");
  config.reg[pg::REG_PHASE_THRESHOLD] = number(loop, "threshold_phase");
  set_false_band(config, loop);
  config.reg[pg::REG_FREQ_SCHEDULE] = number_or(loop, "freq_schedule", 0);
  return config;
}

// one channel mode from its loop file, with the _nc keys in the noncoherent build, as the top-level bench sets it
struct Mode {
  std::string name;
  unsigned profile = 0;
  pg::Profile coefficients;
  std::map<std::string, uint32_t> loop;
  pg::CpmSettings signal;
};

Mode load_mode(const std::string &cases, const std::string &name) {
  Mode mode;
  mode.name = name;
  if (name == "gmsk") {
    mode.profile = 0;
  } else if (name == "2rc_h14" || name == "3rc_h12") {
    mode.profile = name == "2rc_h14" ? 1 : 2;
    mode.signal.bits_per_symbol = 2;
    mode.signal.pulse = pg::FrequencyPulse::rc;
    mode.signal.h = name == "2rc_h14" ? 0.25 : 0.5;
    mode.signal.length = name == "2rc_h14" ? 2 : 3;
  } else {
    fail("unknown mode " + name);
  }
  mode.coefficients = read_profile(cases + "/profile_" + name + ".txt");
  mode.loop = read_loop(cases + "/loop_" + name + ".txt");
  return mode;
}

pg::Config mode_config(const Mode &mode, bool coherent) {
  const auto &loop = mode.loop;
  auto pick = [&](const std::string &key) {
    return !coherent && loop.count(key + "_nc") ? number(loop, key + "_nc") : number(loop, key);
  };
  auto pick_or = [&](const std::string &key, uint32_t fallback) {
    if (!coherent && loop.count(key + "_nc")) return number(loop, key + "_nc");
    return number_or(loop, key, fallback);
  };
  const std::string timing = coherent ? "gain_timing_" : "gain_timing_nc_";
  const std::string freq = coherent ? "gain_freq_" : "gain_freq_nc_";
  pg::Config config;
  config.reg[pg::REG_CTRL] = PG_CTRL_ENABLE_MASK | (mode.profile << PG_CTRL_PROFILE_SHIFT) |
                             (pick("detect_mask") << PG_CTRL_DETECT_MASK_SHIFT) |
                             (pick("ted_mask") << PG_CTRL_TED_MASK_SHIFT) |
                             (number(loop, "ped_mask") << PG_CTRL_PED_MASK_SHIFT) |
                             (number(loop, "fdd_pulse") << PG_CTRL_FDD_PULSE_SHIFT) |
                             (number(loop, "monitor_pulse") << PG_CTRL_MONITOR_PULSE_SHIFT) |
                             PG_CTRL_PHASE_SECOND_ORDER_MASK | (pick("bm_shift") << PG_CTRL_BM_SHIFT_SHIFT);
  config.reg[pg::REG_SYMRATE] = kSymrate;
  config.reg[pg::REG_SPS] = kSps;
  config.reg[pg::REG_GAIN_TIMING_ACQ] = number(loop, timing + "acq_sps4");
  config.reg[pg::REG_GAIN_TIMING_TRK] = number(loop, timing + "trk_sps4");
  config.reg[pg::REG_GAIN_FREQ_ACQ] = number(loop, freq + "acq_sps4");
  config.reg[pg::REG_GAIN_FREQ_TRK] = number(loop, freq + "trk_sps4");
  config.reg[pg::REG_GAIN_PHASE_ACQ] = number(loop, "gain_phase2_acq");
  config.reg[pg::REG_GAIN_PHASE_TRK] = number(loop, "gain_phase2_trk");
  config.reg[pg::REG_GAIN_PHINT_ACQ] = number(loop, "gain_phint2_acq");
  config.reg[pg::REG_GAIN_PHINT_TRK] = number(loop, "gain_phint2_trk");
  config.reg[pg::REG_LOCK_WINDOW] = pick("lock_window") | pick_or("reseed_windows", 1) << 16 |
                                     pick_or("refine_windows", 0) << 20;
  config.reg[pg::REG_FREQ_THRESHOLD] = pick("threshold_freq");
  config.reg[pg::REG_TIMING_THRESHOLD] = pick("threshold_timing");
  config.reg[pg::REG_PHASE_THRESHOLD] = pick("threshold_phase");
  config.reg[pg::REG_FALSE_HIGH] = pick("threshold_false_high");
  config.reg[pg::REG_FALSE_LOW] = pick("threshold_false_low");
  config.reg[pg::REG_RESEED_JUMP] =
      !coherent && loop.count("reseed_jump_nc_sps4") ? number(loop, "reseed_jump_nc_sps4") : number(loop, "reseed_jump");
  config.reg[pg::REG_FREQ_SCHEDULE] = pick_or("freq_schedule", 0);
  return config;
}

std::vector<pg::Beat> model_beats(const pg::Config &config, const pg::Profile &profile,
                                  const std::vector<pg::IqSample> &samples, size_t count, bool coherent = true) {
  pg::ChannelModel model(coherent, config, profile);
  for (size_t k = 0; k < count; ++k) model.push(samples[k].i, samples[k].q);
  model.run();
  return model.beats();
}

class Writer {
 public:
  explicit Writer(const std::string &path) : file_(std::fopen(path.c_str(), "w")) {
    if (!file_) fail("cannot write " + path);
  }
  ~Writer() { std::fclose(file_); }

  void write(uint32_t address, uint32_t data) { std::fprintf(file_, "w %04x %08x\n", address, data); }
  void read(uint32_t address, uint32_t mask, uint32_t value) {
    std::fprintf(file_, "r %04x %08x %08x\n", address, mask, value);
  }
  void poll(uint32_t address, uint32_t mask, uint32_t value, unsigned limit) {
    std::fprintf(file_, "p %04x %08x %08x %x\n", address, mask, value, limit);
  }
  void sample(unsigned gap, unsigned channel, pg::IqSample sample) {
    const uint32_t data = (uint32_t(uint16_t(sample.q)) << 16) | uint16_t(sample.i);
    std::fprintf(file_, "s %x %x %08x\n", gap, channel, data);
  }
  void idle(unsigned cycles) { std::fprintf(file_, "i %x\n", cycles); }
  void end() { std::fprintf(file_, "e\n"); }

 private:
  std::FILE *file_;
};

void load_profile(Writer &out, unsigned index, const pg::Profile &profile) {
  const uint32_t base = PG_PROFILE_ADDR(index);
  out.write(base, profile.words[0]);
  for (unsigned w = 1; w <= 40; ++w) out.write(base + 4 * w, profile.words[w]);
  for (unsigned w = 64; w < 128; ++w) out.write(base + 4 * w, profile.words[w]);
  out.read(base + 4 * 17, 0xFFFFFFFFu, profile.words[17]);
}

void commit(Writer &out, unsigned channel, const pg::Config &config) {
  const uint32_t base = PG_CHANNEL_ADDR(channel);
  for (unsigned r = 0; r < pg::CONFIG_REGISTERS; ++r) out.write(base + 4 * r, config.reg[r]);
  out.write(base + PG_CH_CMD, PG_CMD_COMMIT);
  out.poll(base + PG_CH_STATUS, PG_STATUS_COMMIT_PENDING_MASK, 0, 2000);
  out.read(base + PG_CH_EVENT, PG_EVENT_COMMIT_APPLIED | PG_EVENT_COMMIT_REFUSED, PG_EVENT_COMMIT_APPLIED);
  out.write(base + PG_CH_EVENT, PG_EVENT_COMMIT_APPLIED | PG_EVENT_COMMIT_REFUSED);
  out.read(base + PG_CH_COMMIT_JOB, 0xFFFFFFFFu, 0);
  out.read(base + PG_CH_STATUS, PG_STATUS_ENABLE_MASK, PG_STATUS_ENABLE_MASK);
}

int generate(const Options &options) {
  const pg::Profile profile = read_profile(options.cases + "/profile_gmsk.txt");
  const auto loop = read_loop(options.cases + "/loop_gmsk.txt");
  const pg::Config config = gmsk_config(loop, 0);
  const unsigned input_rate = config.input_rate();
  std::mt19937_64 random(options.seed);
  std::uniform_real_distribution<double> unit(0.0, 1.0);

  // per channel, the sample count is trimmed until a drained channel has a known number of beats
  std::vector<std::vector<pg::IqSample>> samples;
  std::vector<std::vector<pg::Beat>> beats;
  for (size_t k = 0; k < options.channels.size(); ++k) {
    pg::CpmSettings settings;
    settings.sps = kSps;
    settings.timing_offset = unit(random);
    settings.phase_offset = 6.283185307 * unit(random);
    settings.freq_offset = 0.006 * (unit(random) - 0.5);
    settings.noise = true;
    settings.es_n0_db = options.es_n0_db;
    settings.seed = options.seed * 100 + options.channels[k];
    pg::CpmModulator modulator(settings);
    std::vector<pg::IqSample> stream = modulator.generate(size_t(options.symbols) * 4);
    size_t count = stream.size();
    for (;;) {
      if (count <= kUnreadSamples) fail("no sample count gives a definite number of beats");
      const auto all = model_beats(config, profile, stream, count);
      const auto fewer = model_beats(config, profile, stream, count - kUnreadSamples);
      if (all.size() == fewer.size()) {
        beats.push_back(all);
        break;
      }
      --count;
    }
    stream.resize(count);
    samples.push_back(stream);
  }

  Writer out(options.stimulus);
  out.read(PG_ID, 0xFFFFFFFFu, PG_ID_VALUE);
  out.read(PG_BUILD, 0xFFFFFFFFu, 0x00001001u);
  load_profile(out, 0, profile);
  for (unsigned channel : options.channels) commit(out, channel, config);

  // samples at each channel's input rate with the jitter of the top-level bench
  std::vector<double> accumulator(options.channels.size(), 0.0);
  std::vector<size_t> sent(options.channels.size(), 0);
  std::vector<std::pair<unsigned, pg::IqSample>> pending;
  unsigned gap = 0;
  size_t next = 0;
  std::uniform_real_distribution<double> jitter(0.5, 1.5);
  for (;;) {
    bool more = false;
    for (size_t k = 0; k < options.channels.size(); ++k) {
      if (sent[k] == samples[k].size()) continue;
      more = true;
      accumulator[k] += double(input_rate) * jitter(random);
      if (accumulator[k] >= double(kClockKhz)) {
        accumulator[k] -= double(kClockKhz);
        pending.emplace_back(options.channels[k], samples[k][sent[k]++]);
      }
    }
    if (next < pending.size()) {
      out.sample(gap, pending[next].first, pending[next].second);
      ++next;
      gap = 0;
    } else if (!more) {
      break;
    } else {
      ++gap;
    }
  }
  out.idle(options.drain);
  for (size_t k = 0; k < options.channels.size(); ++k) {
    const uint32_t base = PG_CHANNEL_ADDR(options.channels[k]);
    out.read(base + PG_CH_DROP_COUNT, 0xFFFFFFFFu, 0);
  }
  out.end();

  std::FILE *expected = std::fopen(options.expected.c_str(), "w");
  if (!expected) fail("cannot write " + options.expected);
  size_t total = 0;
  for (size_t k = 0; k < options.channels.size(); ++k) {
    for (const pg::Beat &beat : beats[k])
      std::fprintf(expected, "%x %08x %010" PRIx64 "\n", options.channels[k], beat.data,
                   (uint64_t(beat.first) << 6) | beat.count);
    total += beats[k].size();
    std::printf("channel %u: %zu samples, %zu beats expected\n", options.channels[k], samples[k].size(),
                beats[k].size());
  }
  std::fclose(expected);
  if (total == 0) fail("the stimulus produces no beats");
  return 0;
}

// what the registers can show of a drained channel
struct Outcome {
  std::vector<pg::Beat> beats;
  unsigned lock_state = 0;
  uint64_t counters[4] = {};
  bool same(const Outcome &other) const {
    if (beats.size() != other.beats.size() || lock_state != other.lock_state) return false;
    for (unsigned k = 0; k < 4; ++k)
      if (counters[k] != other.counters[k]) return false;
    return true;
  }
};

Outcome model_outcome(const pg::Config &config, const pg::Profile &profile, const std::vector<pg::IqSample> &samples,
                      size_t count, bool coherent) {
  pg::ChannelModel model(coherent, config, profile);
  for (size_t k = 0; k < count; ++k) model.push(samples[k].i, samples[k].q);
  model.run();
  Outcome outcome;
  outcome.beats = model.beats();
  outcome.lock_state = model.lock_state();
  outcome.counters[0] = model.slips();
  outcome.counters[1] = model.locks();
  outcome.counters[2] = model.losses();
  outcome.counters[3] = model.false_locks();
  return outcome;
}

// Channels of different modes through acquisition into tracking. Each channel is trimmed until its lock
// state, its counters and its beats are the same whether or not the last samples are processed, and a
// channel that is not in tracking at the end in the model is refused.
int generate_traffic(const Options &options) {
  if (options.modes.size() != options.channels.size()) fail("give one mode per channel");
  std::map<std::string, Mode> modes;
  for (const std::string &name : options.modes)
    if (!modes.count(name)) modes[name] = load_mode(options.cases, name);

  std::mt19937_64 random(options.seed);
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  std::vector<pg::Config> configs;
  std::vector<std::vector<pg::IqSample>> samples;
  std::vector<Outcome> outcomes;
  for (size_t k = 0; k < options.channels.size(); ++k) {
    const Mode &mode = modes.at(options.modes[k]);
    pg::Config config = mode_config(mode, options.coherent);
    config.reg[pg::REG_LOCK_WINDOW] |= (options.floor_windows & 3u) << 18 | (options.loss_windows & 3u) << 24;
    pg::CpmSettings settings = mode.signal;
    settings.sps = kSps;
    settings.timing_offset = unit(random);
    settings.phase_offset = 6.283185307 * unit(random);
    settings.freq_offset = k % 2 ? -options.freq_offset : options.freq_offset;
    settings.noise = true;
    settings.es_n0_db = options.es_n0_db;
    settings.seed = options.seed * 100 + options.channels[k];
    pg::CpmModulator modulator(settings);
    std::vector<pg::IqSample> stream = modulator.generate(size_t(options.symbols) * 4);
    size_t count = stream.size();
    for (;;) {
      if (count <= kUnreadSamples) fail("no sample count gives a definite end state");
      const Outcome all = model_outcome(config, mode.coefficients, stream, count, options.coherent);
      const Outcome fewer = model_outcome(config, mode.coefficients, stream, count - kUnreadSamples, options.coherent);
      if (all.same(fewer)) {
        outcomes.push_back(all);
        break;
      }
      --count;
    }
    if (outcomes.back().lock_state != 2 || outcomes.back().counters[1] == 0)
      fail("channel " + std::to_string(options.channels[k]) + " (" + mode.name +
           ") is not in tracking at the end in the model, lock state " + std::to_string(outcomes.back().lock_state));
    stream.resize(count);
    samples.push_back(stream);
    configs.push_back(config);
  }

  Writer out(options.stimulus);
  out.read(PG_ID, 0xFFFFFFFFu, PG_ID_VALUE);
  out.read(PG_BUILD, 0xFFFFFFFFu, options.coherent ? 0x00001001u : 0x00001000u);
  for (const auto &entry : modes) load_profile(out, entry.second.profile, entry.second.coefficients);
  for (size_t k = 0; k < options.channels.size(); ++k) commit(out, options.channels[k], configs[k]);

  // every channel at its own input rate with the jitter of the top-level bench
  std::vector<double> accumulator(options.channels.size(), 0.0);
  std::vector<size_t> sent(options.channels.size(), 0);
  std::vector<std::pair<unsigned, pg::IqSample>> pending;
  unsigned gap = 0;
  size_t next = 0;
  std::uniform_real_distribution<double> jitter(0.5, 1.5);
  for (;;) {
    bool more = false;
    for (size_t k = 0; k < options.channels.size(); ++k) {
      if (sent[k] == samples[k].size()) continue;
      more = true;
      accumulator[k] += double(configs[k].input_rate()) * jitter(random);
      if (accumulator[k] >= double(kClockKhz)) {
        accumulator[k] -= double(kClockKhz);
        pending.emplace_back(options.channels[k], samples[k][sent[k]++]);
      }
    }
    if (next < pending.size()) {
      out.sample(gap, pending[next].first, pending[next].second);
      ++next;
      gap = 0;
    } else if (!more) {
      break;
    } else {
      ++gap;
    }
  }
  out.idle(options.drain);

  // end state of each channel
  const uint32_t counter_offsets[4] = {PG_CH_SLIP_COUNT, PG_CH_LOCK_COUNT, PG_CH_LOSS_COUNT, PG_CH_FALSE_COUNT};
  for (size_t k = 0; k < options.channels.size(); ++k) {
    const uint32_t base = PG_CHANNEL_ADDR(options.channels[k]);
    out.read(base + PG_CH_DROP_COUNT, 0xFFFFFFFFu, 0);
    out.read(base + PG_CH_STATUS, 0x30u, outcomes[k].lock_state << 4);
    for (unsigned c = 0; c < 4; ++c) out.read(base + counter_offsets[c], 0xFFFFFFFFu, uint32_t(outcomes[k].counters[c]));
  }
  out.end();

  std::FILE *expected = std::fopen(options.expected.c_str(), "w");
  if (!expected) fail("cannot write " + options.expected);
  for (size_t k = 0; k < options.channels.size(); ++k) {
    for (const pg::Beat &beat : outcomes[k].beats)
      std::fprintf(expected, "%x %08x %010" PRIx64 "\n", options.channels[k], beat.data,
                   (uint64_t(beat.first) << 6) | beat.count);
    std::printf("channel %u, %s: %zu samples, %zu beats expected, lock state %u, %" PRIu64 " locks, %" PRIu64
                " losses, %" PRIu64 " false locks, %" PRIu64 " slips\n",
                options.channels[k], options.modes[k].c_str(), samples[k].size(), outcomes[k].beats.size(),
                outcomes[k].lock_state, outcomes[k].counters[1], outcomes[k].counters[2], outcomes[k].counters[3],
                outcomes[k].counters[0]);
  }
  std::fclose(expected);
  return 0;
}

std::vector<Beat> read_beats(const std::string &path) {
  std::ifstream in(path);
  if (!in) fail("cannot open " + path);
  std::vector<Beat> beats;
  std::string line;
  while (std::getline(in, line)) {
    if (line.empty()) continue;
    std::istringstream fields(line);
    std::string channel, data, user, extra;
    if (!(fields >> channel >> data >> user) || (fields >> extra) ||
        line.find_first_not_of("0123456789abcdefABCDEF \t") != std::string::npos)
      fail("unparsed line in " + path + ": " + line);
    beats.push_back({unsigned(std::stoul(channel, nullptr, 16)), uint32_t(std::stoul(data, nullptr, 16)),
                     uint64_t(std::stoull(user, nullptr, 16))});
  }
  return beats;
}

// beats of different channels may interleave in any order, so each channel is compared on its own
int compare(const std::string &expected_path, const std::string &seen_path) {
  const std::vector<Beat> expected = read_beats(expected_path);
  const std::vector<Beat> seen = read_beats(seen_path);
  std::map<unsigned, std::vector<Beat>> expected_by_channel, seen_by_channel;
  for (const Beat &beat : expected) expected_by_channel[beat.channel].push_back(beat);
  for (const Beat &beat : seen) seen_by_channel[beat.channel].push_back(beat);
  for (const auto &entry : seen_by_channel) expected_by_channel[entry.first];

  unsigned failures = 0;
  size_t matched = 0;
  for (const auto &entry : expected_by_channel) {
    const unsigned channel = entry.first;
    const std::vector<Beat> &want = entry.second;
    const std::vector<Beat> &got = seen_by_channel[channel];
    size_t first_wrong = 0;
    while (first_wrong < want.size() && first_wrong < got.size() && want[first_wrong].data == got[first_wrong].data &&
           want[first_wrong].user == got[first_wrong].user)
      ++first_wrong;
    if (first_wrong == want.size() && want.size() == got.size()) {
      std::printf("PASS channel %u: %zu beats match the model\n", channel, want.size());
      matched += want.size();
      continue;
    }
    ++failures;
    std::printf("FAIL channel %u: %zu beats expected, %zu seen, first difference at beat %zu\n", channel, want.size(),
                got.size(), first_wrong);
    if (first_wrong < want.size())
      std::printf("  expected data %08x user %010" PRIx64 "\n", want[first_wrong].data, want[first_wrong].user);
    if (first_wrong < got.size())
      std::printf("  seen     data %08x user %010" PRIx64 "\n", got[first_wrong].data, got[first_wrong].user);
  }
  if (expected.empty()) {
    std::printf("FAIL no beats expected\n");
    ++failures;
  }
  if (failures)
    std::printf("gate-sim compare: FAIL, %u of %zu channels differ from the model\n", failures,
                expected_by_channel.size());
  else
    std::printf("gate-sim compare: PASS, %zu beats on %zu channels match the model word for word\n", matched,
                expected_by_channel.size());
  return failures ? 1 : 0;
}

std::vector<std::string> split(const std::string &text) {
  std::vector<std::string> items;
  std::istringstream list(text);
  std::string item;
  while (std::getline(list, item, ',')) items.push_back(item);
  return items;
}

std::vector<unsigned> parse_channels(const std::string &text) {
  std::vector<unsigned> channels;
  std::istringstream list(text);
  std::string item;
  while (std::getline(list, item, ',')) {
    const unsigned channel = unsigned(std::stoul(item));
    if (channel >= PG_NUM_CHANNELS) fail("channel " + item + " out of range");
    channels.push_back(channel);
  }
  if (channels.empty()) fail("no channels given");
  return channels;
}

void usage() {
  std::fprintf(stderr,
               "usage: gate_vectors generate --stimulus FILE --expected FILE [--cases DIR] [--channels 0,9]\n"
               "                    [--symbols N] [--drain CYCLES] [--esn0 DB] [--seed N]\n"
               "                    [--modes gmsk,2rc_h14] [--build coherent|noncoherent] [--freq CYCLES]\n"
               "                    [--floor-windows F] [--loss-windows B]\n"
               "       gate_vectors compare EXPECTED SEEN\n");
}

}  // namespace

int main(int argc, char **argv) {
  try {
    if (argc >= 2 && std::strcmp(argv[1], "compare") == 0) {
      if (argc != 4) {
        usage();
        return 2;
      }
      return compare(argv[2], argv[3]);
    }
    if (argc < 2 || std::strcmp(argv[1], "generate") != 0) {
      usage();
      return 2;
    }
    Options options;
    for (int k = 2; k < argc; ++k) {
      const std::string option = argv[k];
      if (k + 1 >= argc) {
        usage();
        return 2;
      }
      const std::string value = argv[++k];
      if (option == "--stimulus") options.stimulus = value;
      else if (option == "--expected") options.expected = value;
      else if (option == "--cases") options.cases = value;
      else if (option == "--channels") options.channels = parse_channels(value);
      else if (option == "--symbols") options.symbols = unsigned(std::stoul(value));
      else if (option == "--drain") options.drain = unsigned(std::stoul(value));
      else if (option == "--esn0") options.es_n0_db = std::stod(value);
      else if (option == "--seed") options.seed = std::stoull(value);
      else if (option == "--modes") options.modes = split(value);
      else if (option == "--build") {
        if (value != "coherent" && value != "noncoherent") fail("build must be coherent or noncoherent");
        options.coherent = value == "coherent";
      }
      else if (option == "--freq") options.freq_offset = std::stod(value);
      else if (option == "--floor-windows") options.floor_windows = unsigned(std::stoul(value));
      else if (option == "--loss-windows") options.loss_windows = unsigned(std::stoul(value));
      else {
        usage();
        return 2;
      }
    }
    if (options.stimulus.empty() || options.expected.empty()) {
      usage();
      return 2;
    }
    return options.modes.empty() ? generate(options) : generate_traffic(options);
  } catch (const std::exception &error) {
    std::printf("FAIL gate_vectors: %s\n", error.what());
    return 1;
  }
}
