// ============================================================================
// tb_tests_adapt.cpp : adaptation, DFE, export and schedule scenarios
// ============================================================================

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <fstream>
#include <sstream>

#include "dk_regs.h"
#include "tb_regmap.h"
#include "tb_tests.h"

namespace tb {

// ============================================================================
// Training registers and preset words
// ============================================================================

namespace train_reg {

constexpr uint16_t kSchedTrain   = 0x0D8;
constexpr uint16_t kGuardGain    = 0x0DC;
constexpr uint16_t kGuardCtrl    = 0x0E0;
constexpr uint16_t kGuardFailCnt = 0x0E4;
constexpr uint16_t kRestartCnt   = 0x0E8;
constexpr uint16_t kGuardStatus  = 0x0EC;
constexpr uint16_t kGainMeas     = 0x38;

constexpr uint32_t kGainFailMask = 0x0000000F;
constexpr uint32_t kMainFailMask = 0x000000F0;
constexpr uint32_t kB1FailMask   = 0x00000F00;
constexpr int      kRestartsShift = 16;

constexpr uint32_t kPresetEn = 1u << 4;
constexpr uint32_t kFfePc    = 1u << 5;

constexpr uint32_t kIrqRestart = 1u << 18;
constexpr uint32_t kStatusFullRetrain = 1u << 8;

constexpr int kPhaseTdfe = 7;

constexpr uint32_t ffe_preset_word(int p, int k) { return 0x400u * p + 0x1E0 + k; }
constexpr uint32_t dfe_preset_word(int p, int k) { return 0x400u * p + 0x340 + k; }

}  // namespace train_reg

// ============================================================================
// Helpers
// ============================================================================

static constexpr uint32_t kAdaptAll = DK_ADAPT_CTRL_ECHO_EN | DK_ADAPT_CTRL_NEXT_EN | DK_ADAPT_CTRL_FFE_EN |
                                      DK_ADAPT_CTRL_DFE_EN | DK_ADAPT_CTRL_SCHED_EN;

// KP 2, KI 8, KO 2: a quarter of the proportional gain the DATA timing tests use
static constexpr uint32_t kTimStepAdapt = (2u << 16) | (8u << 8) | 2u;
static constexpr uint32_t kTimStepData  = (2u << 16) | (8u << 8) | 0u;

static uint32_t dfe_word(int p, int k) { return 0x400u * p + 0x300 + k; }

static int64_t sign_extend(uint32_t value, int width) {
  const uint64_t mask = (uint64_t(1) << width) - 1;
  uint64_t bits = value & mask;
  if (bits >> (width - 1)) bits |= ~mask;
  return static_cast<int64_t>(bits);
}

// The long file holds the NumPy model's mean SNR over five data seeds with
// DATA four times as long, and its lowest SNR per pair after the exports.
static constexpr const char* kAdaptRefLong = "adapt_ref_long.txt";

static AdaptRef load_adapt_ref(Bench& b, const std::string& name = "adapt_ref.txt") {
  AdaptRef ref;
  std::string error;
  if (!ref.load(b.options.case_dir + "/" + name, error)) b.fail(error);
  return ref;
}

static void program_settings(Bench& b, const AdaptSettings& s, uint32_t adapt_ctrl) {
  b.write(DK_REG_CANC_STEP, s.canc_step);
  b.write(DK_REG_FFE_STEP, s.ffe_step);
  b.write(DK_REG_COMMIT, 1);
  b.run(8);
  b.expect_read(DK_REG_CANC_STEP_LIVE, s.canc_step, "CANC_STEP_LIVE after the commit");
  b.expect_read(DK_REG_FFE_STEP_LIVE, s.ffe_step, "FFE_STEP_LIVE after the commit");
  b.write(DK_REG_SCHED_HOLD, s.sched_hold);
  b.write(DK_REG_SCHED_SETTLE, s.sched_settle);
  b.write(DK_REG_FFE_INIT, s.ffe_init);
  b.write(DK_REG_EXPORT_MSE, s.export_mse);
  b.write(DK_REG_EXPORT_DWELL, s.export_dwell);
  b.write(DK_REG_ADAPT_CTRL, adapt_ctrl);
}

static uint32_t super_status(Bench& b) { return b.read(DK_REG_SUPER_STATUS); }
static int super_phase(Bench& b) { return static_cast<int>(super_status(b) & DK_SUPER_STATUS_PHASE_MASK); }

// ============================================================================
// Presets
// ============================================================================

// Preset words of one channel class as the preset file gives them: FFE taps
// 0 to 23 (stored W, 28 bits) and DFE taps 1 to 48 (stored Bd, 24 bits).
struct Preset {
  bool pc = false;
  std::array<std::array<uint32_t, 24>, kPairs> ffe{};
  std::array<std::array<uint32_t, kThpTaps>, kPairs> dfe{};
};

static Preset load_preset(Bench& b, int length, int rate, bool late = false) {
  const std::string file = b.options.case_dir + "/presets.txt";
  std::ifstream stream(file);
  if (!stream) b.fail("cannot open the preset file " + file);
  const std::string want = std::to_string(length) + " " + rate_name(rate) + " " + (kApBuild ? "ap" : "full") + (late ? " late" : "");

  Preset preset;
  bool inside = false;
  bool found = false;
  std::array<int, kPairs> ffe_lines{};
  std::array<int, kPairs> dfe_lines{};
  std::string line;
  while (std::getline(stream, line)) {
    std::istringstream in(line);
    std::string key;
    if (!(in >> key) || key[0] == '#') continue;
    if (key == "preset") {
      std::vector<std::string> fields;
      for (std::string f; in >> f;) fields.push_back(f);
      if (fields.size() < 5 || fields[fields.size() - 2] != "pc") b.fail(file + ": malformed preset line '" + line + "'");
      std::string name;
      for (size_t i = 0; i + 2 < fields.size(); ++i) name += (i ? " " : "") + fields[i];
      inside = name == want;
      if (inside) {
        if (found) b.fail(file + ": preset '" + want + "' given twice");
        found = true;
        preset.pc = fields.back() == "1";
      }
      continue;
    }
    if (key != "ffe" && key != "dfe") b.fail(file + ": unknown item '" + key + "'");
    if (!inside) continue;
    int pair = -1;
    in >> pair;
    if (pair < 0 || pair >= kPairs) b.fail(file + ": pair out of range in '" + line + "'");
    const bool ffe = key == "ffe";
    const int count = ffe ? 24 : kThpTaps;
    const uint32_t limit = ffe ? (1u << 28) : (1u << 24);
    int taken = 0;
    for (std::string word; in >> word; ++taken) {
      const unsigned long value = std::stoul(word, nullptr, 16);
      if (taken >= count || value >= limit) b.fail(file + ": word " + word + " out of range in preset '" + want + "'");
      (ffe ? preset.ffe[pair][taken] : preset.dfe[pair][taken]) = static_cast<uint32_t>(value);
    }
    if (taken != count) b.fail(file + ": " + std::to_string(taken) + " words on a " + key + " line of preset '" + want + "'");
    ++(ffe ? ffe_lines : dfe_lines)[pair];
  }
  if (!found) b.fail(file + ": no preset '" + want + "'");
  for (int p = 0; p < kPairs; ++p)
    if (ffe_lines[p] != 1 || dfe_lines[p] != 1) b.fail(file + ": preset '" + want + "' lacks pair " + std::to_string(p));
  return preset;
}

// Writes every preset word over the coefficient window and reads it back,
// sign-extended like every other coefficient word.
static void write_preset(Bench& b, const Preset& preset) {
  for (int p = 0; p < kPairs; ++p) {
    for (int k = 0; k < 24; ++k) b.coef_write(train_reg::ffe_preset_word(p, k), preset.ffe[p][k]);
    for (int k = 1; k <= kThpTaps; ++k) b.coef_write(train_reg::dfe_preset_word(p, k), preset.dfe[p][k - 1]);
  }
  for (int p = 0; p < kPairs; ++p) {
    for (int k = 0; k < 24; ++k) {
      const uint32_t expect = static_cast<uint32_t>(sign_extend(preset.ffe[p][k], 28));
      const uint32_t seen = b.coef_read(train_reg::ffe_preset_word(p, k));
      b.check(seen == expect, "FFE preset pair " + std::to_string(p) + " tap " + std::to_string(k) + " read back " +
                                  std::to_string(seen) + ", written " + std::to_string(expect));
    }
    for (int k = 1; k <= kThpTaps; ++k) {
      const uint32_t expect = static_cast<uint32_t>(sign_extend(preset.dfe[p][k - 1], 24));
      const uint32_t seen = b.coef_read(train_reg::dfe_preset_word(p, k));
      b.check(seen == expect, "DFE preset pair " + std::to_string(p) + " tap " + std::to_string(k) + " read back " +
                                  std::to_string(seen) + ", written " + std::to_string(expect));
    }
  }
}

static uint32_t preset_ctrl(const Preset& preset) {
  return kAdaptAll | train_reg::kPresetEn | (preset.pc ? train_reg::kFfePc : 0u);
}

// ============================================================================
// Steady state
// ============================================================================

// The slicer SNR of a pair over the window, with the standard deviation of
// that estimate from the spread of its block means, and its change when the
// older half of the window is left out.
struct SteadySnr {
  std::array<double, kPairs> snr{};
  std::array<double, kPairs> sigma{};
  std::array<double, kPairs> drift{};
  int64_t vectors = 0;
};

static constexpr int kSnrBlocks = 16;

static SteadySnr steady_snr(Bench& b, int64_t first_slot, const std::function<bool(int64_t slot)>& skip = nullptr) {
  std::vector<std::array<double, kPairs>> power;
  for (const RxRecord& r : b.rx) {
    if (r.slot < first_slot || r.mode != kData || (skip && skip(r.slot))) continue;
    std::array<double, kPairs> v{};
    for (int p = 0; p < kPairs; ++p)
      for (int l = 0; l < kLanes; ++l) v[p] += std::pow(slice_data(r.soft[p][l]).error / 128.0, 2) / kLanes;
    power.push_back(v);
  }
  SteadySnr s;
  s.vectors = static_cast<int64_t>(power.size());
  if (s.vectors < kSnrBlocks) b.fail("only " + std::to_string(s.vectors) + " DATA vectors in the SNR window");
  const size_t per = power.size() / kSnrBlocks;
  for (int p = 0; p < kPairs; ++p) {
    std::array<double, kSnrBlocks> block{};
    for (int i = 0; i < kSnrBlocks; ++i) {
      for (size_t j = i * per; j < (i + 1) * per; ++j) block[i] += power[j][p];
      block[i] /= static_cast<double>(per);
    }
    double mean = 0.0;
    for (double m : block) mean += m / kSnrBlocks;
    double var = 0.0;
    for (double m : block) var += (m - mean) * (m - mean) / (kSnrBlocks - 1);
    double recent = 0.0;
    for (int i = kSnrBlocks / 2; i < kSnrBlocks; ++i) recent += block[i] / (kSnrBlocks / 2);
    s.snr[p] = slicer_snr_db(mean);
    s.sigma[p] = 10.0 / std::log(10.0) * std::sqrt(var / kSnrBlocks) / std::max(mean, 1e-30);
    s.drift[p] = slicer_snr_db(recent) - s.snr[p];
  }
  return s;
}

// symbol errors of DATA vectors from first_slot on against the partner's indices
static int64_t data_errors(Bench& b, const std::array<int, kPairs>& delay, int64_t first_slot, int64_t* checked) {
  int64_t errors = 0;
  int64_t count = 0;
  const int64_t start = b.partner.data_start();
  for (const RxRecord& r : b.rx) {
    if (r.slot < first_slot || r.mode != kData) continue;
    for (int p = 0; p < kPairs; ++p)
      for (int l = 0; l < kLanes; ++l) {
        const int64_t n = r.slot * kLanes + l - delay[p];
        if (n < start || n >= b.partner.count(p)) continue;
        ++count;
        if (r.dec[p][l] != b.partner.index(p, n)) ++errors;
      }
  }
  *checked = count;
  return errors;
}

// Echo and NEXT residual of the stored coefficients against the channel,
// for white transmit codes: sum of squared tap differences over the echo's
// own squared taps, with the channel sampled at the pair's phase code.
static std::array<double, kPairs> canceller_residual_db(Bench& b, const std::array<int64_t, kPairs>& phase) {
  const int echo_taps = kApBuild ? 128 : 256;
  const int next_taps = kApBuild ? 32 : 64;
  std::array<double, kPairs> out{};
  for (int p = 0; p < kPairs; ++p) {
    const double phi = static_cast<double>(phase[p]) / 1024.0;
    auto mismatch = [&](const Response& r, const std::vector<int64_t>& filter) {
      double sum = 0.0;
      const int span = static_cast<int>(r.h.size()) / b.channel.osr + 16;
      const int first = static_cast<int>(std::floor(r.t0)) - 2;
      for (int m = first; m <= first + span; ++m) {
        const int k = m + 6;
        const double stored = (k >= 0 && k < static_cast<int>(filter.size())) ? filter[k] / 65536.0 : 0.0;
        const double d = response_at(r, b.channel.osr, m + phi) - stored;
        sum += d * d;
      }
      for (int k = 0; k < static_cast<int>(filter.size()); ++k) {
        const int m = k - 6;
        if (m < first || m > first + span) sum += std::pow(filter[k] / 65536.0, 2);
      }
      return sum;
    };

    std::vector<int64_t> echo(echo_taps);
    for (int k = 0; k < echo_taps; ++k) echo[k] = sign_extend(b.coef_read(reg::echo_word(p, k)), 26) >> 8;
    double residual = mismatch(b.channel.echo[p], echo);
    double echo_power = 0.0;
    const Response& re = b.channel.echo[p];
    const int first = static_cast<int>(std::floor(re.t0)) - 2;
    for (int m = first; m <= first + static_cast<int>(re.h.size()) / b.channel.osr + 16; ++m)
      echo_power += std::pow(response_at(re, b.channel.osr, m + phi), 2);

    int slot = 0;
    for (int q = 0; q < kPairs; ++q) {
      if (q == p) continue;
      std::vector<int64_t> next(next_taps);
      for (int k = 0; k < next_taps; ++k) next[k] = sign_extend(b.coef_read(reg::next_word(p, slot, k)), 26) >> 8;
      if (!b.channel.next[p][q].empty()) residual += mismatch(b.channel.next[p][q], next);
      ++slot;
    }
    out[p] = 10.0 * std::log10(echo_power / std::max(residual, 1e-30));
  }
  return out;
}

// ============================================================================
// Training from the presets through QUIET, TRAIN and DATA
// ============================================================================

struct AdaptRun {
  int64_t quiet = 0;
  int64_t train = 0;
  int64_t data = 0;
  int64_t window = 0;         // DATA vectors of the SNR window, at the end of DATA
  uint32_t ctrl = 0;
  uint32_t tim_step = 0;
};

struct AdaptOutcome {
  SteadySnr steady;
  int64_t export_vector = -1;
  int64_t data_first = 0;
  int64_t window_first = 0;
  int64_t errors = 0;
  int64_t checked = 0;
  bool saw_tdfe = false;
};

// The mode lengths and the SNR window (the last DATA vectors) of the NumPy
// model's run. DATA tracking settles within about 4,000 symbols of the DATA
// entry, and the window estimate needs about 32,000 symbols per pair for a
// standard deviation near 0.03 dB, so the window is never shorter than that
// and DATA never shorter than the settling and the window.
static constexpr int64_t kSettleSymbols = 8192;
static constexpr int64_t kWindowSymbols = 32768;

static AdaptRun reference_run(const AdaptCaseRef& entry, bool long_file = false) {
  const size_t column = long_file ? 9 : 3;
  AdaptRun run;
  run.quiet = entry.quiet;
  run.train = entry.train;
  run.window = entry.extra.size() > column ? static_cast<int64_t>(entry.extra[column]) : entry.data / 4;
  run.window = std::max(run.window, kWindowSymbols / kLanes);
  run.data = std::max(entry.data, kSettleSymbols / kLanes + run.window);
  return run;
}

// The cursor gain of the last block of TRAIN must lie inside the GAIN rule's
// limits for a correct set. With +guard_dump the FFE taps are printed beside
// it for the NumPy check of the measure against the taps.
static void check_gain_measure(Bench& b) {
  const uint32_t limits = b.read(train_reg::kGuardGain);
  const int64_t gain_min = limits & 0xFFF;
  const int64_t gain_max = (limits >> 16) & 0xFFF;
  for (int p = 0; p < kPairs; ++p) {
    const int64_t gain = static_cast<int32_t>(b.read(reg::pair_base(p) + train_reg::kGainMeas));
    b.figure("guard_gain_pair" + std::to_string(p), static_cast<double>(gain), "1/128 level");
    b.check(gain >= gain_min && gain <= gain_max, "pair " + std::to_string(p) + " GUARD_GAIN_MEAS " + std::to_string(gain) +
                                                      " outside the GAIN limits at the end of TRAIN");
    if (!b.options.guard_dump) continue;
    std::string line = "GUARD pair " + std::to_string(p) + " gain " + std::to_string(gain) + " ffe";
    for (int k = 0; k < 24; ++k) line += " " + std::to_string(sign_extend(b.coef_read(reg::ffe_word(p, k)), 28));
    std::printf("%s\n", line.c_str());
  }
}

static AdaptOutcome link_up(Bench& b, const CaseFile& c, const Preset& preset, const AdaptRun& run) {
  AdaptOutcome o;
  write_preset(b, preset);
  b.write(DK_REG_ADAPT_CTRL, preset_ctrl(preset));
  if (run.tim_step) {
    b.write(DK_REG_TIM_STEP, run.tim_step);
    b.write(DK_REG_COMMIT, 1);
    b.run(8);
    b.expect_read(DK_REG_TIM_STEP_LIVE, run.tim_step, "TIM_STEP_LIVE after the commit");
  }
  if (run.ctrl) b.write(DK_REG_CTRL, run.ctrl);

  // our own precoder set, as the partner would have exported it
  b.load_taps(c.thp);
  b.load_wait();
  b.tx_live_taps = c.thp;
  b.tx_check = true;

  // QUIET: partner silent, cancellers from the canceller output
  b.partner.set_mode(PartnerMode::kSilent);
  b.set_mode(kQuiet);
  b.run_strobes(static_cast<uint64_t>(run.quiet));
  b.check(super_phase(b) == DK_PHASE_QCAN, "schedule not in QCAN at the end of QUIET");

  // TRAIN: partner PAM2, DFE alone in TDFE, then FFE, DFE and cancellers
  b.partner.set_mode(PartnerMode::kPam2);
  b.set_mode(kTrain);
  const int64_t train_start = b.adc_vectors;
  const int64_t poll = 1024;
  for (int64_t done = 0; done < run.train; done += poll) {
    b.run_strobes(static_cast<uint64_t>(std::min(poll, run.train - done)));
    const uint32_t status = super_status(b);
    if ((status & DK_SUPER_STATUS_PHASE_MASK) == train_reg::kPhaseTdfe) o.saw_tdfe = true;
    if (o.export_vector < 0 && (status & DK_SUPER_STATUS_DONE)) o.export_vector = b.adc_vectors - train_start;
  }
  const uint32_t status = super_status(b);
  const uint32_t guard_fails = read_counter(b, train_reg::kGuardFailCnt);
  const uint32_t restarts = read_counter(b, train_reg::kRestartCnt);
  b.figure("export_vector", static_cast<double>(o.export_vector), "vectors");
  b.figure("guard_fail_cnt", guard_fails, "");
  b.figure("restart_cnt", restarts, "");
  b.check(o.saw_tdfe, "TDFE not seen in TRAIN with FFE_HOLD at its reset value");
  b.check(!(status & DK_SUPER_STATUS_ABORTED), "export aborted in TRAIN");
  b.check(status & DK_SUPER_STATUS_DONE, "no export within " + std::to_string(run.train) + " TRAIN vectors");
  b.check(b.exports.complete() == 1, std::to_string(b.exports.complete()) + " complete export sets, one expected");
  b.check(guard_fails == 0, "GUARD_FAIL_CNT " + std::to_string(guard_fails) + " after training from the preset");
  b.check(restarts == 0, "RESTART_CNT " + std::to_string(restarts) + " after training from the preset");
  check_gain_measure(b);

  // DATA: partner precodes with the exported set
  b.rx.clear();
  b.set_mode(kData);
  b.partner.set_mode(PartnerMode::kData);
  o.data_first = b.adc_vectors;
  b.run_strobes(static_cast<uint64_t>(run.data));
  b.check(super_phase(b) == DK_PHASE_DTRK, "schedule not in DTRK in DATA");

  // steady state over the window at the end of DATA
  o.window_first = o.data_first + run.data - run.window;
  o.steady = steady_snr(b, o.window_first);
  o.errors = data_errors(b, c.delay, o.window_first, &o.checked);
  return o;
}

// The estimate must be steady and settled before it is held against the
// reference: two standard deviations of the window estimate at most 0.1 dB,
// and its change when the older half of the window is left out at most
// 0.15 dB, three of the largest standard deviations allowed.
static void check_snr(Bench& b, const SteadySnr& s, const std::array<double, kPairs>& ref) {
  for (int p = 0; p < kPairs; ++p) {
    char text[200];
    std::snprintf(text, sizeof text, "pair %d SNR estimate not steady: standard deviation %.3f dB, drift %.3f dB over the window",
                  p, s.sigma[p], s.drift[p]);
    b.check(2.0 * s.sigma[p] <= 0.1 && std::fabs(s.drift[p]) <= 0.15, text);
  }
  for (int p = 0; p < kPairs; ++p) {
    char text[160];
    std::snprintf(text, sizeof text, "pair %d slicer SNR %.2f dB, NumPy reference %.2f dB, gap above 0.5 dB", p, s.snr[p], ref[p]);
    b.check(std::fabs(s.snr[p] - ref[p]) <= 0.5, text);
  }
}

static void report_snr(Bench& b, const SteadySnr& s, const std::array<double, kPairs>& ref, bool check) {
  b.figure("snr_window_vectors", static_cast<double>(s.vectors), "");
  for (int p = 0; p < kPairs; ++p) {
    const std::string tag = "pair" + std::to_string(p);
    b.figure("snr_" + tag, s.snr[p], "dB");
    b.figure("snr_ref_" + tag, ref[p], "dB");
    b.figure("snr_gap_" + tag, s.snr[p] - ref[p], "dB");
    b.figure("snr_sigma_" + tag, s.sigma[p], "dB");
    b.figure("snr_drift_" + tag, s.drift[p], "dB");
  }
  double worst = 0.0;
  for (int p = 0; p < kPairs; ++p)
    if (std::fabs(s.snr[p] - ref[p]) > std::fabs(worst)) worst = s.snr[p] - ref[p];
  b.figure("snr_gap_worst", worst, "dB");
  if (check) check_snr(b, s, ref);
}

// In make test-long each seed is held against the NumPy mean over its seeds,
// and the runner reports the worst and the mean of the design's seeds.
static void adapt_run(Bench& b, int length, int rate, bool noisy) {
  const AdaptRef ref = b.options.long_run ? load_adapt_ref(b, kAdaptRefLong) : load_adapt_ref(b);
  const CaseFile c = load_case(b, length, rate);
  const AdaptCaseRef& entry = ref.find(b, length, rate_name(rate), kApBuild, noisy);
  const Preset preset = load_preset(b, length, rate);
  bring_up(b, rate);
  use_channel(b, c, noisy);

  const AdaptOutcome o = link_up(b, c, preset, reference_run(entry, b.options.long_run));
  if (b.options.long_run) {
    b.check(entry.extra.size() >= 6, std::string(kAdaptRefLong) + " lacks the lowest SNR of the seeds");
    for (int p = 0; p < kPairs; ++p) b.figure("snr_ref_worst_pair" + std::to_string(p), entry.extra[2 + p], "dB");
  }
  report_snr(b, o.steady, entry.snr, true);
  b.figure("symbols_checked", static_cast<double>(o.checked), "");
  b.figure("symbol_errors", static_cast<double>(o.errors), "");
  if (!noisy) b.check(o.errors == 0, std::to_string(o.errors) + " symbol errors at steady state on a noise-free channel");

  // residual with the adapted coefficients, read with adaptation stopped
  if (length == 100 && !noisy) {
    b.write(DK_REG_ADAPT_CTRL, 0);
    b.run(64);
    const auto resid = canceller_residual_db(b, {0, 0, 0, 0});
    for (int p = 0; p < kPairs; ++p) {
      b.figure("residual_pair" + std::to_string(p), resid[p], "dB");
      b.figure("residual_ref_pair" + std::to_string(p), entry.residual[p], "dB");
    }
    for (int p = 0; p < kPairs; ++p)
      b.check(resid[p] >= 45.0, "pair " + std::to_string(p) + " echo and NEXT residual only " + std::to_string(resid[p]) +
                                    " dB below the echo");
  }
}

#define ADAPT_TEST(len, rate, tag)                                                \
  TB_TEST(adapt_##len##m_##tag) { adapt_run(b, len, rate, false); }               \
  TB_TEST(adapt_##len##m_##tag##_noisy) { adapt_run(b, len, rate, true); }

ADAPT_TEST(30, k10G, 10g)
ADAPT_TEST(55, k10G, 10g)
ADAPT_TEST(100, k10G, 10g)
ADAPT_TEST(30, k5G, 5g)
ADAPT_TEST(55, k5G, 5g)
ADAPT_TEST(100, k5G, 5g)
ADAPT_TEST(30, k2G5, 2g5)
ADAPT_TEST(55, k2G5, 2g5)
ADAPT_TEST(100, k2G5, 2g5)

// ============================================================================
// Export guard and training limit
// ============================================================================

// Port activity of a training run that must not export: every rise of irq_o
// with only RESTART enabled (the bit is cleared after each one), the first
// full-retrain request and any export word.
struct RestartLog {
  std::vector<uint64_t> restarts;   // strobe count at each rise of irq_o
  int64_t full_retrain = -1;        // strobe count at the rise of full_retrain_o
  int64_t export_cycle = -1;
};

static void log_restarts(Bench& b, RestartLog& log) {
  bool irq = false;
  b.hook = [&log, irq](Bench& bench) mutable {
    if (bench.out.irq && !irq) log.restarts.push_back(bench.strobes);
    irq = bench.out.irq;
    if (bench.out.full_retrain && log.full_retrain < 0) log.full_retrain = static_cast<int64_t>(bench.strobes);
    if (bench.out.ex_valid && log.export_cycle < 0) log.export_cycle = static_cast<int64_t>(bench.cycle);
  };
}

struct TrainConfig {
  uint32_t holdoff = 0;
  uint32_t t_settle = 0;
  uint32_t ffe_hold = 0;
  uint32_t train_limit = 0;
  uint32_t restart_limit = 0;
  uint32_t anneal_steps = 0;      // FFE_FLOOR - FFE_START
  uint32_t anneal = 0;
  uint32_t dwell = 0;

  // strobes from a TSET entry to the first strobe at which the trigger can hold
  uint64_t to_trigger() const { return t_settle + ffe_hold + uint64_t(anneal_steps) * anneal + dwell; }
};

static TrainConfig read_train_config(Bench& b) {
  TrainConfig t;
  t.holdoff = b.read(DK_REG_SCHED_HOLD) & 0xFFFF;
  t.t_settle = b.read(DK_REG_SCHED_SETTLE) >> 16;
  const uint32_t train = b.read(train_reg::kSchedTrain);
  t.ffe_hold = train & 0xFFFF;
  t.train_limit = train >> 16;
  t.restart_limit = (b.read(train_reg::kGuardCtrl) >> 8) & 0xF;
  const uint32_t ffe_step = b.read(DK_REG_FFE_STEP);
  const uint32_t start = ffe_step & 0x1F;
  const uint32_t floor = (ffe_step >> 8) & 0x1F;
  t.anneal_steps = floor > start ? floor - start : 0;
  t.anneal = b.read(DK_REG_SCHED_HOLD) >> 16;
  t.dwell = b.read(DK_REG_EXPORT_DWELL) & 0xFFFF;
  return t;
}

// The preset start is taken at the end of TSET, and the FFE does not adapt
// in TDFE, so in TDFE its taps 5 to 7 of every pair equal the preset words.
static void check_preset_start(Bench& b, const Preset& preset, const std::string& when) {
  const uint64_t end = b.strobes + 4096;
  while (super_phase(b) != train_reg::kPhaseTdfe) {
    b.check(b.strobes < end, when + ": TDFE not entered");
    b.run_strobes(16);
  }
  for (int p = 0; p < kPairs; ++p)
    for (int k = 5; k <= 7; ++k) {
      const uint32_t seen = b.coef_read(reg::ffe_word(p, k));
      b.check(seen == static_cast<uint32_t>(sign_extend(preset.ffe[p][k], 28)),
              when + ": FFE tap " + std::to_string(k) + " of pair " + std::to_string(p) + " is " + std::to_string(seen) +
                  " in TDFE, not its preset");
    }
  b.check(super_phase(b) == train_reg::kPhaseTdfe, when + ": TDFE left while the FFE taps were read");
}

// Runs TRAIN until full_retrain_o rises, checking every restart as it comes:
// the phase is back in TSET, RESTART_CNT counts it, GUARD_FAIL_CNT counts the
// guard's rejections, the RESTART bit is set, the next TDFE starts from the
// presets, and no word is exported.
static void train_until_full_retrain(Bench& b, const Preset& preset, const TrainConfig& t, RestartLog& log,
                                     bool guard, uint64_t trial_bound) {
  b.write(DK_REG_IRQ_STATUS, 0xFFFFFFFF);
  b.write(DK_REG_IRQ_ENABLE, train_reg::kIrqRestart);
  b.partner.set_mode(PartnerMode::kPam2);
  b.set_mode(kTrain);
  const uint64_t train_first = b.strobes;
  const uint64_t bound = (t.restart_limit + 1) * trial_bound;
  check_preset_start(b, preset, "first TDFE");
  size_t seen = 0;
  while (log.full_retrain < 0) {
    b.check(b.strobes - train_first < bound, "no full-retrain request within " + std::to_string(bound) + " TRAIN strobes");
    b.run_strobes(32);
    if (log.restarts.size() == seen) continue;
    b.check(log.restarts.size() == seen + 1, "two restarts within 32 strobes");
    ++seen;
    const std::string tag = "restart " + std::to_string(seen);
    const uint32_t status = super_status(b);
    const uint32_t restarts = read_counter(b, train_reg::kRestartCnt);
    const uint32_t fails = read_counter(b, train_reg::kGuardFailCnt);
    const uint32_t irq = b.read(DK_REG_IRQ_STATUS);
    b.check((status & DK_SUPER_STATUS_PHASE_MASK) == DK_PHASE_TSET,
            tag + ": phase " + std::to_string(status & DK_SUPER_STATUS_PHASE_MASK) + ", TSET expected");
    b.check(!(status & (DK_SUPER_STATUS_DONE | DK_SUPER_STATUS_ACTIVE)), tag + ": SUPER_STATUS shows an export");
    b.check(restarts == seen, tag + ": RESTART_CNT " + std::to_string(restarts));
    b.check(fails == (guard ? seen : 0u), tag + ": GUARD_FAIL_CNT " + std::to_string(fails));
    const uint32_t guard_status = b.read(train_reg::kGuardStatus);
    b.check((guard_status >> train_reg::kRestartsShift) == seen,
            tag + ": GUARD_STATUS restart count " + std::to_string(guard_status >> train_reg::kRestartsShift));
    b.check(guard || (guard_status & 0xFFFu) == 0, tag + ": GUARD_STATUS shows a guard failure after a training limit restart");
    b.check(irq & train_reg::kIrqRestart, tag + ": RESTART interrupt bit clear");
    b.check(!(b.read(DK_REG_STATUS) & train_reg::kStatusFullRetrain), tag + ": full-retrain request raised");
    b.write(DK_REG_IRQ_STATUS, train_reg::kIrqRestart);
    check_preset_start(b, preset, tag);
  }
  b.figure("restarts", static_cast<double>(log.restarts.size()), "");
  b.figure("full_retrain_strobe", static_cast<double>(log.full_retrain - static_cast<int64_t>(train_first)), "strobes");
  b.check(log.restarts.size() == t.restart_limit, std::to_string(log.restarts.size()) +
                                                       " restarts before the full-retrain request, RESTART_LIMIT " +
                                                       std::to_string(t.restart_limit));
}

// After the full-retrain request the schedule stays in TADP and exports
// nothing, for at least one more trial length.
static void check_after_full_retrain(Bench& b, const TrainConfig& t, const RestartLog& log, bool guard, uint64_t trial_bound) {
  const uint32_t fails = read_counter(b, train_reg::kGuardFailCnt);
  b.check(b.read(DK_REG_STATUS) & train_reg::kStatusFullRetrain, "STATUS shows no full-retrain request");
  b.check(b.read(DK_REG_IRQ_STATUS) & DK_IRQ_FULL_RETRAIN, "FULL_RETRAIN interrupt bit clear");
  b.check(read_counter(b, DK_REG_FULL_RETRAIN_CNT) == 1, "FULL_RETRAIN_CNT is not 1");
  b.check(read_counter(b, train_reg::kRestartCnt) == t.restart_limit, "RESTART_CNT moved past RESTART_LIMIT");
  b.check(fails == (guard ? t.restart_limit + 1 : 0u), "GUARD_FAIL_CNT " + std::to_string(fails) + " at the full-retrain request");

  b.run_strobes(trial_bound);
  const uint32_t status = super_status(b);
  b.check((status & DK_SUPER_STATUS_PHASE_MASK) == DK_PHASE_TADP, "phase " + std::to_string(status & DK_SUPER_STATUS_PHASE_MASK) +
                                                                     " after the full-retrain request, TADP expected");
  b.check(b.out.full_retrain, "full_retrain_o fell in TRAIN");
  b.check(log.restarts.size() == t.restart_limit, "a restart after the full-retrain request");
  b.check(read_counter(b, train_reg::kRestartCnt) == t.restart_limit, "RESTART_CNT moved after the full-retrain request");
  b.check(log.export_cycle < 0, "export word on the port at cycle " + std::to_string(log.export_cycle));
  b.check(b.exports.words() == 0, "the partner received export words");
  b.check(!(status & (DK_SUPER_STATUS_DONE | DK_SUPER_STATUS_ACTIVE)), "SUPER_STATUS shows an export");
}

// The one-symbol-late preset of the 55 m 10G channel leads TRAIN into the
// DFE's second stable state, decisions one symbol late with the FFE main tap
// after the cursor. The MSE trigger holds there, and the guard must reject
// every such set until the restart limit raises the full-retrain request.
TB_TEST(adapt_guard_late) {
  const AdaptRef ref = load_adapt_ref(b);
  const CaseFile c = load_case(b, 55, k10G);
  const AdaptCaseRef& entry = ref.find(b, 55, "10g", false, false);
  const Preset late = load_preset(b, 55, k10G, true);
  bring_up(b, k10G);
  use_channel(b, c, false);
  const TrainConfig t = read_train_config(b);
  b.check(t.restart_limit > 0, "RESTART_LIMIT is 0 at reset");

  write_preset(b, late);
  b.write(DK_REG_ADAPT_CTRL, preset_ctrl(late));
  b.load_taps(c.thp);
  b.load_wait();
  b.tx_live_taps = c.thp;
  b.tx_check = true;
  RestartLog log;
  log_restarts(b, log);

  b.partner.set_mode(PartnerMode::kSilent);
  b.set_mode(kQuiet);
  b.run_strobes(static_cast<uint64_t>(entry.quiet));
  b.check(super_phase(b) == DK_PHASE_QCAN, "schedule not in QCAN at the end of QUIET");

  // the trigger holds a few hundred strobes after the dwell at the earliest
  const uint64_t trial_bound = t.to_trigger() * 3 / 2;
  train_until_full_retrain(b, late, t, log, true, trial_bound);

  // the lock the guard rejected: main FFE tap after the cursor on every pair
  uint32_t main_fails = 0;
  for (int p = 0; p < kPairs; ++p) {
    int main_tap = 0;
    int64_t largest = -1;
    for (int k = 0; k < 24; ++k) {
      const int64_t v = std::llabs(sign_extend(b.coef_read(reg::ffe_word(p, k)), 28) >> 8);
      if (v > largest) {
        largest = v;
        main_tap = k;
      }
    }
    const uint32_t mse = b.read(reg::pair_base(p) + reg::kMse) & 0xFFFFFF;
    b.figure("main_tap_pair" + std::to_string(p), main_tap, "");
    b.figure("b1_pair" + std::to_string(p), (sign_extend(b.coef_read(dfe_word(p, 1)), 24) >> 8) / 8192.0, "");
    b.figure("mse_pair" + std::to_string(p), mse, "2^-14 level^2");
    b.check(main_tap == 7, "pair " + std::to_string(p) + " main FFE tap " + std::to_string(main_tap) + ", the late lock has 7");
    if (main_tap != 6) main_fails |= 1u << (4 + p);
  }

  // the last failure names the MAIN rule on every pair whose main tap is off
  // the cursor, and the restart count stops at RESTART_LIMIT
  const uint32_t guard_status = b.read(train_reg::kGuardStatus);
  b.figure("guard_status", guard_status, "");
  b.check((guard_status & train_reg::kMainFailMask) == main_fails,
          "GUARD_STATUS MAIN failures " + std::to_string((guard_status & train_reg::kMainFailMask) >> 4) + ", expected " +
              std::to_string(main_fails >> 4));
  b.check((guard_status >> train_reg::kRestartsShift) == t.restart_limit,
          "GUARD_STATUS restart count " + std::to_string(guard_status >> train_reg::kRestartsShift) + " at the stop");
  for (int p = 0; p < kPairs; ++p) {
    const int64_t gain = static_cast<int32_t>(b.read(reg::pair_base(p) + train_reg::kGainMeas));
    b.figure("guard_gain_pair" + std::to_string(p), static_cast<double>(gain), "1/128 level");
  }
  b.figure("guard_gain_fails", (guard_status & train_reg::kGainFailMask), "");
  b.figure("guard_b1_fails", (guard_status & train_reg::kB1FailMask) >> 8, "");
  check_after_full_retrain(b, t, log, true, trial_bound);
}

// FFE_START 5 from the cursor-only start on the 100 m 10G channel collapses
// the FFE while the DFE takes over, and with EXPORT_DWELL 0x800 and no
// training limit the TRAIN MSE reaches the trigger with the FFE collapsed.
// The NumPy model rejects its first trigger about 109,000 strobes into TRAIN
// by the GAIN rule on every pair, so TRAIN is given twice that. The GAIN rule
// must reject the set, and no word may leave before the rejection.
TB_TEST(adapt_guard_collapse) {
  const AdaptRef ref = load_adapt_ref(b);
  const CaseFile c = load_case(b, 100, k10G);
  const AdaptCaseRef& entry = ref.find(b, 100, "10g", false, false);
  bring_up(b, k10G);
  use_channel(b, c, false);

  // The schedule of the study is written whole, FFE_START 5, FFE_FLOOR 11,
  // DFE_SHIFT 5 and ANNEAL 4096, so that a later change of the reset
  // values leaves the case where the study found it.
  const uint32_t ffe_step = 0x00050B05;
  b.write(DK_REG_FFE_STEP, ffe_step);
  b.write(DK_REG_COMMIT, 1);
  b.run(8);
  b.expect_read(DK_REG_FFE_STEP_LIVE, ffe_step, "FFE_STEP_LIVE after the commit");
  b.write(DK_REG_SCHED_HOLD, 0x10000040);
  b.write(DK_REG_EXPORT_DWELL, 0x800);
  b.write(train_reg::kSchedTrain, 0);
  const uint32_t limits = b.read(train_reg::kGuardGain);
  const int64_t gain_min = limits & 0xFFF;
  const int64_t gain_max = (limits >> 16) & 0xFFF;
  b.check(b.read(train_reg::kGuardCtrl) & reg::kGuardGainEn, "GAIN_EN clear at reset");

  b.write(DK_REG_ADAPT_CTRL, kAdaptAll);
  b.load_taps(c.thp);
  b.load_wait();
  b.tx_live_taps = c.thp;
  b.tx_check = true;
  RestartLog log;
  log_restarts(b, log);

  b.partner.set_mode(PartnerMode::kSilent);
  b.set_mode(kQuiet);
  b.run_strobes(static_cast<uint64_t>(entry.quiet));
  b.check(super_phase(b) == DK_PHASE_QCAN, "schedule not in QCAN at the end of QUIET");

  // TRAIN up to the first restart
  b.write(DK_REG_IRQ_STATUS, 0xFFFFFFFF);
  b.write(DK_REG_IRQ_ENABLE, train_reg::kIrqRestart);
  b.partner.set_mode(PartnerMode::kPam2);
  b.set_mode(kTrain);
  const uint64_t train_first = b.strobes;
  const uint64_t bound = 218000;
  while (log.restarts.empty()) {
    b.check(log.export_cycle < 0, "export word on the port at cycle " + std::to_string(log.export_cycle) +
                                      " before any rejection");
    b.check(b.strobes - train_first < bound, "no restart within " + std::to_string(bound) + " TRAIN strobes");
    b.run_strobes(32);
  }
  b.figure("reject_strobe", static_cast<double>(log.restarts.front() - train_first), "strobes");

  // the rejection: GAIN on the collapsed pairs
  const uint32_t status = super_status(b);
  const uint32_t guard_status = b.read(train_reg::kGuardStatus);
  const uint32_t gain_fails = guard_status & train_reg::kGainFailMask;
  b.figure("guard_status", guard_status, "");
  b.figure("guard_fail_cnt", read_counter(b, train_reg::kGuardFailCnt), "");
  b.check(read_counter(b, train_reg::kGuardFailCnt) == 1, "the first restart is not a guard rejection");
  b.check(read_counter(b, train_reg::kRestartCnt) == 1, "RESTART_CNT is not 1 at the first restart");
  b.check((status & DK_SUPER_STATUS_PHASE_MASK) == DK_PHASE_TSET,
          "phase " + std::to_string(status & DK_SUPER_STATUS_PHASE_MASK) + " after the rejection, TSET expected");
  b.check(!(status & (DK_SUPER_STATUS_DONE | DK_SUPER_STATUS_ACTIVE)), "SUPER_STATUS shows an export");
  b.check(gain_fails != 0, "GUARD_STATUS names no GAIN failure, so the rejected set was not collapsed");
  for (int p = 0; p < kPairs; ++p) {
    const int64_t gain = static_cast<int32_t>(b.read(reg::pair_base(p) + train_reg::kGainMeas));
    const bool outside = gain < gain_min || gain > gain_max;
    b.figure("guard_gain_pair" + std::to_string(p), static_cast<double>(gain), "1/128 level");
    b.check(outside == bool(gain_fails & (1u << p)), "pair " + std::to_string(p) + " GUARD_GAIN_MEAS " + std::to_string(gain) +
                                                         (outside ? " outside" : " inside") + " the GAIN limits with GAIN_FAIL bit " +
                                                         std::to_string((gain_fails >> p) & 1u));
  }
  b.run_strobes(64);
  b.check(log.export_cycle < 0, "export word on the port at cycle " + std::to_string(log.export_cycle));
  b.check(b.exports.words() == 0, "the partner received export words");
}

// TRAIN_LIMIT is programmed to 40 (10,240 strobes), because from its reset
// value a correct preset exports before the limit. At 40 every trial ends
// 2,048 strobes into TADP, long before an export is possible, so each trial
// restarts on the limit alone. After the stop, QUIET drops the full-retrain
// request, and the next TRAIN restarts again instead of stopping, because the
// restart count begins anew at the TRAIN entry.
TB_TEST(adapt_train_limit) {
  const int rate = kApBuild ? k5G : k10G;
  const AdaptRef ref = load_adapt_ref(b);
  const CaseFile c = load_case(b, 30, rate);
  const AdaptCaseRef& entry = ref.find(b, 30, rate_name(rate), kApBuild, false);
  const Preset preset = load_preset(b, 30, rate);
  bring_up(b, rate);
  use_channel(b, c, false);
  const uint32_t limit = 40;
  const uint32_t train = b.read(train_reg::kSchedTrain);
  b.write(train_reg::kSchedTrain, (train & 0xFFFF) | (limit << 16));
  const TrainConfig t = read_train_config(b);
  b.check(t.restart_limit > 0, "RESTART_LIMIT is 0 at reset");
  b.check(t.ffe_hold < limit * 256, "FFE_HOLD at reset outlasts the training limit");

  write_preset(b, preset);
  b.write(DK_REG_ADAPT_CTRL, preset_ctrl(preset));
  b.load_taps(c.thp);
  b.load_wait();
  b.tx_live_taps = c.thp;
  b.tx_check = true;
  RestartLog log;
  log_restarts(b, log);

  b.partner.set_mode(PartnerMode::kSilent);
  b.set_mode(kQuiet);
  b.run_strobes(static_cast<uint64_t>(entry.quiet));

  const uint64_t trial = t.t_settle + limit * 256;
  train_until_full_retrain(b, preset, t, log, false, trial + t.holdoff + 64);
  for (size_t i = 1; i < log.restarts.size(); ++i)
    b.check(log.restarts[i] - log.restarts[i - 1] == trial, "restart " + std::to_string(i + 1) + " came " +
                                                               std::to_string(log.restarts[i] - log.restarts[i - 1]) +
                                                               " strobes after the one before, T_SETTLE + TRAIN_LIMIT * 256 = " +
                                                               std::to_string(trial));
  check_after_full_retrain(b, t, log, false, trial);

  b.partner.set_mode(PartnerMode::kSilent);
  b.set_mode(kQuiet);
  b.run_strobes(1024);
  b.check(!b.out.full_retrain, "full_retrain_o still high in QUIET");
  b.check((b.read(train_reg::kGuardStatus) >> train_reg::kRestartsShift) == 0, "GUARD_STATUS restart count kept in QUIET");
  b.write(DK_REG_IRQ_STATUS, 0xFFFFFFFF);
  const size_t before = log.restarts.size();
  b.partner.set_mode(PartnerMode::kPam2);
  b.set_mode(kTrain);
  b.run_strobes(t.holdoff + trial + 64);
  b.check(log.restarts.size() == before + 1, "no restart in the TRAIN after the stop");
  b.check(read_counter(b, train_reg::kRestartCnt) == t.restart_limit + 1, "RESTART_CNT did not count the restart after the stop");
  b.check(b.read(train_reg::kGuardStatus) == (1u << train_reg::kRestartsShift),
          "GUARD_STATUS is not one restart and no guard failure in the TRAIN after the stop");
  b.check(!(b.read(DK_REG_STATUS) & train_reg::kStatusFullRetrain), "full-retrain request raised by the first restart of a new TRAIN");
  b.check(log.export_cycle < 0, "export word on the port at cycle " + std::to_string(log.export_cycle));
}

}  // namespace tb

namespace tb {

// ============================================================================
// Impulse bursts during adaptation
// ============================================================================

// Training from the preset of the 100 m channel at 2.5G, with bursts of
// 700 LSB that clip the ADC, so their vectors are flagged whatever the
// impulse threshold. Any update that took a burst sample would throw the
// coefficients far off, and the SNR and residual would show it.
TB_TEST(adapt_impulse) {
  const AdaptRef ref = load_adapt_ref(b);
  const CaseFile c = load_case(b, 100, k2G5);
  const AdaptCaseRef& entry = ref.find(b, 100, "2g5", kApBuild, false);
  bring_up(b, k2G5);
  use_channel(b, c, false);
  b.write(DK_REG_IMP_CFG, (64u << 16) | 480u);

  const int64_t period = 6000;
  const int64_t length = 12;
  int64_t bursts = 0;
  b.afe->config().impulse = [&](int pair, int64_t n) {
    const int64_t phase = n % period;
    if (phase >= length || (n / period) % kPairs != pair) return 0.0;
    if (phase == 0) ++bursts;
    return (n / period) % 2 ? 700.0 : -700.0;
  };

  const AdaptOutcome o = link_up(b, c, load_preset(b, 100, k2G5), reference_run(entry));

  // SNR over the unflagged DATA vectors only
  const int64_t hold = 64 + 48;
  const SteadySnr clean = steady_snr(b, o.window_first, [&](int64_t slot) {
    return (slot * kLanes) % period < length + hold * kLanes + 64;
  });
  b.figure("bursts", static_cast<double>(bursts), "");
  b.check(bursts > 10, "too few bursts reached the ADC");
  b.check(read_counter(b, reg::pair_base(0) + reg::kClipCnt) > 0, "no clipped vector counted");
  report_snr(b, clean, entry.snr, true);

  b.write(DK_REG_ADAPT_CTRL, 0);
  b.run(64);
  const auto resid = canceller_residual_db(b, {0, 0, 0, 0});
  for (int p = 0; p < kPairs; ++p) b.figure("residual_pair" + std::to_string(p), resid[p], "dB");
  for (int p = 0; p < kPairs; ++p)
    b.check(resid[p] >= 45.0, "pair " + std::to_string(p) + " residual " + std::to_string(resid[p]) + " dB after the bursts");
}

// ============================================================================
// DFE at the lane boundary
// ============================================================================

// A cable of three symbol-spaced taps with a first post-cursor 1.5 times the
// cursor. The FFE is written as a unit cursor and held, so the DFE must find
// b1 = 1.5 and b2 = 0.5 alone, and a decision fed back one symbol late at the
// lane boundary would flip the next decision.
//
// The eye is closed until the DFE has learned most of b1, and the decisions
// it learns from are its own, so acquisition takes a few thousand vectors and
// the MSE then needs about 16,000 symbols to fall to the export threshold.
// Decisions are therefore checked over the last quarter of a long run only.
// A false lock near b1 = 0.5, with every decision one symbol late, is also
// stable, and some partner sequences end in it, so the check holds for the
// seed of this run rather than for every sequence.
TB_TEST(adapt_dfe_boundary) {
  const int rate = kApBuild ? k5G : k10G;
  bring_up(b, rate);
  Channel ch;
  ch.osr = 1;
  for (int p = 0; p < kPairs; ++p) {
    ch.echo[p].h = {0.0};
    ch.cable[p].h = {0.1, 0.15, 0.05};
  }
  b.channel = ch;
  b.afe->reset_cache();
  b.afe->config().noise = false;

  AdaptSettings s;
  s.canc_step = 0x000A0A07;
  s.ffe_step = (5u << 16) | (10u << 8) | 8u;
  s.sched_hold = (1024u << 16) | 16u;
  s.sched_settle = (64u << 16) | 16u;
  s.ffe_init = 20480;
  s.export_mse = 0x100;
  s.export_dwell = 64;
  program_settings(b, s, DK_ADAPT_CTRL_DFE_EN | DK_ADAPT_CTRL_SCHED_EN);
  for (int p = 0; p < kPairs; ++p) b.coef_write(reg::ffe_word(p, 6), 20480u << 8);

  b.partner.set_mode(PartnerMode::kPam2);
  b.set_mode(kTrain);
  const int64_t first = b.adc_vectors;
  b.rx.clear();
  const int64_t vectors = 64000 / kLanes;
  b.run_strobes(static_cast<uint64_t>(vectors));

  // last decision error of the whole run, for the acquisition time
  int64_t last_error = -1;
  for (const RxRecord& r : b.rx) {
    if (r.mode != kTrain) continue;
    for (int p = 0; p < kPairs; ++p)
      for (int l = 0; l < kLanes; ++l) {
        const int64_t n = r.slot * kLanes + l - 6;
        if (n >= 0 && n < b.partner.count(p) && r.dec[p][l] != b.partner.index(p, n))
          last_error = std::max(last_error, (r.slot - first) * kLanes + l);
      }
  }
  b.figure("last_error_symbol", static_cast<double>(last_error), "");

  // decisions of the last quarter against the partner's PAM2 bits
  std::array<int64_t, 2> lane_errors{};
  int64_t errors = 0;
  int64_t checked = 0;
  for (const RxRecord& r : b.rx) {
    if (r.mode != kTrain || r.slot < first + vectors * 3 / 4) continue;
    for (int p = 0; p < kPairs; ++p)
      for (int l = 0; l < kLanes; ++l) {
        const int64_t n = r.slot * kLanes + l - 6;
        if (n < 0 || n >= b.partner.count(p)) continue;
        ++checked;
        if (r.dec[p][l] != b.partner.index(p, n)) {
          if (errors < 3)
            b.note("decision error pair " + std::to_string(p) + " symbol " + std::to_string(n + 6) + " cycle " +
                   std::to_string(r.cycle) + " soft " + std::to_string(r.soft[p][l]));
          ++errors;
          ++lane_errors[l];
        }
      }
  }
  b.figure("train_symbols_checked", static_cast<double>(checked), "");
  for (int l = 0; l < kLanes; ++l) b.figure("train_symbol_errors_lane" + std::to_string(l), static_cast<double>(lane_errors[l]), "");
  b.figure("train_symbol_errors", static_cast<double>(errors), "");

  const uint32_t status = b.read(DK_REG_SUPER_STATUS);
  b.figure("super_status", status, "");
  for (int p = 0; p < kPairs; ++p) b.figure("mse_pair" + std::to_string(p), b.read(reg::pair_base(p) + reg::kMse), "2^-14 level^2");
  for (int p = 0; p < kPairs; ++p) {
    const int64_t b1 = sign_extend(b.coef_read(dfe_word(p, 1)), 24) >> 8;
    const int64_t b2 = sign_extend(b.coef_read(dfe_word(p, 2)), 24) >> 8;
    const int64_t b3 = sign_extend(b.coef_read(dfe_word(p, 3)), 24) >> 8;
    b.figure("b1_pair" + std::to_string(p), b1 / 8192.0, "");
    b.figure("b2_pair" + std::to_string(p), b2 / 8192.0, "");
    b.figure("b3_pair" + std::to_string(p), b3 / 8192.0, "");
  }
  for (int p = 0; p < kPairs; ++p) {
    const int64_t b1 = sign_extend(b.coef_read(dfe_word(p, 1)), 24) >> 8;
    const int64_t b2 = sign_extend(b.coef_read(dfe_word(p, 2)), 24) >> 8;
    const int64_t b3 = sign_extend(b.coef_read(dfe_word(p, 3)), 24) >> 8;
    b.check(std::llabs(b1 - 12288) <= 80, "pair " + std::to_string(p) + " b1 " + std::to_string(b1) + ", expected 12288");
    b.check(std::llabs(b2 - 4096) <= 80, "pair " + std::to_string(p) + " b2 " + std::to_string(b2) + ", expected 4096");
    b.check(std::llabs(b3) <= 80, "pair " + std::to_string(p) + " b3 " + std::to_string(b3) + ", expected 0");
    b.check(std::abs(b.exports.taps()[p][1] - 12288) <= 80,
            "pair " + std::to_string(p) + " exported b1 " + std::to_string(b.exports.taps()[p][1]));
  }
  b.check(status & DK_SUPER_STATUS_DONE, "no export after the DFE converged");
  b.check(checked > 10000, "too few TRAIN decisions checked");
  b.check(errors == 0, std::to_string(errors) + " PAM2 decision errors with the DFE converged");
}

// ============================================================================
// Rate change while linked
// ============================================================================

// One echo tap adapts in QUIET from zero, first at the fast rate and then,
// after a rate change in QUIET, at the slow rate for the same number of
// symbols. With the step rescaled by the strobe period the remaining error
// shrinks by the same factor in both stretches.
TB_TEST(adapt_rate_change) {
  const int fast = kApBuild ? k5G : k10G;
  const int slow = k2G5;
  bring_up(b, fast);
  Channel ch;
  ch.osr = 1;
  for (int p = 0; p < kPairs; ++p) {
    ch.echo[p].h = {0.0, 0.0, 0.12, 0.2, -0.08, 0.03};
    ch.cable[p].h = {0.0};
  }
  b.channel = ch;
  b.afe->reset_cache();
  b.afe->config().noise = false;

  AdaptSettings s;
  s.canc_step = 0x000A0A06;
  s.ffe_step = 0x00060B08;
  s.sched_hold = 0x08000040;
  s.sched_settle = 0x04000400;
  s.ffe_init = 0x4000;
  s.export_mse = 0x400;
  s.export_dwell = 0x100;
  program_settings(b, s, DK_ADAPT_CTRL_ECHO_EN | DK_ADAPT_CTRL_NEXT_EN);

  // echo lag 3 sits on tap 9 of the window
  const int tap = 9;
  const double target = 0.2 * 65536.0;
  const int64_t symbols = kApBuild ? 4000 : 4500;
  auto tap_value = [&](int p) { return static_cast<double>(sign_extend(b.coef_read(reg::echo_word(p, tap)), 26) >> 8); };

  b.partner.set_mode(PartnerMode::kSilent);
  b.set_mode(kQuiet);
  b.run_strobes(static_cast<uint64_t>(symbols / kLanes));
  b.write(DK_REG_ADAPT_CTRL, 0);
  std::array<double, kPairs> first{};
  for (int p = 0; p < kPairs; ++p) first[p] = tap_value(p);
  b.write(DK_REG_ADAPT_CTRL, DK_ADAPT_CTRL_ECHO_EN | DK_ADAPT_CTRL_NEXT_EN);

  change_rate(b, slow);
  b.run_strobes(static_cast<uint64_t>(symbols / kLanes));
  b.write(DK_REG_ADAPT_CTRL, 0);
  for (int p = 0; p < kPairs; ++p) {
    const double second = tap_value(p);
    const double r1 = 1.0 - first[p] / target;
    const double r2 = 1.0 - second / target;
    const std::string tag = "pair" + std::to_string(p);
    b.figure("remaining_fast_" + tag, r1, "");
    b.figure("remaining_slow_" + tag, r2 / r1, "");
    b.check(r1 > 0.2 && r1 < 0.8, tag + " tap moved outside the linear range at the fast rate (" + std::to_string(r1) + ")");
    b.check(std::fabs(r2 / r1 - r1) <= 0.1 * r1, tag + " remaining error shrank by " + std::to_string(r2 / r1) +
                                                      " at the slow rate and by " + std::to_string(r1) + " at the fast rate");
  }
}

}  // namespace tb

namespace tb {

// ============================================================================
// Long DATA runs: canceller drift and timing wander
// ============================================================================

static std::array<std::array<double, 24>, kPairs> read_ffe(Bench& b) {
  std::array<std::array<double, 24>, kPairs> ffe{};
  for (int p = 0; p < kPairs; ++p)
    for (int k = 0; k < 24; ++k) ffe[p][k] = static_cast<double>(sign_extend(b.coef_read(reg::ffe_word(p, k)), 28) >> 8);
  return ffe;
}

// smallest real part of the FFE response over frequency, relative to its cursor
static double ffe_min_real(const std::array<double, 24>& f) {
  double worst = 1e9;
  for (int i = 0; i <= 256; ++i) {
    const double w = M_PI * i / 256.0;
    double re = 0.0;
    for (int k = 0; k < 24; ++k) re += f[k] * std::cos(w * (k - 6));
    worst = std::min(worst, re / f[6]);
  }
  return worst;
}

static double ffe_centroid(const std::array<double, 24>& f) {
  double num = 0.0;
  double den = 0.0;
  for (int k = 0; k < 24; ++k) {
    num += k * f[k] * f[k];
    den += f[k] * f[k];
  }
  return num / std::max(den, 1e-30);
}

static const AdaptCaseRef& link_case(Bench& b, const AdaptRef& ref, int length, int rate, CaseFile& c) {
  c = load_case(b, length, rate);
  const AdaptCaseRef& entry = ref.find(b, length, rate_name(rate), kApBuild, false);
  bring_up(b, rate);
  use_channel(b, c, false);
  return entry;
}

// sum of squared echo and NEXT filter bits of every pair, in dB
static std::array<double, kPairs> canceller_norm_db(Bench& b) {
  const int echo_taps = kApBuild ? 128 : 256;
  const int next_taps = kApBuild ? 32 : 64;
  std::array<double, kPairs> out{};
  for (int p = 0; p < kPairs; ++p) {
    double sum = 0.0;
    for (int k = 0; k < echo_taps; ++k) sum += std::pow(static_cast<double>(sign_extend(b.coef_read(reg::echo_word(p, k)), 26) >> 8), 2);
    for (int j = 0; j < 3; ++j)
      for (int k = 0; k < next_taps; ++k)
        sum += std::pow(static_cast<double>(sign_extend(b.coef_read(reg::next_word(p, j, k)), 26) >> 8), 2);
    out[p] = 10.0 * std::log10(std::max(sum, 1.0));
  }
  return out;
}

// The 30 m channel at 10G sampled 5/16 symbol late has a first pre-cursor of
// about half the cursor. Its MMSE FFE has the main tap after the cursor, so
// the real response relative to the cursor tap is negative from about 0.6 of
// the Nyquist frequency up, where canceller updates on the plain slicer error
// would grow. Blind training leaves the FFE to cancel the pre-cursor alone,
// with a positive response, so the FFE and both precoders are taken from the
// case. The cancellers converge from zero in QUIET, and the schedule then
// runs DATA with every update enabled.
//
// CANC_D is 11, not its reset value 13, because an update on the plain slicer
// error grows too slowly at 13 to fail these checks within a million vectors.
// At 11 such an update loses 8 to 20 dB of residual over this run in the
// NumPy model. Every other register keeps its reset value.
TB_TEST(adapt_drift) {
  CaseFile c;
  std::string error;
  if (!c.load(b.options.case_dir + "/ch_30m_10g_late.txt", error)) b.fail(error);
  bring_up(b, k10G);
  use_channel(b, c, false);
  const uint32_t canc_step = (b.read(DK_REG_CANC_STEP) & ~DK_CANC_STEP_D_MASK) | (11u << DK_CANC_STEP_D_SHIFT);
  b.write(DK_REG_CANC_STEP, canc_step);
  b.write(DK_REG_COMMIT, 1);
  b.run(8);
  b.expect_read(DK_REG_CANC_STEP_LIVE, canc_step, "CANC_STEP_LIVE after the commit");
  b.write(DK_REG_ADAPT_CTRL, kAdaptAll);

  // FFE and precoders from the case
  std::vector<std::pair<uint32_t, uint32_t>> ffe_words;
  for (const auto& w : c.coef) {
    const uint32_t offset = w.first & 0x3FF;
    if (offset >= 0x1C0 && offset < 0x1C0 + 24) ffe_words.emplace_back(w.first, static_cast<uint32_t>(w.second));
  }
  b.check(ffe_words.size() == kPairs * 24, "case file holds " + std::to_string(ffe_words.size()) + " FFE words");
  b.coef_load(ffe_words, true);
  b.load_taps(c.thp);
  b.load_wait();
  b.tx_live_taps = c.thp;
  b.tx_check = true;

  // QUIET: cancellers from zero
  b.partner.set_mode(PartnerMode::kSilent);
  b.set_mode(kQuiet);
  b.run_strobes(30000);
  b.check(super_phase(b) == DK_PHASE_QCAN, "schedule not in QCAN at the end of QUIET");

  // DATA: settle, then the start point
  b.rx.clear();
  b.set_mode(kData);
  b.partner.set_mode(PartnerMode::kData);
  b.run_strobes(16000);
  b.check(super_phase(b) == DK_PHASE_DTRK, "schedule not in DTRK in DATA");
  const auto snr_start = steady_snr(b, b.adc_vectors - 4000).snr;
  b.write(DK_REG_ADAPT_CTRL, 0);
  const auto ffe_start = read_ffe(b);
  const auto resid_start = canceller_residual_db(b, {0, 0, 0, 0});
  const auto norm_start = canceller_norm_db(b);
  b.write(DK_REG_ADAPT_CTRL, kAdaptAll);

  // long DATA run
  b.rx.clear();
  const int64_t first = b.adc_vectors;
  b.run_strobes(b.options.long_run ? 1000000 : 100000);
  const int64_t vectors = b.adc_vectors - first;
  const auto snr_end = steady_snr(b, b.adc_vectors - 4000).snr;
  int64_t checked = 0;
  const int64_t errors = data_errors(b, c.delay, first, &checked);
  b.write(DK_REG_ADAPT_CTRL, 0);
  const auto ffe_end = read_ffe(b);
  const auto resid_end = canceller_residual_db(b, {0, 0, 0, 0});
  const auto norm_end = canceller_norm_db(b);

  b.figure("data_vectors", static_cast<double>(vectors), "");
  b.figure("symbols_checked", static_cast<double>(checked), "");
  b.figure("symbol_errors", static_cast<double>(errors), "");
  for (int p = 0; p < kPairs; ++p) {
    const std::string tag = "pair" + std::to_string(p);
    b.figure("ffe_min_real_start_" + tag, ffe_min_real(ffe_start[p]), "");
    b.figure("ffe_min_real_end_" + tag, ffe_min_real(ffe_end[p]), "");
    b.figure("residual_start_" + tag, resid_start[p], "dB");
    b.figure("residual_end_" + tag, resid_end[p], "dB");
    b.figure("snr_start_" + tag, snr_start[p], "dB");
    b.figure("snr_end_" + tag, snr_end[p], "dB");
    b.figure("norm_change_" + tag, norm_end[p] - norm_start[p], "dB");
  }

  // the channel must show the case, then the cancellers must hold
  for (int p = 0; p < kPairs; ++p) {
    const std::string tag = "pair " + std::to_string(p);
    b.check(ffe_min_real(ffe_start[p]) < 0.0, tag + " FFE has no negative real response at the start of the long run, so the case is not exercised");
    b.check(resid_end[p] >= resid_start[p] - 1.0, tag + " canceller residual fell from " + std::to_string(resid_start[p]) + " to " +
                                                     std::to_string(resid_end[p]) + " dB in the long DATA run");
    b.check(snr_end[p] >= snr_start[p] - 0.5, tag + " slicer SNR fell from " + std::to_string(snr_start[p]) + " to " +
                                                  std::to_string(snr_end[p]) + " dB in the long DATA run");
    b.check(std::fabs(norm_end[p] - norm_start[p]) <= 0.5, tag + " canceller coefficient norm moved " +
                                                              std::to_string(norm_end[p] - norm_start[p]) + " dB in the long DATA run");
  }
  b.check(checked > 100000, "too few DATA decisions checked");
  b.check(errors == 0, std::to_string(errors) + " symbol errors in the long DATA run on a noise-free channel");
}

// The timing loop and the FFE both follow a sampling-phase wander. The FFE
// taps beside the cursor move together in DATA, so its centroid must hold
// while the phase word follows the wander.
TB_TEST(adapt_wander) {
  const AdaptRef ref = load_adapt_ref(b);
  CaseFile c;
  const AdaptCaseRef& entry = link_case(b, ref, 30, k10G, c);
  b.in.master = true;
  const Preset preset = load_preset(b, 30, k10G);
  AdaptRun run = reference_run(entry);
  run.ctrl = reg::kCtrlTim;
  run.tim_step = kTimStepAdapt;
  link_up(b, c, preset, run);

  b.write(DK_REG_ADAPT_CTRL, 0);
  const auto ffe_start = read_ffe(b);
  b.write(DK_REG_ADAPT_CTRL, preset_ctrl(preset));

  // the gains of the DATA timing tests, which track this wander with the FFE fixed
  b.write(DK_REG_TIM_STEP, kTimStepData);
  b.write(DK_REG_COMMIT, 1);
  b.run(8);

  AfeConfig& cfg = b.afe->config();
  cfg.wander_amplitude = 24.0;
  cfg.wander_period = 16000.0;
  cfg.walk_step = 0.05;
  cfg.walk_limit = 6.0;
  // the wander is a function of the absolute slot, so it already stands off
  // zero at the first slot; the last slot presented before it is the reference
  const int64_t before = b.last_slot();
  b.check(before >= 0, "no ADC vector presented before the wander");
  const int64_t first = b.adc_vectors;
  const int64_t vectors = b.options.long_run ? 400000 : 100000;
  std::array<int64_t, kPairs> peak{};
  for (int64_t done = 0; done < vectors; done += 1000) {
    b.run_strobes(1000);
    for (int p = 0; p < kPairs; ++p) peak[p] = std::max<int64_t>(peak[p], std::llabs(b.phase_unwrapped(p)));
  }
  const int64_t last = b.adc_vectors - 40;

  b.write(DK_REG_ADAPT_CTRL, 0);
  const auto ffe_end = read_ffe(b);
  for (int p = 0; p < kPairs; ++p) {
    const std::string tag = "pair" + std::to_string(p);
    double residual = 0.0;
    double wander = 0.0;
    int64_t count = 0;
    for (int64_t s = first + (last - first) / 2; s < last; ++s) {
      const double w = cfg.wander_amplitude * std::sin(2.0 * M_PI * static_cast<double>(s * kLanes) / cfg.wander_period);
      residual += std::pow(static_cast<double>(b.slot_phase(p, s)) - static_cast<double>(b.slot_phase(p, before)), 2);
      wander += w * w;
      ++count;
    }
    residual = std::sqrt(residual / std::max<int64_t>(count, 1));
    wander = std::sqrt(wander / std::max<int64_t>(count, 1));
    const double shift = ffe_centroid(ffe_end[p]) - ffe_centroid(ffe_start[p]);
    b.figure("phase_peak_" + tag, static_cast<double>(peak[p]), "codes");
    b.figure("phase_residual_rms_" + tag, residual, "codes");
    b.figure("centroid_shift_" + tag, shift, "taps");
    b.check(peak[p] <= 128, tag + " phase word moved " + std::to_string(peak[p]) + " codes, bound 128");
    b.check(residual <= 0.25 * wander, tag + " sampling phase does not follow the wander");
    b.check(std::fabs(shift) <= 0.25, tag + " FFE centroid moved " + std::to_string(shift) + " taps, bound 0.25");
  }
}

// ============================================================================
// Timing loop closed during adaptation
// ============================================================================

// The loop is enabled before QUIET, and with the preset start the schedule
// releases it at the TDFE entry. TIM_STEP is programmed to the loop shifts
// that the Interface Specification gives for training with presets. The
// slicer SNR is held against the NumPy model run at the phase the loop
// settles on, interpolated in its table.
TB_TEST(adapt_timing) {
  const AdaptRef ref = load_adapt_ref(b);
  CaseFile c;
  const AdaptCaseRef& entry = link_case(b, ref, 30, k10G, c);
  b.in.master = true;
  AdaptRun run = reference_run(entry);
  run.ctrl = reg::kCtrlTim;
  run.tim_step = kTimStepAdapt;
  const AdaptOutcome o = link_up(b, c, load_preset(b, 30, k10G), run);

  // SNR against the table, at its nearest end for a phase outside it
  const auto& table = ref.phase_table;
  b.check(table.size() >= 2, "adaptive reference has no phase table");
  std::array<int64_t, kPairs> phase{};
  std::array<double, kPairs> target{};
  for (int p = 0; p < kPairs; ++p) {
    phase[p] = b.slot_phase(p, b.adc_vectors - 64);
    b.figure("phase_pair" + std::to_string(p), static_cast<double>(phase[p]), "codes");
    const int64_t at = std::clamp<int64_t>(phase[p], table.front().first, table.back().first);
    for (size_t i = 0; i + 1 < table.size(); ++i) {
      if (at < table[i].first || at > table[i + 1].first) continue;
      const double f = static_cast<double>(at - table[i].first) / (table[i + 1].first - table[i].first);
      target[p] = table[i].second[p] + f * (table[i + 1].second[p] - table[i].second[p]);
      break;
    }
  }
  report_snr(b, o.steady, target, false);
  for (int p = 0; p < kPairs; ++p)
    b.check(phase[p] >= table.front().first && phase[p] <= table.back().first,
            "pair " + std::to_string(p) + " settled at phase " + std::to_string(phase[p]) + ", outside the reference table");
  check_snr(b, o.steady, target);
}

}  // namespace tb
