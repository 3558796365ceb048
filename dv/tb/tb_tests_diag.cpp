// ============================================================================
// tb_tests_diag.cpp : cable diagnostic measurements on faulted channels
// ============================================================================

#include <algorithm>
#include <cmath>
#include <cstdio>

#include "dk_regs.h"
#include "tb_regmap.h"
#include "tb_tests.h"

namespace tb {
namespace {

// ============================================================================
// Classes and settings
// ============================================================================

enum DiagClass { kNone = 0, kNoReflection = 1, kOpen = 2, kShort = 3, kHigh = 4, kLow = 5, kAborted = 6 };

const char* class_name(int code) {
  static const char* names[] = {"none", "no reflection", "open", "short", "high impedance", "low impedance",
                                "aborted", "code 7"};
  return names[code & 7];
}

int class_of(const std::string& label) {
  if (label == "open") return kOpen;
  if (label == "short") return kShort;
  if (label == "high") return kHigh;
  return kLow;
}

uint32_t mismatch_of(const reg::DiagSetting& set, int segment) { return set.th[segment] & 0xFFFF; }
uint32_t fault_of(const reg::DiagSetting& set, int segment) { return set.th[segment] >> 16; }

constexpr int kEchoTaps = kApBuild ? 128 : 256;

double metres_per_tap(int rate) {
  const double symbol = rate == k10G ? 1.25e-9 : (rate == k5G ? 2.5e-9 : 5.0e-9);
  return 0.68 * 299792458.0 * symbol / 2.0;
}

// ============================================================================
// Results
// ============================================================================

struct DiagResult {
  int code = 0;
  bool cut = false;
  bool tail = false;
  int tap = 0;
  int hybrid_tap = 0;
  int dist_cm = 0;
  int32_t peak = 0;
  int32_t hybrid = 0;
  uint32_t ga = 0;
};

int32_t sign18(uint32_t word) {
  const int32_t v = static_cast<int32_t>(word & 0x3FFFF);
  return v >= (1 << 17) ? v - (1 << 18) : v;
}

DiagResult read_result(Bench& b, int p) {
  DiagResult r;
  const uint32_t word = b.read(reg::diag_result_base(p) + reg::kDiagResult);
  r.code = static_cast<int>(word & 7);
  r.cut = (word >> 4) & 1;
  r.tail = (word >> 5) & 1;
  r.tap = static_cast<int>((word >> 8) & 0xFF);
  r.hybrid_tap = static_cast<int>((word >> 16) & 0xFF);
  r.dist_cm = static_cast<int>(b.read(reg::diag_result_base(p) + reg::kDiagDist) & 0xFFFF);
  const uint32_t peak = b.read(reg::diag_result_base(p) + reg::kDiagPeak);
  const uint32_t hybrid = b.read(reg::diag_result_base(p) + reg::kDiagHyb);
  r.peak = sign18(peak);
  r.hybrid = sign18(hybrid);
  b.check(static_cast<int32_t>(peak) == r.peak, "DIAG_PEAK of pair " + std::to_string(p) + " not sign-extended");
  b.check(static_cast<int32_t>(hybrid) == r.hybrid, "DIAG_HYB of pair " + std::to_string(p) + " not sign-extended");
  r.ga = b.read(reg::diag_result_base(p) + reg::kDiagGa) & 0xFFFFFF;
  return r;
}

std::array<DiagResult, kPairs> run_scan(Bench& b, uint32_t mask) {
  b.write(reg::kIrqStatus, reg::kIrqDiagDone);
  b.check(!(b.read(reg::kIrqStatus) & reg::kIrqDiagDone), "DIAG_DONE not cleared before the start");
  b.write(reg::kDiagCtrl, reg::kDiagStart | reg::diag_pairs(mask));
  const uint64_t start = b.cycle;
  while (!(b.read(reg::kIrqStatus) & reg::kIrqDiagDone)) {
    b.check(b.cycle - start < 40000, "no DIAG_DONE within 40,000 cycles of the start");
    b.run(16);
  }
  b.figure("scan_cycles", static_cast<double>(b.cycle - start), "cycles");
  const uint32_t status = b.read(reg::kDiagStatus);
  b.check(!(status & reg::kDiagBusy), "DIAG_STATUS.BUSY set after DIAG_DONE");
  b.check(!(status & reg::kDiagAborted), "DIAG_STATUS.ABORTED set after a scan without an abort cause");
  std::array<DiagResult, kPairs> out{};
  for (int p = 0; p < kPairs; ++p) out[p] = read_result(b, p);
  return out;
}

void check_reset_settings(Bench& b, int rate) {
  const reg::DiagSetting set = reg::diag_reset(rate);
  const uint16_t base = reg::diag_set_base(rate);
  const std::string name = rate_name(rate);
  b.expect_read(base + reg::kDiagWindow, set.window, "DIAG_WINDOW reset value at " + name);
  b.expect_read(base + reg::kDiagScale, set.scale, "DIAG_SCALE reset value at " + name);
  for (int s = 0; s < 8; ++s)
    b.expect_read(base + reg::kDiagTh0 + 4 * s, set.th[s], "DIAG_TH" + std::to_string(s) + " reset value at " + name);
}

// ============================================================================
// Reference scan of the taps
// ============================================================================

// The scan rule of the specification on taps read back over the window, with
// the reset settings. It only explains a result that differs from the true
// fault, so that a threshold can be told apart from an engine fault.
struct BenchScan {
  int code = kNoReflection;
  int tap = 0;
  int hybrid_tap = 0;
  double ratio = 0.0;    // largest |Fe| over the mismatch threshold
};

BenchScan bench_scan(Bench& b, int p, int rate, uint32_t ga) {
  const reg::DiagSetting set = reg::diag_reset(rate);
  std::vector<int32_t> taps(kEchoTaps);
  for (int k = 0; k < kEchoTaps; ++k) taps[k] = sign18(b.coef_read(reg::echo_word(p, k)) >> 8);

  const int first_window = static_cast<int>(set.window & 0x3F);
  const int last_window = std::max(first_window, static_cast<int>((set.window >> 8) & 0x3F));
  const int skip = static_cast<int>((set.window >> 16) & 0xFF);
  const int shift = static_cast<int>((set.scale >> 16) & 7);
  const uint64_t gain = ga >> 8;

  BenchScan s;
  s.hybrid_tap = first_window;
  for (int k = first_window; k <= last_window; ++k)
    if (std::abs(taps[k]) > std::abs(taps[s.hybrid_tap])) s.hybrid_tap = k;
  const int first = s.hybrid_tap + skip;
  int run_first = -1;
  int run_peak = -1;
  for (int k = first; k < kEchoTaps; ++k) {
    const int segment = std::min(7, (k - s.hybrid_tap) >> shift);
    const uint64_t mismatch = (mismatch_of(set, segment) * gain + 2048) >> 12;
    s.ratio = std::max(s.ratio, std::abs(taps[k]) / std::max<double>(1.0, static_cast<double>(mismatch)));
    if (static_cast<uint64_t>(std::abs(taps[k])) > mismatch) {
      if (run_first < 0) run_first = k;
      if (run_peak < 0 || std::abs(taps[k]) > std::abs(taps[run_peak])) run_peak = k;
    } else if (run_first >= 0) {
      break;
    }
  }
  if (run_peak < 0) return s;
  const int segment = std::min(7, (run_peak - s.hybrid_tap) >> shift);
  const uint64_t fault = (fault_of(set, segment) * gain + 2048) >> 12;
  const bool big = static_cast<uint64_t>(std::abs(taps[run_peak])) > fault;
  const bool negative = taps[run_peak] < 0;
  s.code = big ? (negative ? kShort : kOpen) : (negative ? kLow : kHigh);
  s.tap = run_peak;
  return s;
}

// ============================================================================
// Expected values from the channel
// ============================================================================

// The hybrid peak is the largest echo sample at delay k - 6 plus the pair's
// phase, within the rate's window.
int expected_hybrid_tap(Bench& b, int p, int rate, double phase) {
  const reg::DiagSetting set = reg::diag_reset(rate);
  const int first_window = static_cast<int>(set.window & 0x3F);
  const int last_window = static_cast<int>((set.window >> 8) & 0x3F);
  int best = first_window;
  double best_value = -1.0;
  for (int k = first_window; k <= last_window; ++k) {
    const double v = std::fabs(response_at(b.channel.echo[p], b.channel.osr, k - 6 + phase));
    if (v > best_value) {
      best_value = v;
      best = k;
    }
  }
  return best;
}

struct Expect {
  int code = kNoReflection;
  double metres = 0.0;
  bool cut = false;
  bool tail = false;
  int hybrid_tap = 8;
};

// A fault whose true position lies within one tap of the first scanned tap
// must carry TAIL, and one within two taps of the last echo tap CUT.
Expect expect_for(Bench& b, const CaseFile& c, int p, int rate, double phase) {
  Expect e;
  e.hybrid_tap = expected_hybrid_tap(b, p, rate, phase);
  for (const CaseFault& f : c.faults) {
    if (f.pair != p) continue;
    const int skip = static_cast<int>((reg::diag_reset(rate).window >> 16) & 0xFF);
    e.code = class_of(f.label);
    e.metres = f.metres;
    e.tail = f.round_trip <= skip + 1.0;
    e.cut = e.hybrid_tap + f.round_trip >= kEchoTaps - 3.0;
  }
  return e;
}

// Class exactly, the distance within one tap plus 3 % of the true distance.
// Returns every pair that differs, so that one pair does not hide another.
std::string check_results(Bench& b, const std::string& when, int rate, const std::array<Expect, kPairs>& expect,
                   const std::array<DiagResult, kPairs>& seen, const std::array<uint32_t, kPairs>& ga) {
  std::string failures;
  for (int p = 0; p < kPairs; ++p) {
    const Expect& e = expect[p];
    const DiagResult& r = seen[p];
    const std::string tag = when + "_pair" + std::to_string(p);
    b.figure(tag + "_class", r.code, "");

    std::vector<std::string> wrong;
    if (r.code != e.code) wrong.push_back(std::string("class ") + class_name(r.code) + ", expected " + class_name(e.code));
    if (r.ga != ga[p]) wrong.push_back("GA " + std::to_string(r.ga) + ", written " + std::to_string(ga[p]));
    if (std::abs(r.hybrid_tap - e.hybrid_tap) > 1)
      wrong.push_back("hybrid tap " + std::to_string(r.hybrid_tap) + ", expected " + std::to_string(e.hybrid_tap) + " +-1");
    if (e.code == kNoReflection) {
      if (r.tap != 0 || r.dist_cm != 0 || r.peak != 0 || r.cut || r.tail)
        wrong.push_back("TAP, DIST, PEAK and flags not 0 without a reflection");
    } else {
      const double error = r.dist_cm / 100.0 - e.metres;
      const double limit = metres_per_tap(rate) + 0.03 * e.metres;
      b.figure(tag + "_dist_error", error, "m");
      char text[160];
      std::snprintf(text, sizeof text, "distance %.2f m, true %.2f m, tolerance %.2f m", r.dist_cm / 100.0, e.metres, limit);
      if (std::fabs(error) > limit) wrong.push_back(text);
      if (r.cut != e.cut) wrong.push_back(std::string("CUT ") + (r.cut ? "set" : "clear"));
      if (r.tail != e.tail) wrong.push_back(std::string("TAIL ") + (r.tail ? "set" : "clear"));
    }
    if (wrong.empty()) continue;

    const BenchScan s = bench_scan(b, p, rate, ga[p]);
    char text[200];
    std::snprintf(text, sizeof text, " (scan rule on the read taps: %s at tap %d, hybrid tap %d, largest |Fe| %.2f x mismatch)",
                  class_name(s.code), s.tap, s.hybrid_tap, s.ratio);
    std::string line = when + " pair " + std::to_string(p) + ":";
    for (const std::string& w : wrong) line += " " + w + ";";
    b.note(line + text);
    failures += (failures.empty() ? "" : " | ") + line;
  }
  return failures;
}

// ============================================================================
// QUIET training
// ============================================================================

// QUIET runs HOLD and QSET at their reset lengths (320 strobes), then
// 48,000 symbols of QCAN at the reset CANC_Q (diag_quiet_settle_*).
constexpr int64_t kQcanSymbols = 48000;

struct Setup {
  const char* file;
  int rate;
  std::array<uint32_t, kPairs> ga;
  std::array<int, kPairs> skew;    // phase codes added per pair
};

constexpr std::array<uint32_t, kPairs> kUnitGain = {0x100000, 0x100000, 0x100000, 0x100000};
constexpr std::array<uint32_t, kPairs> kPairGain = {0x100000, 0x180000, 0x0C0000, 0x140000};
constexpr std::array<int, kPairs> kNoSkew = {0, 0, 0, 0};

CaseFile load_named(Bench& b, const std::string& name) {
  CaseFile c;
  std::string error;
  if (!c.load(b.options.case_dir + "/" + name + ".txt", error)) b.fail(error);
  return c;
}

// The AGC stays off, so each pair keeps the gain written here through the
// training and the scan.
void quiet_train(Bench& b, const CaseFile& c, const Setup& s, int64_t qcan_symbols = kQcanSymbols) {
  bring_up(b, s.rate);
  use_channel(b, c, true);
  b.afe->config().skew = s.skew;
  for (int p = 0; p < kPairs; ++p) b.coef_write(reg::agc_word(p), s.ga[p]);
  b.write(DK_REG_ADAPT_CTRL, DK_ADAPT_CTRL_ECHO_EN | DK_ADAPT_CTRL_NEXT_EN | DK_ADAPT_CTRL_SCHED_EN);

  b.partner.set_mode(PartnerMode::kSilent);
  b.set_mode(kQuiet);
  b.run_strobes(static_cast<uint64_t>(320 + qcan_symbols / kLanes));
  const uint32_t phase = b.read(DK_REG_SUPER_STATUS) & DK_SUPER_STATUS_PHASE_MASK;
  b.check(phase == DK_PHASE_QCAN, "schedule not in QCAN at the end of QUIET");
}

std::array<Expect, kPairs> expectations(Bench& b, const CaseFile& c, const Setup& s) {
  std::array<Expect, kPairs> e{};
  for (int p = 0; p < kPairs; ++p) e[p] = expect_for(b, c, p, s.rate, s.skew[p] / 1024.0);
  return e;
}

void quiet_scan(Bench& b, const Setup& s) {
  const CaseFile c = load_named(b, s.file);
  quiet_train(b, c, s);
  check_reset_settings(b, s.rate);
  const auto seen = run_scan(b, 0xF);
  const std::string failures = check_results(b, "quiet", s.rate, expectations(b, c, s), seen, s.ga);
  b.check(failures.empty(), failures);
}

// ============================================================================
// QUIET and DATA on the same faults
// ============================================================================

// QUIET trains at 2.25 times the gain of DATA, about what the partner's
// signal takes off the AGC on a 30 m cable. DATA starts from the case's own
// coefficients at unit gain and runs with the cancellers adapting, so the
// scan reads live taps with the partner sending.
void quiet_and_data(Bench& b, const char* file, int rate) {
  const CaseFile c = load_named(b, file);
  const std::array<uint32_t, kPairs> quiet_ga = {0x240000, 0x240000, 0x240000, 0x240000};
  const Setup s = {file, rate, quiet_ga, kNoSkew};
  quiet_train(b, c, s);
  const auto expect = expectations(b, c, s);
  const auto quiet = run_scan(b, 0xF);
  std::string failures = check_results(b, "quiet", rate, expect, quiet, quiet_ga);

  // the case's coefficients at unit gain, loaded with adaptation stopped
  b.write(DK_REG_ADAPT_CTRL, 0);
  for (int p = 0; p < kPairs; ++p) b.coef_write(reg::agc_word(p), kUnitGain[p]);
  b.coef_load_case(c, kApBuild);
  b.write(DK_REG_ADAPT_CTRL, DK_ADAPT_CTRL_ECHO_EN | DK_ADAPT_CTRL_NEXT_EN | DK_ADAPT_CTRL_SCHED_EN);
  enter_data(b, c, true);
  const int64_t first_slot = b.adc_vectors;
  b.run_strobes(static_cast<uint64_t>(8192 / kLanes));
  const uint32_t phase = b.read(DK_REG_SUPER_STATUS) & DK_SUPER_STATUS_PHASE_MASK;
  b.check(phase == DK_PHASE_DTRK, "schedule not in DTRK in DATA");
  const RxStats stats = analyze_data(b, c, first_slot, true);
  b.figure("data_symbol_errors", static_cast<double>(stats.errors), "");
  for (int p = 0; p < kPairs; ++p) b.figure("data_snr_pair" + std::to_string(p), stats.snr[p], "dB");
  b.check(stats.symbols > 0 && stats.errors == 0, std::to_string(stats.errors) + " symbol errors in DATA before the scan");

  const auto data = run_scan(b, 0xF);
  const std::string data_failures = check_results(b, "data", rate, expect, data, kUnitGain);
  if (!data_failures.empty()) failures += (failures.empty() ? "" : " | ") + data_failures;
  for (int p = 0; p < kPairs; ++p) {
    const double limit = metres_per_tap(rate) + 0.03 * expect[p].metres;
    if (quiet[p].code != data[p].code)
      failures += " | pair " + std::to_string(p) + " class " + class_name(quiet[p].code) + " in QUIET, " +
                  class_name(data[p].code) + " in DATA";
    else if (std::fabs(quiet[p].dist_cm - data[p].dist_cm) / 100.0 > limit)
      failures += " | pair " + std::to_string(p) + " distance moved from QUIET to DATA beyond the tolerance";
  }
  b.check(failures.empty(), failures);
}

// ============================================================================
// QUIET length
// ============================================================================

struct SettleError {
  double largest = 0.0;   // largest |error| at unit gain
  double ratio = 0.0;     // largest |error| over the mismatch threshold of its segment
  int pair = 0;
  int tap = 0;            // tap of the largest ratio
};

// Echo tap errors at unit gain against the channel, read with adaptation
// stopped. Taps before the first scanned tap are left out, because the scan
// never compares them with a threshold.
SettleError settle_error(Bench& b, const char* file, int rate, int64_t qcan_symbols) {
  const CaseFile c = load_named(b, file);
  const Setup s = {file, rate, kPairGain, kNoSkew};
  const reg::DiagSetting set = reg::diag_reset(rate);
  const int skip = static_cast<int>((set.window >> 16) & 0xFF);
  const int shift = static_cast<int>((set.scale >> 16) & 7);
  quiet_train(b, c, s, qcan_symbols);
  b.write(DK_REG_ADAPT_CTRL, 0);
  b.run(16);
  SettleError worst;
  for (int p = 0; p < kPairs; ++p) {
    const double gain = s.ga[p] / 1048576.0;
    const int origin = expected_hybrid_tap(b, p, rate, 0.0);
    for (int k = origin + skip; k < kEchoTaps; ++k) {
      const double seen = sign18(b.coef_read(reg::echo_word(p, k)) >> 8);
      const double ideal = response_at(b.channel.echo[p], b.channel.osr, k - 6) * 65536.0 * gain;
      const double error = std::fabs(seen - ideal) / gain;
      const double ratio = error / mismatch_of(set, std::min(7, (k - origin) >> shift));
      worst.largest = std::max(worst.largest, error);
      if (ratio > worst.ratio) worst = {worst.largest, ratio, p, k};
    }
  }
  return worst;
}

// The fault case b of the rate holds no reflection past the last tap. The
// QCAN length of the scan tests must leave every tap within 10 % of the
// rate's smallest mismatch threshold, the limit it was chosen by, and within
// 10 % of the mismatch threshold of its own segment, which is what the scan
// compares it with. 40,000 symbols is reported as the next shorter length.
void quiet_settle(Bench& b, int rate) {
  const std::string file = std::string("fault_") + rate_name(rate) + "_b" + (kApBuild ? "_ap" : "");
  const double limit = 0.10 * mismatch_of(reg::diag_reset(rate), 7);
  for (int64_t symbols : {int64_t{40000}, kQcanSymbols}) {
    const SettleError error = settle_error(b, file.c_str(), rate, symbols);
    const std::string tag = std::string("_") + rate_name(rate) + "_" + std::to_string(symbols);
    b.figure("tap_error" + tag, error.largest, "Fe");
    b.figure("tap_error_ratio" + tag, error.ratio, "");
    if (symbols == kQcanSymbols) {
      b.check(error.largest <= limit, std::string("echo tap error ") + std::to_string(error.largest) + " at " +
                                          rate_name(rate) + " after the QCAN of the scan tests, limit " +
                                          std::to_string(limit));
      b.check(error.ratio <= 0.10, "echo tap error at " + std::string(rate_name(rate)) + " after the QCAN of the scan tests " +
                                       std::to_string(error.ratio) + " of its mismatch threshold on pair " +
                                       std::to_string(error.pair) + " tap " + std::to_string(error.tap) + ", limit 0.10");
    }
  }
}

}  // namespace

// ============================================================================
// Tests
// ============================================================================

// faults spread over the reach, one fault per pair
TB_TEST(diag_10g_a) { quiet_scan(b, {"fault_10g_a", k10G, kPairGain, kNoSkew}); }
TB_TEST(diag_10g_b) { quiet_scan(b, {"fault_10g_b", k10G, kPairGain, kNoSkew}); }
TB_TEST(diag_5g_a) { quiet_scan(b, {"fault_5g_a", k5G, kPairGain, kNoSkew}); }
TB_TEST(diag_5g_b) { quiet_scan(b, {"fault_5g_b", k5G, kPairGain, kNoSkew}); }
TB_TEST(diag_2g5_a) { quiet_scan(b, {"fault_2g5_a", k2G5, kPairGain, kNoSkew}); }
TB_TEST(diag_5g_a_ap) { quiet_scan(b, {"fault_5g_a_ap", k5G, kPairGain, kNoSkew}); }
TB_TEST(diag_5g_b_ap) { quiet_scan(b, {"fault_5g_b_ap", k5G, kPairGain, kNoSkew}); }
TB_TEST(diag_2g5_a_ap) { quiet_scan(b, {"fault_2g5_a_ap", k2G5, kPairGain, kNoSkew}); }

// Pair 0 is sampled 2 symbols late and pair 3 1.7 symbols early. The hybrid
// peak of pair 0 moves from tap 8 to tap 10, so an origin that stayed at
// tap 8 would put its short at 4.1 m 1.02 m off, beyond the 0.63 m allowed.
constexpr std::array<int, kPairs> kPhaseSkew = {-2048, 0, 0, 1741};
TB_TEST(diag_2g5_b) { quiet_scan(b, {"fault_2g5_b", k2G5, kPairGain, kPhaseSkew}); }
TB_TEST(diag_2g5_b_ap) { quiet_scan(b, {"fault_2g5_b_ap", k2G5, kPairGain, kPhaseSkew}); }

// terminated channels
TB_TEST(diag_normal_30m_10g) { quiet_scan(b, {"ch_30m_10g", k10G, kUnitGain, kNoSkew}); }
TB_TEST(diag_normal_55m_5g) { quiet_scan(b, {"ch_55m_5g", k5G, kUnitGain, kNoSkew}); }
TB_TEST(diag_normal_100m_5g) { quiet_scan(b, {"ch_100m_5g", k5G, kUnitGain, kNoSkew}); }
TB_TEST(diag_normal_100m_2g5) { quiet_scan(b, {"ch_100m_2g5", k2G5, kUnitGain, kNoSkew}); }
TB_TEST(diag_normal_55m_2g5_ap) { quiet_scan(b, {"ch_55m_2g5", k2G5, kUnitGain, kNoSkew}); }
TB_TEST(diag_normal_100m_5g_ap) { quiet_scan(b, {"ch_100m_5g", k5G, kUnitGain, kNoSkew}); }

// QCAN length of the scan tests
TB_TEST(diag_quiet_settle_10g) { quiet_settle(b, k10G); }
TB_TEST(diag_quiet_settle_5g) { quiet_settle(b, k5G); }
TB_TEST(diag_quiet_settle_2g5) { quiet_settle(b, k2G5); }
TB_TEST(diag_quiet_settle_5g_ap) { quiet_settle(b, k5G); }
TB_TEST(diag_quiet_settle_2g5_ap) { quiet_settle(b, k2G5); }

// the same sections in QUIET and in DATA
TB_TEST(diag_live_10g) { quiet_and_data(b, "fault_10g_live", k10G); }
TB_TEST(diag_live_5g_ap) { quiet_and_data(b, "fault_5g_live_ap", k5G); }

}  // namespace tb
