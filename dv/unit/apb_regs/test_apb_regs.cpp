#include <cstdint>
#include <cstdio>
#include <deque>
#include <memory>
#include <string>
#include <vector>

#include "Vtb_apb_regs.h"
#include "pg_cpm_regs.h"
#include "verilated.h"

#ifndef PG_UNIT_COHERENT
#define PG_UNIT_COHERENT 1
#endif

namespace {

constexpr int kChannels = 16;
constexpr int kProfiles = 4;
constexpr int kConfigWords = 22;

int passed = 0;
int failed = 0;
int check_errors = 0;

void expect(bool condition, const std::string& what) {
  if (!condition) {
    if (check_errors < 20) std::printf("  mismatch: %s\n", what.c_str());
    ++check_errors;
  }
}

void expect_eq(uint32_t got, uint32_t want, const std::string& what) {
  if (got != want) {
    if (check_errors < 20) {
      std::printf("  mismatch: %s: got 0x%08x, expected 0x%08x\n", what.c_str(), got, want);
    }
    ++check_errors;
  }
}

void result(const std::string& name) {
  const bool ok = check_errors == 0;
  std::printf("%s %s\n", ok ? "PASS" : "FAIL", name.c_str());
  if (ok) {
    ++passed;
  } else {
    ++failed;
  }
  check_errors = 0;
}

template <typename W>
void set_field(W& wide, int lsb, int width, uint32_t value) {
  for (int b = 0; b < width; ++b) {
    const int bit = lsb + b;
    const uint32_t mask = 1u << (bit % 32);
    if ((value >> b) & 1u) {
      wide[bit / 32] |= mask;
    } else {
      wide[bit / 32] &= ~mask;
    }
  }
}

template <typename W>
uint32_t get_field(const W& wide, int lsb, int width) {
  uint32_t value = 0;
  for (int b = 0; b < width; ++b) {
    const int bit = lsb + b;
    value |= ((wide[bit / 32] >> (bit % 32)) & 1u) << b;
  }
  return value;
}

// configuration register masks and reset values, from the register map
const uint32_t kConfigMask[kConfigWords] = {
    0x0F1FFFF7u, 0x0000FFFFu, 0x0000FFFFu, 0xFFFFFFFFu, 0x001FFFFFu, 0x001FFFFFu, 0x001FFFFFu,
    0x001FFFFFu, 0x001FFFFFu, 0x001FFFFFu, 0x001FFFFFu, 0x001FFFFFu, 0x03FFFFFFu, 0xFFFFFFFFu,
    0xFFFFFFFFu, 0xFFFFFFFFu, 0xFFFFFFFFu, 0x0007FFFFu, 0xFFFF0007u, 0xFFFFFFFFu, 0xFFFF0337u, 0xFFFFFFFFu};
const uint32_t kConfigReset[kConfigWords] = {0, 0, 0x4000u, 0, 0, 0, 0, 0, 0, 0, 0,
                                             0, 64, 0x7FFFFFFFu, 0, 0x7FFFFFFFu, 0x7FFFFFFFu, 0, 0, 0x80000000u,
                                             0, 0x80000000u};

// words of the registers added after PROBE
constexpr int kFalseLowWord = PG_CH_FALSE_LOW / 4;
constexpr int kScheduleWord = PG_CH_FREQ_SCHEDULE / 4;
constexpr int kRefFloorWord = PG_CH_REF_FLOOR / 4;

struct ChannelModel {
  uint32_t shadow[kConfigWords];
  uint32_t active[kConfigWords];
  uint32_t event = 0;
  uint32_t reason = 0;
  bool reset_done = false;
  uint32_t commit_job = 0;
  uint32_t counters[5] = {0, 0, 0, 0, 0};
  uint64_t probe_sum = 0;
  uint32_t input_rate = 0;
  ChannelModel() {
    for (int w = 0; w < kConfigWords; ++w) {
      shadow[w] = kConfigReset[w];
      active[w] = kConfigReset[w];
    }
  }
};

// one bit per symbol and two states
const uint32_t kValidHeader = 0x00000009u;

// bits per symbol 1 or 2 and 1 to 16 states, as the interface allows
bool header_in_range(uint32_t header) {
  const uint32_t bps = (header & PG_HEADER_BPS_MASK) >> PG_HEADER_BPS_SHIFT;
  const uint32_t states = (header & PG_HEADER_STATES_MASK) >> PG_HEADER_STATES_SHIFT;
  return bps >= 1 && bps <= 2 && states >= 1 && states <= 16;
}

uint32_t ctrl(bool enable, uint32_t profile, uint32_t detect, uint32_t ted, uint32_t ped,
              uint32_t fdd, uint32_t monitor) {
  return (enable ? 1u : 0u) | (profile << PG_CTRL_PROFILE_SHIFT) |
         (detect << PG_CTRL_DETECT_MASK_SHIFT) | (ted << PG_CTRL_TED_MASK_SHIFT) |
         (ped << PG_CTRL_PED_MASK_SHIFT) | (fdd << PG_CTRL_FDD_PULSE_SHIFT) |
         (monitor << PG_CTRL_MONITOR_PULSE_SHIFT);
}

struct AdmissionOutcome {
  uint32_t reason;
  bool new_context;
  bool flush;
  bool ingress_flush;
};

class Bench {
 public:
  Bench() : top_(std::make_unique<Vtb_apb_regs>()) {}

  void power_on() {
    top_->rst_n = 0;
    top_->clk = 0;
    top_->apb_psel = 0;
    top_->apb_penable = 0;
    drive();
    top_->eval();
    for (int i = 0; i < 3; ++i) edge();
    top_->rst_n = 1;
    top_->eval();
    reset_model();
    // a channel may only be enabled on a profile whose header is in range
    for (unsigned p = 0; p < kProfiles; ++p) write(PG_PROFILE_ADDR(p), kValidHeader);
  }

  void reset_model() {
    for (int c = 0; c < kChannels; ++c) {
      model[c] = ChannelModel();
      in_flight[c] = 0;
      job_index[c] = 0;
      traffic[c] = false;
      late_grant[c] = false;
      context_starts[c] = 0;
      ingress_flushes[c] = 0;
      egress_flushes[c] = 0;
      commits_applied[c] = 0;
      applied_job_index[c] = 0;
      job_from_apply[c] = false;
      flush_countdown[c] = 0;
      hold_history[c] = 0;
    }
    load_symbol = 0;
    load_input = 0;
    irq_enable = 0;
    completions.clear();
    order.clear();
  }

  void drive() {
    uint32_t flight = 0;
    for (int c = 0; c < kChannels; ++c) {
      flight |= static_cast<uint32_t>(in_flight[c]) << (2 * c);
      set_field(top_->sched_regs_job_index, 32 * c, 32, job_index[c]);
      set_field(top_->fifo_regs_level, 9 * c, 9, level[c]);
    }
    top_->sched_regs_in_flight = flight;
    uint32_t done = 0;
    for (int c = 0; c < kChannels; ++c) {
      if (flush_countdown[c] == 1) done |= 1u << c;
    }
    top_->egress_regs_flush_done = done;
    top_->ingress_regs_drop = pulse_drop;
    top_->front_regs_slip = pulse_slip;
    top_->monitor_regs_lock = pulse_lock;
    top_->monitor_regs_loss = pulse_loss;
    top_->monitor_regs_false_lock = pulse_false;
    top_->monitor_regs_lock_state = lock_state;
    top_->monitor_regs_probe_running = probe_running;
    top_->probe_done = probe_done;
    top_->probe_channel = probe_channel;
    top_->probe_sum = probe_sum;
  }

  void edge() {
    top_->clk = 1;
    top_->eval();
    top_->clk = 0;
    top_->eval();
  }

  // one cycle: drive, observe, clock, then let the stubs react
  void tick() {
    drive();
    top_->eval();
    const uint32_t hold = top_->regs_sched_hold;
    const uint32_t start = top_->regs_context_start;
    const uint32_t applied = top_->regs_commit_applied;
    const uint32_t iflush = top_->regs_ingress_flush;
    const uint32_t request = top_->regs_egress_flush_request;
    const uint32_t enables = top_->view_enable;
    for (int c = 0; c < kChannels; ++c) {
      if ((start >> c) & 1u) {
        context_starts[c]++;
        order.push_back('S');
        expect(in_flight[c] == 0, "context start with jobs in flight");
      }
      if ((applied >> c) & 1u) {
        commits_applied[c]++;
        applied_job_index[c] = job_index[c];
        order.push_back('A');
      }
      if ((iflush >> c) & 1u) {
        ingress_flushes[c]++;
        order.push_back('F');
      }
      if (((request >> c) & 1u) && flush_countdown[c] == 0) {
        egress_flushes[c]++;
        flush_countdown[c] = 2 + static_cast<int>(next_random() % 8);
      }
    }
    edge();
    ++cycle;
    pulse_drop = pulse_slip = pulse_lock = pulse_loss = pulse_false = 0;
    probe_done = 0;

    // egress stub
    for (int c = 0; c < kChannels; ++c) {
      if (flush_countdown[c] > 0) flush_countdown[c]--;
    }

    // scheduler stub: a grant follows a rising hold by up to three cycles
    for (int c = 0; c < kChannels; ++c) {
      const bool held_late = (hold_history[c] & 0x4u) != 0;
      const bool latest_grant = late_grant[c] && ((hold >> c) & 1u) && hold_history[c] == 0x3u;
      if ((start >> c) & 1u) job_index[c] = 0;
      if (traffic[c] && ((enables >> c) & 1u) && !held_late && in_flight[c] < 3 &&
          (late_grant[c] ? latest_grant : (next_random() % 16) == 0)) {
        in_flight[c]++;
        job_index[c]++;
        completions.push_back({cycle + 30 + static_cast<int64_t>(next_random() % 50), c});
      }
      hold_history[c] = ((hold_history[c] << 1) | ((hold >> c) & 1u)) & 0x7u;
    }
    for (auto it = completions.begin(); it != completions.end();) {
      if (it->first <= cycle) {
        in_flight[it->second]--;
        it = completions.erase(it);
      } else {
        ++it;
      }
    }
  }

  void run(int cycles) {
    for (int i = 0; i < cycles; ++i) tick();
  }

  // APB transfer; returns the cycles spent in the access phase
  int access(bool write, uint32_t address, uint32_t data, uint32_t& read_data, bool& error) {
    top_->apb_psel = 1;
    top_->apb_penable = 0;
    top_->apb_pwrite = write ? 1 : 0;
    top_->apb_paddr = address;
    top_->apb_pwdata = data;
    tick();
    top_->apb_penable = 1;
    int cycles = 0;
    while (true) {
      drive();
      top_->eval();
      ++cycles;
      if (top_->apb_pready) break;
      if (cycles > 20) break;
      tick();
    }
    read_data = top_->apb_prdata;
    error = top_->apb_pslverr != 0;
    tick();
    top_->apb_psel = 0;
    top_->apb_penable = 0;
    expect(cycles == 2, "one wait state at 0x" + hex(address));
    return cycles;
  }

  uint32_t read(uint32_t address, bool expect_error = false) {
    uint32_t data = 0;
    bool error = false;
    access(false, address, 0, data, error);
    expect(error == expect_error, "read error flag at 0x" + hex(address));
    return data;
  }

  void write(uint32_t address, uint32_t data, bool expect_error = false) {
    uint32_t unused = 0;
    bool error = false;
    access(true, address, data, unused, error);
    expect(error == expect_error, "write error flag at 0x" + hex(address));
    for (unsigned p = 0; p < kProfiles; ++p)
      if (!error && address == PG_PROFILE_ADDR(p)) header[p] = data;
  }

  // profile headers as written, for the header range check of a commit
  uint32_t header[kProfiles] = {};

  static std::string hex(uint32_t value) {
    char text[16];
    std::snprintf(text, sizeof(text), "%04x", value);
    return text;
  }

  uint32_t next_random() {
    seed ^= seed << 13;
    seed ^= seed >> 17;
    seed ^= seed << 5;
    return seed;
  }

  // model of the commit check, from the admission rules
  AdmissionOutcome admit(int c) {
    ChannelModel& m = model[c];
    const uint32_t* s = m.shadow;
    const uint32_t* a = m.active;
    const bool new_enable = s[0] & 1u;
    const bool old_enable = a[0] & 1u;
    const uint32_t symrate = s[1] & 0xFFFFu;
    const uint32_t sps = s[2] & 0xFFFFu;
    const uint32_t ted = (s[0] >> 8) & 0xFu;
    const uint32_t fdd = (s[0] >> 16) & 3u;
    const uint32_t monitor = (s[0] >> 18) & 3u;
    const uint32_t pulses = ted | (1u << fdd) | (1u << monitor);
    const uint32_t rate = static_cast<uint32_t>((static_cast<uint64_t>(symrate) * sps) >> 12);
    const uint32_t context_mask = 0x000FFFF6u;
    const bool fields_differ =
        ((s[0] ^ a[0]) & context_mask) != 0 || s[1] != a[1] || s[2] != a[2];
    AdmissionOutcome out{};
    out.new_context = new_enable && (!old_enable || fields_differ);
    out.flush = old_enable && (!new_enable || fields_differ);
    out.ingress_flush = new_enable && !old_enable;
    const uint32_t symbol_next =
        load_symbol - (old_enable ? a[1] : 0) + (new_enable ? symrate : 0);
    const uint32_t input_next = load_input - (old_enable ? m.input_rate : 0) + (new_enable ? rate : 0);
    if (new_enable && (symrate < 50 || symrate > 10000)) {
      out.reason = PG_REASON_SYMRATE_RANGE;
    } else if (new_enable && (sps < 0x4000 || sps > 0x8000)) {
      out.reason = PG_REASON_SPS_RANGE;
    } else if (new_enable && pulses == 0xFu) {
      out.reason = PG_REASON_EARLY_LATE;
    } else if (new_enable && s[17] > 8 * sps) {
      out.reason = PG_REASON_RESEED_JUMP;
    } else if (new_enable && (s[12] & PG_LOCK_WINDOW_MASK) < 16) {
      out.reason = PG_REASON_LOCK_WINDOW;
    } else if (new_enable && !header_in_range(header[(s[0] & PG_CTRL_PROFILE_MASK) >> PG_CTRL_PROFILE_SHIFT])) {
      out.reason = PG_REASON_PROFILE_HEADER;
    } else if (symbol_next > 128000) {
      out.reason = PG_REASON_SYMBOL_LOAD;
    } else if (input_next > 512000) {
      out.reason = PG_REASON_INPUT_LOAD;
    } else {
      out.reason = PG_REASON_NONE;
      load_symbol = symbol_next;
      load_input = input_next;
      m.input_rate = rate;
      for (int w = 0; w < kConfigWords; ++w) m.active[w] = m.shadow[w];
      m.event |= PG_EVENT_COMMIT_APPLIED;
      m.commit_job = 0;
      job_from_apply[c] = !out.new_context;
    }
    if (out.reason != PG_REASON_NONE) {
      m.reason = out.reason;
      m.event |= PG_EVENT_COMMIT_REFUSED;
    }
    return out;
  }

  void write_config(int c, int word, uint32_t value) {
    write(PG_CHANNEL_ADDR(c) + 4u * word, value);
    model[c].shadow[word] = value & kConfigMask[word];
  }

  uint32_t expected_status(int c) {
    const ChannelModel& m = model[c];
    return (m.active[0] & 1u) | (m.reset_done ? PG_STATUS_RESET_DONE_MASK : 0) |
           (((lock_state >> (2 * c)) & 3u) << PG_STATUS_LOCK_STATE_SHIFT) |
           (((probe_running >> c) & 1u) << PG_STATUS_PROBE_RUNNING_SHIFT) |
           (m.reason << PG_STATUS_REASON_SHIFT);
  }

  // every readable channel register against the model
  void check_channel(int c) {
    const ChannelModel& m = model[c];
    const uint32_t base = PG_CHANNEL_ADDR(c);
    for (int w = 0; w < kConfigWords; ++w) {
      expect_eq(read(base + 4u * w), m.shadow[w], "shadow word " + std::to_string(w));
    }
    expect_eq(read(base + PG_CH_CMD), 0, "CMD reads zero");
    expect_eq(read(base + PG_CH_STATUS), expected_status(c), "STATUS");
    expect_eq(read(base + PG_CH_EVENT), m.event, "EVENT");
    expect_eq(read(base + PG_CH_COMMIT_JOB), m.commit_job, "COMMIT_JOB");
    for (int i = 0; i < 5; ++i) {
      expect_eq(read(base + PG_CH_DROP_COUNT + 4u * i), m.counters[i], "counter");
    }
    const uint32_t jobs_before = job_index[c];
    const uint32_t jobs = read(base + PG_CH_JOB_COUNT);
    expect(jobs >= jobs_before && jobs <= job_index[c], "JOB_COUNT");
    expect_eq(read(base + PG_CH_PROBE_SUM_LO), static_cast<uint32_t>(m.probe_sum), "PROBE_SUM_LO");
    const uint32_t high = static_cast<uint32_t>(m.probe_sum >> 32) & 0xFFFFu;
    expect_eq(read(base + PG_CH_PROBE_SUM_HI), (high & 0x8000u) ? (high | 0xFFFF0000u) : high,
              "PROBE_SUM_HI");
    expect_eq(read(base + PG_CH_FIFO_LEVEL), level[c], "FIFO_LEVEL");
    expect_eq(read(base + PG_CH_ACTIVE_CTRL), m.active[0], "ACTIVE_CTRL");
    expect_eq(read(base + PG_CH_ACTIVE_SYMRATE), m.active[1], "ACTIVE_SYMRATE");
    expect_eq(read(base + PG_CH_ACTIVE_SPS), m.active[2], "ACTIVE_SPS");
  }

  // active configuration struct against the model
  void check_struct(int c) {
    const uint32_t* a = model[c].active;
    top_->view_channel = c;
    top_->eval();
    expect_eq((top_->view_enable >> c) & 1u, a[0] & 1u, "struct enable");
    expect_eq(top_->view_profile, (a[0] >> 1) & 3u, "struct profile");
    expect_eq(top_->view_detect_mask, (a[0] >> 4) & 15u, "struct detect mask");
    expect_eq(top_->view_ted_mask, (a[0] >> 8) & 15u, "struct ted mask");
    expect_eq(top_->view_ped_mask, (a[0] >> 12) & 15u, "struct ped mask");
    expect_eq(top_->view_fdd_pulse, (a[0] >> 16) & 3u, "struct fdd pulse");
    expect_eq(top_->view_monitor_pulse, (a[0] >> 18) & 3u, "struct monitor pulse");
    expect_eq(top_->view_phase_second_order, (a[0] >> 20) & 1u, "struct second order");
    expect_eq(top_->view_bm_shift, (a[0] >> 24) & 15u, "struct bm shift");
    expect_eq(get_field(top_->view_symrate, 16 * c, 16), a[1], "struct symrate");
    expect_eq(get_field(top_->view_sps, 16 * c, 16), a[2], "struct sps");
    expect_eq(top_->view_freq_init, a[3], "struct freq init");
    for (int g = 0; g < 8; ++g) {
      expect_eq(get_field(top_->view_gains, 21 * g, 21), a[4 + g], "struct gain");
    }
    expect_eq(top_->view_lock_window, a[12] & PG_LOCK_WINDOW_MASK, "struct lock window");
    expect_eq(top_->view_reseed_windows,
              (a[12] & PG_LOCK_WINDOW_RESEED_WINDOWS_MASK) >> PG_LOCK_WINDOW_RESEED_WINDOWS_SHIFT,
              "struct reseed windows");
    expect_eq(top_->view_refine_windows,
              (a[12] & PG_LOCK_WINDOW_REFINE_WINDOWS_MASK) >> PG_LOCK_WINDOW_REFINE_WINDOWS_SHIFT,
              "struct refine windows");
    expect_eq(top_->view_floor_windows,
              (a[12] & PG_LOCK_WINDOW_FLOOR_WINDOWS_MASK) >> PG_LOCK_WINDOW_FLOOR_WINDOWS_SHIFT, "struct floor windows");
    expect_eq(top_->view_loss_windows,
              (a[12] & PG_LOCK_WINDOW_LOSS_WINDOWS_MASK) >> PG_LOCK_WINDOW_LOSS_WINDOWS_SHIFT, "struct loss windows");
    expect_eq(top_->view_ref_floor, a[kRefFloorWord], "struct ref floor");
    for (int t = 0; t < 4; ++t) {
      expect_eq(top_->view_thresholds[t], a[13 + t], "struct threshold");
    }
    expect_eq(top_->view_reseed_jump, a[17], "struct reseed jump");
    expect_eq(top_->view_probe_enable, a[18] & 1u, "struct probe enable");
    expect_eq(top_->view_probe_select, (a[18] >> 1) & 3u, "struct probe select");
    expect_eq(top_->view_probe_length, a[18] >> 16, "struct probe length");
    expect_eq(top_->view_false_low, a[kFalseLowWord], "struct false low");
    const uint32_t schedule = a[kScheduleWord];
    expect_eq(top_->view_freq_steps, schedule & PG_FREQ_SCHEDULE_STEPS_MASK, "struct steps");
    expect_eq(top_->view_freq_step_shift,
              (schedule & PG_FREQ_SCHEDULE_STEP_SHIFT_MASK) >> PG_FREQ_SCHEDULE_STEP_SHIFT_SHIFT, "struct step shift");
    expect_eq(top_->view_freq_length_shift,
              (schedule & PG_FREQ_SCHEDULE_LENGTH_SHIFT_MASK) >> PG_FREQ_SCHEDULE_LENGTH_SHIFT_SHIFT,
              "struct length shift");
    expect_eq(top_->view_freq_step_length, schedule >> PG_FREQ_SCHEDULE_STEP_LENGTH_SHIFT, "struct step length");
  }

  // issue a commit and wait for it to finish
  void commit_and_wait(int c, uint32_t command = PG_CMD_COMMIT) {
    write(PG_CHANNEL_ADDR(c) + PG_CH_CMD, command);
    wait_idle(c);
  }

  // the job number at the apply is taken from the scheduler stub
  void wait_idle(int c) {
    for (int i = 0; i < 200; ++i) {
      const uint32_t status = read(PG_CHANNEL_ADDR(c) + PG_CH_STATUS);
      if ((status & (PG_STATUS_COMMIT_PENDING_MASK | PG_STATUS_RESET_PENDING_MASK)) == 0) {
        if (job_from_apply[c]) model[c].commit_job = applied_job_index[c];
        job_from_apply[c] = false;
        return;
      }
      run(5);
    }
    expect(false, "commit or reset did not finish");
  }

  Vtb_apb_regs& top() { return *top_; }

  ChannelModel model[kChannels];
  int in_flight[kChannels] = {};
  uint32_t job_index[kChannels] = {};
  uint32_t level[kChannels] = {};
  bool traffic[kChannels] = {};
  bool late_grant[kChannels] = {};
  int context_starts[kChannels] = {};
  int ingress_flushes[kChannels] = {};
  int egress_flushes[kChannels] = {};
  int commits_applied[kChannels] = {};
  uint32_t applied_job_index[kChannels] = {};
  bool job_from_apply[kChannels] = {};
  int flush_countdown[kChannels] = {};
  uint32_t hold_history[kChannels] = {};
  uint32_t load_symbol = 0;
  uint32_t load_input = 0;
  uint32_t irq_enable = 0;
  uint32_t pulse_drop = 0, pulse_slip = 0, pulse_lock = 0, pulse_loss = 0, pulse_false = 0;
  uint32_t lock_state = 0;
  uint32_t probe_running = 0;
  uint32_t probe_done = 0;
  uint32_t probe_channel = 0;
  uint64_t probe_sum = 0;
  std::deque<std::pair<int64_t, int>> completions;
  std::string order;
  int64_t cycle = 0;
  uint32_t seed = 0x1234567u;

 private:
  std::unique_ptr<Vtb_apb_regs> top_;
};

bool channel_word_mapped(uint32_t word, bool& writable) {
  writable = word <= 0x15 || word == 0x20 || word == 0x22;
  return word <= 0x15 || (word >= 0x20 && word <= 0x2C) || (word >= 0x30 && word <= 0x32);
}

void test_reset_values(Bench& b) {
  b.power_on();
  for (int c = 0; c < kChannels; ++c) b.level[c] = 0;
  expect_eq(b.read(PG_ID), PG_ID_VALUE, "ID");
  expect_eq(b.read(PG_BUILD), 0x00001000u | PG_UNIT_COHERENT, "BUILD");
  expect_eq(b.read(PG_IRQ_ENABLE), 0, "IRQ_ENABLE");
  expect_eq(b.read(PG_IRQ_CHANNELS), 0, "IRQ_CHANNELS");
  expect_eq(b.read(PG_LOAD_SYMBOL), 0, "LOAD_SYMBOL");
  expect_eq(b.read(PG_LOAD_INPUT), 0, "LOAD_INPUT");
  for (int c = 0; c < kChannels; ++c) {
    b.check_channel(c);
    b.check_struct(c);
  }
  expect(b.top().irq == 0, "irq after reset");
  expect(b.top().regs_sched_hold == 0 && b.top().regs_ingress_accept == 0 &&
             b.top().regs_egress_discard == 0 && b.top().regs_egress_flush_request == 0,
         "unit controls after reset");
  result("reset values");
}

void test_access_types(Bench& b) {
  b.power_on();
  // global region
  for (uint32_t offset = 0; offset < 0x1000; offset += 4) {
    const bool mapped = offset <= 0x004 || (offset >= 0x010 && offset <= 0x01C);
    const bool writable = offset == PG_IRQ_ENABLE;
    const uint32_t before = mapped ? b.read(offset) : b.read(offset, true);
    b.write(offset, 0xFFFFFFFFu, !writable);
    const uint32_t after = mapped ? b.read(offset) : b.read(offset, true);
    if (writable) {
      expect_eq(after, 0xFFu, "IRQ_ENABLE write");
      b.write(offset, 0);
    } else {
      expect_eq(after, before, "read-only global register unchanged");
    }
  }
  // channel regions, all words of three channels
  const int channels[3] = {0, 7, 15};
  for (int c : channels) {
    const uint32_t base = PG_CHANNEL_ADDR(c);
    for (uint32_t word = 0; word < 64; ++word) {
      bool writable = false;
      const bool mapped = channel_word_mapped(word, writable);
      const uint32_t address = base + 4u * word;
      if (!mapped) {
        b.read(address, true);
        b.write(address, 0xFFFFFFFFu, true);
        continue;
      }
      if (word == 0x20 || word == 0x22) continue;
      const uint32_t before = b.read(address);
      if (writable) {
        b.write_config(c, word, 0xA5A5A5A5u ^ (word * 0x01010101u));
        expect_eq(b.read(address), b.model[c].shadow[word], "shadow write");
      } else {
        b.write(address, 0xFFFFFFFFu, true);
        expect_eq(b.read(address), before, "read-only channel register unchanged");
      }
    }
    // shadow writes have no effect on the active configuration
    b.check_channel(c);
    b.check_struct(c);
    for (int w = 0; w < kConfigWords; ++w) b.write_config(c, w, kConfigReset[w]);
  }
  // every word of one profile
  for (uint32_t word = 0; word < 256; ++word) {
    const bool mapped = word <= 40 || (word >= 64 && word < 128);
    const uint32_t address = PG_PROFILE_ADDR(2) + 4u * word;
    b.read(address, !mapped);
    if (!mapped) b.write(address, 0xFFFFFFFFu, true);
  }
  // other regions
  const uint32_t holes[] = {0x2000u, 0x3FFCu, 0x7000u, 0x9000u, 0xC000u, 0xFFFCu,
                            PG_PROFILE_ADDR(0) + 0x0A4u, PG_PROFILE_ADDR(1) + 0x0FCu,
                            PG_PROFILE_ADDR(2) + 0x200u, PG_PROFILE_ADDR(3) + 0x3FCu};
  for (uint32_t address : holes) {
    b.read(address, true);
    b.write(address, 0x12345678u, true);
  }
  b.check_channel(3);
  result("access types and unmapped addresses");
}

void test_profiles(Bench& b) {
  b.power_on();
  uint32_t words[kProfiles][128] = {};
  for (int p = 0; p < kProfiles; ++p) {
    const uint32_t base = PG_PROFILE_ADDR(p);
    const uint32_t r = b.next_random();
    words[p][0] = (r & 0x0001FF00u) | ((1u + (r >> 3) % 16u) << PG_HEADER_STATES_SHIFT) | (1u + (r >> 7) % 2u);
    b.write(base, words[p][0] | 0xFFFE0080u);
    for (int w = 1; w <= 40; ++w) {
      words[p][w] = b.next_random();
      b.write(base + 4u * w, words[p][w]);
    }
    for (int w = 64; w < 128; ++w) {
      words[p][w] = b.next_random() & 0x00FFFF3Fu;
      b.write(base + 4u * w, words[p][w] | 0xFF0000C0u);
    }
  }
  for (int p = 0; p < kProfiles; ++p) {
    const uint32_t base = PG_PROFILE_ADDR(p);
    expect_eq(b.read(base), words[p][0], "profile header");
    for (int w = 1; w <= 40; ++w) expect_eq(b.read(base + 4u * w), words[p][w], "tap word");
    for (int w = 64; w < 128; ++w) expect_eq(b.read(base + 4u * w), words[p][w], "branch word");
    // exported struct
    b.top().view_profile_index = p;
    b.top().eval();
    const uint32_t h = words[p][0];
    const uint32_t header = ((h >> 12) & 0x1Fu) << 11 | ((h >> 8) & 0xFu) << 7 | ((h >> 2) & 0x1Fu) << 2 | (h & 3u);
    expect_eq(b.top().view_header, header, "struct header");
    for (int pulse = 0; pulse < 4; ++pulse) {
      for (int t = 0; t < 20; ++t) {
        b.top().view_pulse = pulse;
        b.top().view_tap = t;
        b.top().eval();
        const uint32_t word = words[p][1 + 10 * pulse + t / 2];
        expect_eq(b.top().view_tap_value, (t % 2) ? word >> 16 : word & 0xFFFFu, "struct tap");
      }
    }
    for (int e = 0; e < 16; ++e) {
      for (int j = 0; j < 4; ++j) {
        b.top().view_state = e;
        b.top().view_branch = j;
        b.top().eval();
        expect_eq(b.top().view_branch_value, words[p][64 + 4 * e + j], "struct branch");
      }
    }
  }

  // protection: active enabled channel uses profile 1
  b.write_config(4, 1, 1000);
  b.write_config(4, 0, ctrl(true, 1, 1, 1, 1, 0, 0));
  b.admit(4);
  b.commit_and_wait(4);
  const uint32_t base1 = PG_PROFILE_ADDR(1);
  b.write(base1 + 8u, 0x11112222u, true);
  expect_eq(b.read(base1 + 8u), words[1][2], "protected profile unchanged");
  b.write(PG_PROFILE_ADDR(2) + 8u, 0x33334444u);
  words[2][2] = 0x33334444u;
  // shadow enabled with commit pending on profile 3, channel held busy
  b.in_flight[9] = 3;
  b.write_config(9, 1, 1000);
  b.write_config(9, 0, ctrl(true, 3, 1, 1, 1, 0, 0));
  b.write(PG_CHANNEL_ADDR(9) + PG_CH_CMD, PG_CMD_COMMIT);
  b.run(4);
  b.write(PG_PROFILE_ADDR(3), 0x5u, true);
  expect_eq(b.read(PG_PROFILE_ADDR(3)), words[3][0], "pending profile unchanged");
  // a disabled pending configuration does not lock
  b.write_config(9, 0, ctrl(false, 0, 0, 0, 0, 0, 0));
  b.run(4);
  b.write(PG_PROFILE_ADDR(3) + 4u, 0x5u);
  b.in_flight[9] = 0;
  b.admit(9);
  b.wait_idle(9);
  // disabling channel 4 unlocks profile 1
  b.write_config(4, 0, ctrl(false, 1, 1, 1, 1, 0, 0));
  b.admit(4);
  b.commit_and_wait(4);
  b.write(base1 + 8u, 0x11112222u);
  expect_eq(b.read(base1 + 8u), 0x11112222u, "unlocked profile written");
  expect_eq(b.read(PG_PROFILE_ADDR(2) + 8u), words[2][2], "profile 2 write");
  b.check_channel(4);
  b.check_channel(9);
  result("profile store and write protection");
}

void set_valid_config(Bench& b, int c, uint32_t symrate, uint32_t sps, uint32_t profile) {
  b.write_config(c, 1, symrate);
  b.write_config(c, 2, sps);
  b.write_config(c, 12, 32);
  b.write_config(c, 17, 8 * sps);
  b.write_config(c, 0, ctrl(true, profile, 0x3, 0x3, 0x1, 0, 1));
}

void test_commit_under_traffic(Bench& b) {
  b.power_on();
  for (int c = 0; c < kChannels; ++c) {
    b.traffic[c] = true;
    b.level[c] = 20 + c;
  }
  // enable every channel at a moderate rate with full gains and thresholds
  for (int c = 0; c < kChannels; ++c) {
    set_valid_config(b, c, 1000 + 100 * c, 0x5000, c % 4);
    for (int w = 3; w < 12; ++w) b.write_config(c, w, b.next_random());
    for (int w = 13; w < 17; ++w) b.write_config(c, w, b.next_random());
    b.write_config(c, 18, b.next_random());
    b.write_config(c, 12, 32 | (b.next_random() & PG_LOCK_WINDOW_RESEED_WINDOWS_MASK));
    b.write_config(c, kFalseLowWord, b.next_random());
    b.write_config(c, kScheduleWord, b.next_random());
    const AdmissionOutcome out = b.admit(c);
    expect(out.reason == PG_REASON_NONE, "initial commit admitted");
    b.commit_and_wait(c);
    expect_eq(b.context_starts[c], 1, "context start on enable");
    expect_eq(b.ingress_flushes[c], 1, "ingress flush on enable");
    expect_eq(b.egress_flushes[c], 0, "no egress flush on enable");
  }
  expect_eq(b.read(PG_LOAD_SYMBOL), b.load_symbol, "LOAD_SYMBOL");
  expect_eq(b.read(PG_LOAD_INPUT), b.load_input, "LOAD_INPUT");
  b.run(3000);
  // gain change only: no new context, no flush, COMMIT_JOB is the next job
  for (int c = 0; c < kChannels; c += 3) {
    b.write_config(c, 5, b.next_random());
    const int starts = b.context_starts[c];
    const AdmissionOutcome out = b.admit(c);
    expect(!out.new_context && !out.flush, "gain change model");
    b.commit_and_wait(c);
    expect_eq(b.context_starts[c], starts, "no context start on gain change");
    expect_eq(b.egress_flushes[c], 0, "no flush on gain change");
    b.check_channel(c);
    b.check_struct(c);
    b.run(500);
  }
  // context change of an enabled channel: flush and context start
  for (int c = 1; c < kChannels; c += 4) {
    b.write_config(c, 0, ctrl(true, (c + 1) % 4, 0x3, 0x3, 0x1, 0, 1));
    const int starts = b.context_starts[c];
    const int flushes = b.egress_flushes[c];
    const AdmissionOutcome out = b.admit(c);
    expect(out.new_context && out.flush, "profile change model");
    b.commit_and_wait(c);
    expect_eq(b.context_starts[c], starts + 1, "context start on profile change");
    expect_eq(b.egress_flushes[c], flushes + 1, "egress flush on profile change");
    b.check_channel(c);
    b.run(500);
  }
  // a grant at the latest cycle the scheduler allows after the hold rises
  for (int c = 2; c < kChannels; c += 5) {
    b.late_grant[c] = true;
    b.run(200);
    b.write_config(c, 7, b.next_random());
    b.admit(c);
    b.commit_and_wait(c);
    b.late_grant[c] = false;
    b.check_channel(c);
    b.check_struct(c);
    b.run(300);
  }
  // a shadow write while the commit waits decides the flush and the context
  {
    const int c = 13;
    b.traffic[c] = false;
    b.run(300);
    b.in_flight[c] = 2;
    b.write_config(c, 9, 0x777u);
    b.write(PG_CHANNEL_ADDR(c) + PG_CH_CMD, PG_CMD_COMMIT);
    b.run(20);
    b.write_config(c, 0, b.model[c].shadow[0] ^ (1u << PG_CTRL_PROFILE_SHIFT));
    const int starts = b.context_starts[c];
    const int flushes = b.egress_flushes[c];
    b.in_flight[c] = 0;
    const AdmissionOutcome out = b.admit(c);
    expect(out.new_context && out.flush, "late profile change model");
    b.wait_idle(c);
    expect_eq(b.context_starts[c], starts + 1, "context start after late shadow write");
    expect_eq(b.egress_flushes[c], flushes + 1, "flush after late shadow write");
    b.check_channel(c);
    b.check_struct(c);
    b.traffic[c] = true;
  }
  // commits on several channels at once
  for (int c = 8; c < 12; ++c) b.write_config(c, 1, 900);
  for (int c = 8; c < 12; ++c) b.write(PG_CHANNEL_ADDR(c) + PG_CH_CMD, PG_CMD_COMMIT);
  for (int c = 8; c < 12; ++c) b.admit(c);
  for (int c = 8; c < 12; ++c) b.wait_idle(c);
  for (int c = 8; c < 12; ++c) {
    b.check_channel(c);
    b.check_struct(c);
  }
  // disable a channel: flush, no context start
  {
    const int c = 6;
    b.write_config(c, 0, b.model[c].shadow[0] & ~1u);
    const int starts = b.context_starts[c];
    const int flushes = b.egress_flushes[c];
    b.admit(c);
    b.commit_and_wait(c);
    expect_eq(b.context_starts[c], starts, "no context start on disable");
    expect_eq(b.egress_flushes[c], flushes + 1, "egress flush on disable");
    expect((b.top().regs_ingress_accept >> c & 1u) == 0, "ingress closed after disable");
  }
  expect_eq(b.read(PG_LOAD_SYMBOL), b.load_symbol, "LOAD_SYMBOL after commits");
  expect_eq(b.read(PG_LOAD_INPUT), b.load_input, "LOAD_INPUT after commits");
  for (int c = 0; c < kChannels; ++c) b.check_channel(c);
  result("commit under traffic");
}

// false-lock band, re-seed run and frequency schedule fields
void test_lock_registers(Bench& b) {
  b.power_on();
  const int c = 11;
  const uint32_t base = PG_CHANNEL_ADDR(c);
  expect_eq(b.read(base + PG_CH_FALSE_HIGH), PG_CH_FALSE_HIGH_RESET, "FALSE_HIGH reset");
  expect_eq(b.read(base + PG_CH_FALSE_LOW), PG_CH_FALSE_LOW_RESET, "FALSE_LOW reset");
  expect_eq(b.read(base + PG_CH_FREQ_SCHEDULE), 0, "FREQ_SCHEDULE reset");
  expect_eq(b.read(base + PG_CH_LOCK_WINDOW), PG_CH_LOCK_WINDOW_RESET, "LOCK_WINDOW reset");
  b.check_struct(c);

  // unused bits read as zero
  const uint32_t patterns[] = {0xFFFFFFFFu, 0x00000000u, 0xA5A5A5A5u, 0x5A5A5A5Au, 0x80000001u};
  for (uint32_t pattern : patterns) {
    b.write_config(c, PG_CH_LOCK_WINDOW / 4, pattern);
    b.write_config(c, PG_CH_FALSE_HIGH / 4, pattern);
    b.write_config(c, kFalseLowWord, ~pattern);
    b.write_config(c, kScheduleWord, pattern);
    expect_eq(b.read(base + PG_CH_LOCK_WINDOW), pattern & 0x03FFFFFFu, "LOCK_WINDOW read-back");
    expect_eq(b.read(base + PG_CH_FALSE_HIGH), pattern, "FALSE_HIGH read-back");
    expect_eq(b.read(base + PG_CH_FALSE_LOW), ~pattern, "FALSE_LOW read-back");
    expect_eq(b.read(base + PG_CH_FREQ_SCHEDULE), pattern & 0xFFFF0337u, "FREQ_SCHEDULE read-back");
  }
  b.check_channel(c);
  b.check_struct(c);

  // an enabling commit copies every field, and so does one that keeps the context
  set_valid_config(b, c, 2000, 0x4000, 0);
  b.write_config(c, PG_CH_LOCK_WINDOW / 4, 4096 | (3u << PG_LOCK_WINDOW_RESEED_WINDOWS_SHIFT));
  b.write_config(c, PG_CH_FALSE_HIGH / 4, 150000);
  b.write_config(c, kFalseLowWord, uint32_t(-150000));
  b.write_config(c, kScheduleWord, (0x1234u << 16) | (2u << 8) | (3u << 4) | 5u);
  AdmissionOutcome out = b.admit(c);
  expect(out.reason == PG_REASON_NONE && out.new_context, "enabling commit admitted");
  b.commit_and_wait(c);
  b.check_channel(c);
  b.check_struct(c);
  const int starts = b.context_starts[c];
  b.write_config(c, PG_CH_LOCK_WINDOW / 4, 16 | (1u << PG_LOCK_WINDOW_RESEED_WINDOWS_SHIFT));
  b.write_config(c, PG_CH_FALSE_HIGH / 4, 0x80000000u);
  b.write_config(c, kFalseLowWord, 0x7FFFFFFFu);
  b.write_config(c, kScheduleWord, 0xFFFFFFFFu);
  out = b.admit(c);
  expect(out.reason == PG_REASON_NONE && !out.new_context, "schedule commit keeps the context");
  b.commit_and_wait(c);
  expect_eq(b.context_starts[c], starts, "no context start on the new fields");
  b.check_channel(c);
  b.check_struct(c);

  // the window check reads bits 15:0 only
  b.write_config(c, PG_CH_LOCK_WINDOW / 4, 15 | (3u << PG_LOCK_WINDOW_RESEED_WINDOWS_SHIFT));
  out = b.admit(c);
  expect_eq(out.reason, PG_REASON_LOCK_WINDOW, "model window reason");
  b.commit_and_wait(c);
  expect_eq((b.read(base + PG_CH_STATUS) & PG_STATUS_REASON_MASK) >> PG_STATUS_REASON_SHIFT,
            PG_REASON_LOCK_WINDOW, "window refused beside reseed_windows");
  b.check_channel(c);
  b.check_struct(c);
  result("false-lock band, re-seed run and schedule registers");
}

// refine_windows in LOCK_WINDOW bits 23:20
uint32_t active_refine_windows(Bench& b, int c) {
  b.top().view_channel = c;
  b.top().eval();
  return b.top().view_refine_windows;
}

void test_refine_windows(Bench& b) {
  b.power_on();
  const int c = 6;
  const uint32_t address = PG_CHANNEL_ADDR(c) + PG_CH_LOCK_WINDOW;
  expect_eq(b.read(address) & PG_LOCK_WINDOW_REFINE_WINDOWS_MASK, 0, "refine_windows reset");
  expect_eq(active_refine_windows(b, c), 0, "active refine_windows reset");

  // every value, with bits 31:24 and 19:18 written as ones
  for (uint32_t q = 0; q < 16; ++q) {
    b.write_config(c, PG_CH_LOCK_WINDOW / 4, 0xFF0C0000u | (q << 20) | (2u << 16) | 48u);
    expect_eq(b.read(address), 0x030C0000u | (q << 20) | (2u << 16) | 48u, "refine_windows read-back");
    expect_eq(active_refine_windows(b, c), 0, "shadow write leaves the active field");
  }
  b.write_config(c, PG_CH_LOCK_WINDOW / 4, 0x00F00000u);
  expect_eq(b.read(address), 0x00F00000u, "refine_windows alone");
  b.write_config(c, PG_CH_LOCK_WINDOW / 4, 0xFF0FFFFFu);
  expect_eq(b.read(address), 0x030FFFFFu, "unused bits beside a zero field");
  b.check_channel(c);
  b.check_struct(c);

  // enabling commit, then commits that keep the context
  set_valid_config(b, c, 3000, 0x4000, 1);
  b.write_config(c, PG_CH_LOCK_WINDOW / 4, (9u << 20) | 64u);
  AdmissionOutcome out = b.admit(c);
  expect(out.reason == PG_REASON_NONE && out.new_context, "enabling commit admitted");
  b.commit_and_wait(c);
  expect_eq(active_refine_windows(b, c), 9, "refine_windows committed");
  b.check_channel(c);
  b.check_struct(c);

  const int starts = b.context_starts[c];
  const uint32_t changes[] = {3u, 15u, 0u, 1u};
  for (uint32_t q : changes) {
    const uint32_t before = active_refine_windows(b, c);
    b.write_config(c, PG_CH_LOCK_WINDOW / 4, (q << 20) | (1u << 16) | 200u);
    expect_eq(active_refine_windows(b, c), before, "shadow held until the commit");
    out = b.admit(c);
    expect(out.reason == PG_REASON_NONE && !out.new_context, "refine_windows commit keeps the context");
    b.commit_and_wait(c);
    expect_eq(active_refine_windows(b, c), q, "refine_windows after the commit");
    expect_eq(b.read(address), (q << 20) | (1u << 16) | 200u, "read-back after the commit");
    b.check_channel(c);
    b.check_struct(c);
  }
  expect_eq(b.context_starts[c], starts, "no context start on refine_windows");

  // a refused commit leaves the active field
  b.write_config(c, PG_CH_LOCK_WINDOW / 4, (7u << 20) | 15u);
  out = b.admit(c);
  expect_eq(out.reason, PG_REASON_LOCK_WINDOW, "model window reason");
  b.commit_and_wait(c);
  expect_eq(active_refine_windows(b, c), 1, "refused commit keeps refine_windows");
  b.check_channel(c);
  b.check_struct(c);
  result("refinement limit field");
}

void expect_refusal(Bench& b, int c, uint32_t reason) {
  const uint32_t symbol = b.load_symbol;
  const AdmissionOutcome out = b.admit(c);
  expect_eq(out.reason, reason, "model reason");
  b.commit_and_wait(c);
  const uint32_t status = b.read(PG_CHANNEL_ADDR(c) + PG_CH_STATUS);
  expect_eq((status & PG_STATUS_REASON_MASK) >> PG_STATUS_REASON_SHIFT, reason,
            "STATUS reason " + std::to_string(reason));
  expect_eq(b.read(PG_LOAD_SYMBOL), symbol, "load unchanged after refusal");
  b.check_channel(c);
  b.check_struct(c);
  b.write(PG_CHANNEL_ADDR(c) + PG_CH_EVENT, 0xFF);
  b.model[c].event = 0;
}

void test_refusals(Bench& b) {
  b.power_on();
  for (int c = 0; c < kChannels; ++c) b.traffic[c] = true;
  // profile header out of range: bits per symbol 0 and 3, no states and 17 states
  set_valid_config(b, 0, 50, 0x4000, 3);
  for (const uint32_t header : {0x00000008u, 0x0000000Bu, 0x00000001u, 0x00000045u}) {
    b.write(PG_PROFILE_ADDR(3), header);
    expect_refusal(b, 0, PG_REASON_PROFILE_HEADER);
  }
  b.write(PG_PROFILE_ADDR(3), 0x00000042u);
  expect_eq(b.admit(0).reason, PG_REASON_NONE, "16 states and 2 bits per symbol admitted");
  b.commit_and_wait(0);
  b.write_config(0, 0, 0);
  expect_eq(b.admit(0).reason, PG_REASON_NONE, "disable admitted");
  b.commit_and_wait(0);
  // range reasons on channel 0, each from an otherwise valid configuration
  set_valid_config(b, 0, 49, 0x4000, 0);
  expect_refusal(b, 0, PG_REASON_SYMRATE_RANGE);
  b.write_config(0, 1, 10001);
  expect_refusal(b, 0, PG_REASON_SYMRATE_RANGE);
  b.write_config(0, 1, 50);
  b.write_config(0, 2, 0x3FFF);
  expect_refusal(b, 0, PG_REASON_SPS_RANGE);
  b.write_config(0, 2, 0x8001);
  expect_refusal(b, 0, PG_REASON_SPS_RANGE);
  b.write_config(0, 2, 0x8000);
  b.write_config(0, 0, ctrl(true, 0, 0xF, 0x7, 0xF, 3, 0));
  expect_refusal(b, 0, PG_REASON_EARLY_LATE);
  b.write_config(0, 0, ctrl(true, 0, 0xF, 0x7, 0xF, 2, 0));
  b.write_config(0, 17, 8 * 0x8000 + 1);
  expect_refusal(b, 0, PG_REASON_RESEED_JUMP);
  b.write_config(0, 17, 8 * 0x8000);
  b.write_config(0, 12, 15);
  expect_refusal(b, 0, PG_REASON_LOCK_WINDOW);
  b.write_config(0, 12, 16);
  expect_eq(b.admit(0).reason, PG_REASON_NONE, "boundary values admitted");
  b.commit_and_wait(0);
  b.check_channel(0);
  // ranges are not checked for a disabled configuration
  b.write_config(1, 1, 7);
  b.write_config(1, 2, 3);
  b.write_config(1, 12, 1);
  expect_eq(b.admit(1).reason, PG_REASON_NONE, "disabled configuration admitted");
  b.commit_and_wait(1);
  b.check_channel(1);
  // input load: 80,000 kS/s per channel at 10,000 ksym/s and 8 samples
  for (int c = 2; c < 8; ++c) {
    set_valid_config(b, c, 10000, 0x8000, 1);
    expect_eq(b.admit(c).reason, PG_REASON_NONE, "input load admitted");
    b.commit_and_wait(c);
  }
  set_valid_config(b, 8, 10000, 0x8000, 1);
  expect_refusal(b, 8, PG_REASON_INPUT_LOAD);
  // symbol load: lower the input rates, then fill to 120,050 ksym/s
  for (int c = 2; c < 8; ++c) {
    b.write_config(c, 2, 0x4000);
    b.write_config(c, 17, 8 * 0x4000);
    expect_eq(b.admit(c).reason, PG_REASON_NONE, "input rate reduction admitted");
    b.commit_and_wait(c);
  }
  for (int c = 8; c < 14; ++c) {
    set_valid_config(b, c, 10000, 0x4000, 2);
    expect_eq(b.admit(c).reason, PG_REASON_NONE, "symbol load admitted");
    b.commit_and_wait(c);
  }
  set_valid_config(b, 14, 10000, 0x4000, 2);
  expect_refusal(b, 14, PG_REASON_SYMBOL_LOAD);
  expect_eq(b.read(PG_LOAD_INPUT), b.load_input, "LOAD_INPUT");
  // lowering another channel's rate makes room
  b.write_config(2, 1, 2000);
  expect_eq(b.admit(2).reason, PG_REASON_NONE, "rate reduction admitted");
  b.commit_and_wait(2);
  expect_eq(b.admit(14).reason, PG_REASON_NONE, "retry admitted");
  b.commit_and_wait(14);
  expect_eq(b.read(PG_LOAD_SYMBOL), b.load_symbol, "LOAD_SYMBOL");
  expect_eq(b.read(PG_LOAD_INPUT), b.load_input, "LOAD_INPUT");
  for (int c = 0; c < kChannels; ++c) b.check_channel(c);
  result("admission refusals");
}

// The filter bank gives outputs for at most three early/late pulses, which the TED mask, the FDD
// pulse and the monitor pulse share. Each refused set here has four distinct pulses only because of
// one pulse outside the TED mask, and each admitted set has exactly three.
struct PulseSet {
  uint32_t ted;
  uint32_t fdd;
  uint32_t monitor;
  uint32_t reason;
  const char* name;
};

void test_early_late_pulses(Bench& b) {
  b.power_on();
  b.traffic[0] = true;
  const PulseSet sets[] = {
      {0x3, 2, 3, PG_REASON_EARLY_LATE, "TED 0 and 1, FDD 2, monitor 3"},
      {0x3, 2, 2, PG_REASON_NONE, "TED 0 and 1, FDD and monitor 2"},
      {0x7, 1, 3, PG_REASON_EARLY_LATE, "monitor 3 outside TED 0 to 2 and FDD 1"},
      {0x7, 1, 2, PG_REASON_NONE, "monitor 2 inside TED 0 to 2"},
      {0xE, 2, 0, PG_REASON_EARLY_LATE, "monitor 0 outside TED 1 to 3"},
      {0x1, 2, 3, PG_REASON_NONE, "TED 0, FDD 2, monitor 3"},
      {0x7, 3, 1, PG_REASON_EARLY_LATE, "FDD 3 outside TED 0 to 2 and monitor 1"},
      {0x3, 2, 1, PG_REASON_NONE, "TED 0 and 1, FDD 2, monitor 1"},
      {0xE, 0, 3, PG_REASON_EARLY_LATE, "FDD 0 outside TED 1 to 3"},
      {0xE, 1, 3, PG_REASON_NONE, "FDD 1 inside TED 1 to 3"},
      {0x3, 3, 2, PG_REASON_EARLY_LATE, "TED 0 and 1, FDD 3, monitor 2"},
      {0x6, 3, 2, PG_REASON_NONE, "TED 1 and 2, FDD 3, monitor 2"},
  };
  set_valid_config(b, 0, 1000, 0x4000, 0);
  for (const PulseSet& set : sets) {
    // detection and PED masks are not early/late pulses
    b.write_config(0, 0, ctrl(true, 0, 0xF, set.ted, 0xF, set.fdd, set.monitor));
    if (set.reason != PG_REASON_NONE) {
      expect_refusal(b, 0, set.reason);
      result(std::string("refused: ") + set.name);
      continue;
    }
    expect_eq(b.admit(0).reason, PG_REASON_NONE, std::string("model admits ") + set.name);
    b.commit_and_wait(0);
    expect_eq(b.read(PG_CHANNEL_ADDR(0) + PG_CH_EVENT) & (PG_EVENT_COMMIT_APPLIED | PG_EVENT_COMMIT_REFUSED),
              PG_EVENT_COMMIT_APPLIED, "commit applied");
    expect_eq(b.read(PG_CHANNEL_ADDR(0) + PG_CH_ACTIVE_CTRL), b.model[0].shadow[0], "ACTIVE_CTRL after the commit");
    b.check_channel(0);
    b.check_struct(0);
    b.write(PG_CHANNEL_ADDR(0) + PG_CH_EVENT, 0xFF);
    b.model[0].event = 0;
    result(std::string("admitted: ") + set.name);
  }
}

void test_reset_collision(Bench& b) {
  b.power_on();
  for (int c = 0; c < kChannels; ++c) b.traffic[c] = true;
  set_valid_config(b, 5, 5000, 0x4000, 0);
  b.admit(5);
  b.commit_and_wait(5);
  b.run(2000);
  // soft reset alone
  b.write(PG_CHANNEL_ADDR(5) + PG_CH_CMD, PG_CMD_RESET);
  b.tick();
  expect((b.top().regs_egress_discard >> 5 & 1u) == 1, "discard during reset");
  expect((b.top().regs_ingress_accept >> 5 & 1u) == 0, "ingress closed during reset");
  b.order.clear();
  b.wait_idle(5);
  b.model[5].reset_done = true;
  b.model[5].event |= PG_EVENT_RESET_DONE;
  expect(b.order == "SF" || b.order == "FS", "reset pulses: " + b.order);
  expect((b.top().regs_ingress_accept >> 5 & 1u) == 1, "ingress open after reset");
  b.check_channel(5);
  b.run(1000);
  // commit and soft reset together: reset first, then the commit
  b.write_config(5, 1, 6000);
  b.order.clear();
  b.write(PG_CHANNEL_ADDR(5) + PG_CH_CMD, PG_CMD_COMMIT | PG_CMD_RESET);
  b.wait_idle(5);
  const AdmissionOutcome out = b.admit(5);
  expect(out.reason == PG_REASON_NONE && out.new_context, "collision model");
  const size_t applied = b.order.find('A');
  expect(applied != std::string::npos && applied >= 2, "reset before commit: " + b.order);
  expect_eq(b.context_starts[5], 3 + 1, "context starts");
  b.check_channel(5);
  b.check_struct(5);
  // reset written while a commit waits for jobs in flight
  b.traffic[5] = false;
  b.run(200);
  b.in_flight[5] = 2;
  b.write_config(5, 5, 0x1234u);
  b.write(PG_CHANNEL_ADDR(5) + PG_CH_CMD, PG_CMD_COMMIT);
  b.run(10);
  b.write(PG_CHANNEL_ADDR(5) + PG_CH_CMD, PG_CMD_RESET);
  b.order.clear();
  b.run(10);
  b.in_flight[5] = 0;
  b.wait_idle(5);
  b.admit(5);
  expect(b.order.size() >= 3 && b.order.back() == 'A', "late reset first: " + b.order);
  b.write(PG_CHANNEL_ADDR(5) + PG_CH_EVENT, PG_EVENT_RESET_DONE);
  b.model[5].event &= ~PG_EVENT_RESET_DONE;
  b.check_channel(5);
  result("commit and soft reset collision");
}

// The first STATUS read to return reset done is one whose access cycle is the cycle of the ingress
// flush. The ingress is closed from the cycle after the CMD write up to that cycle, and open after it.
void test_reset_boundary(Bench& b) {
  b.power_on();
  const int c = 6;
  const uint32_t base = PG_CHANNEL_ADDR(c);
  set_valid_config(b, c, 5000, 0x4000, 0);
  b.admit(c);
  b.commit_and_wait(c);
  b.run(20);

  int64_t flush_cycle = -1;
  std::vector<std::pair<int64_t, bool>> accept_trace;
  auto step = [&]() {
    b.drive();
    b.top().eval();
    if (((b.top().regs_ingress_flush >> c) & 1u) && flush_cycle < 0) flush_cycle = b.cycle;
    accept_trace.push_back({b.cycle, ((b.top().regs_ingress_accept >> c) & 1u) != 0});
    b.tick();
  };
  // returns the access cycle, in which the register is sampled, and the read data
  auto access = [&](bool write, uint32_t address, uint32_t data) {
    b.top().apb_psel = 1;
    b.top().apb_penable = 0;
    b.top().apb_pwrite = write ? 1 : 0;
    b.top().apb_paddr = address;
    b.top().apb_pwdata = data;
    step();
    b.top().apb_penable = 1;
    const int64_t sampled = b.cycle;
    step();
    b.drive();
    b.top().eval();
    expect(b.top().apb_pready == 1, "one wait state");
    const uint32_t read_data = b.top().apb_prdata;
    step();
    b.top().apb_psel = 0;
    b.top().apb_penable = 0;
    return std::make_pair(sampled, read_data);
  };

  int done_reads = 0;
  for (int delay = 0; delay < 12; ++delay) {
    flush_cycle = -1;
    accept_trace.clear();
    const int64_t command = access(true, base + PG_CH_CMD, PG_CMD_RESET).first;
    for (int i = 0; i < delay; ++i) step();
    const std::pair<int64_t, uint32_t> poll = access(false, base + PG_CH_STATUS, 0);
    for (int guard = 0; guard < 50 && flush_cycle < 0; ++guard) step();
    step();
    step();
    expect(flush_cycle > command, "ingress flush after the reset");

    const std::string label = "delay " + std::to_string(delay);
    const bool done = (poll.second & PG_STATUS_RESET_DONE_MASK) != 0;
    const bool pending = (poll.second & PG_STATUS_RESET_PENDING_MASK) != 0;
    expect(done == (poll.first >= flush_cycle), label + ": reset done against the flush cycle");
    expect(pending == !done, label + ": reset pending");
    done_reads += done ? 1 : 0;
    for (const auto& entry : accept_trace) {
      if (entry.first > command && entry.first < flush_cycle) {
        expect(!entry.second, label + ": ingress closed before the flush");
      }
      if (entry.first > flush_cycle) expect(entry.second, label + ": ingress open after the flush");
    }
  }
  expect(done_reads > 0 && done_reads < 12, "reads on both sides of the boundary");

  b.model[c].reset_done = true;
  b.model[c].event |= PG_EVENT_RESET_DONE;
  b.check_channel(c);
  result("soft reset boundary");
}

void test_counters_events(Bench& b) {
  b.power_on();
  const int c = 11;
  for (int i = 0; i < 7; ++i) {
    b.pulse_drop = 1u << c;
    b.tick();
  }
  for (int i = 0; i < 3; ++i) {
    b.pulse_slip = 1u << c;
    b.pulse_lock = 1u << c;
    b.tick();
  }
  b.pulse_loss = 1u << c;
  b.pulse_false = 1u << c;
  b.tick();
  b.lock_state = 2u << (2 * c);
  b.probe_running = 1u << c;
  b.level[c] = 137;
  b.probe_done = 1;
  b.probe_channel = c;
  b.probe_sum = 0xFFFF87654321ABCDull & 0xFFFFFFFFFFFFull;
  b.tick();
  b.probe_done = 1;
  b.probe_channel = c + 1;
  b.probe_sum = 0x1111;
  b.tick();
  ChannelModel& m = b.model[c];
  m.counters[0] = 7;
  m.counters[1] = 3;
  m.counters[2] = 3;
  m.counters[3] = 1;
  m.counters[4] = 1;
  m.probe_sum = 0xFFFF87654321ABCDull & 0xFFFFFFFFFFFFull;
  m.event = PG_EVENT_DROP | PG_EVENT_LOCK | PG_EVENT_LOSS | PG_EVENT_FALSE_LOCK | PG_EVENT_PROBE_DONE;
  b.model[c + 1].event = PG_EVENT_PROBE_DONE;
  b.model[c + 1].probe_sum = 0x1111;
  b.check_channel(c);
  b.check_channel(c + 1);
  expect(b.top().irq == 0, "no irq without enable");
  b.write(PG_IRQ_ENABLE, PG_EVENT_LOSS);
  b.run(2);
  expect(b.top().irq == 1, "irq on enabled event");
  expect_eq(b.read(PG_IRQ_CHANNELS), 1u << c, "IRQ_CHANNELS");
  b.write(PG_CHANNEL_ADDR(c) + PG_CH_EVENT, PG_EVENT_LOSS | PG_EVENT_DROP);
  m.event &= ~(PG_EVENT_LOSS | PG_EVENT_DROP);
  b.run(2);
  expect(b.top().irq == 0, "irq cleared by W1C");
  expect_eq(b.read(PG_IRQ_CHANNELS), 0, "IRQ_CHANNELS cleared");
  b.write(PG_IRQ_ENABLE, PG_EVENT_PROBE_DONE);
  b.run(2);
  expect_eq(b.read(PG_IRQ_CHANNELS), (1u << c) | (1u << (c + 1)), "IRQ_CHANNELS two channels");
  b.write(PG_CHANNEL_ADDR(c) + PG_CH_CMD, PG_CMD_CLEAR_COUNTERS);
  for (int i = 0; i < 5; ++i) m.counters[i] = 0;
  b.check_channel(c);
  // a cleared event that fires again is set again
  b.pulse_drop = 1u << c;
  b.tick();
  m.event |= PG_EVENT_DROP;
  m.counters[0] = 1;
  b.check_channel(c);
  result("counters, events and interrupt");
}

void test_first_cycle_after_reset(Bench& b) {
  b.power_on();
  b.write(PG_IRQ_ENABLE, 0x55);
  // start the transfer while reset is still asserted
  b.top().rst_n = 0;
  b.top().apb_psel = 1;
  b.top().apb_penable = 0;
  b.top().apb_pwrite = 0;
  b.top().apb_paddr = PG_ID;
  b.drive();
  b.top().eval();
  expect(b.top().apb_pready == 0, "PREADY low in reset");
  b.edge();
  b.top().apb_penable = 1;
  b.edge();
  expect(b.top().apb_pready == 0, "PREADY low in reset");
  b.top().rst_n = 1;
  b.reset_model();
  int cycles = 0;
  while (cycles < 10) {
    b.drive();
    b.top().eval();
    ++cycles;
    if (b.top().apb_pready) break;
    b.edge();
  }
  expect(b.top().apb_pready == 1 && cycles == 3, "access completes after reset");
  expect_eq(b.top().apb_prdata, PG_ID_VALUE, "ID in the first access after reset");
  expect(b.top().apb_pslverr == 0, "no error in the first access after reset");
  b.edge();
  b.top().apb_psel = 0;
  b.top().apb_penable = 0;
  expect_eq(b.read(PG_IRQ_ENABLE), 0, "IRQ_ENABLE reset");
  // write in the first cycle after reset
  b.top().rst_n = 0;
  b.edge();
  b.top().rst_n = 1;
  b.write(PG_IRQ_ENABLE, 0x3);
  expect_eq(b.read(PG_IRQ_ENABLE), 0x3, "first write after reset");
  result("APB access in the first cycle after reset");
}

}  // namespace

// floor_windows, loss_windows and REF_FLOOR
uint32_t lock_word(uint32_t window, uint32_t reseed, uint32_t floor, uint32_t refine, uint32_t loss) {
  return window | (reseed << PG_LOCK_WINDOW_RESEED_WINDOWS_SHIFT) | (floor << PG_LOCK_WINDOW_FLOOR_WINDOWS_SHIFT) |
         (refine << PG_LOCK_WINDOW_REFINE_WINDOWS_SHIFT) | (loss << PG_LOCK_WINDOW_LOSS_WINDOWS_SHIFT);
}

void test_lock_rule_registers(Bench& b) {
  b.power_on();
  const int c = 9;
  const uint32_t base = PG_CHANNEL_ADDR(c);
  expect_eq(PG_CH_REF_FLOOR, 0x54u, "REF_FLOOR offset");
  expect_eq(b.read(base + PG_CH_REF_FLOOR), PG_CH_REF_FLOOR_RESET, "REF_FLOOR reset");
  expect_eq(PG_CH_REF_FLOOR_RESET, 0x80000000u, "REF_FLOOR reset value");
  const uint32_t window = b.read(base + PG_CH_LOCK_WINDOW);
  expect_eq(window & PG_LOCK_WINDOW_FLOOR_WINDOWS_MASK, 0, "floor_windows reset");
  expect_eq(window & PG_LOCK_WINDOW_LOSS_WINDOWS_MASK, 0, "loss_windows reset");
  b.check_struct(c);
  for (int other = 0; other < kChannels; ++other) {
    expect_eq(b.read(PG_CHANNEL_ADDR(other) + PG_CH_REF_FLOOR), 0x80000000u, "REF_FLOOR reset on every channel");
  }

  // every value of the two fields beside the others, with the unused bits written as ones
  for (uint32_t floor = 0; floor < 4; ++floor)
    for (uint32_t loss = 0; loss < 4; ++loss) {
      const uint32_t fields = lock_word(40 + floor, 3 - loss, floor, (floor * 4 + loss) & 15, loss);
      b.write_config(c, PG_CH_LOCK_WINDOW / 4, 0xFC000000u | fields);
      expect_eq(b.read(base + PG_CH_LOCK_WINDOW), fields, "LOCK_WINDOW fields read-back");
    }
  b.write_config(c, PG_CH_LOCK_WINDOW / 4, PG_LOCK_WINDOW_FLOOR_WINDOWS_MASK | PG_LOCK_WINDOW_LOSS_WINDOWS_MASK);
  expect_eq(b.read(base + PG_CH_LOCK_WINDOW), 0x030C0000u, "floor and loss fields alone");
  b.write_config(c, PG_CH_LOCK_WINDOW / 4, 0xFFFFFFFFu);
  expect_eq(b.read(base + PG_CH_LOCK_WINDOW), 0x03FFFFFFu, "LOCK_WINDOW unused bits read as zero");
  const uint32_t floors[] = {0u, 0xFFFFFFFFu, 0x7FFFFFFFu, 0x80000000u, uint32_t(-75 * 64), 0x00012345u, 0xA5A5A5A5u};
  for (uint32_t floor : floors) {
    b.write_config(c, kRefFloorWord, floor);
    expect_eq(b.read(base + PG_CH_REF_FLOOR), floor, "REF_FLOOR read-back");
  }
  b.check_channel(c);
  b.check_struct(c);

  // an enabling commit copies the fields
  set_valid_config(b, c, 1500, 0x4000, 2);
  b.write_config(c, PG_CH_LOCK_WINDOW / 4, lock_word(64, 1, 2, 5, 3));
  b.write_config(c, kRefFloorWord, uint32_t(-4800));
  AdmissionOutcome out = b.admit(c);
  expect(out.reason == PG_REASON_NONE && out.new_context, "enabling commit admitted");
  b.commit_and_wait(c);
  b.check_channel(c);
  b.check_struct(c);
  b.top().view_channel = c;
  b.top().eval();
  expect_eq(b.top().view_floor_windows, 2, "floor_windows committed");
  expect_eq(b.top().view_loss_windows, 3, "loss_windows committed");
  expect_eq(b.top().view_ref_floor, uint32_t(-4800), "REF_FLOOR committed");

  // commits that keep the context, with the shadow held until each
  const int starts = b.context_starts[c];
  const uint32_t changes[][3] = {{1, 0, 0x7FFFFFFFu}, {3, 1, 0x80000000u}, {0, 2, 0xFFFFFFFFu}, {2, 3, 12345u}};
  for (const auto& change : changes) {
    b.top().view_channel = c;
    b.top().eval();
    const uint32_t floor_before = b.top().view_floor_windows;
    const uint32_t loss_before = b.top().view_loss_windows;
    const uint32_t ref_before = b.top().view_ref_floor;
    b.write_config(c, PG_CH_LOCK_WINDOW / 4, lock_word(64, 2, change[0], 5, change[1]));
    b.write_config(c, kRefFloorWord, change[2]);
    b.top().eval();
    expect(b.top().view_floor_windows == floor_before && b.top().view_loss_windows == loss_before &&
               b.top().view_ref_floor == ref_before,
           "shadow writes leave the active fields");
    out = b.admit(c);
    expect(out.reason == PG_REASON_NONE && !out.new_context, "lock-rule commit keeps the context");
    b.commit_and_wait(c);
    b.top().eval();
    expect_eq(b.top().view_floor_windows, change[0], "floor_windows after the commit");
    expect_eq(b.top().view_loss_windows, change[1], "loss_windows after the commit");
    expect_eq(b.top().view_ref_floor, change[2], "REF_FLOOR after the commit");
    b.check_channel(c);
    b.check_struct(c);
  }
  expect_eq(b.context_starts[c], starts, "no context start on the lock-rule fields");

  // a refused commit leaves them
  b.write_config(c, PG_CH_LOCK_WINDOW / 4, lock_word(15, 0, 1, 0, 1));
  b.write_config(c, kRefFloorWord, 77u);
  out = b.admit(c);
  expect_eq(out.reason, PG_REASON_LOCK_WINDOW, "model window reason");
  b.commit_and_wait(c);
  b.top().eval();
  expect_eq(b.top().view_floor_windows, 2, "refused commit keeps floor_windows");
  expect_eq(b.top().view_ref_floor, 12345u, "refused commit keeps REF_FLOOR");
  b.check_channel(c);
  b.check_struct(c);
  result("floor and loss-run registers");
}

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Verilated::assertOn(true);
  Bench bench;
  test_reset_values(bench);
  test_access_types(bench);
  test_profiles(bench);
  test_commit_under_traffic(bench);
  test_lock_registers(bench);
  test_refine_windows(bench);
  test_lock_rule_registers(bench);
  test_refusals(bench);
  test_early_late_pulses(bench);
  test_reset_collision(bench);
  test_reset_boundary(bench);
  test_counters_events(bench);
  test_first_cycle_after_reset(bench);
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
