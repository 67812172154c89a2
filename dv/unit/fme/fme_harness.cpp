#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_fme.h"
#include "fme_reference.h"
#include "svdpi.h"
#include "verilated.h"

#ifdef FME_WITH_MODEL
#include "alt_me_model.h"
#endif

#ifndef FME_N
#define FME_N 16
#endif

#ifndef FME_LANES
#define FME_LANES 7
#endif

namespace {

using fme_reference::Plane;

constexpr int kN = FME_N;
// a cost unit with fewer lanes takes each pass once for every group of lanes
constexpr int kLanes = FME_LANES;
constexpr int kGroups = (7 + kLanes - 1) / kLanes;
constexpr int kRows = kN + 8;
constexpr int kBanks = 16;
constexpr int kBeats = (kRows + kBanks - 1) / kBanks;
constexpr int kPicture = 256;

int budget(int n) { return kGroups * (n == 8 ? 84 : n == 16 ? 190 : n == 32 ? 320 : 560); }

// the larger sizes spend 3 or 7 cycles a pass refilling the vertical window from their
// intermediate buffer of two banks or one
int measured_interval(int n) { return n == 8 ? 47 : n == 16 ? 148 : n == 32 ? 260 : 512; }
int measured_latency(int n) { return n == 8 ? 71 : n == 16 ? 173 : n == 32 ? 285 : 538; }

enum Content { kNoise, kFullScale, kSmooth, kFlat, kPlanted, kExtreme, kContents };
const char* const kContentName[kContents] = {"noise",   "full-scale", "smooth",
                                             "flat",    "planted",    "extreme"};

// the half-sample filter, whose period-8 sign pattern drives the two-pass sum to its limits
const int kHalfFilter[8] = {-1, 4, -11, 40, 40, -11, 4, -1};

// a reference and current picture pair at one bit depth
struct Scene {
  int bitdepth = 8;
  Content content = kNoise;
  Plane ref;
  Plane cur;
};

struct Job {
  std::shared_ptr<const Scene> scene;
  int ctu_x = 0;
  int ctu_y = 0;
  int slot = 0;
  int pu_index = 0;
  int pu_x8 = 0;
  int pu_y8 = 0;
  int mv_x = 0;
  int mv_y = 0;
  int evaluated = 0;
  int charged = 0;
  uint32_t lambda = 0;
  int mvp_x = 0;
  int mvp_y = 0;
  bool satd = false;
  bool half_quarter = false;
  fme_reference::Outcome expected;
  uint64_t issue_cycle = 0;
  int index = 0;
};

struct Stats {
  int count = 0;
  uint64_t worst = 0;
  uint64_t total = 0;
};

std::mt19937_64 rng;
uint64_t cycle = 0;
int jobs_wanted = 200;
int jobs_issued = 0;
int jobs_checked = 0;
int jobs_flushed = 0;
int failures = 0;
int model_disagreements = 0;
int dones = 0;
bool finishing = false;
uint64_t idle_cycles = 0;
uint64_t last_accept = 0;
uint64_t best_interval = ~uint64_t{0};
int reset_after = -1;

std::shared_ptr<const Scene> half_scene[2];
int half_ctu[2][2];
int group_left = 0;
int group_slot = 1;

std::deque<Job> in_flight;
Job presented;
bool presented_valid = false;
Job beat_job;
std::vector<uint64_t> beat_cycles;  // cycles of the beats still to send
int wait_cycles = 0;
uint64_t reset_cycle = 0;
bool reset_request = false;
Stats stats[2][2];  // [satd][half_quarter]

// stimulus reached, counted over the jobs made
struct Reached {
  int excluded = 0;
  int on_limit = 0;
  int whole = 0;
  int half = 0;
  int quarter = 0;
  int lambda_zero = 0;
  int lambda_large = 0;
  int predictor_far = 0;
  int bitdepth10 = 0;
  int content[kContents] = {};
} reached;

void fail(const char* what);

int uniform(int low, int high) { return std::uniform_int_distribution<int>(low, high)(rng); }
bool chance(int percent) { return uniform(0, 99) < percent; }

std::shared_ptr<const Scene> make_scene() {
  auto scene = std::make_shared<Scene>();
  scene->bitdepth = chance(50) ? 10 : 8;
  scene->content = static_cast<Content>(uniform(0, kContents - 1));
  const int high = (1 << scene->bitdepth) - 1;
  for (Plane* plane : {&scene->ref, &scene->cur}) {
    plane->width = kPicture;
    plane->height = kPicture;
    plane->samples.assign(kPicture * kPicture, 0);
  }
  const int flat = uniform(0, high);
  const bool inverted = chance(50);
  const double fx = 0.05 + 0.2 * uniform(0, 100) / 100.0;
  const double fy = 0.05 + 0.2 * uniform(0, 100) / 100.0;
  for (int y = 0; y < kPicture; ++y) {
    for (int x = 0; x < kPicture; ++x) {
      int ref = 0;
      int cur = 0;
      switch (scene->content) {
        case kNoise:
        case kPlanted:
          ref = uniform(0, high);
          cur = uniform(0, high);
          break;
        case kFullScale:
          ref = chance(50) ? high : 0;
          cur = chance(50) ? high : 0;
          break;
        case kSmooth: {
          const double wave = std::sin(fx * x) * std::cos(fy * y);
          ref = std::clamp(static_cast<int>((0.5 + 0.45 * wave) * high) + uniform(-2, 2), 0, high);
          const double shifted = std::sin(fx * (x + 0.6)) * std::cos(fy * (y - 0.3));
          cur = std::clamp(static_cast<int>((0.5 + 0.45 * shifted) * high) + uniform(-2, 2), 0,
                           high);
          break;
        }
        case kExtreme: {
          const bool positive = (kHalfFilter[x % 8] > 0) == (kHalfFilter[y % 8] > 0);
          ref = positive != inverted ? high : 0;
          cur = uniform(0, high);
          break;
        }
        default:
          ref = flat;
          cur = flat;
          break;
      }
      scene->ref.set(x, y, ref);
      scene->cur.set(x, y, cur);
    }
  }
  // planted motion moves the reference by a quarter-sample vector with the standard filter
  if (scene->content == kPlanted) {
    const int px = uniform(-40, 40);
    const int py = uniform(-40, 40);
    std::vector<int> pred;
    fme_reference::predict(scene->ref, scene->bitdepth, 0, 0, kPicture, px, py, pred);
    for (int y = 0; y < kPicture; ++y) {
      for (int x = 0; x < kPicture; ++x) scene->cur.set(x, y, pred[y * kPicture + x]);
    }
  }
  return scene;
}

int pick_vector() {
  switch (uniform(0, 9)) {
    case 0:
      return 64;
    case 1:
      return -64;
    case 2:
      return uniform(0, 1) ? 63 : -63;
    case 3:
      return 0;
    default:
      return uniform(-64, 64);
  }
}

Job make_job() {
  if (group_left == 0) {
    group_slot ^= 1;
    group_left = uniform(2, 5);
    half_scene[group_slot] = make_scene();
    static const int kCtus[][2] = {{0, 0}, {1, 1}, {3, 3}, {2, 0}, {0, 3}};
    const int pick = uniform(0, 4);
    half_ctu[group_slot][0] = kCtus[pick][0];
    half_ctu[group_slot][1] = kCtus[pick][1];
  }
  --group_left;

  Job job;
  job.scene = half_scene[group_slot];
  job.slot = group_slot;
  job.ctu_x = half_ctu[group_slot][0];
  job.ctu_y = half_ctu[group_slot][1];
  const int positions = 64 / kN;
  job.pu_x8 = uniform(0, positions - 1) * kN / 8;
  job.pu_y8 = uniform(0, positions - 1) * kN / 8;
  job.pu_index = uniform(0, 63);
  job.mv_x = pick_vector();
  job.mv_y = pick_vector();
  job.evaluated = uniform(0, 255);
  job.charged = uniform(0, 255);
  switch (uniform(0, 3)) {
    case 0:
      job.lambda = 0;
      break;
    case 1:
      job.lambda = static_cast<uint32_t>(uniform(0, (1 << 24) - 1));
      break;
    case 2:
      job.lambda = (1u << 24) - 1;
      break;
    default:
      job.lambda = static_cast<uint32_t>(uniform(0, 1 << 20));
      break;
  }
  switch (uniform(0, 4)) {
    case 0:
      job.mvp_x = uniform(0, 1) ? 32767 : -32768;
      job.mvp_y = uniform(-32768, 32767);
      break;
    case 1:
      job.mvp_x = 0;
      job.mvp_y = 0;
      break;
    default:
      job.mvp_x = uniform(-300, 300);
      job.mvp_y = uniform(-300, 300);
      break;
  }
  job.satd = chance(50);
  job.half_quarter = chance(50);

  const int x = 64 * job.ctu_x + 8 * job.pu_x8;
  const int y = 64 * job.ctu_y + 8 * job.pu_y8;
  fme_reference::Job spec;
  spec.bitdepth = job.scene->bitdepth;
  spec.satd = job.satd;
  spec.half_quarter = job.half_quarter;
  spec.lambda = job.lambda;
  spec.mvp_x = job.mvp_x;
  spec.mvp_y = job.mvp_y;
  spec.mv_x = job.mv_x;
  spec.mv_y = job.mv_y;
  job.expected = fme_reference::refine(job.scene->cur, job.scene->ref, x, y, kN, spec);

#ifdef FME_WITH_MODEL
  altme::Plane cur;
  altme::Plane ref;
  for (auto [to, from] : {std::pair{&cur, &job.scene->cur}, std::pair{&ref, &job.scene->ref}}) {
    to->width = from->width;
    to->height = from->height;
    to->samples = from->samples;
  }
  altme::Descriptor descriptor;
  descriptor.lambda = job.lambda;
  descriptor.mvp_x = job.mvp_x;
  descriptor.mvp_y = job.mvp_y;
  descriptor.mode.bitdepth10 = job.scene->bitdepth == 10;
  descriptor.mode.satd = job.satd;
  descriptor.mode.half_quarter = job.half_quarter;
  altme::ImeResult ime;
  ime.mv_x = job.mv_x;
  ime.mv_y = job.mv_y;
  ime.evaluated = static_cast<unsigned>(job.evaluated);
  ime.charged = static_cast<unsigned>(job.charged);
  const altme::PuResult model = altme::refine(cur, ref, x, y, kN, descriptor, ime);
  // the project's model decides, the local reference must agree with it
  if (model.mv_x != job.expected.mv_x || model.mv_y != job.expected.mv_y ||
      model.cost != job.expected.cost) {
    ++model_disagreements;
    fail("the local reference and the model disagree");
    std::printf("  integer (%d, %d) %d-bit %s %s lambda %u mvp (%d, %d): local (%d, %d) cost %u, "
                "model (%d, %d) cost %u\n",
                job.mv_x, job.mv_y, job.scene->bitdepth, job.satd ? "satd" : "sad",
                job.half_quarter ? "half-quarter" : "all 48", job.lambda, job.mvp_x, job.mvp_y,
                job.expected.mv_x, job.expected.mv_y, job.expected.cost, model.mv_x, model.mv_y,
                model.cost);
    job.expected = {model.mv_x, model.mv_y, model.cost};
  }
#endif
  const int fx = job.expected.mv_x - 4 * job.mv_x;
  const int fy = job.expected.mv_y - 4 * job.mv_y;
  if (std::abs(job.mv_x) == 64 || std::abs(job.mv_y) == 64) ++reached.excluded;
  if (std::abs(job.expected.mv_x) == 256 || std::abs(job.expected.mv_y) == 256) ++reached.on_limit;
  if (fx == 0 && fy == 0) {
    ++reached.whole;
  } else if (fx % 2 == 0 && fy % 2 == 0) {
    ++reached.half;
  } else {
    ++reached.quarter;
  }
  if (job.lambda == 0) ++reached.lambda_zero;
  if (job.lambda >= (1u << 23)) ++reached.lambda_large;
  if (std::abs(job.mvp_x) > 1000 || std::abs(job.mvp_y) > 1000) ++reached.predictor_far;
  if (job.scene->bitdepth == 10) ++reached.bitdepth10;
  ++reached.content[job.scene->content];
  job.index = jobs_issued;
  return job;
}

void describe(const Job& job) {
  std::printf(
      "  job %d: %d-bit %s, %s, %s, slot %d ctu (%d, %d) pu (%d, %d) integer (%d, %d) lambda %u "
      "mvp (%d, %d)\n",
      job.index, job.scene->bitdepth, kContentName[job.scene->content], job.satd ? "satd" : "sad",
      job.half_quarter ? "half-quarter" : "all 48", job.slot, job.ctu_x, job.ctu_y, job.pu_x8,
      job.pu_y8, job.mv_x, job.mv_y, job.lambda, job.mvp_x, job.mvp_y);
}

void fail(const char* what) {
  ++failures;
  std::printf("ERROR cycle %llu: %s\n", static_cast<unsigned long long>(cycle), what);
}

}  // namespace

extern "C" {

void fme_tb_reset() {
  // a reset drops the jobs in flight and the beats still to come
  jobs_flushed += static_cast<int>(in_flight.size());
  in_flight.clear();
  presented_valid = false;
  beat_cycles.clear();
  wait_cycles = 0;
}

int fme_tb_step(int ready, int interp_busy, int fme_busy, int* job_valid, int* beat_valid,
                int* beat_index) {
  *job_valid = 0;
  *beat_valid = 0;
  *beat_index = 0;

  // the job shown in the cycle that just ended was taken
  bool just_taken = false;
  if (presented_valid) {
    if (!ready) fail("job shown while ready was low");
    presented.issue_cycle = cycle;
    if (!in_flight.empty() && cycle - last_accept < best_interval) {
      best_interval = cycle - last_accept;
    }
    last_accept = cycle;
    in_flight.push_back(presented);
    presented_valid = false;
    just_taken = true;
    ++jobs_issued;
    if (reset_after >= 0 && jobs_issued == reset_after + 1) {
      reset_cycle = cycle + static_cast<uint64_t>(uniform(1, 7 * kN));
    }
  }

  // next job, only while ready and never in the cycle after a taken job
  if (jobs_issued < jobs_wanted && !just_taken && ready && beat_cycles.empty()) {
    if (wait_cycles > 0) {
      --wait_cycles;
    } else {
      presented = make_job();
      presented_valid = true;
      *job_valid = 1;
      wait_cycles = chance(60) ? 0 : uniform(1, 6);
      beat_job = presented;
      uint64_t when = cycle + 1 + static_cast<uint64_t>(uniform(0, 3));
      for (int beat = 0; beat < kBeats; ++beat) {
        beat_cycles.push_back(when);
        when += 1 + (chance(70) ? 0 : static_cast<uint64_t>(uniform(1, 2)));
      }
    }
  }

  // beats in order, the first one possibly in the job's own cycle
  if (!beat_cycles.empty() && beat_cycles.front() == cycle + 1) {
    *beat_valid = 1;
    *beat_index = kBeats - static_cast<int>(beat_cycles.size());
    beat_cycles.erase(beat_cycles.begin());
  }

  if (reset_cycle != 0 && cycle >= reset_cycle) {
    reset_cycle = 0;
    reset_request = true;
  }

  if (jobs_issued >= jobs_wanted && in_flight.empty() && !presented_valid && !interp_busy &&
      !fme_busy) {
    if (++idle_cycles > 20) return 1;
  } else {
    idle_cycles = 0;
  }
  if (cycle > static_cast<uint64_t>(jobs_wanted) * 1000 * kGroups + 10000) {
    fail("time out");
    return 1;
  }
  return 0;
}

void fme_tb_job(int* slot, int* pu_index, int* pu_x8, int* pu_y8, int* mv_x, int* mv_y,
                int* evaluated, int* charged, int* lambda, int* mvp_x, int* mvp_y, int* bitdepth10,
                int* satd, int* half_quarter) {
  *slot = presented.slot;
  *pu_index = presented.pu_index;
  *pu_x8 = presented.pu_x8;
  *pu_y8 = presented.pu_y8;
  *mv_x = presented.mv_x;
  *mv_y = presented.mv_y;
  *evaluated = presented.evaluated;
  *charged = presented.charged;
  *lambda = static_cast<int>(presented.lambda);
  *mvp_x = presented.mvp_x;
  *mvp_y = presented.mvp_y;
  *bitdepth10 = presented.scene->bitdepth == 10;
  *satd = presented.satd;
  *half_quarter = presented.half_quarter;
}

int fme_tb_block_sample(int beat, int row, int column) {
  (void)beat;
  if (!beat_job.scene || row >= kRows) return 0;
  const int x = 64 * beat_job.ctu_x + 8 * beat_job.pu_x8 + beat_job.mv_x - 4 + column;
  const int y = 64 * beat_job.ctu_y + 8 * beat_job.pu_y8 + beat_job.mv_y - 4 + row;
  return beat_job.scene->ref.at(x, y);
}

int fme_tb_cur_sample(int half, int row, int column) {
  const Scene* scene = half_scene[half & 1].get();
  if (scene == nullptr) return 0;
  return scene->cur.at(64 * half_ctu[half & 1][0] + column, 64 * half_ctu[half & 1][1] + row);
}

void fme_tb_result(int slot, int size, int pu_index, int mv_x, int mv_y, unsigned cost,
                   int evaluated, int charged) {
  if (in_flight.empty()) {
    fail("result without a job");
    return;
  }
  const Job job = in_flight.front();
  in_flight.pop_front();
  ++jobs_checked;
  const uint64_t latency = cycle - job.issue_cycle;
  Stats& stat = stats[job.satd][job.half_quarter];
  ++stat.count;
  stat.total += latency;
  stat.worst = std::max(stat.worst, latency);
  const int size_code = kN == 8 ? 0 : kN == 16 ? 1 : kN == 32 ? 2 : 3;
  if (mv_x != job.expected.mv_x || mv_y != job.expected.mv_y || cost != job.expected.cost ||
      slot != job.slot || pu_index != job.pu_index || evaluated != job.evaluated ||
      charged != job.charged || size != size_code) {
    fail("result differs");
    describe(job);
    std::printf("  expected (%d, %d) cost %u slot %d pu %d evaluated %d charged %d\n",
                job.expected.mv_x, job.expected.mv_y, job.expected.cost, job.slot, job.pu_index,
                job.evaluated, job.charged);
    std::printf("  seen     (%d, %d) cost %u slot %d pu %d evaluated %d charged %d size %d\n",
                mv_x, mv_y, cost, slot, pu_index, evaluated, charged, size);
  }
  if (latency > static_cast<uint64_t>(budget(kN))) {
    fail("refinement over its cycle budget");
    describe(job);
    std::printf("  %llu cycles, budget %d\n", static_cast<unsigned long long>(latency), budget(kN));
  }
  // done follows in the same cycle
  if (job.slot != slot) fail("done slot differs");
}

void fme_tb_done(int slot) {
  (void)slot;
  ++dones;
}

}  // extern "C"

int main(int argc, char** argv) {
  const std::unique_ptr<VerilatedContext> context{new VerilatedContext};
  context->commandArgs(argc, argv);
  uint64_t seed = 1;
  for (int i = 1; i < argc; ++i) {
    if (std::strncmp(argv[i], "+seed=", 6) == 0) seed = std::strtoull(argv[i] + 6, nullptr, 10);
    if (std::strncmp(argv[i], "+jobs=", 6) == 0) jobs_wanted = std::atoi(argv[i] + 6);
    if (std::strncmp(argv[i], "+reset_after=", 13) == 0) reset_after = std::atoi(argv[i] + 13);
  }
  rng.seed(seed);
  const std::unique_ptr<Vtb_fme> top{new Vtb_fme{context.get()}};

  top->clk = 0;
  top->rst_n = 0;
  top->eval();
  int reset_cycles = 3;
  bool reset_done = false;
  while (!context->gotFinish()) {
    top->clk = 0;
    top->eval();
    context->timeInc(1);
    if (reset_request && !reset_done) {
      // assert reset between edges, in the middle of a job
      reset_done = true;
      reset_cycles = 3;
      std::printf("reset in mid-traffic at cycle %llu with %zu jobs in flight\n",
                  static_cast<unsigned long long>(cycle), in_flight.size());
    }
    top->rst_n = reset_cycles > 0 ? 0 : 1;
    top->eval();
    if (reset_cycles > 0) --reset_cycles;
    ++cycle;
    top->clk = 1;
    top->eval();
    context->timeInc(1);
  }
  top->final();

  const int total_results = jobs_checked;
  if (total_results + jobs_flushed != jobs_issued) fail("results and jobs differ in number");
  if (dones != jobs_checked) fail("done pulses and results differ in number");
  std::printf("N = %d: %d jobs, %d checked, %d dropped by reset, budget %d cycles\n", kN,
              jobs_issued, jobs_checked, jobs_flushed, budget(kN));
  for (int satd = 0; satd < 2; ++satd) {
    for (int half = 0; half < 2; ++half) {
      const Stats& stat = stats[satd][half];
      if (stat.count == 0) continue;
      std::printf("  %s %-12s %4d pus, cycles per pu %5.1f mean, %3llu worst\n",
                  satd ? "satd" : "sad ", half ? "half-quarter" : "all 48", stat.count,
                  static_cast<double>(stat.total) / stat.count,
                  static_cast<unsigned long long>(stat.worst));
    }
  }
  std::printf(
      "  reached: %d with excluded positions, %d winners on the +-256 limit, winners %d whole "
      "%d half %d quarter, lambda %d zero %d large, %d far predictors, %d at 10 bits\n",
      reached.excluded, reached.on_limit, reached.whole, reached.half, reached.quarter,
      reached.lambda_zero, reached.lambda_large, reached.predictor_far, reached.bitdepth10);
  std::printf("  content:");
  for (int content = 0; content < kContents; ++content) {
    std::printf(" %d %s", reached.content[content], kContentName[content]);
  }
  std::printf("\n");
  if (best_interval != ~uint64_t{0}) {
    std::printf("  shortest interval between accepted jobs %llu cycles\n",
                static_cast<unsigned long long>(best_interval));
  }

  uint64_t worst_latency = 0;
  for (const auto& by_metric : stats) {
    for (const Stats& stat : by_metric) worst_latency = std::max(worst_latency, stat.worst);
  }
  if (kGroups > 1) {
    std::printf("  %d lanes a phase, performance regression checks are for the full build\n",
                kLanes);
  } else if (best_interval == ~uint64_t{0}) {
    fail("performance regression check has fewer than two accepted jobs");
  } else if (best_interval > static_cast<uint64_t>(measured_interval(kN))) {
    fail("performance regression: shortest interval between accepted jobs above the measured one");
    std::printf("  %llu cycles, measured %d\n", static_cast<unsigned long long>(best_interval),
                measured_interval(kN));
  }
  if (kGroups == 1 && worst_latency > static_cast<uint64_t>(measured_latency(kN))) {
    fail("performance regression: worst job-to-result latency above the measured one");
    std::printf("  %llu cycles, measured %d\n", static_cast<unsigned long long>(worst_latency),
                measured_latency(kN));
  }
#ifdef FME_WITH_MODEL
  std::printf("  reference model linked, %d disagreements with the local reference\n",
              model_disagreements);
#endif
  const bool pass = failures == 0 && jobs_checked > 0;
  if (kLanes < 7) {
    std::printf("%s fme_lanes%d_n%d\n", pass ? "PASS" : "FAIL", kLanes, kN);
  } else {
    std::printf("%s fme_n%d\n", pass ? "PASS" : "FAIL", kN);
  }
  return pass ? 0 : 1;
}
