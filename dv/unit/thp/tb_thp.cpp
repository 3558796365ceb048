// ============================================================================
// tb_thp.cpp : dk_thp unit testbench against the cycle model
// ============================================================================

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <memory>
#include <random>
#include <sstream>
#include <stdexcept>
#include <string>
#include <vector>

#include "thp_model.h"
#include "thp_ref.h"
#include "thp_unit_model.h"

#ifdef THP_SELF_TEST
#include "thp_unit_dut.h"
#else
#include "Vdk_thp.h"
#include "verilated.h"
#include "dk_cov.h"
#endif

#ifndef THP_AP_BUILD
#error "THP_AP_BUILD must be 0 or 1"
#endif

using namespace dk;

namespace {

constexpr bool kAp = THP_AP_BUILD != 0;
constexpr int kLanes = kAp ? 1 : 2;
const char* const kBuild = kAp ? "thp_ap" : "thp_full";

// ============================================================================
// Bit access on Verilator signals
// ============================================================================

template <typename T>
uint64_t get_bits(const T& value, int lo, int width) {
  return (uint64_t(value) >> lo) & ((uint64_t(1) << width) - 1);
}

#ifndef THP_SELF_TEST
template <std::size_t N>
uint64_t get_bits(const VlWide<N>& value, int lo, int width) {
  uint64_t out = 0;
  for (int i = 0; i < width; ++i) {
    const int bit = lo + i;
    out |= uint64_t((value[bit / 32] >> (bit % 32)) & 1u) << i;
  }
  return out;
}

#endif

template <typename T>
void set_bits(T& value, int lo, int width, uint64_t field) {
  const uint64_t mask = ((uint64_t(1) << width) - 1) << lo;
  value = T((uint64_t(value) & ~mask) | ((field << lo) & mask));
}

int16_t sext(uint64_t value, int width) {
  const int64_t mod = int64_t(1) << width;
  int64_t v = int64_t(value & uint64_t(mod - 1));
  if (v >= mod / 2) v -= mod;
  return int16_t(v);
}

// ============================================================================
// Control generator, behaves as dk_timing towards the unit
// ============================================================================

struct CtrlGen {
  int  count = 0;
  int  rate = 0;
  int  mode = 0;
  bool flush = false;
  int  new_rate = 0;

  static bool supported(int r) { return r == 1 || r == 2 || (r == 0 && !kAp); }
  static int period(int r) {
    if (r == 0) return 1;
    if (r == 1) return kAp ? 1 : 2;
    return kAp ? 2 : 4;
  }

  void reset() {
    count = 0;
    rate = kAp ? 1 : 0;
    mode = 0;
    flush = false;
  }
  bool strobe() const { return !flush && count == 0; }

  void clock(int rate_i, int mode_i) {
    if (flush) {
      flush = false;
      rate = new_rate;
      count = 0;
      return;
    }
    if (strobe()) {
      mode = mode_i;
      if (supported(rate_i) && rate_i != rate) {
        flush = true;
        new_rate = rate_i;
        return;
      }
    }
    count = (count + 1) % period(rate);
  }
};

// ============================================================================
// Port values driven in the next cycle
// ============================================================================

struct Drive {
  bool     rst_n = true;
  int      rate_i = kAp ? 1 : 0;
  int      mode_i = 0;
  bool     tx_valid = true;
  uint8_t  idx[4][2] = {};
  bool     ld_valid = false;
  int      ld_pair = 0;
  int      ld_tap = 0;
  int16_t  ld_coef = 0;
  bool     ld_last = false;
  bool     cb_valid = false;
  bool     cb_write = false;
  uint16_t cb_addr = 0;
  uint32_t cb_wdata = 0;
};

struct Watchdog : std::runtime_error {
  Watchdog() : std::runtime_error("cycle watchdog expired") {}
};

struct LoadWord {
  int     pair;
  int     tap;
  int16_t coef;
  bool    last;
};

using Taps = std::vector<int16_t>;   // 48 entries, Taps[k-1] = Bk

// ============================================================================
// Design under test behind one interface
// ============================================================================

#ifndef THP_SELF_TEST

class DesignPort {
 public:
  ~DesignPort() { dk_cov_write(ctx_.get(), "thp"); }

  DesignPort(uint64_t seed, int argc, char** argv) {
    ctx_ = std::make_unique<VerilatedContext>();
    ctx_->commandArgs(argc, argv);
    ctx_->randReset(2);
    ctx_->randSeed(int(seed & 0x7FFFFFFF));
    ctx_->fatalOnError(false);
    top_ = std::make_unique<Vdk_thp>(ctx_.get(), "top");

    // start with reset released so that the first assertion is an edge
    top_->clk_i = 0;
    top_->rst_ni = 1;
    top_->run_i = 1;
    top_->eval();
  }

  ThpOut drive(const ThpIn& in, uint8_t ctrl) {
    top_->clk_i = 0;
    top_->rst_ni = in.rst_n;
    // dk_rst_sync raises its run copy with the synchronized reset
    top_->run_i = in.rst_n;
    top_->ctrl_i = ctrl;
    top_->mode_i = uint8_t(in.mode_i);
    // the supervisor's set is exercised by the top-level recovery tests
    top_->full_retrain_set_i = 0;
    top_->tx_valid_i = in.tx_valid;
    for (int p = 0; p < 4; ++p)
      for (int l = 0; l < kLanes; ++l) set_bits(top_->tx_idx_i, (p * kLanes + l) * 4, 4, in.idx[p][l]);
    top_->ld_valid_i = in.ld_valid;
    top_->ld_pair_i = uint8_t(in.ld_pair & 3);
    top_->ld_tap_i = uint8_t(in.ld_tap & 63);
    top_->ld_coef_i = uint16_t(in.ld_coef);
    top_->ld_last_i = in.ld_last;
    uint64_t req = 0;
    set_bits(req, 46, 1, in.cb_valid);
    set_bits(req, 45, 1, in.cb_write);
    set_bits(req, 32, 13, in.cb_addr);
    set_bits(req, 0, 32, in.cb_wdata);
    top_->cbus_req_i = req;
    top_->eval();

    ThpOut out;
    out.tx_ready = top_->tx_ready_o;
    out.ld_ready = top_->ld_ready_o;
    out.dac_valid = top_->dac_valid_o;
    out.hist_valid = top_->hist_valid_o;
    for (int p = 0; p < 4; ++p)
      for (int l = 0; l < kLanes; ++l) {
        out.dac[p][l] = sext(get_bits(top_->dac_data_o, (p * kLanes + l) * 10, 10), 10);
        out.hist[p][l] = sext(get_bits(top_->hist_code_o, (p * kLanes + l) * 10, 10), 10);
      }
    out.set_ready = uint8_t(top_->set_ready_o);
    out.full_retrain = top_->full_retrain_o;
    out.evt = uint8_t(top_->evt_o);
    const uint64_t rsp = get_bits(top_->cbus_rsp_o, 0, 33);
    out.rsp_hit = (rsp >> 32) & 1;
    out.rsp_rdata = uint32_t(rsp);
    return out;
  }

  void edge(const ThpIn&) {
    top_->clk_i = 1;
    top_->eval();
    ctx_->timeInc(1);
  }

  bool take_error() {
    const bool error = ctx_->gotError();
    ctx_->gotError(false);
    return error;
  }

 private:
  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vdk_thp> top_;
};

#else

// Bench self-test: a copy of the cycle model with a planted fault stands in
// for the design. The copy lives in its own namespace with identical types.
class DesignPort {
 public:
  DesignPort(uint64_t, int, char**) : model_(kAp) {}

  ThpOut drive(const ThpIn& in, uint8_t) {
    dk_dut::ThpIn copy;
    static_assert(sizeof(copy) == sizeof(in), "ThpIn layouts differ");
    std::memcpy(&copy, &in, sizeof(in));
    if (!in.rst_n) model_.reset();
    const dk_dut::ThpOut seen = model_.outputs(copy);
    ThpOut out;
    static_assert(sizeof(out) == sizeof(seen), "ThpOut layouts differ");
    std::memcpy(&out, &seen, sizeof(out));
    return out;
  }

  void edge(const ThpIn& in) {
    if (!in.rst_n) return;
    dk_dut::ThpIn copy;
    std::memcpy(&copy, &in, sizeof(in));
    model_.clock(copy);
  }

  bool take_error() { return false; }

 private:
  dk_dut::ThpUnit model_;
};

#endif

// ============================================================================
// Bench: DUT, model and checks
// ============================================================================

class Bench {
 public:
  Bench(const std::string& name, uint64_t seed, int64_t cycle_limit, int argc, char** argv)
      : rng(seed), model(kAp), port_(seed, argc, argv), name_(name), limit_(cycle_limit) {
    gen.reset();
    model.reset();
  }

  std::mt19937_64 rng;
  Drive d;
  ThpUnit model;
  CtrlGen gen;

  int     errors = 0;
  bool    decode_check = false;   // set only while live sets keep sum|bk| <= 12
  double  decode_max = 0.0;       // worst folded error over the bound used
  int64_t decode_symbols = 0;
  double  decode_square = 0.0;    // sum of squared folded errors
  int64_t stated_excess = 0;      // symbols beyond the stated bound alone
  bool    reset_noise = false;    // random ctrl_i while in reset

  // partner-side error of the DUT codes and of the direct form, per pair
  struct PartnerPair {
    Taps taps;
    std::unique_ptr<ThpDecoder> dut;
    std::unique_ptr<ThpDecoder> ref_decoder;
    std::unique_ptr<ThpDirect> ref;
    int64_t symbols = 0;
    double  dut_square = 0.0;
    double  ref_square = 0.0;
  };
  bool        partner_check = false;
  PartnerPair partner[4];

  void fail(const std::string& what) {
    if (errors < 12 || trace_)
      std::printf("  [%s] cycle %lld: %s\n", name_.c_str(), (long long)model.now(), what.c_str());
    ++errors;
  }

  // ---- random helpers
  int uniform(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng); }
  double real(double lo, double hi) { return std::uniform_real_distribution<double>(lo, hi)(rng); }
  bool chance(double p) { return real(0.0, 1.0) < p; }

  void randomize_tx(double underrun) {
    d.tx_valid = !chance(underrun);
    for (auto& pair : d.idx)
      for (auto& lane : pair) lane = uint8_t(uniform(0, 15));
  }

  // ---- one clock cycle
  void step();

  void run(int n, double underrun = 0.02) {
    for (int i = 0; i < n; ++i) {
      randomize_tx(underrun);
      step();
    }
  }

  // run until a strobe has sampled the current mode_i and rate_i
  void settle(double underrun = 0.02) {
    int guard = 0;
    while (!gen.strobe()) {
      randomize_tx(underrun);
      step();
      if (++guard > 16) throw Watchdog();
    }
    randomize_tx(underrun);
    step();
    while (gen.flush) {
      randomize_tx(underrun);
      step();
    }
  }

  void set_mode(int mode) {
    d.mode_i = mode;
    settle();
  }

  void set_rate(int rate) {
    d.rate_i = rate;
    settle();
  }

  void reset(int n) {
    d.rst_n = false;
    for (int i = 0; i < n; ++i) {
      randomize_tx(0.5);
      step();
    }
    d.rst_n = true;
  }

  // ---- load stream, one word at a time, held until taken
  void load(const std::vector<LoadWord>& words, double gap = 0.2) {
    for (const LoadWord& word : words) {
      while (chance(gap)) run(1);
      d.ld_valid = true;
      d.ld_pair = word.pair;
      d.ld_tap = word.tap;
      d.ld_coef = word.coef;
      d.ld_last = word.last;
      int guard = 0;
      for (;;) {
        const bool taken = model.outputs(input()).ld_ready;
        randomize_tx(0.02);
        step();
        if (taken) break;
        if (++guard > 4096) throw Watchdog();
      }
      d.ld_valid = false;
      d.ld_tap = uniform(0, 63);
      d.ld_coef = int16_t(uniform(-32768, 32767));
    }
  }

  static std::vector<LoadWord> words_for(const std::vector<Taps>& sets, std::mt19937_64& rng,
                                         bool shuffle = true) {
    std::vector<LoadWord> words;
    for (int p = 0; p < int(sets.size()); ++p)
      for (int k = 1; k <= 48; ++k) words.push_back({p, k, sets[p][k - 1], false});
    if (shuffle) std::shuffle(words.begin(), words.end(), rng);
    words.back().last = true;
    return words;
  }

  // ---- coefficient bus
  void bus(bool write, uint16_t addr, uint32_t data) {
    d.cb_valid = true;
    d.cb_write = write;
    d.cb_addr = addr;
    d.cb_wdata = data;
    randomize_tx(0.02);
    step();
    d.cb_valid = false;
    d.cb_write = chance(0.5);
    d.cb_addr = uint16_t(uniform(0, 0x1FFF));
    d.cb_wdata = uint32_t(rng());
  }

  static uint16_t tap_addr(int pair, int tap) { return uint16_t(pair * 0x400 + 0x200 + tap); }

  // ---- random coefficient sets
  Taps random_taps(double b1, double budget) {
    Taps taps(48, 0);
    taps[0] = int16_t(std::lround(b1 * 8192.0));
    const double decay = real(0.75, 0.97);
    const double amp = real(0.05, 1.2);
    double sum = std::fabs(taps[0] / 8192.0);
    for (int k = 2; k <= 48; ++k) {
      double v = real(-1.0, 1.0) * amp * std::pow(decay, k - 2);
      if (sum + std::fabs(v) > budget) v = 0.0;
      taps[k - 1] = int16_t(std::lround(v * 8192.0));
      sum += std::fabs(taps[k - 1] / 8192.0);
    }
    return taps;
  }

  Taps random_set() {
    double b1 = real(-1.95, 1.95);
    const int pick = uniform(0, 5);
    if (pick == 0) b1 = real(1.88, 1.95);
    if (pick == 1) b1 = -real(1.88, 1.95);
    return random_taps(b1, 12.0);
  }

  ThpIn input() const;

 private:
  void compare(const ThpIn& in, const ThpOut& exp, const ThpOut& dut);
  void decode(const ThpVector& vec, const ThpOut& dut);
  void measure(const ThpVector& vec, const ThpOut& dut);

  DesignPort port_;
  std::string name_;
  int64_t limit_;
  int64_t cycles_ = 0;
  bool trace_ = std::getenv("THP_TRACE") != nullptr;

  struct PairDecode {
    std::unique_ptr<ThpDecoder> dut;
    std::unique_ptr<ThpDecoder> ref_decoder;
    std::unique_ptr<ThpDirect> ref;
    ThpBound bound{};
    bool active = false;
  };
  PairDecode dec_[4];
};

ThpIn Bench::input() const {
  ThpIn in;
  in.rst_n = d.rst_n;
  in.strobe = gen.strobe();
  in.flush = gen.flush;
  in.rate = gen.rate;
  in.mode = gen.mode;
  in.mode_i = d.mode_i;
  in.tx_valid = d.tx_valid;
  std::memcpy(in.idx, d.idx, sizeof(in.idx));
  in.ld_valid = d.ld_valid;
  in.ld_pair = d.ld_pair;
  in.ld_tap = d.ld_tap;
  in.ld_coef = d.ld_coef;
  in.ld_last = d.ld_last;
  in.cb_valid = d.cb_valid;
  in.cb_write = d.cb_write;
  in.cb_addr = d.cb_addr;
  in.cb_wdata = d.cb_wdata;
  return in;
}

void Bench::step() {
  ThpIn in = input();

  // in reset the control word is zero unless a case asks for noise
  uint8_t ctrl = uint8_t((in.strobe ? 32 : 0) | (in.flush ? 16 : 0) | (in.rate << 2) | in.mode);
  if (!in.rst_n) ctrl = reset_noise ? uint8_t(uniform(0, 63)) : 0;

  const ThpOut dut = port_.drive(in, ctrl);

  const ThpOut exp = model.outputs(in);
  if (trace_ && in.rst_n && exp.dac_valid && model.dac_vector()) {
    const ThpVector& vec = *model.dac_vector();
    std::printf("  trace %lld: strobe %lld mode %d restart %d level %d/%d exp %d/%d dut %d/%d\n",
                (long long)model.now(), (long long)vec.strobe_cycle, vec.mode, vec.restart,
                vec.level[0][0], vec.level[0][kLanes - 1], exp.dac[0][0], exp.dac[0][kLanes - 1],
                dut.dac[0][0], dut.dac[0][kLanes - 1]);
  }
  if (trace_ && (!in.rst_n || in.flush || (in.strobe && in.mode_i != in.mode)))
    std::printf("  trace %lld: rst_n %d flush %d strobe %d rate %d mode %d mode_i %d\n", (long long)model.now(),
                in.rst_n, in.flush, in.strobe, in.rate, in.mode, in.mode_i);
  if (trace_ && (in.ld_valid || (in.cb_valid && in.cb_write) || exp.set_ready != dut.set_ready))
    std::printf("  trace %lld: ld %d/%d p%d t%d last %d cb %d/%d %03x ready exp %x dut %x\n",
                (long long)model.now(), in.ld_valid, exp.ld_ready, in.ld_pair, in.ld_tap, in.ld_last,
                in.cb_valid, in.cb_write, in.cb_addr, exp.set_ready, dut.set_ready);
  compare(in, exp, dut);
  if (in.rst_n && exp.dac_valid && model.dac_vector() && decode_check) decode(*model.dac_vector(), dut);
  if (in.rst_n && exp.dac_valid && model.dac_vector() && partner_check) measure(*model.dac_vector(), dut);

  if (port_.take_error()) fail("assertion in the design");

  if (in.rst_n) {
    model.clock(in);
    gen.clock(d.rate_i, d.mode_i);
  } else {
    model.reset();
    gen.reset();
    for (auto& pd : dec_) pd.active = false;
  }

  port_.edge(in);
  if (++cycles_ > limit_) throw Watchdog();
}

void Bench::compare(const ThpIn& in, const ThpOut& exp, const ThpOut& dut) {
  char buf[64];
  auto check = [&](const char* field, long long e, long long s) {
    if (e != s) {
      char line[160];
      std::snprintf(line, sizeof(line), "%s expected %lld seen %lld", field, e, s);
      fail(line);
    }
  };

  check("tx_ready_o", exp.tx_ready, dut.tx_ready);
  check("ld_ready_o", exp.ld_ready, dut.ld_ready);
  check("dac_valid_o", exp.dac_valid, dut.dac_valid);
  check("hist_valid_o", exp.hist_valid, dut.hist_valid);
  check("set_ready_o", exp.set_ready, dut.set_ready);
  check("full_retrain_o", exp.full_retrain, dut.full_retrain);

  check("evt_o", exp.evt, dut.evt);

  check("cbus_rsp_o.hit", exp.rsp_hit, dut.rsp_hit);
  if (exp.rsp_read || !in.rst_n) check("cbus_rsp_o.rdata", exp.rsp_rdata, dut.rsp_rdata);

  for (int p = 0; p < 4; ++p)
    for (int l = 0; l < kLanes; ++l) {
      if (exp.dac_valid || !in.rst_n) {
        std::snprintf(buf, sizeof(buf), "dac_data_o[%d][%d]", p, l);
        check(buf, exp.dac[p][l], dut.dac[p][l]);
      }
      if (exp.hist_valid || !in.rst_n) {
        std::snprintf(buf, sizeof(buf), "hist_code_o[%d][%d]", p, l);
        check(buf, exp.hist[p][l], dut.hist[p][l]);
      }
    }
}

// Partner-side check of the DUT codes, independent of the bit-exact model
void Bench::decode(const ThpVector& vec, const ThpOut& dut) {
  if (vec.mode != kModeData) return;
  for (int p = 0; p < 4; ++p) {
    PairDecode& pd = dec_[p];
    if (vec.restart) {
      const int16_t* taps = vec.live->taps[p];
      pd.dut = std::make_unique<ThpDecoder>(taps);
      pd.ref_decoder = std::make_unique<ThpDecoder>(taps);
      pd.ref = std::make_unique<ThpDirect>(taps);
      pd.bound = thp_bound(taps);
      pd.active = true;
    }
    if (!pd.active || !pd.bound.valid) continue;
    for (int l = 0; l < kLanes; ++l) {
      const int level = vec.level[p][l];
      const double error = std::fabs(pd.dut->step(dut.dac[p][l], level));
      ++decode_symbols;
      decode_square += error * error;
      if (error > pd.bound.stated + 1e-12) ++stated_excess;
      decode_max = std::max(decode_max, error / pd.bound.full);
      if (error > pd.bound.full + 1e-12) {
        char buf[160];
        std::snprintf(buf, sizeof(buf), "pair %d lane %d decoded error %.5f beyond bound %.5f", p, l,
                      error, pd.bound.full);
        fail(buf);
      }

      // the direct form must decode to the symbol itself
      const double ref_error = std::fabs(pd.ref_decoder->step_value(pd.ref->step(level), level));
      if (ref_error > 1e-6) {
        char buf[160];
        std::snprintf(buf, sizeof(buf), "pair %d direct-form reference off by %.3g", p, ref_error);
        fail(buf);
      }
    }
  }
}

// Partner-side error of the DUT codes and of the direct form on the same levels
void Bench::measure(const ThpVector& vec, const ThpOut& dut) {
  if (vec.mode != kModeData) return;
  for (int p = 0; p < 4; ++p) {
    PartnerPair& pp = partner[p];
    if (vec.restart) {
      if (!std::equal(pp.taps.begin(), pp.taps.end(), vec.live->taps[p])) {
        char buf[96];
        std::snprintf(buf, sizeof(buf), "pair %d entered DATA without the loaded set", p);
        fail(buf);
      }
      pp.dut = std::make_unique<ThpDecoder>(pp.taps.data());
      pp.ref_decoder = std::make_unique<ThpDecoder>(pp.taps.data());
      pp.ref = std::make_unique<ThpDirect>(pp.taps.data());
    }
    if (!pp.dut) continue;
    for (int l = 0; l < kLanes; ++l) {
      const int level = vec.level[p][l];
      const double seen = pp.dut->step(dut.dac[p][l], level);
      const double ideal = pp.ref_decoder->step_value(pp.ref->step(level), level);
      pp.dut_square += seen * seen;
      pp.ref_square += ideal * ideal;
      ++pp.symbols;
    }
  }
}

}  // namespace

namespace {

std::string g_case_dir;

// ============================================================================
// Channel case file
// ============================================================================

struct ChannelCase {
  Taps   taps[4];
  double snr_noisy[4];   // reference slicer SNR with the case noise, dB
};

ChannelCase read_channel(const std::string& name) {
  if (g_case_dir.empty()) throw std::runtime_error("no --case-dir given");
  std::ifstream file(g_case_dir + "/" + name);
  if (!file) throw std::runtime_error("cannot open " + name);

  ChannelCase channel;
  bool seen_tap[4][48] = {};
  bool seen_snr[4] = {};
  for (auto& taps : channel.taps) taps.assign(48, 0);
  std::string line;
  while (std::getline(file, line)) {
    std::istringstream fields(line);
    std::string key;
    fields >> key;
    int pair = -1;
    if (key == "thp") {
      int tap = 0;
      long value = 0;
      fields >> pair >> tap >> value;
      if (!fields || pair < 0 || pair > 3 || tap < 1 || tap > 48 || value < -32768 || value > 32767 ||
          seen_tap[pair][tap - 1])
        throw std::runtime_error(name + ": bad line '" + line + "'");
      channel.taps[pair][size_t(tap - 1)] = int16_t(value);
      seen_tap[pair][tap - 1] = true;
    } else if (key == "snr_ref") {
      double clean = 0.0, noisy = 0.0;
      fields >> pair >> clean >> noisy;
      if (!fields || pair < 0 || pair > 3 || seen_snr[pair])
        throw std::runtime_error(name + ": bad line '" + line.substr(0, 60) + "'");
      channel.snr_noisy[pair] = noisy;
      seen_snr[pair] = true;
    }
  }

  for (int p = 0; p < 4; ++p) {
    if (!seen_snr[p]) throw std::runtime_error(name + ": no snr_ref for pair " + std::to_string(p));
    for (int k = 0; k < 48; ++k)
      if (!seen_tap[p][k])
        throw std::runtime_error(name + ": no thp tap " + std::to_string(k + 1) + " for pair " +
                                 std::to_string(p));
  }
  return channel;
}

void figure(const char* test, const std::string& key, double value, const char* unit) {
  std::printf("FIGURE %s.%s %s %.4f %s\n", kBuild, test, key.c_str(), value, unit);
}

// ============================================================================
// Case helpers
// ============================================================================

const std::vector<int> kRates = kAp ? std::vector<int>{1, 2} : std::vector<int>{0, 1, 2};

void load_and_wait(Bench& b, const std::vector<Taps>& sets) {
  b.load(Bench::words_for(sets, b.rng));
  b.run(64 + b.uniform(2, 20));
}

std::vector<Taps> clean_sets(Bench& b) {
  std::vector<Taps> sets;
  for (int p = 0; p < 4; ++p) sets.push_back(b.random_set());
  return sets;
}

void start(Bench& b) {
  b.reset(b.uniform(2, 4));
  b.set_mode(kModeQuiet);
}

void expect(Bench& b, bool condition, const char* what) {
  if (!condition) b.fail(what);
}

// ============================================================================
// Cases
// ============================================================================

// Random PAM16 streams on random sets, checked bit-exact and by decoding
void case_pam16_random(Bench& b) {
  start(b);
  b.decode_check = true;
  for (int round = 0; round < 6; ++round) {
    b.set_mode(kModeQuiet);
    b.set_rate(kRates[round % kRates.size()]);
    std::vector<Taps> sets = clean_sets(b);
    sets[round % 4] = b.random_taps(round % 2 ? -b.real(1.88, 1.95) : b.real(1.88, 1.95), 12.0);
    load_and_wait(b, sets);
    b.set_mode(kModeData);
    b.run(2500, 0.01);
  }
  b.set_mode(kModeQuiet);
  b.run(20);
  expect(b, b.decode_symbols > 20000, "decoder check saw too few symbols");
  std::printf("  [pam16_random] %lld symbols decoded, worst error %.3f of the full bound, "
              "%lld beyond the stated bound alone, rms error %.5f level\n",
              (long long)b.decode_symbols, b.decode_max, (long long)b.stated_excess,
              std::sqrt(b.decode_square / double(std::max<int64_t>(b.decode_symbols, 1))));
}

// Partner-side SNR loss of the DUT codes against the double-precision direct
// form, on the 100 m 10G precoder sets. The partner slicer noise is the one that
// gives the noisy reference SNR of the case.
void case_partner_loss(Bench& b) {
  constexpr int    kSymbols    = 100000;
  constexpr double kPam16Power = 85.0;
  constexpr double kLossLimit  = 0.1;

  const ChannelCase channel = read_channel("ch_100m_10g.txt");
  start(b);
  for (int p = 0; p < 4; ++p) b.partner[p].taps = channel.taps[p];
  load_and_wait(b, std::vector<Taps>(channel.taps, channel.taps + 4));
  expect(b, b.model.set_ready_mask(b.input()) == 0xF, "sets not ready before the DATA entry");

  // no underruns, so every symbol is PAM16
  b.partner_check = true;
  b.d.mode_i = kModeData;
  b.settle(0.0);
  b.run(kSymbols / kLanes + 16, 0.0);
  b.d.mode_i = kModeQuiet;
  b.settle(0.0);
  b.run(20, 0.0);
  b.partner_check = false;

  // figures and limit
  double worst = -1.0;
  int worst_pair = 0;
  for (int p = 0; p < 4; ++p) {
    const Bench::PartnerPair& pp = b.partner[p];
    const std::string tag = "pair" + std::to_string(p);
    if (pp.symbols < kSymbols) {
      b.fail(tag + ": only " + std::to_string(pp.symbols) + " symbols measured");
      continue;
    }
    const double dut_power = pp.dut_square / double(pp.symbols);
    const double ref_power = pp.ref_square / double(pp.symbols);
    const double noise = kPam16Power * std::pow(10.0, -channel.snr_noisy[p] / 10.0);
    const double loss = 10.0 * std::log10((noise + dut_power) / (noise + ref_power));
    figure("partner_loss", "snr_ref_" + tag, channel.snr_noisy[p], "dB");
    figure("partner_loss", "rms_dut_" + tag, std::sqrt(dut_power), "level");
    figure("partner_loss", "rms_ref_" + tag, std::sqrt(ref_power), "level");
    figure("partner_loss", "loss_" + tag, loss, "dB");
    if (std::sqrt(ref_power) > 1e-6) b.fail(tag + ": direct form does not decode to its own symbols");
    if (loss > worst) {
      worst = loss;
      worst_pair = p;
    }
  }
  figure("partner_loss", "loss_worst", worst, "dB");
  std::printf("  [partner_loss] worst pair %d, %d symbols per pair\n", worst_pair, kSymbols);
  if (worst > kLossLimit) {
    char buf[96];
    std::snprintf(buf, sizeof(buf), "worst loss %.4f dB above %.2f dB", worst, kLossLimit);
    b.fail(buf);
  }
}

// Sets with one or two taps, so that a fault points at its term
void case_tap_isolation(Bench& b) {
  start(b);
  b.decode_check = true;
  const std::vector<std::vector<std::pair<int, int>>> plans = {
      {{1, 6144}}, {{2, 4096}}, {{1, 4096}, {2, -2458}}, {{48, 2048}},
      {{3, -4096}}, {{1, -12000}}, {{2, 8192}, {47, 1000}}, {{1, 15000}, {3, 3000}}};
  for (size_t first = 0; first < plans.size(); first += 4) {
    std::vector<Taps> sets(4, Taps(48, 0));
    for (int p = 0; p < 4; ++p)
      for (const auto& term : plans[first + size_t(p)]) sets[size_t(p)][size_t(term.first - 1)] = int16_t(term.second);
    b.set_mode(kModeQuiet);
    load_and_wait(b, sets);
    b.set_mode(kModeData);
    b.run(400);
  }
  b.set_mode(kModeOff);
  b.run(10);
}

// Pre-fold values at the fold edges, rounding ties and extreme fold counts
void case_fold_corners(Bench& b) {
  start(b);
  auto covered = [&b]() {
    for (int l = 0; l < kLanes; ++l) {
      const ThpUnit::Coverage& cov = b.model.coverage(l);
      if (cov.r_low < 2 || cov.r_high < 2 || cov.tie < 2 || cov.w_max < 2 || cov.w_min < 2) return false;
    }
    return true;
  };

  // fresh sets each round until every corner is reached, at most three rounds
  for (int round = 0; round < 3 && !covered(); ++round) {
    b.set_mode(kModeQuiet);
    std::vector<Taps> sets(4, Taps(48, 0));
    for (int p = 0; p < 2; ++p) {
      sets[p][0] = int16_t(p == 0 ? -16300 : 16300);
      for (int k = 2; k <= 8; ++k) sets[p][k - 1] = int16_t(b.uniform(20000, 30000) * (b.chance(0.5) ? 1 : -1));
    }
    // b1 = 0 and b2 = 0.5: every odd code two symbols back gives a tie
    sets[2][1] = 4096;
    sets[2][2] = 16384;
    sets[2][3] = -8192;
    sets[3][0] = 4096;
    sets[3][1] = 2048;
    for (int k = 3; k <= 6; ++k) sets[3][k - 1] = int16_t(8192 * b.uniform(-3, 3));
    load_and_wait(b, sets);
    b.set_mode(kModeData);

    int phase = 0;
    for (int vector = 0; vector < 3000; ++vector) {
      if (vector % 150 == 0) phase = b.uniform(0, 3);
      while (!b.gen.strobe()) b.run(1);
      b.d.tx_valid = true;
      for (int p = 0; p < 4; ++p) {
        ThpPrecoder trial = b.model.precoder(p);
        const ThpSet& set = b.model.live(p);
        for (int l = 0; l < kLanes; ++l) {
          int best = 0;
          int best_score = -1000000;
          for (int idx = 0; idx < 16; ++idx) {
            ThpPrecoder probe = trial;
            probe.step(2 * idx - 15, set);
            const ThpStepInfo& info = probe.last();
            int score = b.uniform(0, 19);
            if (info.r == -512 || info.r == 512) score += 1000;
            if (info.w == 7 || info.w == -8) score += 2000;
            if (phase == 0) score += 10 * info.w;
            if (phase == 1) score -= 10 * info.w;
            if (score > best_score) {
              best_score = score;
              best = idx;
            }
          }
          b.d.idx[p][l] = uint8_t(best);
          trial.step(2 * best - 15, set);
        }
      }
      b.step();
    }
  }
  b.set_mode(kModeQuiet);
  b.run(16);

  for (int l = 0; l < kLanes; ++l) {
    const ThpUnit::Coverage& cov = b.model.coverage(l);
    std::printf("  [fold_corners] lane %d: R=-512 %lld, R=+512 %lld, ties %lld, W=7 %lld, W=-8 %lld\n", l,
                (long long)cov.r_low, (long long)cov.r_high, (long long)cov.tie, (long long)cov.w_max,
                (long long)cov.w_min);
    expect(b, cov.r_low >= 2 && cov.r_high >= 2 && cov.tie >= 2 && cov.w_max >= 2 && cov.w_min >= 2,
           "fold corner not reached by the stimulus");
  }
}

// Reordered, duplicated, incomplete and out-of-range load streams
void case_load_errors(Bench& b) {
  start(b);
  b.decode_check = true;

  // tap-1 words late, so that an accepted out-of-range b1 would stick
  std::vector<Taps> sets = clean_sets(b);
  std::vector<LoadWord> words, first_taps;
  for (const LoadWord& w : Bench::words_for(sets, b.rng)) {
    if (w.pair == 3 && w.tap == 17) continue;
    (w.tap == 1 ? first_taps : words).push_back({w.pair, w.tap, w.coef, false});
  }
  for (int i = 0; i < 8; ++i) {
    const size_t at = size_t(b.uniform(0, int(words.size()) - 1));
    LoadWord dup = words[at];
    dup.coef = int16_t(dup.coef ^ 0x0155);
    const size_t to = std::min(words.size(), at + 1 + size_t(b.uniform(0, 5)));
    words.insert(words.begin() + long(to), dup);
  }
  const LoadWord bad[] = {{0, 0, 100, false},     {1, 49, 100, false},   {2, 63, -5, false},
                          {0, 1, 16384, false},   {1, 1, -16384, false}, {2, 1, 32767, false},
                          {3, 1, -32768, false}};
  for (const LoadWord& w : bad) words.insert(words.begin() + b.uniform(1, 20), w);
  for (const LoadWord& w : first_taps) words.insert(words.begin() + b.uniform(40, int(words.size())), w);
  words.push_back({3, 50, 7, true});   // dropped, still ends the set
  b.load(words);
  b.run(70);
  expect(b, b.model.set_ready_mask(b.input()) == 0x7, "stream should leave pair 3 incomplete");
  b.set_mode(kModeData);
  b.run(400);
  b.set_mode(kModeQuiet);

  // a clean set afterwards
  load_and_wait(b, clean_sets(b));
  b.set_mode(kModeData);
  b.run(400);
  b.set_mode(kModeTrain);

  // a new set holding pair 0 only clears the other pairs
  std::vector<Taps> one = {b.random_set()};
  b.load(Bench::words_for(one, b.rng));
  b.run(70);
  b.set_mode(kModeData);
  b.run(300);
  b.set_mode(kModeQuiet);

  // b1 just inside the range, in order, back to back
  b.decode_check = false;
  std::vector<Taps> edge = clean_sets(b);
  edge[0][0] = 16383;
  edge[1][0] = -16383;
  b.load(Bench::words_for(edge, b.rng, false), 0.0);
  b.run(70);
  expect(b, b.model.set_ready_mask(b.input()) == 0xF, "edge set should be ready");
  b.set_mode(kModeData);
  b.run(300);
  b.set_mode(kModeOff);
  b.run(10);
}

// Load words offered in DATA mode and during reset are not taken
void case_load_blocked(Bench& b) {
  b.d.rst_n = false;
  b.d.ld_valid = true;
  b.d.ld_pair = 0;
  b.d.ld_tap = 5;
  b.d.ld_coef = 0x1234;
  b.d.ld_last = true;
  b.run(5);
  b.d.ld_valid = false;
  b.d.rst_n = true;
  b.run(2);
  b.bus(false, Bench::tap_addr(0, 5), 0);
  b.set_mode(kModeQuiet);

  load_and_wait(b, clean_sets(b));
  b.set_mode(kModeData);
  b.d.ld_valid = true;
  b.d.ld_pair = 2;
  b.d.ld_tap = 7;
  b.d.ld_coef = -1234;
  b.d.ld_last = true;
  b.run(200);
  for (int k = 1; k <= 48; ++k) b.bus(false, Bench::tap_addr(2, k), 0);
  b.run(4);
  expect(b, b.model.set_ready_mask(b.input()) == 0xF, "sets should stay ready in DATA");

  // the held word transfers once the mode leaves DATA
  b.d.mode_i = kModeQuiet;
  while (b.model.now() < 1000000 && !b.model.outputs(b.input()).ld_ready) b.run(1);
  b.run(1);
  b.d.ld_valid = false;
  b.run(70);
  b.bus(false, Bench::tap_addr(2, 7), 0);
  b.run(4);
}

// Reset in mid-stream, with a bus write and vectors in flight
void case_reset_midstream(Bench& b) {
  start(b);
  b.decode_check = true;
  b.set_rate(2);
  load_and_wait(b, clean_sets(b));
  b.set_mode(kModeData);
  b.run(300);
  b.bus(true, Bench::tap_addr(1, 9), 0x5A5A);
  b.reset(3);

  // mode_i is still DATA: the first strobe is a DATA entry on zero sets
  b.run(200);
  for (int k : {1, 2, 9, 48}) b.bus(false, Bench::tap_addr(1, k), 0);
  b.set_mode(kModeQuiet);

  // partial set before a reset, full set after it
  std::vector<LoadWord> words = Bench::words_for(clean_sets(b), b.rng);
  words.resize(30);
  b.load(words);
  b.d.rst_n = false;
  b.run(1);
  b.d.rst_n = true;
  b.set_mode(kModeQuiet);
  load_and_wait(b, clean_sets(b));
  b.set_mode(kModeData);
  b.run(300);

  // asynchronous assertion while codes are in flight at 2.5G
  b.set_mode(kModeQuiet);
  b.set_rate(2);
  b.set_mode(kModeData);
  b.run(37);
  b.reset(2);
  b.run(40);
}

// Every output at its reset value in reset, whatever ctrl_i shows
void case_reset_ctrl_noise(Bench& b) {
  b.reset_noise = true;
  start(b);
  load_and_wait(b, clean_sets(b));
  b.set_mode(kModeData);
  b.run(50);
  for (int i = 0; i < 6; ++i) {
    b.d.ld_valid = b.chance(0.5);
    b.reset(b.uniform(2, 12));
    b.d.ld_valid = false;
    b.d.mode_i = b.uniform(0, 3);
    b.run(b.uniform(5, 60));
  }
}

// A load word and a PCS vector in the first cycle out of reset
void case_first_cycle(Bench& b) {
  b.d.rst_n = false;
  b.run(3);
  b.d.ld_valid = true;
  b.d.ld_pair = 1;
  b.d.ld_tap = 3;
  b.d.ld_coef = 1234;
  b.d.ld_last = false;
  b.d.mode_i = kModeTrain;
  b.d.tx_valid = true;
  b.d.rst_n = true;
  b.step();
  b.d.ld_valid = false;
  b.run(12);
  b.bus(false, Bench::tap_addr(1, 3), 0);
  b.run(4);

  // DATA sampled in the first cycle is a DATA entry
  b.d.rst_n = false;
  b.run(2);
  b.d.mode_i = kModeData;
  b.d.rst_n = true;
  b.run(30);

  // a rate change sampled in the first cycle flushes its vector
  b.d.rst_n = false;
  b.run(2);
  b.d.mode_i = kModeTrain;
  b.d.rate_i = 2;
  b.d.rst_n = true;
  b.run(30);
}

// DATA entry with sets not ready
void case_entry_not_ready(Bench& b) {
  start(b);
  b.set_mode(kModeData);
  b.run(100);
  b.set_mode(kModeTrain);
  b.run(30);
  b.set_mode(kModeData);
  b.run(50);
  b.set_mode(kModeOff);
  b.run(20);

  // pairs 0 and 2 complete, 1 and 3 not
  std::vector<Taps> sets = clean_sets(b);
  std::vector<LoadWord> words;
  for (const LoadWord& w : Bench::words_for(sets, b.rng))
    if (w.pair == 0 || w.pair == 2) words.push_back(w);
  words.back().last = true;
  b.decode_check = true;
  b.load(words);
  b.run(70);
  b.set_mode(kModeData);
  b.run(300);
  b.set_mode(kModeTrain);
  b.run(20);
  b.set_mode(kModeQuiet);
  b.run(20);

  load_and_wait(b, clean_sets(b));
  b.set_mode(kModeData);
  b.run(200);
  b.set_mode(kModeOff);
  b.run(10);
}

// Readiness exactly 64 clocks after the last change
void case_ready_64(Bench& b) {
  start(b);
  b.set_rate(kAp ? 1 : 0);   // strobe in every cycle

  auto enter_at = [&](int64_t cycle) {
    if (b.model.now() > cycle) {
      b.fail("entry cycle already passed");
      return;
    }
    while (b.model.now() < cycle) b.run(1);
    b.d.mode_i = kModeData;
    b.run(1);
    b.run(60);
    b.set_mode(kModeQuiet);
  };

  for (int offset : {63, 64}) {
    load_and_wait(b, clean_sets(b));
    std::vector<LoadWord> words = Bench::words_for(clean_sets(b), b.rng);
    b.load(words, 0.0);
    const int64_t changed = b.model.now() - 1;
    enter_at(changed + offset);
  }
  for (int offset : {63, 64}) {
    b.run(70);
    b.bus(true, Bench::tap_addr(b.uniform(0, 3), b.uniform(1, 48)), uint32_t(b.uniform(-3000, 3000)));
    const int64_t changed = b.model.now();   // lands at the end of the cycle after the request
    enter_at(changed + offset);
  }
  b.run(10);
}

// The first word of a new set in the DATA entry cycle: every pair is touched
// in that cycle, so no set is ready
void case_entry_with_word(Bench& b) {
  start(b);
  b.set_rate(kAp ? 1 : 0);
  for (int round = 0; round < 2; ++round) {
    load_and_wait(b, clean_sets(b));
    while (!b.gen.strobe()) b.run(1);
    b.d.mode_i = kModeData;
    b.d.ld_valid = true;
    b.d.ld_pair = b.uniform(0, 3);
    b.d.ld_tap = round == 0 ? b.uniform(1, 48) : 0;   // round 1 word is dropped
    b.d.ld_coef = int16_t(b.uniform(-500, 500));
    b.d.ld_last = false;
    b.run(1);
    b.d.ld_valid = false;
    b.run(100);
    b.set_mode(kModeQuiet);
    b.run(10);
  }
}

// Bus writes to the shadow in DATA mode, read-back, unmapped words
void case_cbus_shadow(Bench& b) {
  start(b);
  b.decode_check = true;
  load_and_wait(b, clean_sets(b));
  b.set_mode(kModeData);
  b.run(50);

  for (int i = 0; i < 40; ++i) {
    const int pair = b.uniform(0, 3);
    const int tap = b.uniform(2, 48);
    const uint32_t junk = uint32_t(b.uniform(0, 0xFFFF)) << 16;
    b.bus(true, Bench::tap_addr(pair, tap), junk | uint16_t(b.uniform(-600, 600)));
    b.run(b.uniform(0, 30));
  }
  b.bus(true, Bench::tap_addr(0, 1), 0xFFFFC001u);   // b1 = -1.99988
  b.run(100);
  for (int p = 0; p < 4; ++p)
    for (int k = 1; k <= 48; ++k) b.bus(false, Bench::tap_addr(p, k), 0);
  for (uint16_t addr : {0x0200, 0x0231, 0x023F, 0x0240, 0x01FF, 0x1000, 0x1001, 0x1201, 0x0000, 0x0E30})
    b.bus(false, addr, 0);
  for (uint16_t addr : {0x0600, 0x0A31, 0x1205}) b.bus(true, addr, 0x7777);

  // write then read the same word back to back
  b.bus(true, Bench::tap_addr(3, 30), 0x8123);
  b.bus(false, Bench::tap_addr(3, 30), 0);
  b.bus(false, Bench::tap_addr(3, 30), 0);
  b.run(80);

  // the edits go live at the next DATA entry
  b.set_mode(kModeTrain);
  b.set_mode(kModeData);
  b.run(400);

  // a bus write does not begin a new set, but the next load word does
  b.set_mode(kModeQuiet);
  b.bus(true, Bench::tap_addr(2, 4), 0x0100);
  b.run(4);
  b.load({{1, 6, 300, false}});
  b.run(70);
  b.set_mode(kModeData);
  b.run(40);
  b.set_mode(kModeOff);
  b.run(8);
}

// Underruns in every mode
void case_underrun_modes(Bench& b) {
  start(b);
  load_and_wait(b, clean_sets(b));
  for (int mode : {kModeOff, kModeQuiet, kModeTrain, kModeData, kModeQuiet}) {
    b.d.mode_i = mode;
    b.settle(0.3);
    for (int i = 0; i < 200; ++i) {
      b.randomize_tx(0.3);
      b.step();
    }
  }
  b.set_mode(kModeData);
  for (int i = 0; i < 20; ++i) {   // a run of underruns in DATA
    b.randomize_tx(1.0);
    b.step();
  }
  b.run(40);
}

// Every rate of the build with its DAC delay, refused rates
void case_rates(Bench& b) {
  start(b);
  b.decode_check = true;
  load_and_wait(b, clean_sets(b));
  for (int rate : kRates) {
    b.set_mode(kModeTrain);
    b.set_rate(rate);
    b.run(60);
    b.set_mode(kModeData);
    b.run(300);
    b.set_mode(kModeQuiet);
  }
  b.d.rate_i = 3;
  b.run(40);
  if (kAp) {
    b.d.rate_i = 0;
    b.run(40);
  }
  b.set_rate(kRates.back());
  b.set_mode(kModeData);
  b.run(200);
}

// Rate changes in DATA mode drop the vectors in flight and clear the state
void case_flush(Bench& b) {
  start(b);
  b.decode_check = true;
  b.set_rate(2);
  load_and_wait(b, clean_sets(b));
  b.set_mode(kModeData);
  for (int i = 0; i < 6; ++i) {
    b.run(b.uniform(40, 200));
    b.d.rate_i = kRates[size_t(b.uniform(0, int(kRates.size()) - 1))];
  }
  b.run(100);

  // a load error and an underrun in the strobe that samples a new rate
  b.set_mode(kModeQuiet);
  for (int i = 0; i < 4; ++i) {
    while (!b.gen.strobe()) b.run(1);
    for (int rate : kRates)
      if (rate != b.gen.rate) b.d.rate_i = rate;
    b.d.ld_valid = true;
    b.d.ld_tap = 0;
    b.d.ld_last = false;
    b.randomize_tx(1.0);
    b.step();
    b.d.ld_valid = false;
    expect(b, b.gen.flush, "rate change did not flush");
    b.run(30);
  }
  b.set_mode(kModeOff);
  b.run(10);
}

// Everything at once, including resets
void case_random_mix(Bench& b) {
  start(b);
  for (int action = 0; action < 160; ++action) {
    switch (b.uniform(0, 9)) {
      case 0:
      case 1:
        b.d.mode_i = b.uniform(0, 3);
        b.settle();
        break;
      case 2:
        b.d.rate_i = b.uniform(0, 3);
        b.settle();
        break;
      case 3:
      case 4:
        if (b.gen.mode != kModeData && b.d.mode_i != kModeData) {
          std::vector<Taps> sets = clean_sets(b);
          if (b.chance(0.3)) sets[0][0] = int16_t(b.uniform(-32768, 32767));
          std::vector<LoadWord> words = Bench::words_for(sets, b.rng);
          if (b.chance(0.5)) words.resize(size_t(b.uniform(1, int(words.size()))));
          if (b.chance(0.3)) words.push_back(words[size_t(b.uniform(0, int(words.size()) - 1))]);
          if (b.chance(0.3)) words.back().last = true;
          b.load(words, 0.1);
          b.run(2);
        }
        break;
      case 5:
      case 6: {
        const int n = b.uniform(1, 12);
        for (int i = 0; i < n; ++i) {
          const uint16_t addr = b.chance(0.8) ? Bench::tap_addr(b.uniform(0, 3), b.uniform(2, 48))
                                              : uint16_t(b.uniform(0, 0x1FFF));
          b.bus(b.chance(0.5), addr, uint32_t(b.uniform(-4000, 4000)));
        }
        b.run(2);
        break;
      }
      case 7:
        if (b.chance(0.15)) b.reset(b.uniform(1, 3));
        break;
      default:
        b.run(b.uniform(10, 120), 0.05);
        break;
    }
  }
  b.run(50);
}

// ============================================================================
// Runner
// ============================================================================

struct Case {
  const char* name;
  void (*body)(Bench&);
};

const Case kCases[] = {
    {"pam16_random", case_pam16_random},     {"partner_loss", case_partner_loss},
    {"tap_isolation", case_tap_isolation},
    {"fold_corners", case_fold_corners},
    {"load_errors", case_load_errors},       {"load_blocked", case_load_blocked},
    {"reset_midstream", case_reset_midstream}, {"reset_ctrl_noise", case_reset_ctrl_noise},
    {"first_cycle", case_first_cycle},
    {"entry_not_ready", case_entry_not_ready}, {"ready_64", case_ready_64},
    {"entry_with_word", case_entry_with_word}, {"cbus_shadow", case_cbus_shadow},       {"underrun_modes", case_underrun_modes},
    {"rates", case_rates},                   {"flush", case_flush},
    {"random_mix", case_random_mix},
};

uint64_t seed_of(const std::string& name, uint64_t base) {
  uint64_t h = 1469598103934665603ull ^ base;
  for (char c : name) h = (h ^ uint8_t(c)) * 1099511628211ull;
  return h;
}

}  // namespace

int main(int argc, char** argv) {
  std::string only;
  uint64_t base = 1;
  int64_t limit = 400000;
  for (int i = 1; i < argc; ++i) {
    const std::string arg = argv[i];
    if (arg == "--case" && i + 1 < argc) only = argv[++i];
    else if (arg == "--seed" && i + 1 < argc) base = std::strtoull(argv[++i], nullptr, 0);
    else if (arg == "--watchdog" && i + 1 < argc) limit = std::strtoll(argv[++i], nullptr, 0);
    else if (arg == "--case-dir" && i + 1 < argc) g_case_dir = argv[++i];
    else if (arg == "--list") {
      for (const Case& c : kCases) std::printf("%s.%s\n", kBuild, c.name);
      return 0;
    }
  }

  int failed = 0;
  int ran = 0;
  for (const Case& c : kCases) {
    if (!only.empty() && only != c.name) continue;
    ++ran;
    std::string reason;
    int errors = 0;
    try {
      Bench bench(c.name, seed_of(c.name, base), limit, argc, argv);
      c.body(bench);
      errors = bench.errors;
      if (errors) reason = std::to_string(errors) + (errors == 1 ? " error" : " errors");
    } catch (const Watchdog& w) {
      errors = 1;
      reason = w.what();
    } catch (const std::exception& e) {
      errors = 1;
      reason = e.what();
    }
    if (errors) {
      ++failed;
      std::printf("FAIL %s.%s (%s)\n", kBuild, c.name, reason.c_str());
    } else {
      std::printf("PASS %s.%s\n", kBuild, c.name);
    }
    std::fflush(stdout);
  }
  if (ran == 0) {
    std::printf("FAIL %s.%s (no such case)\n", kBuild, only.c_str());
    return 1;
  }
  return failed ? 1 : 0;
}
