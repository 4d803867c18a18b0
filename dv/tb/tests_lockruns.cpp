#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <memory>
#include <string>
#include <vector>

#include "../tests/acquisition/acquisition.h"
#include "top_tests.h"

namespace tb {
namespace {

constexpr uint64_t kSymbolCycles = kClockKhz / 10000;
constexpr uint32_t kSymbolRate = 10000;
constexpr uint32_t kSps = 0x4000;
constexpr double kEsN0 = 12.0;
constexpr double kOffset = 0.002;
constexpr double kStep = 0.1 / 4.0;
constexpr uint64_t kLockLimit = 12000;

enum class Action { commit, soft_reset, probe };

struct Subject {
  const char *name;
  unsigned channel;
  uint64_t seed;
  bool floor;
  Action action;
  pg::Config config;
  std::shared_ptr<CarrierSource> source;
  int64_t lock_job = -1;
  int64_t step_job = -1;
  int64_t run_start = -1;
  int64_t action_job = -1;
  int64_t plain_event = -1;
  uint32_t commit_job = 0;
  bool done = false;
  std::string problem;
};

std::shared_ptr<CarrierSource> subject_source(const Subject &subject) {
  auto source = carrier(subject.seed, kEsN0, kOffset);
  if (subject.step_job >= 0) source->add_frequency_step(uint64_t(subject.step_job) * 4, kStep);
  return source;
}

bool bad(const pg::LockConditions &c) { return !c.frequency_good || !c.timing_good || !c.phase_good; }

// The action job is picked on the bit-true model alone, half a window after the first window of a run
// and before the window that would complete it.
void plan(const Bench &bench, const pg::Profile &profile, Subject &subject) {
  const uint32_t window = subject.config.lock_window();
  if (!subject.floor) {
    pg::ChannelModel before(bench.coherent(), subject.config, profile);
    auto source = subject_source(subject);
    while (before.jobs() < kLockLimit && before.lock_state() != 2) {
      const pg::Cplx sample = source->next();
      before.push(int16_t(sample.i), int16_t(sample.q));
      while (before.step()) {
      }
    }
    if (before.lock_state() != 2) {
      subject.problem = "the bit-true model does not lock within " + std::to_string(kLockLimit) + " jobs";
      return;
    }
    subject.lock_job = int64_t(before.jobs());
    subject.step_job = subject.lock_job + 2 * window;
  }

  pg::ChannelModel model(bench.coherent(), subject.config, profile);
  model.set_trace(true);
  auto source = subject_source(subject);
  const uint64_t horizon = uint64_t(std::max<int64_t>(subject.step_job, 0)) + 10 * window + 20;
  uint64_t events = 0;
  while (model.jobs() < horizon) {
    const pg::Cplx sample = source->next();
    model.push(int16_t(sample.i), int16_t(sample.q));
    while (model.step()) {
      const uint64_t now = subject.floor ? model.false_locks() : model.losses();
      if (now != events && subject.plain_event < 0 && subject.action_job >= 0 &&
          int64_t(model.jobs()) > subject.action_job)
        subject.plain_event = int64_t(model.jobs()) - 1;
      if (now != events && subject.action_job >= 0 && int64_t(model.jobs()) - 1 <= subject.action_job)
        subject.problem = "the bit-true model ends the run before the action";
      events = now;
      const pg::JobTrace &job = model.trace().back();
      if (!job.judged || subject.action_job >= 0) continue;
      if (subject.floor && job.lock_state == 3 && job.reseed && subject.run_start < 0) {
        subject.run_start = int64_t(job.job);
      } else if (subject.floor && subject.run_start >= 0 && job.lock_state == 3 && !job.reseed) {
        subject.action_job = int64_t(job.job) + window / 2;
      } else if (!subject.floor && int64_t(job.job) > subject.step_job && job.lock_state == 2 &&
                 bad(job.conditions)) {
        subject.run_start = int64_t(job.job);
        subject.action_job = int64_t(job.job) + window / 2;
      }
    }
  }
  if (subject.action_job < 0)
    subject.problem = subject.floor ? "the bit-true model shows no floor re-seed followed by a window in state 3"
                                    : "the bit-true model shows no bad window in tracking after the step";
  else if (subject.plain_event < 0 && subject.problem.empty())
    subject.problem = "the bit-true model never completes the run";
}

pg::Config probing(const pg::Config &config, uint32_t length) {
  pg::Config probe = config;
  probe.reg[pg::REG_PROBE] = 1 | (length << 16);
  return probe;
}

// A channel in tracking with a loss run of three windows sees a frequency step and, half a window
// after its first bad window, a commit, a soft reset or a TED probe. A fourth channel waits in
// frequency refinement with the frequency threshold out of reach and the floor at the top of the
// range, so every window there is below the floor and three re-seed it, and a probe starts one window
// after a floor re-seed. Two neighbours run the loop-file configuration. The scoreboard holds every
// channel to the bit-true model, once a few windows after the actions and again at the end.
void test_interrupted_runs(Bench &bench) {
  const Gmsk gmsk = load_gmsk();
  bench.load_profile(0, gmsk.profile);
  const pg::Config base = gmsk_config(gmsk.loop, 0, kSymbolRate, kSps);
  const uint32_t window = base.lock_window();

  pg::Config loss = base;
  loss.reg[pg::REG_LOCK_WINDOW] = (loss.reg[pg::REG_LOCK_WINDOW] & ~(3u << 24)) | (3u << 24);
  pg::Config floor = base;
  floor.reg[pg::REG_FREQ_THRESHOLD] = 0x7FFFFFFFu;
  floor.reg[pg::REG_FALSE_HIGH] = 0x7FFFFFFFu;
  floor.reg[pg::REG_FALSE_LOW] = 0x80000000u;
  floor.reg[pg::REG_FREQ_SCHEDULE] = 0;
  floor.reg[pg::REG_LOCK_WINDOW] = (floor.reg[pg::REG_LOCK_WINDOW] & ~((3u << 18) | (15u << 20))) | (3u << 18);
  set_ref_floor(floor, 0x7FFFFFFFu);

  std::vector<Subject> subjects = {
      {"loss run, commit", 0, 5101, false, Action::commit, loss, nullptr},
      {"loss run, soft reset", 1, 5102, false, Action::soft_reset, loss, nullptr},
      {"loss run, probe", 2, 5103, false, Action::probe, loss, nullptr},
      {"floor run, probe", 3, 5104, true, Action::probe, floor, nullptr},
  };
  char text[320];
  for (Subject &subject : subjects) {
    plan(bench, gmsk.profile, subject);
    std::snprintf(text, sizeof text,
                  "%s, channel %u, seed %" PRIu64 ": model lock job %" PRId64 ", step job %" PRId64
                  ", run from job %" PRId64 ", action at job %" PRId64 ", run completes at job %" PRId64
                  " without the action",
                  subject.name, subject.channel, subject.seed, subject.lock_job, subject.step_job, subject.run_start,
                  subject.action_job, subject.plain_event);
    bench.note(text);
    if (!subject.problem.empty()) bench.error(std::string(subject.name) + ": " + subject.problem);
  }
  for (const Subject &subject : subjects)
    if (!subject.problem.empty()) return;

  EventWatch watch(bench, kEventLock | kEventLoss | kEventFalseLock);
  for (Subject &subject : subjects) {
    subject.source = subject_source(subject);
    start_channel(bench, subject.channel, subject.config, subject.source);
  }
  std::vector<std::shared_ptr<CarrierSource>> neighbours;
  for (unsigned c : {4u, 5u}) {
    neighbours.push_back(carrier(5110 + c, kEsN0, kOffset));
    start_channel(bench, c, base, neighbours.back());
  }

  // actions at the planned jobs
  int64_t last = 0;
  for (const Subject &subject : subjects) last = std::max(last, subject.action_job);
  for (unsigned left = unsigned(subjects.size()); left;) {
    watch.run(4 * kSymbolCycles);
    for (Subject &subject : subjects) {
      if (subject.done) continue;
      const uint32_t jobs = bench.apb_read(channel_base(subject.channel) + kRegJobCount);
      if (int64_t(jobs) + 2 < subject.action_job) continue;
      if (int64_t(jobs) > subject.action_job + int64_t(window) / 4) {
        bench.error(std::string(subject.name) + ": action missed, channel already at job " + std::to_string(jobs));
      } else if (subject.action == Action::soft_reset) {
        subject.commit_job = jobs;
        bench.pause(subject.channel);
        bench.soft_reset(subject.channel);
        bench.clear_counters(subject.channel);
        bench.resume(subject.channel);
      } else {
        const pg::Config next = subject.action == Action::probe ? probing(subject.config, 2 * window) : subject.config;
        const CommitResult result = bench.commit(subject.channel, next);
        if (!result.applied) bench.error(std::string(subject.name) + ": commit refused");
        subject.commit_job = result.commit_job;
      }
      std::snprintf(text, sizeof text, "%s: action at job %u", subject.name, subject.commit_job);
      bench.note(text);
      subject.done = true;
      --left;
    }
    if (int64_t(bench.apb_read(channel_base(subjects[0].channel) + kRegJobCount)) > last + 4 * int64_t(window))
      throw TestFailure("actions not all taken");
  }

  // first check a few windows on, when every run would have completed without the action
  watch.run(6 * window * kSymbolCycles);
  for (const Subject &subject : subjects) {
    const uint32_t base_address = channel_base(subject.channel);
    std::snprintf(text, sizeof text, "%s: at job %u lock state %u, LOCK_COUNT %u, LOSS_COUNT %u, FALSE_COUNT %u",
                  subject.name, bench.apb_read(base_address + kRegJobCount),
                  (bench.apb_read(base_address + kRegStatus) >> 4) & 3, bench.apb_read(base_address + kRegLockCount),
                  bench.apb_read(base_address + kRegLossCount), bench.apb_read(base_address + kRegFalseCount));
    bench.note(text);
  }
  bench.quiesce(400000);
  for (unsigned c = 0; c < 6; ++c) bench.final_check(c);
  for (unsigned c = 0; c < 6; ++c) bench.resume(c);

  watch.run(4 * window * kSymbolCycles);
  check_all(bench, 400000);
}

const TestRegistration interrupted_runs_test("interrupted_runs", 2500000, test_interrupted_runs);

}  // namespace
}  // namespace tb
