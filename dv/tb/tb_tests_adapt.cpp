// ============================================================================
// tb_tests_adapt.cpp : adaptation, DFE, export and schedule scenarios
// ============================================================================

#include <algorithm>
#include <cmath>
#include <cstdio>

#include "dk_regs.h"
#include "tb_regmap.h"
#include "tb_tests.h"

namespace tb {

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

static AdaptRef load_adapt_ref(Bench& b) {
  AdaptRef ref;
  std::string error;
  if (!ref.load(b.options.case_dir + "/adapt_ref.txt", error)) b.fail(error);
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

static int super_phase(Bench& b) { return static_cast<int>(b.read(DK_REG_SUPER_STATUS) & DK_SUPER_STATUS_PHASE_MASK); }

// slicer SNR per pair over the DATA vectors of the receive record from first_slot on
static std::array<double, kPairs> data_snr(Bench& b, int64_t first_slot, int64_t* vectors = nullptr) {
  std::array<double, kPairs> acc{};
  int64_t count = 0;
  for (const RxRecord& r : b.rx) {
    if (r.slot < first_slot || r.mode != kData) continue;
    ++count;
    for (int p = 0; p < kPairs; ++p)
      for (int l = 0; l < kLanes; ++l) {
        const double e = slice_data(r.soft[p][l]).error / 128.0;
        acc[p] += e * e;
      }
  }
  if (vectors) *vectors = count;
  std::array<double, kPairs> snr{};
  for (int p = 0; p < kPairs; ++p) snr[p] = slicer_snr_db(acc[p] / std::max<int64_t>(1, count * kLanes));
  return snr;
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
// Convergence from zero through QUIET, TRAIN and DATA
// ============================================================================

struct AdaptRun {
  int64_t quiet = 0;
  int64_t train = 0;
  int64_t data = 0;
  uint32_t ctrl = 0;
  uint32_t tim_step = 0;
};

struct AdaptOutcome {
  std::array<double, kPairs> snr{};
  int64_t export_vector = -1;
  int64_t data_first = 0;
  int64_t errors = 0;
  int64_t checked = 0;
};

static AdaptOutcome link_up(Bench& b, const CaseFile& c, const AdaptSettings& s, const AdaptRun& run) {
  AdaptOutcome o;
  program_settings(b, s, kAdaptAll);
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

  // TRAIN: partner PAM2, FFE, DFE and cancellers from the adjoint error
  b.partner.set_mode(PartnerMode::kPam2);
  b.set_mode(kTrain);
  const int64_t train_start = b.adc_vectors;
  const int64_t poll = 1024;
  for (int64_t done = 0; done < run.train; done += poll) {
    b.run_strobes(static_cast<uint64_t>(std::min(poll, run.train - done)));
    if (o.export_vector < 0 && (b.read(DK_REG_SUPER_STATUS) & DK_SUPER_STATUS_DONE))
      o.export_vector = b.adc_vectors - train_start;
  }
  const uint32_t status = b.read(DK_REG_SUPER_STATUS);
  b.figure("export_vector", static_cast<double>(o.export_vector), "vectors");
  b.check(!(status & DK_SUPER_STATUS_ABORTED), "export aborted in TRAIN");
  b.check(status & DK_SUPER_STATUS_DONE, "no export within " + std::to_string(run.train) + " TRAIN vectors");
  b.check(b.exports.complete(), "partner saw no complete export set");

  // DATA: partner precodes with the exported set
  b.rx.clear();
  b.set_mode(kData);
  b.partner.set_mode(PartnerMode::kData);
  o.data_first = b.adc_vectors;
  b.run_strobes(static_cast<uint64_t>(run.data));
  b.check(super_phase(b) == DK_PHASE_DTRK, "schedule not in DTRK in DATA");

  // steady state over the last quarter
  const int64_t tail = o.data_first + run.data * 3 / 4;
  o.snr = data_snr(b, tail);
  o.errors = data_errors(b, c.delay, tail, &o.checked);
  return o;
}

static void report_snr(Bench& b, const AdaptOutcome& o, const std::array<double, kPairs>& ref, bool check) {
  for (int p = 0; p < kPairs; ++p) {
    const std::string tag = "pair" + std::to_string(p);
    b.figure("snr_" + tag, o.snr[p], "dB");
    b.figure("snr_ref_" + tag, ref[p], "dB");
    b.figure("snr_gap_" + tag, o.snr[p] - ref[p], "dB");
  }
  if (!check) return;
  for (int p = 0; p < kPairs; ++p) {
    char text[160];
    std::snprintf(text, sizeof text, "pair %d slicer SNR %.2f dB, NumPy reference %.2f dB, gap above 0.5 dB", p, o.snr[p], ref[p]);
    b.check(std::fabs(o.snr[p] - ref[p]) <= 0.5, text);
  }
}

static void adapt_run(Bench& b, int length, int rate, bool noisy) {
  const AdaptRef ref = load_adapt_ref(b);
  const CaseFile c = load_case(b, length, rate);
  const AdaptCaseRef& entry = ref.find(b, length, rate_name(rate), kApBuild, noisy);
  bring_up(b, rate);
  use_channel(b, c, noisy);

  AdaptRun run;
  run.quiet = entry.quiet;
  run.train = entry.train;
  run.data = entry.data;
  if (b.options.long_run) run.data *= 4;
  const AdaptOutcome o = link_up(b, c, ref.settings, run);
  report_snr(b, o, entry.snr, true);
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

}  // namespace tb

namespace tb {

// ============================================================================
// Impulse bursts during adaptation
// ============================================================================

// The 100 m channel at 2.5G converges in both builds. Bursts of 700 LSB clip the ADC, so their vectors are flagged whatever the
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

  AdaptRun run;
  run.quiet = entry.quiet;
  run.train = entry.train;
  run.data = entry.data;
  const AdaptOutcome o = link_up(b, c, ref.settings, run);

  // SNR over the unflagged DATA vectors only
  std::array<double, kPairs> acc{};
  int64_t count = 0;
  const int64_t hold = 64 + 48;
  for (const RxRecord& r : b.rx) {
    if (r.mode != kData || r.slot < o.data_first + run.data * 3 / 4) continue;
    const int64_t n = r.slot * kLanes;
    const int64_t since = n % period;
    if (since < length + hold * kLanes + 64) continue;
    ++count;
    for (int p = 0; p < kPairs; ++p)
      for (int l = 0; l < kLanes; ++l) acc[p] += std::pow(slice_data(r.soft[p][l]).error / 128.0, 2);
  }
  AdaptOutcome clean = o;
  for (int p = 0; p < kPairs; ++p) clean.snr[p] = slicer_snr_db(acc[p] / std::max<int64_t>(1, count * kLanes));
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
// CANC_D is 11, not the reference 13, because an update on the plain slicer
// error grows too slowly at 13 to fail these checks within a million vectors.
// At 11 such an update loses 8 to 20 dB of residual over this run in the
// NumPy model.
TB_TEST(adapt_drift) {
  const AdaptRef ref = load_adapt_ref(b);
  CaseFile c;
  std::string error;
  if (!c.load(b.options.case_dir + "/ch_30m_10g_late.txt", error)) b.fail(error);
  bring_up(b, k10G);
  use_channel(b, c, false);
  AdaptSettings settings = ref.settings;
  settings.canc_step = (settings.canc_step & ~DK_CANC_STEP_D_MASK) | (11u << DK_CANC_STEP_D_SHIFT);
  program_settings(b, settings, kAdaptAll);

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
  const auto snr_start = data_snr(b, b.adc_vectors - 4000);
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
  const auto snr_end = data_snr(b, b.adc_vectors - 4000);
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
  AdaptRun run;
  run.quiet = entry.quiet;
  run.train = entry.train;
  run.data = entry.data;
  run.ctrl = reg::kCtrlTim;
  run.tim_step = kTimStepAdapt;
  link_up(b, c, ref.settings, run);

  b.write(DK_REG_ADAPT_CTRL, 0);
  const auto ffe_start = read_ffe(b);
  b.write(DK_REG_ADAPT_CTRL, kAdaptAll);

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

// The loop is enabled before QUIET and the schedule releases it at the end of
// the FFE anneal in TRAIN. The slicer SNR is held against the NumPy
// model run at the phase the loop settles on, interpolated in its table.
TB_TEST(adapt_timing) {
  const AdaptRef ref = load_adapt_ref(b);
  CaseFile c;
  const AdaptCaseRef& entry = link_case(b, ref, 30, k10G, c);
  b.in.master = true;
  AdaptRun run;
  run.quiet = entry.quiet;
  run.train = entry.train;
  run.data = entry.data;
  run.ctrl = reg::kCtrlTim;
  run.tim_step = kTimStepAdapt;
  const AdaptOutcome o = link_up(b, c, ref.settings, run);

  std::array<double, kPairs> target{};
  for (int p = 0; p < kPairs; ++p) {
    const int64_t phase = b.slot_phase(p, b.adc_vectors - 64);
    b.figure("phase_pair" + std::to_string(p), static_cast<double>(phase), "codes");
    const auto& table = ref.phase_table;
    b.check(table.size() >= 2, "adaptive reference has no phase table");
    b.check(phase >= table.front().first && phase <= table.back().first,
            "pair " + std::to_string(p) + " settled at phase " + std::to_string(phase) + ", outside the reference table");
    for (size_t i = 0; i + 1 < table.size(); ++i) {
      if (phase < table[i].first || phase > table[i + 1].first) continue;
      const double f = static_cast<double>(phase - table[i].first) / (table[i + 1].first - table[i].first);
      target[p] = table[i].second[p] + f * (table[i + 1].second[p] - table[i].second[p]);
      break;
    }
  }
  report_snr(b, o, target, true);
}

}  // namespace tb
