// ============================================================================
// tb_tests_stats.cpp : loops, flags, counters and saturation scenarios
// ============================================================================

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <set>

#include "tb_regmap.h"
#include "tb_tests.h"

namespace tb {

// ============================================================================
// Helpers
// ============================================================================

static int64_t floor_div_shift(int64_t value, int shift) { return value >> shift; }
static int64_t sat_signed(int64_t value, int width) {
  const int64_t hi = (int64_t(1) << (width - 1)) - 1;
  return std::max(-hi - 1, std::min(hi, value));
}
static int64_t sign24(uint32_t value) { return static_cast<int64_t>(static_cast<int32_t>(value << 8) >> 8); }

static void short_channel(Bench& b) {
  Channel& ch = b.channel;
  ch.osr = 1;
  for (int p = 0; p < kPairs; ++p) {
    ch.echo[p].h = {12.0, 6.0, -2.0, 1.0};
    ch.cable[p].h = {0.0, 10.0, 4.0, -1.0};
    for (int q = 0; q < kPairs; ++q) ch.next[p][q].h = (q == p) ? std::vector<double>{} : std::vector<double>{1.0, 0.5};
  }
  ch.noise_rms = 1.0;
  b.afe->reset_cache();
}

static int start_rate() { return kApBuild ? k5G : k10G; }

// ============================================================================
// Conditioning reference
// ============================================================================

// Records every ADC strobe and the live registers the loops read, and replays
// the AGC, DC and BLW recursions of the specification from the test's own
// samples and the slicer errors seen at the PCS port.
class LoopReference {
 public:
  struct Vector {
    uint64_t cycle;
    int mode;
    uint8_t valid;
    std::array<std::array<int, 2>, kPairs> a;
  };

  explicit LoopReference(Bench& b) : b_(b) {
    live_[reg::kCtrl][0] = 0;
    live_[reg::kAgcTarget][0] = 0x640;
    live_[reg::kImpCfg][0] = 0x00400000;
    live_[reg::kLoopStepLive][0] = 0x000A1008;
    b_.hook = [this](Bench& bench) { capture(bench); };
  }

  // The commit strobe is not tracked, so change a shift only while its loop is disabled.
  void set_steps(uint32_t loop_step) {
    b_.write(reg::kLoopStep, loop_step);
    b_.write(reg::kCommit, 1);
    b_.run(10);
    b_.check(b_.read(reg::kLoopStepLive) == loop_step, "LOOP_STEP not committed");
    live_[reg::kLoopStepLive][b_.cycle] = loop_step;
  }

  // live register write, applies from the cycle after the access
  void write_live(uint16_t addr, uint32_t value) {
    b_.write(addr, value);
    live_[addr][b_.cycle] = value;
  }

  uint32_t live_at(uint16_t addr, uint64_t cycle) const {
    const auto& h = live_.at(addr);
    auto it = h.upper_bound(cycle);
    return std::prev(it)->second;
  }

  // loop state read over the window; a read command taken in its setup cycle
  // r reads the word as it stands in r + 3, two cycles after its first access cycle
  int64_t read_state(uint32_t word) {
    const uint32_t value = b_.coef_read(word);
    return (word & 0x3FF) == 0x240 ? static_cast<int64_t>(value & 0xFFFFFF) : sign24(value);
  }

  struct State {
    std::array<int64_t, kPairs> ga, da, ba;
  };

  // A bus write of a loop state, taken as landed from the given cycle. Only
  // use it with the loop disabled and no update in flight.
  void overwrite(uint64_t cycle, int pair, int which, int64_t value) { overrides_.push_back({cycle, pair, which, value}); }

  // state as it stands in cycle at + 1
  State replay(uint64_t at) const {
    State s;
    s.ga.fill(0x100000);
    s.da.fill(0);
    s.ba.fill(0);
    std::array<int, kPairs> hold{};
    std::vector<std::pair<uint64_t, std::array<int64_t, kPairs>>> pending;
    size_t next_pending = 0;
    size_t next_override = 0;
    auto apply_overrides = [&](uint64_t upto) {
      while (next_override < overrides_.size() && overrides_[next_override].cycle <= upto) {
        const Override& o = overrides_[next_override++];
        (o.which == 0 ? s.ga : o.which == 1 ? s.da : s.ba)[o.pair] = o.value;
      }
    };

    for (const Vector& v : vectors_) {
      if (v.cycle > at) break;
      apply_overrides(v.cycle);
      const uint32_t imp = live_at(reg::kImpCfg, v.cycle);
      const int thresh = imp & 0x3FF;
      const int hold_len = static_cast<int>(imp >> 16);
      std::array<bool, kPairs> flagged{};
      for (int p = 0; p < kPairs; ++p) {
        const bool valid = (v.valid >> p) & 1;
        bool event = !valid;
        bool clip = false;
        for (int l = 0; l < kLanes; ++l) {
          const int a = valid ? v.a[p][l] : 0;
          if (thresh != 0 && std::abs(a) >= thresh) event = true;
          if (a == -512 || a == 511) clip = true;
        }
        flagged[p] = clip || event || hold[p] != 0;
        hold[p] = event ? hold_len : std::max(0, hold[p] - 1);
      }

      // AGC writes at the end of c + 3, read in c + 1
      while (next_pending < pending.size() && pending[next_pending].first <= v.cycle) {
        for (int p = 0; p < kPairs; ++p)
          s.ga[p] = std::max<int64_t>(0, std::min<int64_t>((1 << 24) - 1, s.ga[p] + pending[next_pending].second[p]));
        ++next_pending;
      }
      const bool agc_on = (live_at(reg::kCtrl, v.cycle + 3) & reg::kCtrlAgc) && v.cycle + 3 <= at;
      const bool dc_on = (live_at(reg::kCtrl, v.cycle + 4) & reg::kCtrlDc) && v.cycle + 4 <= at;
      const int64_t target = live_at(reg::kAgcTarget, v.cycle + 3) & 0xFFFF;
      const int agc_shift = live_at(reg::kLoopStepLive, v.cycle + 3) & 0xF;
      const int dc_shift = (live_at(reg::kLoopStepLive, v.cycle + 4) >> 8) & 0x1F;
      const int blw_shift = (live_at(reg::kLoopStepLive, v.cycle + 19) >> 16) & 0xF;
      std::array<int64_t, kPairs> delta{};
      for (int p = 0; p < kPairs; ++p) {
        const bool valid = (v.valid >> p) & 1;
        const int64_t gain = s.ga[p] >> 8;
        const int64_t dc = floor_div_shift(s.da[p], dc_shift);
        int64_t d_sum = 0, z_sum = 0;
        for (int l = 0; l < kLanes; ++l) {
          const int64_t a = valid ? v.a[p][l] : 0;
          const int64_t y = sat_signed(floor_div_shift(a * gain + 512, 10), 16);
          d_sum += target - std::llabs(y);
          z_sum += sat_signed(y - dc, 16);
        }
        if (agc_on && !flagged[p]) delta[p] = floor_div_shift(d_sum, agc_shift);
        if (dc_on && !flagged[p]) s.da[p] = sat_signed(s.da[p] + z_sum, 24);
      }
      pending.push_back({v.cycle + 3, delta});

      // BLW reads its controls in c + 19 and writes at the end of c + 20 from
      // the slicer error at the port
      const bool blw_on = (live_at(reg::kCtrl, v.cycle + 19) & reg::kCtrlBlw) && v.cycle + 20 <= at &&
                          (v.mode == kTrain || v.mode == kData);
      if (blw_on) {
        auto it = port_error_.find(v.cycle + 20);
        if (it == port_error_.end()) b_.fail("no receive output for the ADC vector of cycle " + std::to_string(v.cycle));
        for (int p = 0; p < kPairs; ++p)
          if (!flagged[p]) s.ba[p] = sat_signed(s.ba[p] + floor_div_shift(it->second[p] * 64, blw_shift), 24);
      }
    }
    while (next_pending < pending.size() && pending[next_pending].first <= at) {
      for (int p = 0; p < kPairs; ++p)
        s.ga[p] = std::max<int64_t>(0, std::min<int64_t>((1 << 24) - 1, s.ga[p] + pending[next_pending].second[p]));
      ++next_pending;
    }
    apply_overrides(at);
    return s;
  }

  // reads GA, DA and BA of every pair and compares them with the replay
  State check_states(const std::string& when) {
    State seen;
    for (int p = 0; p < kPairs; ++p) {
      seen.ga[p] = read_state(reg::agc_word(p));
      const State e1 = replay(cmd_cycle_ + 1);
      seen.da[p] = read_state(reg::dc_word(p));
      const State e2 = replay(cmd_cycle_ + 1);
      seen.ba[p] = read_state(reg::blw_word(p));
      const State e3 = replay(cmd_cycle_ + 1);
      auto compare = [&](const char* name, int64_t expect, int64_t got) {
        if (expect == got) return;
        char text[200];
        std::snprintf(text, sizeof text, "%s: pair %d %s read %lld, reference %lld (bus read in cycle %llu)", when.c_str(), p, name,
                      static_cast<long long>(got), static_cast<long long>(expect), static_cast<unsigned long long>(cmd_cycle_ + 1));
        b_.fail(text);
      };
      compare("GA", e1.ga[p], seen.ga[p]);
      compare("DA", e2.da[p], seen.da[p]);
      compare("BA", e3.ba[p], seen.ba[p]);
    }
    return seen;
  }

  const std::vector<Vector>& vectors() const { return vectors_; }
  uint64_t cmd_cycle() const { return cmd_cycle_; }
  uint64_t commit_strobe() const { return commit_strobe_; }

 private:
  void capture(Bench& bench) {
    const dk::PortsIn& in = bench.in;
    if (in.psel && in.penable && in.pwrite && (in.paddr & 0xFFC) == reg::kCoefCmd && !cmd_access_) cmd_cycle_ = bench.cycle;
    cmd_access_ = in.psel && in.penable && (in.paddr & 0xFFC) == reg::kCoefCmd;
    if (in.psel && in.penable && in.pwrite && (in.pstrb & 1) && (in.paddr & 0xFFC) == reg::kCommit && (in.pwdata & 1) && bench.out.pready)
      commit_armed_ = true;
    else if (commit_armed_ && bench.out.tx_ready) {
      commit_armed_ = false;
      commit_strobe_ = bench.cycle;
    }
    if (bench.out.tx_ready) {
      Vector v;
      v.cycle = bench.cycle;
      v.mode = in.mode;
      v.valid = in.adc_valid & 0xF;
      for (int p = 0; p < kPairs; ++p)
        for (int l = 0; l < 2; ++l) v.a[p][l] = in.adc_data[p][l];
      vectors_.push_back(v);
    }
    if (bench.out.rx_valid) {
      std::array<int64_t, kPairs> sum{};
      const int mode = mode_at(bench.cycle - 20);
      for (int p = 0; p < kPairs; ++p)
        for (int l = 0; l < kLanes; ++l)
          sum[p] += mode == kData ? slice_data(bench.out.rx_soft[p][l]).error : slice_pam2(bench.out.rx_soft[p][l]).error;
      port_error_[bench.cycle] = sum;
    }
  }

  int mode_at(uint64_t cycle) const {
    for (auto it = vectors_.rbegin(); it != vectors_.rend() && it->cycle >= cycle; ++it)
      if (it->cycle == cycle) return it->mode;
    return -1;
  }

  struct Override {
    uint64_t cycle;
    int pair;
    int which;
    int64_t value;
  };

  Bench& b_;
  std::vector<Override> overrides_;
  std::map<uint16_t, std::map<uint64_t, uint32_t>> live_;
  std::vector<Vector> vectors_;
  std::map<uint64_t, std::array<int64_t, kPairs>> port_error_;
  uint64_t cmd_cycle_ = 0;
  uint64_t commit_strobe_ = 0;
  bool cmd_access_ = false;
  bool commit_armed_ = false;
};

// mean |4A| per lane of each pair over the vectors from index first on, in units of 1/4 LSB
static std::array<double, kPairs> mean_abs_y(const LoopReference& ref, size_t first) {
  std::array<double, kPairs> level{};
  int64_t count = 0;
  for (size_t i = first; i < ref.vectors().size(); ++i, ++count)
    for (int p = 0; p < kPairs; ++p)
      for (int l = 0; l < kLanes; ++l) level[p] += 4.0 * std::abs(ref.vectors()[i].a[p][l]) / kLanes;
  for (double& v : level) v /= static_cast<double>(std::max<int64_t>(count, 1));
  return level;
}

// ============================================================================
// Conditioning loops in TRAIN and DATA
// ============================================================================

static void loops_run(Bench& b, bool noisy) {
  const int rate = start_rate();
  const CaseFile c = load_case(b, 30, rate);
  bring_up(b, rate);
  LoopReference ref(b);
  use_channel(b, c, noisy);
  b.coef_load_case(c, kApBuild);

  // offset and a slow upward baseline ramp that still rises through DATA
  const double offset = 5.0;
  b.afe->config().offset = offset;
  b.afe->config().drift = 1.0 / 8000.0;
  b.afe->config().drift_start = b.afe->symbols(0);
  b.afe->config().drift_limit = 6.0;

  const int dc_shift = 13;
  const uint32_t step = (10u << 16) | (static_cast<uint32_t>(dc_shift) << 8) | 2u;
  ref.set_steps(step);

  // TRAIN with the loops off, to measure the input level
  b.partner.set_mode(PartnerMode::kPam2);
  b.set_mode(kTrain);
  b.run_strobes(200);
  const size_t measure_from = ref.vectors().size();
  b.run_strobes(1000);
  const auto level = mean_abs_y(ref, measure_from);

  // a target 3 % above the highest pair level pulls every gain up
  const uint32_t target_train = static_cast<uint32_t>(std::lround(*std::max_element(level.begin(), level.end()) * 1.03));
  ref.write_live(reg::kAgcTarget, target_train);
  ref.write_live(reg::kCtrl, reg::kCtrlAgc | reg::kCtrlDc | reg::kCtrlBlw);
  const LoopReference::State start = ref.check_states("TRAIN start");
  b.run_strobes(8000);
  const LoopReference::State trained = ref.check_states("TRAIN end");
  for (int p = 0; p < kPairs; ++p) {
    const std::string pair = "_pair" + std::to_string(p);
    b.figure("gain_after_train" + pair, trained.ga[p] / 1048576.0, "");
    b.figure("dc_after_train" + pair, (trained.da[p] >> dc_shift) / 4.0, "LSB");
    b.figure("blw_after_train" + pair, trained.ba[p] / 1024.0, "LSB");
  }
  int64_t dc_sum = 0;
  for (int p = 0; p < kPairs; ++p) {
    const std::string pair = "pair " + std::to_string(p);
    b.check(trained.ga[p] > start.ga[p] + 0x1000, pair + " gain did not rise toward a target above the input level (GA " +
                                                      std::to_string(start.ga[p]) + " to " + std::to_string(trained.ga[p]) + ", target " +
                                                      std::to_string(target_train) + ")");
    const int64_t dc = trained.da[p] >> dc_shift;
    b.check(dc > 0, pair + " DC correction " + std::to_string(dc) + " has the wrong sign for a positive offset");
    dc_sum += dc;
  }
  // the DC state wanders by a few LSB on PAM2 traffic, so the mean over the pairs is compared
  b.check(dc_sum > 2 * offset * kPairs, "mean DC correction " + std::to_string(dc_sum / 4.0 / kPairs) + " LSB, below half of the offset");

  // DATA: gain back to 1.0, a target at the mean level and a slow AGC, since
  // the target is common to pairs whose levels differ by a few percent
  ref.write_live(reg::kCtrl, reg::kCtrlDc | reg::kCtrlBlw);
  // the write lands at the end of s + 3 after the commit strobe s, and the gain is read in c + 1
  for (int p = 0; p < kPairs; ++p) {
    b.coef_write(reg::agc_word(p), 0x100000);
    ref.overwrite(ref.commit_strobe() + 3, p, 0, 0x100000);
  }
  ref.set_steps((step & ~0xFu) | 12u);
  enter_data(b, c, true);
  const size_t data_from = ref.vectors().size();
  b.run_strobes(1500);
  // With a shift of 12 the floor of a small negative step is -1 and of a small
  // positive step 0, so every gain creeps down and only its bound is checked.
  const auto data_level = mean_abs_y(ref, data_from);
  const double data_mean = (data_level[0] + data_level[1] + data_level[2] + data_level[3]) / kPairs;
  ref.write_live(reg::kAgcTarget, static_cast<uint32_t>(std::lround(data_mean)));
  ref.write_live(reg::kCtrl, reg::kCtrlAgc | reg::kCtrlDc | reg::kCtrlBlw);
  const LoopReference::State data_start = ref.check_states("DATA start");
  const int64_t first_slot = b.adc_vectors;
  b.run_strobes(8000);
  const LoopReference::State data_end = ref.check_states("DATA end");
  for (int p = 0; p < kPairs; ++p) {
    const std::string pair = "_pair" + std::to_string(p);
    b.figure("gain_after_data" + pair, data_end.ga[p] / 1048576.0, "");
    b.figure("dc_after_data" + pair, (data_end.da[p] >> dc_shift) / 4.0, "LSB");
    b.figure("blw_after_data" + pair, data_end.ba[p] / 1024.0, "LSB");
  }
  b.check(b.afe->clipped() == 0, "ADC clipped, the loops would be held");

  int64_t before = 0, after = 0;
  for (int p = 0; p < kPairs; ++p) {
    const std::string pair = "pair " + std::to_string(p);
    const double gain = data_end.ga[p] / 1048576.0;
    b.check(std::fabs(gain - 1.0) < 0.02, pair + " gain " + std::to_string(gain) + " left 1.0 with the target at the input level");
    b.check(data_end.da[p] > 0, pair + " DC state lost the sign of the offset in DATA");
    before += (data_start.da[p] >> dc_shift) + (data_start.ba[p] >> 8);
    after += (data_end.da[p] >> dc_shift) + (data_end.ba[p] >> 8);
  }
  // the ramp rises through DATA, so DC and BLW together must take up more of it
  b.check(after > before, "DC plus BLW correction summed over the pairs did not follow the rising baseline (" + std::to_string(before) +
                              " to " + std::to_string(after) + " quarter LSB)");

  const RxStats s = analyze_data(b, c, first_slot + 200, !noisy);
  b.figure("symbol_errors", static_cast<double>(s.errors), "");
  if (!noisy) b.check(s.errors == 0, std::to_string(s.errors) + " symbol errors on a noise-free channel with the loops running");
}

TB_TEST(loops_data) { loops_run(b, true); }
TB_TEST(loops_data_clean) { loops_run(b, false); }

// ============================================================================
// Clip, impulse and missing vectors
// ============================================================================

TB_TEST(flags_counts) {
  bring_up(b, start_rate());
  LoopReference ref(b);
  b.afe_enabled = false;
  for (int p = 0; p < kPairs; ++p) b.coef_write(reg::ffe_word(p, 0), (1u << 11) << 8);
  ref.set_steps((6u << 16) | (8u << 8) | 4u);

  // own stimulus: small samples with clips, impulses and drops on a schedule
  enum Kind { kQuietSample, kClipHigh, kClipLow, kImpulse, kBelow };
  std::map<std::pair<int64_t, int>, Kind> events;   // (vector, pair)
  std::set<std::pair<int64_t, int>> drops;
  bool driving = false;
  b.adc_override = [&](int pair, int64_t n, int& sample) {
    const int64_t vector = b.adc_vectors;
    sample = ((b.rng() & 1) ? 1 : -1) * (250 + static_cast<int>(b.rng() % 41));
    if (!driving) return true;
    auto it = events.find({vector, pair});
    if (it != events.end() && n % kLanes == kLanes - 1) {
      switch (it->second) {
        case kClipHigh: sample = 511; break;
        case kClipLow: sample = -512; break;
        case kImpulse: sample = (b.rng() & 1) ? 300 + static_cast<int>(b.rng() % 200) : -300 - static_cast<int>(b.rng() % 200); break;
        case kBelow: sample = (b.rng() & 1) ? 299 : -299; break;
        default: break;
      }
    }
    return true;
  };
  b.adc_drop = [&](int64_t vector) -> uint8_t {
    uint8_t mask = 0;
    if (driving)
      for (int p = 0; p < kPairs; ++p)
        if (drops.count({vector, p})) mask |= 1 << p;
    return mask;
  };

  b.set_mode(kTrain);
  ref.write_live(reg::kImpCfg, (3u << 16) | 300u);
  ref.write_live(reg::kAgcTarget, 1080);
  ref.write_live(reg::kCtrl, reg::kCtrlAgc | reg::kCtrlDc | reg::kCtrlBlw);
  b.run_strobes(100);

  // schedule
  const int64_t base = b.adc_vectors + 20;
  for (int i = 0; i < 240; ++i) {
    const int64_t v = base + 15 * i + static_cast<int64_t>(b.rng() % 10);
    const int p = static_cast<int>(b.rng() % kPairs);
    const int kind = static_cast<int>(b.rng() % 5);
    if (kind == 4) drops.insert({v, p});
    else events[{v, p}] = static_cast<Kind>(kind == 0 ? kBelow : kind);
  }
  driving = true;
  b.run_strobes(15 * 240 + 40);
  driving = false;
  b.run_strobes(40);

  // counts from the stimulus as it reached the ports
  std::array<int, kPairs> clips{}, impulses{}, misses{};
  for (const auto& v : ref.vectors()) {
    if (v.mode == kOff) continue;
    for (int p = 0; p < kPairs; ++p) {
      const bool valid = (v.valid >> p) & 1;
      if (!valid) {
        ++misses[p];
        ++impulses[p];
        continue;
      }
      bool clip = false, big = false;
      for (int l = 0; l < kLanes; ++l) {
        clip = clip || v.a[p][l] == 511 || v.a[p][l] == -512;
        big = big || std::abs(v.a[p][l]) >= 300;
      }
      clips[p] += clip;
      impulses[p] += big;
    }
  }
  for (int p = 0; p < kPairs; ++p) {
    const uint16_t pb = reg::pair_base(p);
    const std::string pair = " pair " + std::to_string(p);
    const uint32_t clip = read_counter(b, pb + reg::kClipCnt);
    const uint32_t imp = read_counter(b, pb + reg::kImpCnt);
    const uint32_t miss = read_counter(b, pb + reg::kAdcMiss);
    b.check(clip == static_cast<uint32_t>(clips[p]), "CLIP_CNT" + pair + " " + std::to_string(clip) + ", expected " + std::to_string(clips[p]));
    b.check(imp == static_cast<uint32_t>(impulses[p]), "IMP_CNT" + pair + " " + std::to_string(imp) + ", expected " + std::to_string(impulses[p]));
    b.check(miss == static_cast<uint32_t>(misses[p]), "ADC_MISS_CNT" + pair + " " + std::to_string(miss) + ", expected " + std::to_string(misses[p]));
    b.check(clips[p] > 3 && impulses[p] > 10 && misses[p] > 3, "schedule too thin on" + pair + " (" + std::to_string(clips[p]) + " clips, " +
                                                                    std::to_string(impulses[p]) + " impulses, " + std::to_string(misses[p]) + " misses)");
  }
  ref.check_states("after the flagged schedule");

  // a long hang-over: MSE and loop states hold while the vectors are flagged
  ref.write_live(reg::kImpCfg, (600u << 16) | 300u);
  b.run_strobes(50);
  const uint32_t mse_before = b.read(reg::pair_base(1) + reg::kMse);
  const int64_t da_before = ref.read_state(reg::dc_word(1));
  events.clear();
  drops.clear();
  events[{b.adc_vectors + 2, 1}] = kImpulse;
  driving = true;
  b.run_strobes(40);
  const uint32_t mse_held = b.read(reg::pair_base(1) + reg::kMse);
  const int64_t da_held = ref.read_state(reg::dc_word(1));
  b.run_strobes(200);
  b.check(b.read(reg::pair_base(1) + reg::kMse) == mse_held, "MSE changed during the impulse hang-over");
  b.check(ref.read_state(reg::dc_word(1)) == da_held, "DC state changed during the impulse hang-over");
  const int64_t ga_held = ref.read_state(reg::agc_word(1));
  b.run_strobes(100);
  b.check(ref.read_state(reg::agc_word(1)) == ga_held, "AGC gain changed during the impulse hang-over");
  b.run_strobes(500);
  driving = false;
  ref.check_states("after the hang-over");
  b.check(ref.read_state(reg::dc_word(1)) != da_held, "DC state never moves, so the hang-over check proves nothing");
  b.note("MSE pair 1 before the burst " + std::to_string(mse_before) + ", held " + std::to_string(mse_held) + ", DA " +
         std::to_string(da_before) + " then " + std::to_string(da_held));

  // MSE against the estimator over the port errors of unflagged vectors
  b.set_mode(kQuiet);
  b.run(60);
  // the flags are those the reference derives from the test's samples
  std::map<uint64_t, std::array<bool, kPairs>> flags;
  {
    std::array<int, kPairs> hold{};
    for (const auto& v : ref.vectors()) {
      const uint32_t imp = ref.live_at(reg::kImpCfg, v.cycle);
      std::array<bool, kPairs> f{};
      for (int p = 0; p < kPairs; ++p) {
        const bool valid = (v.valid >> p) & 1;
        bool event = !valid, clip = false;
        for (int l = 0; l < kLanes && valid; ++l) {
          event = event || ((imp & 0x3FF) && std::abs(v.a[p][l]) >= static_cast<int>(imp & 0x3FF));
          clip = clip || v.a[p][l] == 511 || v.a[p][l] == -512;
        }
        f[p] = clip || event || hold[p] != 0;
        hold[p] = event ? static_cast<int>(imp >> 16) : std::max(0, hold[p] - 1);
      }
      flags[v.cycle] = f;
    }
  }
  for (int p = 0; p < kPairs; ++p) {
    int64_t m = 0;
    for (const RxRecord& r : b.rx) {
      if (r.mode != kTrain && r.mode != kData) continue;
      auto it = flags.find(r.cycle - 20);
      b.check(it != flags.end(), "receive output with no recorded ADC vector");
      if (it->second[p]) continue;
      for (int l = 0; l < kLanes; ++l) {
        const int64_t e = std::max(-2048, std::min(2047, r.mode == kData ? slice_data(r.soft[p][l]).error : slice_pam2(r.soft[p][l]).error));
        m += ((e * e * 256) - m + 1024) >> 11;
      }
    }
    const uint32_t mse = b.read(reg::pair_base(p) + reg::kMse) & 0xFFFFFF;
    b.check(mse == (static_cast<uint32_t>(m >> 8) & 0xFFFFFF),
            "pair " + std::to_string(p) + " MSE " + std::to_string(mse) + ", estimator over unflagged vectors gives " + std::to_string(m >> 8));
  }
}

// ============================================================================
// Counter saturation
// ============================================================================

TB_TEST(counter_saturation) {
  bring_up(b, start_rate());
  short_channel(b);
  b.set_mode(kQuiet);
  b.run(20);

  bool starve = true;
  b.underrun_at = [&](int64_t) { return starve; };
  const uint64_t from = b.underruns;
  b.run_strobes(65000);
  starve = false;
  b.run(10);
  const uint32_t partial = read_counter(b, reg::kUnderrunCnt);
  b.check(partial == b.underruns - from, "UNDERRUN_CNT " + std::to_string(partial) + ", expected " + std::to_string(b.underruns - from));

  starve = true;
  b.run_strobes(5000);
  b.check(b.underruns - from > 0xFFFF + 4000, "too few underruns to pass 0xFFFF");
  b.check(read_counter(b, reg::kUnderrunCnt) == 0xFFFF, "UNDERRUN_CNT not held at 0xFFFF");
  b.run_strobes(300);
  b.check(b.read(reg::kUnderrunCnt) == 0xFFFF, "UNDERRUN_CNT left 0xFFFF or set bits above 15");

  // Underruns continue through the clearing write. The event of the access
  // cycle is counted after the clear, and the next read sees exactly it.
  b.check(strobe_period(b.rate()) == 1, "clearing-cycle check needs a strobe every clock");
  b.write(reg::kUnderrunCnt, 0);
  const uint32_t after = read_counter(b, reg::kUnderrunCnt);
  b.check(after == 1, "UNDERRUN_CNT " + std::to_string(after) + " after a clear with an event in the clearing cycle, expected 1");

  starve = false;
  b.run(10);
  b.write(reg::kUnderrunCnt, 0);
  b.check(read_counter(b, reg::kUnderrunCnt) == 0, "UNDERRUN_CNT not cleared by a write");
}

// ============================================================================
// Saturation sources
// ============================================================================

struct SatCounts {
  std::array<uint32_t, kPairs> cond{}, echo{}, next{}, ffe{};
  uint32_t tim = 0;
};

static SatCounts read_sat(Bench& b) {
  SatCounts s;
  for (int p = 0; p < kPairs; ++p) {
    s.cond[p] = read_counter(b, reg::pair_base(p) + reg::kSatCond);
    s.echo[p] = read_counter(b, reg::pair_base(p) + reg::kSatEcho);
    s.next[p] = read_counter(b, reg::pair_base(p) + reg::kSatNext);
    s.ffe[p] = read_counter(b, reg::pair_base(p) + reg::kSatFfe);
  }
  s.tim = read_counter(b, reg::kTimSatCnt);
  return s;
}

static void clear_sat(Bench& b) {
  for (int p = 0; p < kPairs; ++p)
    for (uint16_t off : {reg::kSatCond, reg::kSatEcho, reg::kSatNext, reg::kSatFfe}) b.write(reg::pair_base(p) + off, 0);
  b.write(reg::kTimSatCnt, 0);
  b.write(reg::kIrqStatus, 0xFF);
}

static void expect_sat(Bench& b, const SatCounts& e, const std::string& what) {
  const SatCounts s = read_sat(b);
  auto one = [&](const char* name, int p, uint32_t expect, uint32_t seen) {
    if (expect != seen)
      b.fail(what + ": " + name + (p >= 0 ? " pair " + std::to_string(p) : std::string()) + " " + std::to_string(seen) + ", expected " +
             std::to_string(expect));
  };
  for (int p = 0; p < kPairs; ++p) {
    one("SAT_COND", p, e.cond[p], s.cond[p]);
    one("SAT_ECHO", p, e.echo[p], s.echo[p]);
    one("SAT_NEXT", p, e.next[p], s.next[p]);
    one("SAT_FFE", p, e.ffe[p], s.ffe[p]);
  }
  one("TIM_SAT_CNT", -1, e.tim, s.tim);
  bool any = e.tim != 0;
  for (int p = 0; p < kPairs; ++p) any = any || e.cond[p] || e.echo[p] || e.next[p] || e.ffe[p];
  const bool irq = (b.read(reg::kIrqStatus) & reg::kIrqSaturation) != 0;
  b.check(irq == any, what + ": SATURATION status " + (irq ? "set" : "clear") + ", expected " + (any ? "set" : "clear"));
}

TB_TEST(sat_sources) {
  bring_up(b, start_rate());
  b.afe_enabled = false;
  b.write(reg::kIrqEnable, reg::kIrqSaturation);

  // ADC samples from a per-vector plan, recorded with their cycle
  std::function<int(int pair, int64_t n)> plan = [](int, int64_t) { return 0; };
  std::map<uint64_t, std::array<std::array<int, 2>, kPairs>> samples;
  b.adc_override = [&](int pair, int64_t n, int& sample) {
    sample = plan(pair, n);
    samples[b.cycle][pair][n % kLanes] = sample;
    return true;
  };
  // DAC codes per symbol, pair
  std::array<std::vector<int>, kPairs> codes;
  for (int p = 0; p < kPairs; ++p) codes[p].assign(b.afe->symbols(p), 0);
  b.hook = [&](Bench& bench) {
    if (bench.out.dac_valid) {
      for (int p = 0; p < kPairs; ++p)
        for (int l = 0; l < kLanes; ++l) codes[p].push_back(static_cast<int16_t>(bench.out.dac_data[p][l] << 6) >> 6);
    }
  };
  bool hot = false;
  b.index_source = [&](int, int lane) {
    const int64_t n = static_cast<int64_t>(b.tx_vectors) * kLanes + lane;
    return (hot && (n / 60) % 2 == 0) ? 1 : static_cast<int>(n & 1);
  };
  b.set_mode(kTrain);
  b.run(40);

  // sat_cond: DC correction at the 16-bit limit, so every negative sample clamps
  {
    const uint32_t step = b.read(reg::kLoopStepLive);
    b.write(reg::kLoopStep, (step & ~0x1F00u) | (8u << 8));
    b.write(reg::kCommit, 1);
    b.run(10);
    for (int p = 0; p < kPairs; ++p) b.coef_write(reg::dc_word(p), 0x7FFFFF);
    b.run(40);
    clear_sat(b);
    const uint64_t from = b.cycle;
    plan = [&](int pair, int64_t n) { return static_cast<int>((n * 7 + pair * 13) % 23) - (pair == 2 ? 20 : 6); };
    b.run_strobes(500);
    plan = [](int, int64_t) { return 3; };
    const uint64_t to = b.cycle;
    b.run(40);
    SatCounts e;
    for (const auto& s : samples) {
      if (s.first < from || s.first >= to) continue;
      for (int p = 0; p < kPairs; ++p) {
        bool neg = false;
        for (int l = 0; l < kLanes; ++l) neg = neg || s.second[p][l] < 0;
        e.cond[p] += neg;
      }
    }
    b.check(e.cond[0] > 50, "sat_cond stimulus too thin");
    expect_sat(b, e, "sat_cond");
    for (int p = 0; p < kPairs; ++p) b.coef_write(reg::dc_word(p), 0);
    b.write(reg::kLoopStep, step);
    b.write(reg::kCommit, 1);
    b.run(40);
  }
  plan = [](int, int64_t) { return 0; };

  // canceller replica for the first receive symbol of each ADC vector
  auto replica = [&](int pair, int64_t n, int taps, int64_t coef) {
    int64_t sum = 0;
    for (int k = 0; k < taps; ++k) {
      const int64_t m = n + 6 - k;
      if (m >= 0 && m < static_cast<int64_t>(codes[pair].size())) sum += coef * codes[pair][m];
    }
    return (sum + 2048) >> 12;
  };
  auto cancel_phase = [&](bool next, const std::string& what) {
    const int taps = next ? (kApBuild ? 32 : 64) : (kApBuild ? 128 : 256);
    const int64_t coef = next ? 131071 : 90000;
    for (int p = 0; p < kPairs; ++p)
      for (int k = 0; k < taps; ++k) b.coef_write(next ? reg::next_word(p, 0, k) : reg::echo_word(p, k), static_cast<uint32_t>(coef << 8));
    b.run(40);
    clear_sat(b);
    hot = true;
    b.rx.clear();
    b.run_strobes(1200);
    hot = false;
    b.run_strobes(300);
    SatCounts e;
    int64_t checked = 0;
    for (const RxRecord& r : b.rx) {
      if (r.slot < 0) continue;
      for (int p = 0; p < kPairs; ++p) {
        const int aggressor = next ? (p == 0 ? 1 : 0) : p;
        bool replica_sat = false, c_sat = false;
        for (int l = 0; l < kLanes; ++l) {
          const int64_t v = replica(aggressor, r.slot * kLanes + l, taps, coef);
          const int64_t clamped = sat_signed(v, 20);
          replica_sat = replica_sat || clamped != v;
          c_sat = c_sat || sat_signed(-clamped, 18) != -clamped;
        }
        if (next) e.next[p] += replica_sat;
        else e.echo[p] += replica_sat;
        e.echo[p] += (next || !replica_sat) ? c_sat : 0;
      }
      ++checked;
    }
    b.check(checked > 1000, what + ": too few vectors");
    expect_sat(b, e, what);
    for (int p = 0; p < kPairs; ++p)
      for (int k = 0; k < taps; ++k) b.coef_write(next ? reg::next_word(p, 0, k) : reg::echo_word(p, k), 0);
    b.run(40);
    return e;
  };

  // sat_echo: many equal taps on a run of equal codes
  const SatCounts echo = cancel_phase(false, "sat_echo");
  b.check(echo.echo[0] > 20, "sat_echo stimulus too thin");
  b.figure("sat_echo_pair0", echo.echo[0], "");

  // sat_next: the replica saturates and takes the canceller output with it
  if (!kApBuild) {
    const SatCounts next = cancel_phase(true, "sat_next");
    b.check(next.next[0] > 20, "sat_next stimulus too thin");
    b.figure("sat_next_pair0", next.next[0], "");
  }

  // sat_ffe: DATA, largest tap 0, so |A| of 128 or more clamps Yu
  {
    std::array<std::array<int, kThpTaps + 1>, kPairs> zero{};
    b.load_taps(zero);
    b.load_wait();
    b.tx_live_taps = zero;
    b.run(80);
    const int64_t ff = (1 << 19) - 1;
    for (int p = 0; p < kPairs; ++p) b.coef_write(reg::ffe_word(p, 0), static_cast<uint32_t>(ff << 8));
    b.set_mode(kData);
    b.run(60);
    clear_sat(b);
    const uint64_t from = b.cycle;
    plan = [&](int pair, int64_t n) {
      const int64_t r = static_cast<int64_t>((n * 2654435761ull + pair * 977) % 1021);
      return static_cast<int>(r % 300) - 150;
    };
    b.run_strobes(800);
    plan = [](int, int64_t) { return 0; };
    const uint64_t to = b.cycle;
    b.run(40);
    SatCounts e;
    for (const auto& s : samples) {
      if (s.first < from || s.first >= to) continue;
      for (int p = 0; p < kPairs; ++p) {
        bool clamp = false;
        for (int l = 0; l < kLanes; ++l) {
          const int64_t yr = (ff * 16 * s.second[p][l] + 4096) >> 13;
          clamp = clamp || sat_signed(yr, 18) != yr;
        }
        e.ffe[p] += clamp;
      }
    }
    b.check(e.ffe[0] > 50, "sat_ffe stimulus too thin");
    expect_sat(b, e, "sat_ffe");
    for (int p = 0; p < kPairs; ++p) b.coef_write(reg::ffe_word(p, 0), 0);
    b.set_mode(kTrain);
    b.run(60);
  }

  // tim_sat: PH plus a large integrator overflows on every update in slave mode
  {
    b.in.master = false;
    b.coef_write(reg::kIntegWord, 0x40000000);
    b.coef_write(reg::kPhaseWord, 0x40000000);
    b.run(40);
    clear_sat(b);
    b.write(reg::kCtrl, reg::kCtrlTim);
    const uint64_t on = b.cycle;
    b.run_strobes(300);
    b.write(reg::kCtrl, 0);
    const uint64_t off = b.cycle;
    b.run(60);
    SatCounts e;
    for (const auto& s : samples)
      if (s.first + 23 >= on && s.first + 23 < off) ++e.tim;
    expect_sat(b, e, "tim_sat");
    b.check(b.coef_read(reg::kPhaseWord) == 0x7FFFFFFF, "PH not held at the positive limit");
  }
}

// ============================================================================
// Rate change in DATA
// ============================================================================

TB_TEST(rate_change_data) {
  const int from_rate = start_rate();
  const CaseFile c_from = load_case(b, 30, from_rate);
  const CaseFile c_to = load_case(b, 30, k2G5);
  bring_up(b, from_rate);
  use_channel(b, c_from, false);
  b.coef_load_case(c_from, kApBuild);
  enter_data(b, c_from, true);
  const int64_t first_slot = b.adc_vectors;
  b.run_strobes(3000);
  const RxStats before = analyze_data(b, c_from, first_slot + 100, true);
  b.check(before.errors == 0, std::to_string(before.errors) + " symbol errors before the rate change");

  // port activity around the change
  std::set<uint64_t> strobe_cycles;
  std::vector<uint64_t> dac_cycles, rx_cycles;
  b.hook = [&](Bench& bench) {
    if (bench.out.tx_ready) strobe_cycles.insert(bench.cycle);
    if (bench.out.dac_valid) dac_cycles.push_back(bench.cycle);
    if (bench.out.rx_valid) rx_cycles.push_back(bench.cycle);
  };
  b.run(20);
  b.set_rate(k2G5);
  uint64_t flush = 0;
  for (int i = 0; i < 16 && !flush; ++i) {
    b.step();
    if (b.rate() == k2G5) flush = b.cycle;  // the cycle after the strobe that sampled the new rate
  }
  for (auto& thp : b.tx_thp) thp.clear();
  b.check(flush != 0, "2.5G not taken");
  b.run(200);

  const uint64_t last_old = flush - 1;
  b.check(strobe_cycles.count(last_old) == 1, "rate sampled outside a strobe cycle");
  b.check(strobe_cycles.count(flush) == 0, "flush cycle is a strobe cycle");
  b.check(strobe_cycles.count(flush + 1) == 1, "no strobe in the cycle after the flush");
  const uint64_t period = static_cast<uint64_t>(strobe_period(k2G5));
  for (uint64_t c = flush + 1; c < flush + 150; ++c)
    b.check(strobe_cycles.count(c) == ((c - flush - 1) % period == 0 ? 1u : 0u), "strobe pattern after the flush is not the 2.5G period");
  for (uint64_t c : dac_cycles) {
    b.check(c != flush, "dac_valid_o in the flush cycle");
    if (c > flush) b.check(strobe_cycles.count(c - dac_delay(k2G5)) && c - dac_delay(k2G5) > flush, "DAC vector at cycle " + std::to_string(c) + " from before the flush");
  }
  const auto first_dac = std::upper_bound(dac_cycles.begin(), dac_cycles.end(), flush);
  b.check(first_dac != dac_cycles.end() && *first_dac == flush + 1 + dac_delay(k2G5), "first DAC vector after the flush not at the 2.5G DAC delay");
  for (uint64_t c : rx_cycles)
    if (c > flush) b.check(strobe_cycles.count(c - 20) && c - 20 > flush, "receive output at cycle " + std::to_string(c) + " from before the flush");
  int64_t rx_after = 0;
  for (uint64_t c : rx_cycles) rx_after += c > flush;
  b.check(rx_after > 20, "no receive output after the flush");
  b.hook = nullptr;

  // DATA at 2.5G with its own coefficients, then a fresh DATA entry with its set
  use_channel(b, c_to, false);
  std::vector<std::pair<uint32_t, uint32_t>> words;
  for (const auto& w : c_to.coef) {
    const uint32_t off = w.first & 0x3FF;
    if (kApBuild && off < 0x100 && off >= 128) continue;
    if (kApBuild && off >= 0x100 && off < 0x1C0 && (off - 0x100) % 0x40 >= 32) continue;
    if (w.second != 0 || c_from.coef.count(w.first) && c_from.coef.at(w.first) != 0) words.emplace_back(w.first, static_cast<uint32_t>(w.second));
  }
  b.coef_load(words, true);
  b.set_mode(kQuiet);
  b.partner.set_mode(PartnerMode::kPam2);
  b.run_strobes(50);
  enter_data(b, c_to, true);
  const int64_t slot_2g5 = b.adc_vectors;
  b.run_strobes(kApBuild ? 6000 : 3000);
  const RxStats after = analyze_data(b, c_to, slot_2g5 + 100, true);
  b.figure("symbols_checked_2g5", static_cast<double>(after.symbols), "");
  b.figure("symbol_errors_2g5", static_cast<double>(after.errors), "");
  b.check(after.errors == 0, std::to_string(after.errors) + " symbol errors at 2.5G after the rate change");
  b.check(b.tx_checked > 1000, "transmit scoreboard saw too few vectors");
}

// ============================================================================
// ap build
// ============================================================================

TB_TEST(flags_counts_ap) { test_flags_counts(b); }
TB_TEST(counter_saturation_ap) { test_counter_saturation(b); }
TB_TEST(sat_sources_ap) { test_sat_sources(b); }
TB_TEST(rate_change_data_ap) { test_rate_change_data(b); }

}  // namespace tb
