// ============================================================================
// tb_tests_track.cpp : canceller tracking in DATA and slave-mode training
// ============================================================================

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstring>
#include <string>
#include <vector>

#include "dk_regs.h"
#include "tb_regmap.h"
#include "tb_tests.h"

namespace tb {

namespace {

// ============================================================================
// Canceller tracking helpers
// ============================================================================

constexpr uint32_t kTrackCtrl     = DK_ADAPT_CTRL_ECHO_EN | DK_ADAPT_CTRL_NEXT_EN | DK_ADAPT_CTRL_SCHED_EN;
constexpr uint32_t kResetCancD    = (DK_RST_CANC_STEP & DK_CANC_STEP_D_MASK) >> DK_CANC_STEP_D_SHIFT;
constexpr int64_t  kWindow        = 4096;    // symbols per pair in one SNR window
constexpr int      kBeforeWindows = 4;
constexpr int      kHoldWindows   = 4;
constexpr double   kStepDb        = 1.0;
constexpr double   kDriftDb       = -1.0;
constexpr double   kRateStepDb    = 0.5;
constexpr double   kRateTolerance = 0.25;
constexpr double   kStepLimit     = 12.0;    // time constants to the return
constexpr double   kDriftRamp     = 4.0;
constexpr double   kDriftLimit    = 10.0;

// DATA tracking time constants of the Interface Specification, section 12.4,
// in symbols, at CANC_D 10 and 13
double time_constant(int rate) {
  const bool fine = kResetCancD == 13;
  switch (rate) {
    case k10G: return fine ? 620000.0 : 80000.0;
    case k5G: return fine ? 880000.0 : 110000.0;
    default: return fine ? (kApBuild ? 1150000.0 : 1400000.0) : 130000.0;
  }
}

int64_t window_strobes() { return kWindow / kLanes; }

// slicer SNR of the DATA vectors recorded since the last call
std::array<double, kPairs> window_snr(Bench& b) {
  std::array<double, kPairs> acc{};
  int64_t count = 0;
  for (const RxRecord& r : b.rx) {
    if (r.slot < 0 || r.mode != kData) continue;
    ++count;
    for (int p = 0; p < kPairs; ++p)
      for (int l = 0; l < kLanes; ++l) acc[p] += std::pow(slice_data(r.soft[p][l]).error / 128.0, 2);
  }
  b.rx.clear();
  b.check(count * kLanes > kWindow / 2, "too few DATA vectors in an SNR window");
  std::array<double, kPairs> snr{};
  for (int p = 0; p < kPairs; ++p) snr[p] = slicer_snr_db(acc[p] / static_cast<double>(count * kLanes));
  return snr;
}

std::array<double, kPairs> run_windows(Bench& b, int windows) {
  b.rx.clear();
  b.run_strobes(static_cast<uint64_t>(window_strobes() * windows));
  return window_snr(b);
}

// Canceller filter bits in ADC LSB per DAC code step
struct CancTaps {
  std::array<std::vector<double>, kPairs> echo;
  std::array<std::array<std::vector<double>, 3>, kPairs> next;
};

double filter_bits(uint32_t word) { return static_cast<double>(static_cast<int32_t>(word << 6) >> 14) / 65536.0; }

// Adaptation stops while the taps are read, so the set is from one instant
CancTaps read_cancellers(Bench& b) {
  const int echo_taps = kApBuild ? 128 : 256;
  const int next_taps = kApBuild ? 32 : 64;
  const uint32_t ctrl = b.read(DK_REG_ADAPT_CTRL);
  b.write(DK_REG_ADAPT_CTRL, ctrl & ~(DK_ADAPT_CTRL_ECHO_EN | DK_ADAPT_CTRL_NEXT_EN));
  b.run(64);
  CancTaps t;
  for (int p = 0; p < kPairs; ++p) {
    for (int k = 0; k < echo_taps; ++k) t.echo[p].push_back(filter_bits(b.coef_read(reg::echo_word(p, k))));
    for (int j = 0; j < 3; ++j)
      for (int k = 0; k < next_taps; ++k) t.next[p][j].push_back(filter_bits(b.coef_read(reg::next_word(p, j, k))));
  }
  b.write(DK_REG_ADAPT_CTRL, ctrl);
  return t;
}

// squared difference of window taps and the response at phase code 0, plus
// the response outside the window; the echo of lag m sits on tap m + 6
double mismatch(const Response& r, int osr, const std::vector<double>& taps, double gain) {
  if (r.empty()) return 0.0;
  const int first = static_cast<int>(std::floor(r.t0)) - 1;
  const int last = static_cast<int>(std::ceil(r.t0 + static_cast<double>(r.h.size() - 1) / osr)) + 1;
  double sum = 0.0;
  for (int k = 0; k < static_cast<int>(taps.size()); ++k) {
    const double d = taps[k] - gain * response_at(r, osr, k - 6);
    sum += d * d;
  }
  for (int m = first; m <= last; ++m)
    if (m + 6 < 0 || m + 6 >= static_cast<int>(taps.size())) sum += std::pow(gain * response_at(r, osr, m), 2);
  return sum;
}

double power(const Response& r, int osr, double gain) {
  const int first = static_cast<int>(std::floor(r.t0)) - 1;
  const int last = static_cast<int>(std::ceil(r.t0 + static_cast<double>(r.h.size() - 1) / osr)) + 1;
  double sum = 0.0;
  for (int m = first; m <= last; ++m) sum += std::pow(gain * response_at(r, osr, m), 2);
  return sum;
}

// echo and NEXT residual below the echo for white transmit codes, echo scaled by gain
std::array<double, kPairs> residual_db(Bench& b, const CancTaps& t, double gain) {
  std::array<double, kPairs> out{};
  const Channel& ch = b.channel;
  for (int p = 0; p < kPairs; ++p) {
    double residual = mismatch(ch.echo[p], ch.osr, t.echo[p], gain);
    int slot = 0;
    for (int q = 0; q < kPairs; ++q) {
      if (q == p) continue;
      residual += mismatch(ch.next[p][q], ch.osr, t.next[p][slot], 1.0);
      ++slot;
    }
    out[p] = 10.0 * std::log10(power(ch.echo[p], ch.osr, gain) / std::max(residual, 1e-30));
  }
  return out;
}

void pair_figures(Bench& b, const std::string& key, const std::array<double, kPairs>& values, const char* unit) {
  for (int p = 0; p < kPairs; ++p) b.figure(key + "_pair" + std::to_string(p), values[p], unit);
}

// DATA link on the 30 m case with its fixed coefficients and precoders, the
// cancellers adapting in DTRK at the reset step shift
CaseFile track_link(Bench& b, int rate, double time_constants) {
  const CaseFile c = load_case(b, 30, rate);

  // the run is bounded in time constants, so the cycle watchdog follows it
  const double symbols = time_constants * time_constant(rate) + 64.0 * kWindow;
  const uint64_t cycles = static_cast<uint64_t>(2.0 * symbols / kLanes * strobe_period(rate)) + 400000;
  b.options.max_cycles = std::max(b.options.max_cycles, cycles);
  bring_up(b, rate);
  use_channel(b, c, false);
  b.coef_load_case(c, kApBuild);
  const uint32_t canc_d = (b.read(DK_REG_CANC_STEP_LIVE) & DK_CANC_STEP_D_MASK) >> DK_CANC_STEP_D_SHIFT;
  b.figure("canc_d", canc_d, "");
  b.check(canc_d == kResetCancD, "CANC_D reads " + std::to_string(canc_d) + " out of reset, expected " + std::to_string(kResetCancD));
  b.check(kResetCancD == 10 || kResetCancD == 13, "no tracking time constant for the reset CANC_D " + std::to_string(kResetCancD));
  b.write(DK_REG_ADAPT_CTRL, kTrackCtrl);
  enter_data(b, c, true);
  run_windows(b, 2);
  b.check((b.read(DK_REG_SUPER_STATUS) & DK_SUPER_STATUS_PHASE_MASK) == DK_PHASE_DTRK, "schedule not in DTRK in DATA");
  return c;
}

struct Before {
  std::array<double, kPairs> snr{};
  CancTaps taps;
};

Before measure_before(Bench& b, double gain_after) {
  Before m;
  m.snr = run_windows(b, kBeforeWindows);
  m.taps = read_cancellers(b);
  pair_figures(b, "snr_before", m.snr, "dB");
  const auto resid = residual_db(b, m.taps, 1.0);
  pair_figures(b, "residual_before", resid, "dB");
  pair_figures(b, "residual_changed", residual_db(b, m.taps, gain_after), "dB");
  for (int p = 0; p < kPairs; ++p)
    b.check(resid[p] >= 45.0, "pair " + std::to_string(p) + " residual " + std::to_string(resid[p]) + " dB before the change, below 45 dB");
  return m;
}

bool within(const std::array<double, kPairs>& snr, const Before& before) {
  for (int p = 0; p < kPairs; ++p)
    if (snr[p] < before.snr[p] - 0.5) return false;
  return true;
}

// The return is the first window boundary after which the residual is 45 dB
// below the echo and the SNR of the next four windows is within 0.5 dB of
// its value before the change on every pair. The taps are read with
// adaptation stopped once a window's SNR is back, every eighth window at
// most, so the reads add nothing to the symbols counted.
void await_return(Bench& b, const Before& before, double gain, int64_t limit) {
  int64_t symbols = 0;
  int64_t snr_back = -1;
  int64_t next_read = 0;
  std::array<double, kPairs> worst{};
  std::array<double, kPairs> resid{};
  std::array<double, kPairs> hold{};
  worst.fill(1e9);
  bool back = false;
  while (!back && symbols < limit) {
    const auto snr = run_windows(b, 1);
    symbols += kWindow;
    for (int p = 0; p < kPairs; ++p) worst[p] = std::min(worst[p], snr[p]);
    if (!within(snr, before)) continue;
    if (snr_back < 0) snr_back = symbols;
    if (symbols < next_read) continue;
    resid = residual_db(b, read_cancellers(b), gain);
    next_read = symbols + 8 * kWindow;
    if (*std::min_element(resid.begin(), resid.end()) < 45.0) continue;
    hold = run_windows(b, kHoldWindows);
    back = within(hold, before);
    if (!back) symbols += kHoldWindows * kWindow;
  }
  const double tau = time_constant(b.rate());
  pair_figures(b, "snr_worst_after", worst, "dB");
  pair_figures(b, "residual_at_return", resid, "dB");
  pair_figures(b, "snr_after", hold, "dB");
  b.figure("snr_return_symbols", static_cast<double>(snr_back), "symbols");
  b.figure("return_symbols", static_cast<double>(symbols), "symbols");
  b.figure("return_time_constants", static_cast<double>(symbols) / tau, "");
  b.check(back, "no return to 45 dB residual and 0.5 dB SNR within " + std::to_string(limit) + " symbols (" +
                    std::to_string(static_cast<int>(limit / tau)) + " time constants)");
}

// ============================================================================
// Echo gain step and drift in DATA
// ============================================================================

// The hybrid echo of every pair grows by 1 dB at once. The cancellers start
// from the case words, which cancel the echo before the step.
void track_step(Bench& b, int rate) {
  track_link(b, rate, kStepLimit);
  const double gain = std::pow(10.0, kStepDb / 20.0);
  const Before before = measure_before(b, gain);

  AfeConfig& cfg = b.afe->config();
  cfg.echo_step = kStepDb;
  cfg.echo_step_at = b.afe->symbols(0);
  await_return(b, before, gain, static_cast<int64_t>(kStepLimit * time_constant(rate)));
}

// The echo gain falls by 1 dB over four time constants and then holds. The
// return is counted from the end of the ramp.
void track_drift(Bench& b, int rate) {
  track_link(b, rate, kDriftRamp + kDriftLimit);
  const double gain = std::pow(10.0, kDriftDb / 20.0);
  const Before before = measure_before(b, gain);

  const double ramp = kDriftRamp * time_constant(rate);
  AfeConfig& cfg = b.afe->config();
  cfg.echo_drift = kDriftDb / ramp;
  cfg.echo_drift_start = b.afe->symbols(0);
  cfg.echo_drift_limit = std::fabs(kDriftDb);
  std::array<double, kPairs> worst{};
  worst.fill(1e9);
  for (int64_t symbols = 0; symbols < static_cast<int64_t>(ramp); symbols += kWindow) {
    const auto snr = run_windows(b, 1);
    for (int p = 0; p < kPairs; ++p) worst[p] = std::min(worst[p], snr[p]);
  }
  pair_figures(b, "snr_worst_drift", worst, "dB");
  await_return(b, before, gain, static_cast<int64_t>(kDriftLimit * time_constant(rate)));
}

// ============================================================================
// Slave-mode training helpers
// ============================================================================

constexpr uint32_t kPresetEn         = 1u << 4;    // ADAPT_CTRL.PRESET_EN
constexpr uint32_t kFfePc            = 1u << 5;    // ADAPT_CTRL.FFE_PC
constexpr uint16_t kGuardFailCnt     = 0x0E4;
constexpr uint16_t kRestartCnt       = 0x0E8;
constexpr uint32_t kTrainCtrl        = DK_ADAPT_CTRL_ECHO_EN | DK_ADAPT_CTRL_NEXT_EN | DK_ADAPT_CTRL_FFE_EN |
                                       DK_ADAPT_CTRL_DFE_EN | DK_ADAPT_CTRL_SCHED_EN | kPresetEn;
constexpr uint32_t kTimStepSlave     = (2u << 16) | (8u << 8) | 2u;    // KO 2, KI 8, KP 2
constexpr uint32_t kTimStepBudget    = (14u << 16) | (8u << 8) | 2u;   // KO 14, KI 8, KP 2
constexpr double   kPpm              = 20.0;                           // Interface Specification, section 13.2
constexpr double   kBudgetPpm        = 10.0;
constexpr double   kBudgetCodes      = 12.0;
constexpr double   kDriftPpm         = 0.1;
constexpr int64_t  kPoll             = 1024;

uint32_t ffe_preset_word(int p, int k) { return 0x400u * p + 0x1E0 + k; }
uint32_t dfe_preset_word(int p, int k) { return 0x400u * p + 0x340 + k; }

struct Preset {
  bool pc = false;
  std::vector<std::pair<uint32_t, uint32_t>> words;
};

// preset block of the case from the preset file
Preset load_preset(Bench& b, int length, int rate) {
  const std::string path = b.options.case_dir + "/presets.txt";
  FILE* file = std::fopen(path.c_str(), "r");
  if (!file) b.fail("cannot open " + path);
  const std::string build = kApBuild ? "ap" : "full";
  Preset preset;
  bool inside = false;
  bool found = false;
  char line[4096];
  while (std::fgets(line, sizeof line, file)) {
    std::vector<std::string> field;
    for (char* token = std::strtok(line, " \t\r\n"); token; token = std::strtok(nullptr, " \t\r\n")) field.emplace_back(token);
    if (field.empty() || field[0][0] == '#') continue;
    if (field[0] == "preset") {
      // the one-symbol-late sets carry "late" before "pc"
      const bool plain = field.size() == 6 && field[4] == "pc";
      inside = plain && std::stoi(field[1]) == length && field[2] == rate_name(rate) && field[3] == build;
      if (inside) {
        found = true;
        preset.pc = field[5] == "1";
      }
      continue;
    }
    if (!inside) continue;
    const bool ffe = field[0] == "ffe";
    if (!ffe && field[0] != "dfe") {
      std::fclose(file);
      b.fail(path + ": unknown item '" + field[0] + "'");
    }
    const int pair = std::stoi(field[1]);
    const size_t count = ffe ? 24 : 48;
    if (field.size() != count + 2 || pair < 0 || pair >= kPairs) {
      std::fclose(file);
      b.fail(path + ": malformed " + field[0] + " line for pair " + field[1]);
    }
    for (size_t i = 0; i < count; ++i) {
      const uint32_t value = static_cast<uint32_t>(std::stoul(field[i + 2], nullptr, 16));
      const int k = static_cast<int>(i);
      preset.words.emplace_back(ffe ? ffe_preset_word(pair, k) : dfe_preset_word(pair, k + 1), value);
    }
  }
  std::fclose(file);
  if (!found) b.fail(path + " has no preset for " + std::to_string(length) + " m " + rate_name(rate) + " " + build);
  b.check(preset.words.size() == static_cast<size_t>(kPairs * 72), path + ": incomplete preset block");
  return preset;
}

// sampling phase of the partner's signal against the channel's own, in codes
double far_phase(Bench& b, int pair, int64_t slot) {
  return static_cast<double>(b.slot_phase(pair, slot)) + b.afe->freq_ramp(slot * kLanes) + b.afe->config().far_offset;
}

// The phase error is taken against the phase the loop settles on at the end
// of DATA, where the tolerated offset is measured, not against the channel's
// own phase, because each pair's detector has its own lock point.
std::array<double, kPairs> largest_phase_error(Bench& b, int64_t from, int64_t to, const std::array<double, kPairs>& lock) {
  std::array<double, kPairs> worst{};
  for (int p = 0; p < kPairs; ++p)
    for (int64_t s = from; s < to; ++s) worst[p] = std::max(worst[p], std::fabs(far_phase(b, p, s) - lock[p]));
  return worst;
}

std::array<double, kPairs> lock_phase(Bench& b, int64_t from, int64_t to) {
  std::array<double, kPairs> mean{};
  for (int p = 0; p < kPairs; ++p) {
    for (int64_t s = from; s < to; ++s) mean[p] += far_phase(b, p, s);
    mean[p] /= static_cast<double>(std::max<int64_t>(1, to - from));
  }
  return mean;
}

int64_t count_errors(Bench& b, const CaseFile& c, int64_t first_slot, int64_t& checked) {
  int64_t errors = 0;
  checked = 0;
  const int64_t start = b.partner.data_start();
  for (const RxRecord& r : b.rx) {
    if (r.slot < first_slot || r.mode != kData) continue;
    for (int p = 0; p < kPairs; ++p)
      for (int l = 0; l < kLanes; ++l) {
        const int64_t n = r.slot * kLanes + l - c.delay[p];
        if (n < start || n >= b.partner.count(p)) continue;
        ++checked;
        if (r.dec[p][l] != b.partner.index(p, n)) ++errors;
      }
  }
  return errors;
}

// Phase offset of the partner's signal that the trained link takes with the
// loop and every update stopped: the largest offset of a ladder at which, in
// both directions, every pair's slicer MSE stays below MSE_TARGET (section
// 5.7) with no symbol error
double tolerated_offset(Bench& b, const CaseFile& c) {
  b.write(DK_REG_ADAPT_CTRL, DK_ADAPT_CTRL_SCHED_EN | kPresetEn);
  b.write(reg::kCtrl, 0);
  const double target = static_cast<double>(b.read(reg::kMseTarget) & 0xFFFFFF) / 16384.0;
  AfeConfig& cfg = b.afe->config();
  cfg.freq_limit = std::fabs(b.afe->freq_ramp(b.afe->symbols(0)));
  b.run_strobes(64);
  pair_figures(b, "snr_frozen", run_windows(b, 1), "dB");
  double tolerated = 0.0;
  for (const double offset : {8.0, 16.0, 32.0, 48.0, 64.0, 96.0, 128.0, 192.0, 256.0}) {
    bool within = true;
    for (const double sign : {1.0, -1.0}) {
      cfg.far_offset = sign * offset;
      b.run_strobes(64);
      b.rx.clear();
      const int64_t first = b.adc_vectors;
      b.run_strobes(static_cast<uint64_t>(window_strobes()));
      int64_t checked = 0;
      within = within && count_errors(b, c, first, checked) == 0;
      const auto snr = window_snr(b);
      for (int p = 0; p < kPairs; ++p) within = within && 85.0 / std::pow(10.0, snr[p] / 10.0) < target;
    }
    if (!within) break;
    tolerated = offset;
  }
  cfg.far_offset = 0.0;
  b.figure("phase_tolerated", tolerated, "codes");
  return tolerated;
}

// ============================================================================
// Training as a timing slave with a residual frequency error
// ============================================================================

// The block trains from reset through the schedule with the preset start,
// the timing loop enabled in slave mode, and the partner's signal drifting
// at the tolerated residual frequency error from the first TRAIN strobe.
// Echo and NEXT carry no frequency error. TRAIN ends a little after the
// export, and DATA is kept short, so that the phase accumulated by the loop
// stays inside the timing-loss limit at the reset TIM_LIMIT.
struct SlaveCase {
  int length = 30;
  double ppm = kPpm;
  double limit = 0.0;  // codes, 0 for a lasting error
  uint32_t tim_step = kTimStepSlave;
};

void slave_train(Bench& b, int rate, double sign, const SlaveCase& slave = SlaveCase{}) {
  const int length = slave.length;
  const CaseFile c = load_case(b, length, rate);
  bring_up(b, rate);
  use_channel(b, c, false);
  const Preset preset = load_preset(b, length, rate);
  b.coef_load(preset.words);
  b.in.master = false;

  b.write(reg::kTimStep, slave.tim_step);
  b.write(reg::kCommit, 1);
  b.run(8);
  b.expect_read(reg::kTimStepLive, slave.tim_step, "TIM_STEP_LIVE after the commit");
  b.write(reg::kCtrl, reg::kCtrlTim);
  b.write(DK_REG_ADAPT_CTRL, kTrainCtrl | (preset.pc ? kFfePc : 0));

  b.load_taps(c.thp);
  b.load_wait();
  b.tx_live_taps = c.thp;
  b.tx_check = true;

  // QUIET at the reset timers
  const int64_t scale = kApBuild ? 2 : 1;
  b.partner.set_mode(PartnerMode::kSilent);
  b.set_mode(kQuiet);
  b.run_strobes(static_cast<uint64_t>(30000 * scale));
  b.check((b.read(DK_REG_SUPER_STATUS) & DK_SUPER_STATUS_PHASE_MASK) == DK_PHASE_QCAN, "schedule not in QCAN at the end of QUIET");

  // TRAIN, the partner's signal drifting from the first strobe
  AfeConfig& cfg = b.afe->config();
  cfg.freq_far_only = true;
  cfg.freq_error = sign * slave.ppm * 1e-6 * 1024.0;
  cfg.freq_start = b.afe->symbols(0);
  cfg.freq_limit = slave.limit;
  b.figure("freq_error", sign * slave.ppm, "ppm");
  if (slave.limit > 0.0) b.figure("freq_limit", slave.limit, "codes");
  b.partner.set_mode(PartnerMode::kPam2);
  b.set_mode(kTrain);
  const int64_t train_first = b.adc_vectors;
  const int64_t train_limit = 65536 * scale;
  int64_t export_vector = -1;
  while (b.adc_vectors - train_first < train_limit) {
    b.run_strobes(kPoll);
    b.rx.clear();
    if (b.read(DK_REG_SUPER_STATUS) & DK_SUPER_STATUS_DONE) {
      export_vector = b.adc_vectors - train_first;
      break;
    }
  }
  b.run_strobes(256);
  const int64_t train_last = b.adc_vectors - 64;
  std::array<double, kPairs> start{};
  for (int p = 0; p < kPairs; ++p) start[p] = far_phase(b, p, train_first);
  pair_figures(b, "phase_move_train", largest_phase_error(b, train_first, train_last, start), "codes");
  b.figure("export_vector", static_cast<double>(export_vector), "vectors");
  b.figure("restarts", read_counter(b, kRestartCnt), "");
  b.figure("guard_failures", read_counter(b, kGuardFailCnt), "");
  for (int p = 0; p < kPairs; ++p) b.figure("mse_train_pair" + std::to_string(p), b.read(reg::pair_base(p) + reg::kMse) & 0xFFFFFF, "2^-14 level^2");
  b.check(export_vector >= 0, "no export within " + std::to_string(train_limit) + " TRAIN vectors");
  b.check(!(b.read(DK_REG_SUPER_STATUS) & DK_SUPER_STATUS_ABORTED), "export aborted in TRAIN");
  b.check(b.exports.complete(), "partner saw no complete export set");

  // DATA with the exported set
  b.rx.clear();
  b.set_mode(kData);
  b.partner.set_mode(PartnerMode::kData);
  const int64_t data_first = b.adc_vectors;
  const int64_t data_vectors = 6144 * scale;
  b.run_strobes(static_cast<uint64_t>(data_vectors));
  b.check((b.read(DK_REG_SUPER_STATUS) & DK_SUPER_STATUS_PHASE_MASK) == DK_PHASE_DTRK, "schedule not in DTRK in DATA");
  int64_t checked = 0;
  const int64_t errors = count_errors(b, c, data_first + data_vectors / 4, checked);
  const int64_t data_last = b.adc_vectors - 64;
  const auto lock = lock_phase(b, data_last - 1024, data_last);
  const auto train_worst = largest_phase_error(b, train_first, train_last, lock);
  const auto data_worst = largest_phase_error(b, data_first, data_last, lock);
  pair_figures(b, "phase_lock", lock, "codes");
  pair_figures(b, "phase_error_train", train_worst, "codes");
  pair_figures(b, "phase_error_data", data_worst, "codes");
  b.figure("symbols_checked", static_cast<double>(checked), "");
  b.figure("symbol_errors", static_cast<double>(errors), "");
  b.figure("phase_accumulated", b.afe->freq_ramp(b.afe->symbols(0)), "codes");
  b.check(checked > data_vectors * kLanes, "too few DATA decisions checked");
  b.check(errors == 0, std::to_string(errors) + " symbol errors in DATA on a noise-free channel");
  for (int p = 0; p < kPairs; ++p) {
    const uint32_t losses = read_counter(b, reg::pair_base(p) + reg::kTlossCnt);
    b.check(losses == 0, "pair " + std::to_string(p) + " counted " + std::to_string(losses) + " timing losses");
  }

  const double tolerated = tolerated_offset(b, c);
  for (int p = 0; p < kPairs; ++p) {
    char text[200];
    std::snprintf(text, sizeof text, "pair %d phase error %.0f codes in TRAIN, tolerated %.0f codes", p, train_worst[p], tolerated);
    b.check(train_worst[p] <= tolerated, text);
    std::snprintf(text, sizeof text, "pair %d phase error %.0f codes in DATA, tolerated %.0f codes", p, data_worst[p], tolerated);
    b.check(data_worst[p] <= tolerated, text);
  }
}

// A small step of the echo gain leaves a residual far below one level at the
// slicer, so the echo taps move back along the step at the rate of the
// specification. The part of the step still left after half a time
// constant, projected on the taps before the step, gives the time constant.
void track_rate(Bench& b, int rate) {
  const double span = 0.5;
  track_link(b, rate, span);
  const double tau = time_constant(rate);
  const double gain = std::pow(10.0, kRateStepDb / 20.0);
  const CancTaps start = read_cancellers(b);

  AfeConfig& cfg = b.afe->config();
  cfg.echo_step = kRateStepDb;
  cfg.echo_step_at = b.afe->symbols(0);
  const int64_t windows = static_cast<int64_t>(std::ceil(span * tau / kWindow));
  run_windows(b, static_cast<int>(windows));
  const CancTaps end = read_cancellers(b);

  const double symbols = static_cast<double>(windows * kWindow);
  b.figure("span_symbols", symbols, "symbols");
  for (int p = 0; p < kPairs; ++p) {
    double moved = 0.0;
    double norm = 0.0;
    for (size_t k = 0; k < start.echo[p].size(); ++k) {
      moved += (end.echo[p][k] - gain * start.echo[p][k]) * start.echo[p][k];
      norm += (1.0 - gain) * start.echo[p][k] * start.echo[p][k];
    }
    const double remaining = moved / norm;
    const double measured = remaining > 0.0 && remaining < 1.0 ? -symbols / std::log(remaining) : 0.0;
    const std::string tag = "pair" + std::to_string(p);
    b.figure("remaining_" + tag, remaining, "");
    b.figure("time_constant_" + tag, measured, "symbols");
    char text[200];
    std::snprintf(text, sizeof text, "pair %d time constant %.0f symbols (%.3f of the step left), specification %.0f", p, measured,
                  remaining, tau);
    b.check(std::fabs(measured / tau - 1.0) <= kRateTolerance, text);
  }
}

}  // namespace

TB_TEST(canc_track_rate_10g) { track_rate(b, k10G); }
TB_TEST(canc_track_rate_5g) { track_rate(b, k5G); }
TB_TEST(canc_track_rate_2g5) { track_rate(b, k2G5); }

TB_TEST(train_slave_freq_10g) { slave_train(b, k10G, 1.0); }
TB_TEST(train_slave_freq_2g5) { slave_train(b, k2G5, -1.0); }

// residual error inside the budget of section 13.2
TB_TEST(train_slave_budget_10g) { slave_train(b, k10G, 1.0, {30, kBudgetPpm, kBudgetCodes, kTimStepBudget}); }
TB_TEST(train_slave_budget_2g5) { slave_train(b, k2G5, -1.0, {100, kBudgetPpm, kBudgetCodes, kTimStepBudget}); }
TB_TEST(train_slave_drift_10g) { slave_train(b, k10G, 1.0, {30, kDriftPpm, 0.0, kTimStepBudget}); }
TB_TEST(train_slave_drift_2g5) { slave_train(b, k2G5, -1.0, {100, kDriftPpm, 0.0, kTimStepBudget}); }

TB_TEST(canc_track_step_10g) { track_step(b, k10G); }
TB_TEST(canc_track_step_5g) { track_step(b, k5G); }
TB_TEST(canc_track_step_2g5) { track_step(b, k2G5); }
TB_TEST(canc_track_drift_10g) { track_drift(b, k10G); }
TB_TEST(canc_track_drift_5g) { track_drift(b, k5G); }
TB_TEST(canc_track_drift_2g5) { track_drift(b, k2G5); }

}  // namespace tb
