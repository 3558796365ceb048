// ============================================================================
// tb_tests_timing.cpp : timing loop and canceller alignment scenarios
// ============================================================================

#include <algorithm>
#include <cmath>
#include <cstdio>

#include "tb_regmap.h"
#include "tb_tests.h"

namespace tb {

// ============================================================================
// Helpers
// ============================================================================

// KP 0, KI 8, KO 2 in master mode: settles from about 100 codes within 2,000 vectors
static constexpr uint32_t kTimStepFast = (2u << 16) | (8u << 8) | 0u;

// The cancellers hold fixed coefficients for phase code 0, and the echo at the
// ADC moves with the sampling phase, so a few codes of phase movement already
// leave echo residue far above the slicer error. Timing scenarios therefore
// run the cable alone: echo and NEXT are left out of the AFE and the cancellers.
static void timing_data_setup(Bench& b, const CaseFile& c, uint32_t tim_step) {
  use_channel(b, c, false);
  for (int p = 0; p < kPairs; ++p) {
    b.channel.echo[p].h.assign(1, 0.0);
    for (int q = 0; q < kPairs; ++q) b.channel.next[p][q].h.clear();
  }
  b.afe->reset_cache();

  CaseFile ffe_only = c;
  for (auto it = ffe_only.coef.begin(); it != ffe_only.coef.end();)
    it = (it->first & 0x3FF) < 0x1C0 ? ffe_only.coef.erase(it) : std::next(it);
  b.coef_load_case(ffe_only, false);

  b.in.master = true;
  b.write(reg::kTimStep, tim_step);
  b.write(reg::kCommit, 1);
  b.run(8);
  b.check((b.read(reg::kTimStepLive) & 0x1F1F1F) == tim_step, "TIM_STEP not committed");
}

static double mean_abs_phase(Bench& b, int pair, int64_t from, int64_t to) {
  double acc = 0.0;
  int64_t count = 0;
  for (int64_t s = from; s < to; ++s) {
    acc += std::fabs(static_cast<double>(b.slot_phase(pair, s)));
    ++count;
  }
  return acc / std::max<int64_t>(count, 1);
}

static std::pair<int64_t, int64_t> phase_range(Bench& b, int pair, int64_t from, int64_t to) {
  int64_t lo = INT64_MAX;
  int64_t hi = INT64_MIN;
  for (int64_t s = from; s < to; ++s) {
    lo = std::min(lo, b.slot_phase(pair, s));
    hi = std::max(hi, b.slot_phase(pair, s));
  }
  return {lo, hi};
}

// ============================================================================
// Convergence from a phase offset in DATA
// ============================================================================

static void converge_run(Bench& b, bool master) {
  const CaseFile c = load_case(b, 30, k10G);
  bring_up(b, k10G);
  timing_data_setup(b, c, kTimStepFast);
  b.in.master = master;

  const std::array<int, kPairs> skew = {80, 100, 60, 90};
  b.afe->config().skew = skew;

  // a residual frequency error during acquisition, bounded at 12 codes
  b.afe->config().freq_start = b.afe->symbols(0);
  b.afe->config().freq_error = -0.01;
  b.afe->config().freq_limit = 12.0;
  b.write(reg::kCtrl, reg::kCtrlTim);

  enter_data(b, c, true);
  const int64_t first = b.adc_vectors;
  const int64_t vectors = b.options.long_run ? 120000 : 24000;
  b.run_strobes(vectors);
  const int64_t last = b.adc_vectors - 40;

  const RxStats s = analyze_data(b, c, first + (last - first) / 2, false);
  for (int p = 0; p < kPairs; ++p) {
    const double start = std::fabs(static_cast<double>(skew[p]) - 12.0);
    const double end = mean_abs_phase(b, p, last - (last - first) / 8, last);
    const auto range = phase_range(b, p, last - (last - first) / 8, last);
    b.figure("start_offset_pair" + std::to_string(p), start, "codes");
    b.figure("end_offset_pair" + std::to_string(p), end, "codes");
    b.figure("end_spread_pair" + std::to_string(p), static_cast<double>(range.second - range.first), "codes");
    b.check(end <= 2.0, "pair " + std::to_string(p) + " phase did not converge to the channel's sampling phase");
    b.check(range.second - range.first <= 4, "pair " + std::to_string(p) + " phase still moving at the end of the run");
  }
  b.figure("symbol_errors_second_half", static_cast<double>(s.errors), "");
  b.check(s.errors == 0, std::to_string(s.errors) + " symbol errors after convergence on a noise-free channel");
}

TB_TEST(tim_converge) { converge_run(b, true); }

// slave mode, with the integrator running
TB_TEST(tim_converge_slave) { converge_run(b, false); }

// ============================================================================
// Tracking a bounded wander
// ============================================================================

TB_TEST(tim_wander) {
  const CaseFile c = load_case(b, 30, k10G);
  bring_up(b, k10G);
  timing_data_setup(b, c, kTimStepFast);

  AfeConfig& cfg = b.afe->config();
  cfg.wander_amplitude = 24.0;
  cfg.wander_period = 16000.0;
  cfg.walk_step = 0.05;
  cfg.walk_limit = 6.0;
  b.write(reg::kCtrl, reg::kCtrlTim);

  enter_data(b, c, true);
  const int64_t first = b.adc_vectors;
  b.run_strobes(b.options.long_run ? 100000 : 24000);
  const int64_t last = b.adc_vectors - 40;

  // residual against the untracked wander over the second half
  const int64_t from = first + (last - first) / 2;
  for (int p = 0; p < kPairs; ++p) {
    double residual = 0.0;
    double wander = 0.0;
    int64_t count = 0;
    for (int64_t s = from; s < last; ++s) {
      const double w = cfg.wander_amplitude * std::sin(2.0 * M_PI * static_cast<double>(s * kLanes) / cfg.wander_period);
      residual += std::pow(static_cast<double>(b.slot_phase(p, s)), 2);
      wander += w * w;
      ++count;
    }
    residual = std::sqrt(residual / std::max<int64_t>(count, 1));
    wander = std::sqrt(wander / std::max<int64_t>(count, 1));
    b.figure("residual_rms_pair" + std::to_string(p), residual, "codes");
    b.figure("wander_rms_pair" + std::to_string(p), wander, "codes");
    b.check(residual <= 0.25 * wander, "pair " + std::to_string(p) + " does not track the wander");
  }
  const RxStats s = analyze_data(b, c, from, false);
  b.figure("symbol_errors_second_half", static_cast<double>(s.errors), "");
  b.check(s.errors == 0, std::to_string(s.errors) + " symbol errors while tracking");
}

// ============================================================================
// Phase word across 1023/0
// ============================================================================

// Runs the same link twice, once with pair 0's phase word near 512 and once
// near the 1023/0 boundary. The AFE skew absorbs the offset, so both runs see
// the same sampling phases and must give the same receive values.
struct WrapRun {
  std::vector<RxRecord> rx;
  int64_t up = 0;
  int64_t down = 0;
  RxStats stats;
};

static WrapRun wrap_run(const Options& options, VerilatedContext* parent, int base_code) {
  VerilatedContext context;
  context.randReset(parent->randReset());
  context.randSeed(parent->randSeed());
  Bench b(options, &context);
  const CaseFile c = load_case(b, 30, k10G);
  bring_up(b, k10G);
  timing_data_setup(b, c, kTimStepFast);

  b.coef_write(reg::offset_word(0), static_cast<uint32_t>(base_code) << 12);
  b.run(8);
  b.check(b.out.phase[0] == base_code, "phase word did not take the written offset");
  std::array<int, kPairs> skew{};
  skew[0] = static_cast<int>(-b.phase_unwrapped(0));
  b.afe->config().skew = skew;
  b.afe->config().wander_amplitude = 10.0;
  b.afe->config().wander_period = 3000.0;
  b.write(reg::kCtrl, reg::kCtrlTim);

  WrapRun run;
  int last = b.out.phase[0];
  b.hook = [&](Bench& bench) {
    const int code = bench.out.phase[0];
    if (last == 1023 && code == 0) ++run.up;
    if (last == 0 && code == 1023) ++run.down;
    last = code;
  };

  enter_data(b, c, true);
  const int64_t first = b.adc_vectors;
  b.run_strobes(b.options.long_run ? 60000 : 16000);
  run.stats = analyze_data(b, c, first + 200, true);
  for (const RxRecord& r : b.rx)
    if (r.mode == kData && r.slot >= first) run.rx.push_back(r);
  return run;
}

TB_TEST(tim_wrap) {
  VerilatedContext* context = b.context();
  const WrapRun mid = wrap_run(b.options, context, 512);
  const WrapRun edge = wrap_run(b.options, context, 1021);

  b.figure("crossings_up", static_cast<double>(edge.up), "");
  b.figure("crossings_down", static_cast<double>(edge.down), "");
  b.figure("snr_mid_pair0", mid.stats.snr[0], "dB");
  b.figure("snr_edge_pair0", edge.stats.snr[0], "dB");
  b.figure("symbol_errors_edge", static_cast<double>(edge.stats.errors), "");
  b.check(edge.up >= 2 && edge.down >= 2, "phase word did not cross 1023/0 both ways at least twice");
  b.check(edge.stats.errors == 0, "symbol errors with the phase word on the boundary");
  b.check(mid.rx.size() == edge.rx.size(), "receive vector counts differ between the two runs");
  for (size_t i = 0; i < mid.rx.size(); ++i)
    for (int p = 0; p < kPairs; ++p)
      for (int l = 0; l < kLanes; ++l)
        if (mid.rx[i].soft[p][l] != edge.rx[i].soft[p][l]) {
          char text[200];
          std::snprintf(text, sizeof text, "receive vector %zu pair %d lane %d: soft %d near 512, %d near the boundary", i, p, l,
                        mid.rx[i].soft[p][l], edge.rx[i].soft[p][l]);
          b.fail(text);
        }
  b.check(std::fabs(mid.stats.snr[0] - edge.stats.snr[0]) < 0.01, "SNR loss with the phase word on the boundary");
}

// ============================================================================
// Timing loss
// ============================================================================

// The loop itself carries the unwrapped phase across the limit: the AFE adds a
// steady phase ramp that the loop follows, starting from offsets written just
// inside the limit.
void timing_loss_setup(Bench& b) {
  Channel& ch = b.channel;
  ch.osr = 1;
  for (int p = 0; p < kPairs; ++p) {
    ch.echo[p].h = {0.0};
    ch.cable[p].h = {0.0, 1.0, 0.3};
    for (int q = 0; q < kPairs; ++q) ch.next[p][q].h.clear();
  }
  b.afe->reset_cache();
  for (int p = 0; p < kPairs; ++p) b.coef_write(reg::ffe_word(p, 5), (1u << 11) << 8);
  b.in.master = true;
  b.write(reg::kTimStep, kTimStepFast);
  b.write(reg::kCommit, 1);
  b.partner.set_mode(PartnerMode::kPam2);
  b.set_mode(kTrain);
  b.write(reg::kTimLimit, 1);
  b.write(reg::kCtrl, reg::kCtrlTim);
  b.run(400);
}

void timing_loss_ramp(Bench& b) {
  for (int p = 0; p < kPairs; ++p) b.coef_write(reg::offset_word(p), static_cast<uint32_t>(-1000 * 4096));
  b.afe->config().freq_start = b.afe->symbols(0) + 64;
  b.afe->config().freq_error = 0.1;
}

TB_TEST(tim_loss) {
  bring_up(b, k10G);
  timing_loss_setup(b);
  b.write(reg::kIrqEnable, reg::kIrqTimingLoss);

  auto tloss = [&](int p) { return read_counter(b, reg::pair_base(p) + reg::kTlossCnt); };
  auto wait_count = [&](uint32_t count, const std::string& what) {
    for (int i = 0; i < 100; ++i) {
      bool all = true;
      for (int p = 0; p < kPairs; ++p) all = all && tloss(p) >= count;
      if (all) break;
      b.run(400);
    }
    for (int p = 0; p < kPairs; ++p)
      b.check(tloss(p) == count, "pair " + std::to_string(p) + " timing-loss count " + std::to_string(tloss(p)) + " after " + what +
                                     ", expected " + std::to_string(count));
  };
  for (int p = 0; p < kPairs; ++p) b.check(tloss(p) == 0, "timing-loss counter not zero before any phase movement");

  // the loop follows a phase ramp downward from -1000 codes, across -1024
  timing_loss_ramp(b);
  wait_count(1, "crossing one symbol");
  b.check((b.read(reg::kIrqStatus) & reg::kIrqTimingLoss) != 0, "TIMING_LOSS status not set");
  b.check(b.out.irq, "irq_o low with TIMING_LOSS enabled");
  b.run(2000);
  for (int p = 0; p < kPairs; ++p) b.check(tloss(p) == 1, "timing loss counted again while still outside");

  // limit 4, and a value of 7 acts as 4
  b.write(reg::kTimLimit, 7);
  b.run(400);
  for (int p = 0; p < kPairs; ++p) b.check(tloss(p) == 1, "timing loss inside the limit of four symbols");

  // two whole symbols back leaves the phase words as they are
  for (int p = 0; p < kPairs; ++p) {
    const uint32_t offset = b.coef_read(reg::offset_word(p));
    b.coef_write(reg::offset_word(p), offset - 2048u * 4096u);
  }
  b.run(400);
  for (int p = 0; p < kPairs; ++p) b.check(tloss(p) == 1, "timing loss at three symbols with the limit at four");
  wait_count(2, "crossing four symbols");
  b.write(reg::kIrqStatus, reg::kIrqTimingLoss);
  b.run(4);
}

// ============================================================================
// Canceller alignment
// ============================================================================

static std::vector<uint32_t> canc_words(const Response& r, int osr, double phi, int taps) {
  std::vector<uint32_t> words;
  for (int k = 0; k < taps; ++k) {
    const double h = response_at(r, osr, k - 6 + phi);
    long f = static_cast<long>(std::floor(h * 65536.0 + 0.5));
    f = std::max(-131072L, std::min(131071L, f));
    words.push_back(static_cast<uint32_t>(f * 256) & 0x3FFFFFF);
  }
  return words;
}

// Residual of echo and NEXT relative to the echo at the ADC, with the partner
// silent and our own transmit PAM2, so every DAC code is +288 or -288. The
// ADC rounding error is taken out of the canceller output, because no
// canceller can remove it. The figure that includes it is reported as well.
struct Residual {
  std::array<double, kPairs> canceller{};
  std::array<double, kPairs> with_adc{};
};

static Residual canceller_residual(Bench& b, const Channel& ch, double phi, int64_t vectors) {
  const int echo_taps = kApBuild ? 128 : 256;
  const int next_taps = kApBuild ? 32 : 64;
  std::vector<std::pair<uint32_t, uint32_t>> words;
  for (int p = 0; p < kPairs; ++p) {
    const auto e = canc_words(ch.echo[p], ch.osr, phi, echo_taps);
    for (int k = 0; k < echo_taps; ++k) words.emplace_back(reg::echo_word(p, k), e[k]);
    int j = 0;
    for (int q = 0; q < kPairs; ++q) {
      if (q == p) continue;
      const auto n = canc_words(ch.next[p][q], ch.osr, phi, next_taps);
      for (int k = 0; k < next_taps; ++k) words.emplace_back(reg::next_word(p, j, k), n[k]);
      ++j;
    }
  }
  b.coef_load(words, true);

  b.rx.clear();
  const int64_t first = b.adc_vectors + 300;
  b.run_strobes(vectors);

  Residual result;
  for (int p = 0; p < kPairs; ++p) {
    double echo = 0.0;
    for (int k = -16; k < 400; ++k) echo += std::pow(response_at(ch.echo[p], ch.osr, k + phi), 2);
    echo *= 288.0 * 288.0;

    double canceller = 0.0;
    double with_adc = 0.0;
    int64_t count = 0;
    for (const RxRecord& r : b.rx) {
      if (r.slot < first) continue;
      for (int l = 0; l < kLanes; ++l) {
        const double v = r.soft[p][l] / 16.0;
        const double c = v - b.afe->rounding(p, r.slot * kLanes + l);
        canceller += c * c;
        with_adc += v * v;
        ++count;
      }
    }
    b.check(count > 100, "too few receive values for the residual");
    result.canceller[p] = 10.0 * std::log10(echo / std::max(canceller / count, 1e-12));
    result.with_adc[p] = 10.0 * std::log10(echo / std::max(with_adc / count, 1e-12));
  }
  return result;
}

static void canc_setup(Bench& b, const CaseFile& c, int rate) {
  bring_up(b, rate);
  b.partner.set_mode(PartnerMode::kSilent);
  b.channel = c.channel;
  b.afe->reset_cache();
  b.afe->config().noise = false;
  // FFE tap 0 passes C unscaled, in 1/16 LSB
  for (int p = 0; p < kPairs; ++p) b.coef_write(reg::ffe_word(p, 0), (1u << 13) << 8);
  b.set_mode(kQuiet);
  b.run(16);
}

// Sampling one symbol later, and four symbols later (the largest timing-loss
// limit), with coefficients recomputed for that phase. Four symbols puts the
// rising edge of the echo on window taps 2 to 5, ahead of the receive symbol.
TB_TEST(canc_lead) {
  const CaseFile c = load_case(b, 100, k10G);
  canc_setup(b, c, k10G);
  const int64_t vectors = b.options.long_run ? 40000 : 6000;

  const Residual at0 = canceller_residual(b, b.channel, 0.0, vectors);
  for (int shift : {1, 4}) {
    std::array<int, kPairs> skew{};
    skew.fill(1024 * shift);
    b.afe->config().skew = skew;
    const Residual later = canceller_residual(b, b.channel, shift, vectors);
    for (int p = 0; p < kPairs; ++p) {
      const std::string pair = "_pair" + std::to_string(p);
      const std::string tag = "_phase" + std::to_string(shift);
      if (shift == 1) b.figure("residual_phase0" + pair, at0.canceller[p], "dB");
      b.figure("residual" + tag + pair, later.canceller[p], "dB");
      b.figure("residual_adc" + tag + pair, later.with_adc[p], "dB");
      b.check(later.canceller[p] >= at0.canceller[p] - 1.0,
              "pair " + std::to_string(p) + " cancels worse " + std::to_string(shift) + " symbols later");
      b.check(later.canceller[p] >= 45.0,
              "pair " + std::to_string(p) + " residual " + std::to_string(shift) + " symbols later less than 45 dB below the echo");
    }
  }
}

static void canc_rates_run(Bench& b, const std::vector<int>& rates) {
  const int64_t vectors = b.options.long_run ? 40000 : 5000;
  for (int rate : rates) {
    const CaseFile c = load_case(b, 100, rate);
    canc_setup(b, c, rate);
    const auto r = canceller_residual(b, b.channel, 0.0, vectors);
    for (int p = 0; p < kPairs; ++p) {
      const std::string key = std::string(rate_name(rate)) + "_pair" + std::to_string(p);
      b.figure("residual_" + key, r.canceller[p], "dB");
      b.figure("residual_adc_" + key, r.with_adc[p], "dB");
      b.check(r.canceller[p] >= 45.0, std::string("residual at ") + rate_name(rate) + " less than 45 dB below the echo on pair " + std::to_string(p));
    }
  }
}

TB_TEST(canc_rates) {
  if (kApBuild) canc_rates_run(b, {k5G, k2G5});
  else canc_rates_run(b, {k10G, k5G, k2G5});
}

}  // namespace tb

namespace tb {

// ============================================================================
// Loop average over one, two, three and four unfrozen pairs
// ============================================================================

// Missing ADC vectors freeze a pair, so the common loop averages the errors
// of the others with each factor of its table in turn.
TB_TEST(tim_pairs_frozen) {
  const CaseFile c = load_case(b, 30, k10G);
  bring_up(b, k10G);
  timing_data_setup(b, c, kTimStepFast);

  // a wander keeps the loop moving in every stage
  AfeConfig& cfg = b.afe->config();
  cfg.wander_amplitude = 24.0;
  cfg.wander_period = 6000.0;
  b.write(reg::kCtrl, reg::kCtrlTim);
  enter_data(b, c, true);

  for (const uint8_t mask : {0x0E, 0x0C, 0x08, 0x00, 0x0E}) {
    const uint32_t before = b.coef_read(reg::kPhaseWord);
    b.adc_drop = [mask](int64_t) -> uint8_t { return mask; };
    b.run_strobes(3000);
    b.adc_drop = nullptr;
    const uint32_t after = b.coef_read(reg::kPhaseWord);
    b.figure("phase_move_mask" + std::to_string(mask), static_cast<double>(static_cast<int32_t>(after - before)), "2^-12 codes");
    b.check(after != before, "common phase did not move with frozen-pair mask " + std::to_string(mask));
  }
}

}  // namespace tb
