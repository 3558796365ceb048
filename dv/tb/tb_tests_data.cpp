// ============================================================================
// tb_tests_data.cpp : data path, latency, fold and timing scenarios
// ============================================================================

#include <algorithm>
#include <cmath>
#include <cstdio>

#include "tb_regmap.h"
#include "tb_tests.h"

namespace tb {

std::map<std::string, TestFn>& test_registry() {
  static std::map<std::string, TestFn> registry;
  return registry;
}

// ============================================================================
// Helpers
// ============================================================================

const char* rate_name(int rate) {
  switch (rate) {
    case k10G: return "10g";
    case k5G: return "5g";
    case k2G5: return "2g5";
    default: return "none";
  }
}

CaseFile load_case(Bench& b, int length, int rate) {
  CaseFile c;
  std::string error;
  const std::string path = b.options.case_dir + "/ch_" + std::to_string(length) + "m_" + rate_name(rate) + ".txt";
  if (!c.load(path, error)) b.fail(error);
  return c;
}

void use_channel(Bench& b, const CaseFile& c, bool noise) {
  b.channel = c.channel;
  b.afe->reset_cache();
  b.afe->config().noise = noise;
  for (int p = 0; p < kPairs; ++p) b.partner.set_taps(p, c.thp[p]);
}

void change_rate(Bench& b, int rate) {
  b.set_rate(rate);
  for (int i = 0; i < 64 && b.rate() != rate; ++i) b.step();
  b.check(b.rate() == rate, std::string("rate ") + rate_name(rate) + " not taken");
  b.run(8);
}

// The rate is set before reset ends, so the change happens at the first
// strobe with nothing in flight.
void bring_up(Bench& b, int rate) {
  b.set_mode(kOff);
  b.set_rate(rate);
  b.reset(2 + static_cast<int>(b.rng() % 6));
  b.wait_out_of_reset();
  if (rate != b.rate()) change_rate(b, rate);
  b.run(8);
}

void enter_data(Bench& b, const CaseFile& c, bool partner_data) {
  b.load_taps(c.thp);
  b.load_wait();
  b.tx_live_taps = c.thp;
  b.tx_check = true;
  b.run(72);
  b.set_mode(kData);
  if (partner_data) b.partner.set_mode(PartnerMode::kData);
  b.run_strobes(1);
}

// PAM16 level power over the slicer error, as the reference model reports it
double slicer_snr_db(double mse_level2) { return 10.0 * std::log10(85.0 / std::max(mse_level2, 1e-12)); }

uint32_t read_counter(Bench& b, uint16_t addr) { return b.read(addr) & 0xFFFF; }

RxStats analyze_data(Bench& b, const CaseFile& c, int64_t first_slot, bool require_clean) {
  RxStats s;
  const int64_t start = b.partner.data_start();
  b.check(start >= 0, "partner never entered DATA");

  std::vector<const RxRecord*> recs;
  for (const RxRecord& r : b.rx)
    if (r.slot >= first_slot && r.mode == kData) recs.push_back(&r);
  b.check(recs.size() > 200, "too few DATA vectors at the PCS port (" + std::to_string(recs.size()) + ")");

  // decisions
  for (const RxRecord* r : recs)
    for (int p = 0; p < kPairs; ++p)
      for (int l = 0; l < kLanes; ++l) {
        const int64_t n = r->slot * kLanes + l - c.delay[p];
        if (n < start || n >= b.partner.count(p)) continue;
        ++s.symbols;
        if (r->dec[p][l] != b.partner.index(p, n)) {
          if (require_clean && s.errors == 0) {
            char text[200];
            std::snprintf(text, sizeof text, "first symbol error: pair %d symbol %lld at cycle %llu, decision %d, partner index %d",
                          p, static_cast<long long>(r->slot * kLanes + l), static_cast<unsigned long long>(r->cycle),
                          r->dec[p][l], b.partner.index(p, n));
            b.note(text);
          }
          ++s.errors;
        }
      }

  // slicer SNR over the second half
  const size_t half = recs.size() / 2;
  for (int p = 0; p < kPairs; ++p) {
    double acc = 0.0;
    int64_t count = 0;
    for (size_t i = half; i < recs.size(); ++i)
      for (int l = 0; l < kLanes; ++l) {
        const double e = slice_data(recs[i]->soft[p][l]).error / 128.0;
        acc += e * e;
        ++count;
      }
    s.snr[p] = slicer_snr_db(acc / std::max<int64_t>(count, 1));

    double tail = 0.0;
    const size_t from = recs.size() - std::min<size_t>(recs.size(), 4096 / kLanes);
    for (size_t i = from; i < recs.size(); ++i)
      for (int l = 0; l < kLanes; ++l) tail += std::pow(slice_data(recs[i]->soft[p][l]).error / 128.0, 2);
    s.mse_tail[p] = tail / static_cast<double>((recs.size() - from) * kLanes);
  }
  return s;
}

// ============================================================================
// DATA mode end to end
// ============================================================================

static void data_run(Bench& b, int length, int rate, bool noisy, bool ap_subset) {
  const CaseFile c = load_case(b, length, rate);
  bring_up(b, rate);
  use_channel(b, c, noisy);
  b.apb_idle_max = 1;
  b.coef_load_case(c, ap_subset);
  b.apb_idle_max = 0;

  // occasional PCS underruns on noisy runs, which change only our own echo
  if (noisy) b.underrun_prob = 0.002;
  enter_data(b, c, true);
  const int64_t first_slot = b.adc_vectors;
  const uint64_t symbols = b.options.long_run ? 200000 : 24000;
  b.run_strobes(symbols / kLanes);

  const bool clean = !noisy;
  const RxStats s = analyze_data(b, c, first_slot, clean);
  b.figure("symbols_checked", static_cast<double>(s.symbols), "");
  b.figure("symbol_errors", static_cast<double>(s.errors), "");
  for (int p = 0; p < kPairs; ++p) {
    b.figure("snr_pair" + std::to_string(p), s.snr[p], "dB");
    b.figure("snr_ref_pair" + std::to_string(p), noisy ? c.snr_noisy[p] : c.snr_clean[p], "dB");
  }
  b.figure("tx_vectors_checked", static_cast<double>(b.tx_checked), "");
  if (b.afe->future_misses() > 0) b.note("AFE used " + std::to_string(b.afe->future_misses()) + " unsent DAC symbols as 0");
  b.figure("adc_clipped_samples", static_cast<double>(b.afe->clipped()), "");
  if (noisy) b.check(read_counter(b, reg::kUnderrunCnt) == std::min<uint64_t>(b.underruns, 0xFFFF), "UNDERRUN_CNT differs from the underruns sent");
  b.check(b.tx_checked > 100, "transmit scoreboard saw too few DATA vectors");

  // MSE registers, read in QUIET where the estimate holds still, against the
  // estimator run over the slicer errors seen at the port. No vector of the
  // run is flagged, because nothing clips and the impulse threshold is off.
  b.set_mode(kQuiet);
  b.run(40);
  b.check(b.afe->clipped() == 0, "ADC clipped, so the MSE estimate cannot be followed at the port");
  const uint32_t target = b.read(reg::kMseTarget) & 0xFFFFFF;
  for (int p = 0; p < kPairs; ++p) {
    int64_t m = 0;
    for (const RxRecord& r : b.rx) {
      if (r.mode != kData && r.mode != kTrain) continue;
      for (int l = 0; l < kLanes; ++l) {
        const int64_t e = std::max(-2048, std::min(2047, slice_data(r.soft[p][l]).error));
        m += ((e * e * 256) - m + 1024) >> 11;  // rounded half up
      }
    }
    const uint32_t expect_mse = static_cast<uint32_t>(m >> 8) & 0xFFFFFF;
    const int64_t expect_margin = std::max<int64_t>(-(1 << 23), std::min<int64_t>((1 << 23) - 1, int64_t(target) - int64_t(m >> 8)));
    const uint32_t mse = b.read(reg::pair_base(p) + reg::kMse) & 0xFFFFFF;
    const int32_t margin = static_cast<int32_t>(b.read(reg::pair_base(p) + reg::kSnrMargin) << 8) >> 8;
    b.figure("mse_reg_pair" + std::to_string(p), mse, "2^-14 level^2");
    b.figure("mse_port_pair" + std::to_string(p), s.mse_tail[p] * 16384.0, "2^-14 level^2");
    b.check(mse == expect_mse, "pair " + std::to_string(p) + " MSE register " + std::to_string(mse) + ", estimator over the port gives " +
                                   std::to_string(expect_mse));
    b.check(margin == expect_margin, "pair " + std::to_string(p) + " SNR_MARGIN " + std::to_string(margin) + ", expected " +
                                         std::to_string(expect_margin));
  }

  if (clean) b.check(s.errors == 0, std::to_string(s.errors) + " symbol errors on a noise-free channel");
  for (int p = 0; p < kPairs; ++p) {
    const double ref = noisy ? c.snr_noisy[p] : c.snr_clean[p];
    const double gap = std::fabs(s.snr[p] - ref);
    char text[160];
    std::snprintf(text, sizeof text, "pair %d slicer SNR %.2f dB, reference %.2f dB, gap %.2f dB above 0.5 dB", p, s.snr[p], ref, gap);
    b.check(gap <= 0.5, text);
  }
}

#define DATA_TEST(len, rate, tag)                                                 \
  TB_TEST(data_##len##m_##tag) { data_run(b, len, rate, false, false); }          \
  TB_TEST(data_##len##m_##tag##_noisy) { data_run(b, len, rate, true, false); }

DATA_TEST(30, k10G, 10g)
DATA_TEST(55, k10G, 10g)
DATA_TEST(100, k10G, 10g)
DATA_TEST(30, k5G, 5g)
DATA_TEST(55, k5G, 5g)
DATA_TEST(100, k5G, 5g)
DATA_TEST(30, k2G5, 2g5)
DATA_TEST(55, k2G5, 2g5)
DATA_TEST(100, k2G5, 2g5)

#define AP_TEST(len, rate, tag)                                                  \
  TB_TEST(ap_##len##m_##tag) { data_run(b, len, rate, false, true); }            \
  TB_TEST(ap_##len##m_##tag##_noisy) { data_run(b, len, rate, true, true); }

AP_TEST(30, k5G, 5g)
AP_TEST(55, k5G, 5g)
AP_TEST(100, k5G, 5g)
AP_TEST(30, k2G5, 2g5)
AP_TEST(55, k2G5, 2g5)
AP_TEST(100, k2G5, 2g5)

// ============================================================================
// Latency, ADC port to PCS port
// ============================================================================

TB_TEST(latency_10g) {
  bring_up(b, k10G);
  b.afe_enabled = false;

  // identity FFE on tap 0 so the impulse is not delayed by the cursor
  for (int p = 0; p < kPairs; ++p) b.coef_write(reg::ffe_word(p, 0), (1u << 11) << 8);

  struct Probe {
    int pair;
    int lane;
    int sample;
    uint64_t cycle = 0;
    bool sent = false;
  };
  std::vector<Probe> probes;
  for (int p = 0; p < kPairs; ++p)
    for (int l = 0; l < kLanes; ++l) probes.push_back({p, l, 37 + 20 * p + 7 * l});

  size_t next_probe = 0;
  int64_t probe_slot = -1;
  b.adc_override = [&](int pair, int64_t n, int& sample) {
    sample = 0;
    if (next_probe < probes.size() && probe_slot >= 0 && n / kLanes == probe_slot) {
      Probe& pr = probes[next_probe];
      if (pair == pr.pair && n % kLanes == pr.lane) {
        sample = pr.sample;
        pr.cycle = b.cycle;
        pr.sent = true;
      }
    }
    return true;
  };

  int worst = 0;
  for (next_probe = 0; next_probe < probes.size(); ++next_probe) {
    b.run(40);
    probe_slot = b.adc_vectors + 3;
    b.rx.clear();
    b.run(60);
    probe_slot = -1;
    const Probe& pr = probes[next_probe];
    b.check(pr.sent, "impulse not presented");
    int found = -1;
    for (const RxRecord& r : b.rx) {
      if (r.soft[pr.pair][pr.lane] != 0) {
        found = static_cast<int>(r.cycle - pr.cycle);
        b.check(r.soft[pr.pair][pr.lane] == 4 * pr.sample,
                "impulse soft value " + std::to_string(r.soft[pr.pair][pr.lane]) + ", expected " + std::to_string(4 * pr.sample));
        break;
      }
    }
    b.check(found >= 0, "impulse on pair " + std::to_string(pr.pair) + " lane " + std::to_string(pr.lane) + " never reached the PCS port");
    worst = std::max(worst, found);
    b.check(found <= 28, "latency " + std::to_string(found) + " clocks above 28");
  }
  b.figure("latency", worst, "clocks");
}

// ============================================================================
// Fold boundary
// ============================================================================

TB_TEST(fold_boundary) {
  const CaseFile c = load_case(b, 100, k10G);
  bring_up(b, k10G);
  b.afe_enabled = false;

  // FFE: Yr = 16 A[n] + A[n-1], so lane pairs reach any value within about 64 levels
  for (int p = 0; p < kPairs; ++p) {
    b.coef_write(reg::ffe_word(p, 0), (1u << 13) << 8);
    b.coef_write(reg::ffe_word(p, 1), (1u << 9) << 8);
  }

  // receive targets, in units of 1/128 level
  std::vector<int> edges;
  for (int k = -8; k <= 8; ++k)
    for (int d = -1; d <= 1; ++d) edges.push_back(256 * k + d);
  for (int m = -2; m <= 1; ++m)
    for (int d = -2; d <= 2; ++d) edges.push_back(4096 * m + 2048 + d);
  for (int v : {8183, -8184, 8177, -8177, 6143, -6145, 4095, -4097, 8000, -8000}) edges.push_back(v);

  const int64_t total_slots = 6000;
  std::vector<std::array<int, kPairs>> target(total_slots + 64);
  for (auto& t : target)
    for (int p = 0; p < kPairs; ++p) t[p] = edges[b.rng() % edges.size()];
  auto coarse = [](int y) { return std::max(-511, std::min(511, static_cast<int>(std::lround(y / 16.0)))); };

  // The target of vector w sits on its even symbol, the fine part on the odd symbol before it.
  int64_t base = -1;
  b.adc_override = [&](int pair, int64_t n, int& sample) {
    sample = 0;
    if (base < 0) return true;
    const int64_t w = n / 2 - base;
    if (w < 0 || w + 1 >= static_cast<int64_t>(target.size())) return true;
    if (n % 2 == 0) {
      sample = coarse(target[w][pair]);
    } else {
      const int y = target[w + 1][pair];
      sample = y - 16 * coarse(y);
    }
    return true;
  };
  static_assert(kLanes == 2 || kApBuild, "fold_boundary assumes two lanes in the full build");

  // transmit: steer the pre-fold value to a fold edge, now and then to the largest fold count
  b.load_taps(c.thp);
  b.load_wait();
  b.tx_live_taps = c.thp;
  b.tx_check = true;
  b.run(72);

  int64_t tx_edges = 0;
  int64_t tx_far = 0;
  int max_fold = 0;
  b.index_source = [&](int pair, int) {
    const Precoder& thp = b.tx_thp[pair];
    const bool far = (b.rng() % 8) == 0;
    int best = 0;
    int64_t best_score = -1;
    for (int i = 0; i < 16; ++i) {
      const int64_t r = thp.rounded_prefold(2 * i - 15);
      const int64_t m = ((r % 1024) + 1024) % 1024;
      const int64_t score = far ? std::llabs(r) : 1024 - std::min(std::llabs(m - 511), std::llabs(m - 512));
      if (score > best_score) {
        best_score = score;
        best = i;
      }
    }
    const int64_t r = thp.rounded_prefold(2 * best - 15);
    const int64_t m = ((r % 1024) + 1024) % 1024;
    if (m == 511 || m == 512) ++tx_edges;
    if (far) ++tx_far;
    max_fold = std::max(max_fold, static_cast<int>((std::llabs(r) + 512) / 1024));
    return best;
  };

  b.set_mode(kData);
  b.run_strobes(1);
  base = b.adc_vectors + 2;
  b.rx.clear();
  b.run_strobes(total_slots);

  // receive side against the slicer rule
  int64_t checked = 0;
  int64_t exact_edges = 0;
  for (const RxRecord& r : b.rx) {
    if (r.mode != kData || r.slot < 0) continue;
    const int64_t w = r.slot - base;
    if (w < 2 || w >= total_slots) continue;
    for (int p = 0; p < kPairs; ++p) {
      const int y = target[w][p];
      const int a = coarse(y);
      const int yr = 16 * a + (y - 16 * a);
      const int q = static_cast<int>(wrap_signed(yr, 12));
      const Decision d = slice_data(q);
      if (r.soft[p][0] != q || r.dec[p][0] != d.index) {
        char text[200];
        std::snprintf(text, sizeof text, "cycle %llu pair %d: Yr %d expected soft %d index %d, seen soft %d index %d",
                      static_cast<unsigned long long>(r.cycle), p, yr, q, d.index, r.soft[p][0], r.dec[p][0]);
        b.fail(text);
      }
      if (q % 256 == 0 || q == 2047 || q == -2048) ++exact_edges;
      ++checked;
    }
  }
  b.check(checked > 1000, "too few receive values checked");
  b.check(tx_edges > 1000, "the precoder rarely reached a fold edge");
  b.figure("rx_values_checked", static_cast<double>(checked), "");
  b.figure("rx_on_threshold_or_fold_edge", static_cast<double>(exact_edges), "");
  b.figure("tx_prefold_on_fold_edge", static_cast<double>(tx_edges), "");
  b.figure("tx_largest_fold_count", max_fold, "");
  b.figure("tx_vectors_checked", static_cast<double>(b.tx_checked), "");
}

}  // namespace tb

namespace tb {

// ============================================================================
// Canceller step shifts above 15
// ============================================================================

// DATA with fixed starting coefficients and the cancellers adapting at step
// shifts of 16 and more, so every bit of the CANC_STEP fields reaches the
// update. Every output is compared with the model as in every test.
TB_TEST(canc_step_wide) {
  const CaseFile c = load_case(b, 30, k10G);
  bring_up(b, k10G);
  use_channel(b, c, false);
  b.coef_load_case(c, false);
  b.write(0x038, 0x00111111);
  b.write(reg::kCommit, 1);
  b.write(0x034, 0x3);
  enter_data(b, c, true);

  const uint32_t first = b.coef_read(reg::echo_word(0, 8));
  b.run_strobes(6000);
  b.write(0x038, 0x00101010);
  b.write(reg::kCommit, 1);
  b.run_strobes(6000);
  const uint32_t last = b.coef_read(reg::echo_word(0, 8));
  b.figure("echo_tap8_move", static_cast<double>(static_cast<int32_t>(last - first)), "LSB");
  b.check(b.read(0x058) == 0x00101010, "CANC_STEP_LIVE does not hold the committed shifts");
}

}  // namespace tb
