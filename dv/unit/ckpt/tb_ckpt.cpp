// ============================================================================
// tb_ckpt.cpp : dk_ckpt unit testbench against the cycle model
// ============================================================================

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <stdexcept>
#include <string>
#include <vector>

#include "ckpt_unit_model.h"

#ifndef CKPT_SELF_TEST
#include "Vdk_ckpt.h"
#include "verilated.h"
#include "dk_cov.h"
#endif

#ifndef CKPT_AP_BUILD
#error "CKPT_AP_BUILD must be 0 or 1"
#endif

using namespace dk;

namespace {

constexpr bool kAp = CKPT_AP_BUILD != 0;
const char* const kBuild = kAp ? "ckpt_ap" : "ckpt_full";
const int kWords = ckpt_words(kAp);

constexpr int kModeOff   = 0;
constexpr int kModeTrain = 2;
constexpr int kModeData  = 3;

struct Watchdog : std::runtime_error {
  Watchdog() : std::runtime_error("cycle watchdog expired") {}
};

// ============================================================================
// Independent SECDED reference
// ============================================================================

// Classic positional form: codeword position n (1..38) holds a check bit at
// every power of two and the data bits in order elsewhere, position 0 holds
// the overall parity. The syndrome is the XOR of the positions of set bits.
struct RefCode {
  int data_pos[32];
  int check_pos[6];

  RefCode() {
    int i = 0;
    for (int n = 1; n <= 38; ++n) {
      if ((n & (n - 1)) == 0) continue;
      data_pos[i++] = n;
    }
    for (int j = 0; j < 6; ++j) check_pos[j] = 1 << j;
  }

  // positional array to the layout of the bus word: c[31:0] data, c[37:32] checks, c[38] parity
  uint64_t encode(uint32_t data) const {
    int pos[39] = {};
    for (int i = 0; i < 32; ++i) pos[data_pos[i]] = (data >> i) & 1;
    for (int j = 0; j < 6; ++j) {
      int sum = 0;
      for (int n = 1; n <= 38; ++n)
        if ((n & (1 << j)) && n != check_pos[j]) sum ^= pos[n];
      pos[check_pos[j]] = sum;
    }
    int all = 0;
    for (int n = 1; n <= 38; ++n) all ^= pos[n];
    uint64_t code = data;
    for (int j = 0; j < 6; ++j) code |= uint64_t(pos[check_pos[j]]) << (32 + j);
    return code | (uint64_t(all) << 38);
  }

  int syndrome(uint64_t word) const {
    int s = 0;
    for (int i = 0; i < 32; ++i)
      if ((word >> i) & 1) s ^= data_pos[i];
    for (int j = 0; j < 6; ++j)
      if ((word >> (32 + j)) & 1) s ^= check_pos[j];
    return s;
  }

  static int parity(uint64_t word) {
    int e = 0;
    for (int n = 0; n < 39; ++n) e ^= int((word >> n) & 1);
    return e;
  }
};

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
    mode = kModeOff;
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
// Coefficient holders: every mapped word of the build
// ============================================================================

struct HolderWord {
  bool     mapped = false;
  bool     is_unsigned = false;
  int      width = 0;
  int      holder = 0;
  uint32_t value = 0;    // low width bits
};

class Holders {
 public:
  Holders() : words_(0x2000) {
    const int echo = kAp ? 128 : 256;
    const int next = kAp ? 32 : 64;
    for (int p = 0; p < 4; ++p) {
      const int base = p * 0x400;
      for (int k = 0; k < echo; ++k) map(base + k, 26, false, p * 5 + 1);
      for (int j = 0; j < 3; ++j)
        for (int k = 0; k < next; ++k) map(base + 0x100 + 0x40 * j + k, 26, false, p * 5 + 2);
      for (int k = 0; k < 24; ++k) map(base + 0x1C0 + k, 28, false, p * 5 + 3);
      for (int k = 1; k <= 48; ++k) map(base + 0x200 + k, 16, false, 20);
      map(base + 0x240, 24, true, p * 5);
      map(base + 0x241, 24, false, p * 5);
      map(base + 0x242, 24, false, p * 5);
      map(base + 0x250, 32, false, 21);
      for (int k = 1; k <= 48; ++k) map(base + 0x300 + k, 24, false, p * 5 + 4);
    }
    map(0x1000, 32, false, 21);
    map(0x1001, 32, false, 21);
  }

  const std::vector<uint16_t>& mapped() const { return mapped_; }
  const HolderWord& word(uint16_t addr) const { return words_[addr & 0x1FFF]; }
  bool is_mapped(uint16_t addr) const { return words_[addr & 0x1FFF].mapped; }

  uint32_t stored(uint16_t addr) const { return words_[addr & 0x1FFF].value; }
  uint32_t mask(uint16_t addr) const {
    const int w = words_[addr & 0x1FFF].width;
    return w >= 32 ? 0xFFFFFFFFu : ((uint32_t(1) << w) - 1);
  }
  void set(uint16_t addr, uint32_t value) { words_[addr & 0x1FFF].value = value & mask(addr); }

  uint32_t extend(uint16_t addr, uint32_t value) const {
    const HolderWord& w = words_[addr & 0x1FFF];
    if (w.width >= 32 || w.is_unsigned) return value;
    const uint32_t sign = uint32_t(1) << (w.width - 1);
    return (value & sign) ? (value | ~mask(addr)) : value;
  }

  void randomize(std::mt19937_64& rng) {
    for (uint16_t addr : mapped_) set(addr, uint32_t(rng()));
  }

  void clear_pipe() {
    stage1_ = Req();
    stage2_ = Sample();
  }

  // answers of the cycle: the sample taken in the cycle after the request
  void outputs(CbusRsp* rsp) const {
    for (int i = 0; i < kCkptHolders; ++i) rsp[i] = CbusRsp();
    if (stage2_.valid) {
      rsp[stage2_.holder].hit = true;
      rsp[stage2_.holder].rdata = stage2_.rdata;
    }
  }

  // sampled reads of the snapshot, by address (low width bits)
  std::map<uint16_t, uint32_t> snap_sample;

  // words sampled for diagnostic reads, in bus order, 0 for an unmapped address
  std::deque<std::pair<int64_t, uint32_t>> diag_sample;

  // end of the cycle: sample, adaptation, landing write, new request
  void clock(const CbusReq& req, bool from_ckpt, std::mt19937_64& rng, double adapt_rate, bool from_diag = false,
             int64_t grant = 0) {
    stage2_ = Sample();
    if (stage1_.from_diag) {
      const bool hit = !stage1_.write && is_mapped(stage1_.addr);
      diag_sample.emplace_back(stage1_.grant, hit ? extend(stage1_.addr, stored(stage1_.addr)) : 0u);
    }
    if (stage1_.valid && !stage1_.write && is_mapped(stage1_.addr)) {
      stage2_.valid = true;
      stage2_.holder = word(stage1_.addr).holder;
      stage2_.rdata = extend(stage1_.addr, stored(stage1_.addr));
      if (stage1_.from_ckpt && !stage1_.from_diag) snap_sample[stage1_.addr] = stored(stage1_.addr);
    }

    if (adapt_rate > 0.0) {
      std::uniform_real_distribution<double> real(0.0, 1.0);
      std::uniform_int_distribution<size_t> pick(0, mapped_.size() - 1);
      for (int i = 0; i < 4; ++i)
        if (real(rng) < adapt_rate) set(mapped_[pick(rng)], uint32_t(rng()));
    }

    if (stage1_.valid && stage1_.write && is_mapped(stage1_.addr)) set(stage1_.addr, stage1_.wdata);

    stage1_.valid = req.valid;
    stage1_.write = req.write;
    stage1_.addr = req.addr & 0x1FFF;
    stage1_.wdata = req.wdata;
    stage1_.from_ckpt = from_ckpt;
    stage1_.from_diag = from_diag && req.valid;
    stage1_.grant = grant;
  }

 private:
  struct Req {
    bool     valid = false;
    bool     write = false;
    uint16_t addr = 0;
    uint32_t wdata = 0;
    bool     from_ckpt = false;
    bool     from_diag = false;
    int64_t  grant = 0;
  };
  struct Sample {
    bool     valid = false;
    int      holder = 0;
    uint32_t rdata = 0;
  };

  void map(int addr, int width, bool is_unsigned, int holder) {
    HolderWord& w = words_[addr];
    w.mapped = true;
    w.width = width;
    w.is_unsigned = is_unsigned;
    w.holder = holder;
    mapped_.push_back(uint16_t(addr));
  }

  std::vector<HolderWord> words_;
  std::vector<uint16_t>   mapped_;
  Req                     stage1_;
  Sample                  stage2_;
};

// ============================================================================
// Design under test behind one interface
// ============================================================================

#ifndef CKPT_SELF_TEST

template <std::size_t N>
void wide_set(VlWide<N>& value, int lo, int width, uint64_t field) {
  for (int i = 0; i < width; ++i) {
    const int bit = lo + i;
    const uint32_t mask = uint32_t(1) << (bit % 32);
    if ((field >> i) & 1) value[bit / 32] |= mask;
    else value[bit / 32] &= ~mask;
  }
}

class DesignPort {
 public:
  ~DesignPort() { dk_cov_write(ctx_.get(), "ckpt"); }

  DesignPort(uint64_t seed, int argc, char** argv) {
    ctx_ = std::make_unique<VerilatedContext>();
    ctx_->commandArgs(argc, argv);
    ctx_->randReset(2);
    ctx_->randSeed(int(seed & 0x7FFFFFFF));
    ctx_->fatalOnError(false);
    top_ = std::make_unique<Vdk_ckpt>(ctx_.get(), "top");
    top_->clk_i = 0;
    top_->rst_ni = 1;
    top_->run_i = 1;
    top_->eval();
  }

  CkptOut drive(const CkptIn& in) {
    top_->clk_i = 0;
    top_->rst_ni = in.rst_n;
    // dk_rst_sync raises its run copy with the synchronized reset
    top_->run_i = in.rst_n;
    top_->ctrl_i = uint8_t((in.strobe ? 32 : 0) | (in.flush ? 16 : 0) | ((in.rate & 3) << 2) | (in.mode & 3));
    top_->apb_req_i = pack(in.apb);
    top_->diag_req_i = (uint32_t(in.diag.valid) << 13) | (in.diag.addr & 0x1FFF);
    top_->diag_flush_i = in.diag_flush;
    CbusRsp any;
    for (const CbusRsp& rsp : in.rsp) {
      any.hit = any.hit || rsp.hit;
      any.rdata |= rsp.rdata;
    }
    top_->cbus_rsp_i = (uint64_t(any.hit) << 32) | any.rdata;
    top_->cmd_i = in.cmd;
    const CkptInject& j = in.inject;
    top_->inject_i = (uint32_t(j.en) << 24) | (uint32_t(j.double_bit) << 23) | (uint32_t(j.bit_a & 63) << 17)
                     | (uint32_t(j.bit_b & 63) << 11) | uint32_t(j.index & 0x7FF);
    top_->eval();

    CkptOut out;
    const uint64_t req = top_->cbus_req_o;
    out.req.valid = (req >> 46) & 1;
    out.req.write = (req >> 45) & 1;
    out.req.addr = uint16_t((req >> 32) & 0x1FFF);
    out.req.wdata = uint32_t(req);
    out.evt = uint8_t(top_->evt_o);
    const int status = top_->status_o;
    out.bank[1] = (status >> 4) & 3;
    out.bank[0] = (status >> 2) & 3;
    out.snap_busy = (status >> 1) & 1;
    out.rb_busy = status & 1;
    out.diag_ready = top_->diag_ready_o;
    const uint64_t rsp = top_->diag_rsp_o;
    out.diag_rsp.valid = (rsp >> 32) & 1;
    out.diag_rsp.rdata = uint32_t(rsp);
    return out;
  }

  void edge(const CkptIn&) {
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
  static uint64_t pack(const CbusReq& r) {
    return (uint64_t(r.valid) << 46) | (uint64_t(r.write) << 45) | (uint64_t(r.addr & 0x1FFF) << 32) | r.wdata;
  }

  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vdk_ckpt> top_;
};

#else

// Bench self-test: the cycle model stands in for the design, with a planted
// fault chosen by CKPT_FAULT (0 for none) disturbing one of its outputs.
class DesignPort {
 public:
  DesignPort(uint64_t, int, char**) : model_(kAp) {
    const char* fault = std::getenv("CKPT_FAULT");
    fault_ = fault ? std::atoi(fault) : 0;
  }

  CkptOut drive(const CkptIn& in) {
    CkptOut out = model_.outputs(in);
    switch (fault_) {
      case 1:   // corrected word written uncorrected
        if ((out.evt & kEvtRbCorrected) && out.req.write) out.req.wdata ^= 1;
        break;
      case 2:   // APB write does not abandon
        if (apb_write_q_ && (out.evt & kEvtSnapAbandon)) out.evt &= uint8_t(~kEvtSnapAbandon);
        break;
      case 3:   // events not registered
        if (in.rst_n) out.evt = model_.raised(in);
        break;
      case 4:   // snapshot read taken from the wrong word
        if (out.req.valid && !out.req.write && !apb_q_ && model_.snap_issued() == 8) out.req.addr ^= 1;
        break;
      case 5:   // bus request not registered
        if (in.rst_n) out.req = model_.grant(in);
        break;
      case 6:   // rb_empty missing
        out.evt &= uint8_t(~kEvtRbEmpty);
        break;
      case 7:   // APB request lost on the bus
        if (apb_q_) out.req = CbusReq();
        break;
      case 8:   // snap_start with rb_start and no VALID bank does not report snap_abandon
        if (both_start_q_) out.evt &= uint8_t(~kEvtSnapAbandon);
        break;
      case 9:   // promote in the completion cycle acts on the new PENDING bank
        if (promoted_ >= 0) {
          out.bank[promoted_] = kBankValid;
          out.bank[1 - promoted_] = kBankEmpty;
        }
        break;
      case 10:  // every seventh diagnostic answer lost
        if (out.diag_rsp.valid && ++answers_ % 7 == 0) out.diag_rsp.valid = false;
        break;
      case 11:  // diagnostic answer taken from the wrong cycle
        out.diag_rsp.rdata = rsp_q2_;
        break;
      case 12:  // diag_ready_o high with the buffer full
        out.diag_ready = in.rst_n;
        break;
      default:
        break;
    }
    return out;
  }

  void edge(const CkptIn& in) {
    rsp_q2_ = rsp_q_;
    rsp_q_ = 0;
    for (const CbusRsp& rsp : in.rsp) rsp_q_ |= rsp.rdata;
    const bool complete = model_.snap_completes_now() && in.rst_n && (in.cmd & kCmdPromote);
    promoted_ = complete ? model_.snap_bank() : -1;
    apb_q_ = in.rst_n && in.apb.valid;
    apb_write_q_ = apb_q_ && in.apb.write;
    both_start_q_ = in.rst_n && (in.cmd & kCmdSnapStart) && (in.cmd & kCmdRbStart) && !model_.snap_busy();
    model_.clock(in);
    if (promoted_ >= 0 && model_.bank(promoted_) != kBankPending) promoted_ = -1;
  }

  bool take_error() { return false; }

 private:
  CkptUnit model_;
  int      fault_ = 0;
  int      promoted_ = -1;
  bool     apb_q_ = false;         // the bus of this cycle carries an APB request
  bool     apb_write_q_ = false;
  bool     both_start_q_ = false;
  int64_t  answers_ = 0;
  uint32_t rsp_q_ = 0;      // ORed answers of the cycle before and the one before that
  uint32_t rsp_q2_ = 0;
};

#endif

// ============================================================================
// Bench: DUT, model, holders and checks
// ============================================================================

enum class Apb { kNone, kReads, kMixed };

class Bench {
 public:
  Bench(const std::string& name, uint64_t seed, int64_t limit, int argc, char** argv)
      : rng(seed), model(kAp), port_(seed, argc, argv), name_(name), limit_(limit) {
    gen.reset();
    holders.randomize(rng);
  }

  std::mt19937_64 rng;
  CkptUnit model;
  CtrlGen  gen;
  Holders  holders;

  // stimulus settings
  bool       rst_n = true;
  int        rate_i = kAp ? 1 : 0;
  int        mode_i = kModeOff;
  Apb        apb = Apb::kNone;
  double     apb_rate = 0.5;       // chance of a request in a cycle that may carry one
  double     adapt_rate = 0.2;
  bool       freeze_in_rollback = true;
  bool       hold_adapt = false;    // set from a scramble to the next snapshot
  bool       coincide = false;     // starts may meet a flush, a mode change or an APB write
  bool       inject_noise = false; // new CKPT_INJECT value in every cycle
  bool       reset_noise = std::getenv("CKPT_RESET_NOISE") != nullptr;   // random commands while in reset
  CkptInject inject;

  // diagnostic requester: chance of a request, of a flush, request held until taken
  double diag_rate = 0.0;
  double diag_flush_rate = 0.0;
  bool   diag_hold = true;
  bool   diag_flush = false;   // one-cycle override
  int64_t diag_taken = 0;
  int64_t diag_answers = 0;
  int64_t diag_dropped = 0;
  int64_t diag_flushes = 0;

  // every request taken has been granted or flushed, every read answered or flushed
  bool diag_drained() const { return diag_order_.empty() && diag_expect_.empty() && !diag_bus_q_; }

  // one-cycle overrides
  uint8_t cmd = 0;
  bool    force_apb = false;
  CbusReq forced;
  bool    no_apb_write = false;

  // counters of the design's outputs
  int     errors = 0;
  int64_t evt_count[6] = {};
  int     rb_writes = 0;           // design's rollback writes since the last rollback start
  std::vector<std::pair<uint16_t, uint32_t>> rb_log;   // the same writes, address and data
  std::map<uint16_t, uint32_t> bank_sample[2];         // sampled words of the last completed snapshot per bank
  CkptOut last_dut;                                    // design's outputs of the last cycle

  void fail(const std::string& what) {
    if (errors < 10 || std::getenv("CKPT_VERBOSE"))
      std::printf("  [%s] cycle %lld: %s\n", name_.c_str(), (long long)model.now(), what.c_str());
    ++errors;
  }

  int64_t events(uint8_t bit) const { return evt_count[__builtin_ctz(bit)]; }

  void expect(bool ok, const std::string& what) {
    if (!ok) fail(what);
  }

  int uniform(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng); }
  bool chance(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng) < p; }

  bool mode_change_now() const { return gen.mode != last_mode_; }

  void step();

  void run(int n) {
    for (int i = 0; i < n; ++i) step();
  }

  template <typename Pred>
  void until(Pred done, int64_t limit = 200000) {
    int64_t guard = 0;
    while (!done()) {
      step();
      if (++guard > limit) throw Watchdog();
    }
  }

  // one command; without coincide a start waits out a flush or mode change and blocks APB writes
  void issue(uint8_t command) {
    const bool start = command & (kCmdSnapStart | kCmdRbStart);
    if (start && !coincide) until([&] { return !gen.flush && !mode_change_now(); }, 64);
    cmd = command;
    if (start && !coincide) no_apb_write = true;
    step();
  }

  void reset(int n) {
    rst_n = false;
    run(n);
    rst_n = true;
  }

  void settle() {
    until([&] { return gen.strobe(); }, 16);
    step();
    until([&] { return !gen.flush; }, 16);
  }

  void set_rate(int rate) {
    rate_i = rate;
    settle();
  }

  void set_mode(int mode) {
    mode_i = mode;
    settle();
  }

  // ---- whole operations
  bool snapshot() {
    if (model.snap_busy() || model.rb_busy()) return false;
    hold_adapt = false;
    issue(kCmdSnapStart);
    until([&] { return !model.snap_busy(); });
    return model.bank(model.snap_bank()) == kBankPending;
  }

  void rollback() {
    issue(kCmdRbStart);
    until([&] { return !model.rb_busy(); });
    run(2);
  }

  // snapshot values against the holders after a rollback of the first count words
  void check_holders(int count, const std::map<uint16_t, uint32_t>& before, const char* what) {
    int bad = 0;
    for (int k = 0; k < kWords; ++k) {
      const uint16_t addr = ckpt_word_addr(kAp, k);
      const auto snap = holders.snap_sample.find(addr);
      if (snap == holders.snap_sample.end()) {
        fail(std::string(what) + ": no snapshot sample of word " + std::to_string(k));
        return;
      }
      const uint32_t want = k < count ? snap->second : before.at(addr);
      if (holders.stored(addr) != want && bad++ < 3) {
        char line[200];
        std::snprintf(line, sizeof(line), "%s: holder word %d (0x%04x) expected 0x%08x seen 0x%08x", what, k, addr,
                      want, holders.stored(addr));
        fail(line);
      }
    }
  }

  std::map<uint16_t, uint32_t> scramble() {
    hold_adapt = true;
    std::map<uint16_t, uint32_t> before;
    for (uint16_t addr : holders.mapped()) {
      holders.set(addr, uint32_t(rng()));
      before[addr] = holders.stored(addr);
    }
    return before;
  }

 private:
  CbusReq make_apb();
  CbusRdReq make_diag();
  void check_diag(const CkptIn& in, const CkptOut& dut, bool granted);
  void compare(const CkptOut& exp, const CkptOut& dut);

  // requests taken by the design in order, reads granted and not yet answered, recent flushes
  CbusRdReq diag_pending_;
  std::deque<uint16_t> diag_order_;
  std::deque<std::pair<int64_t, uint32_t>> diag_expect_;
  std::deque<int64_t> diag_flush_at_;
  bool diag_bus_q_ = false;
  uint16_t diag_addr_q_ = 0;

  DesignPort  port_;
  std::string name_;
  int64_t     limit_;
  int64_t     cycles_ = 0;
  int         apb_gap_ = 0;
  bool        apb_q_ = false;   // the bus of this cycle carries an APB request
  int         last_mode_ = kModeOff;
  int64_t     trace_from_ = std::getenv("CKPT_TRACE") ? std::atoll(std::getenv("CKPT_TRACE")) : -1;
  int64_t     trace_to_ = std::getenv("CKPT_TRACE") ? trace_from_ + 40 : -2;
};

CbusReq Bench::make_apb() {
  CbusReq r;
  if (!rst_n) return r;
  if (force_apb) return forced;
  if (apb == Apb::kNone || apb_gap_ > 0 || !chance(apb_rate)) return r;
  r.valid = true;
  r.write = apb == Apb::kMixed && !no_apb_write && chance(0.4);
  const auto& mapped = holders.mapped();
  r.addr = chance(0.9) ? mapped[size_t(uniform(0, int(mapped.size()) - 1))] : uint16_t(uniform(0, 0x1FFF));
  r.wdata = uint32_t(rng());
  return r;
}

void Bench::step() {
  CkptIn in;
  in.rst_n = rst_n;
  in.strobe = rst_n && gen.strobe();
  in.flush = rst_n && gen.flush;
  in.rate = rst_n ? gen.rate : 0;
  in.mode = rst_n ? gen.mode : 0;
  in.apb = make_apb();
  holders.outputs(in.rsp);
  in.cmd = rst_n ? cmd : reset_noise ? uint8_t(uniform(0, 127)) : 0;
  if (inject_noise) {
    inject.en = chance(0.5);
    inject.double_bit = chance(0.5);
    inject.bit_a = uniform(0, 40);
    inject.bit_b = uniform(0, 40);
    inject.index = uniform(0, 40);
  }
  in.inject = inject;
  in.diag = make_diag();
  in.diag_flush = rst_n && (diag_flush || (diag_flush_rate > 0.0 && chance(diag_flush_rate)));

  const CkptOut dut = port_.drive(in);
  const CkptOut exp = model.outputs(in);
  const bool diag_granted = rst_n && model.diag_granted(in);
  if (model.now() >= trace_from_ && model.now() <= trace_to_)
    std::printf("  trace %lld: rst_n %d strobe %d flush %d mode %d apb %d/%d %04x cmd %02x | req exp %d/%d %04x "
                "dut %d/%d %04x | evt exp %02x dut %02x | banks %d%d/%d%d busy %d%d/%d%d\n",
                (long long)model.now(), in.rst_n, in.strobe, in.flush, in.mode, in.apb.valid, in.apb.write,
                in.apb.addr, in.cmd, exp.req.valid, exp.req.write, exp.req.addr, dut.req.valid, dut.req.write,
                dut.req.addr, exp.evt, dut.evt, exp.bank[0], exp.bank[1], dut.bank[0], dut.bank[1], exp.snap_busy,
                exp.rb_busy, dut.snap_busy, dut.rb_busy);
  compare(exp, dut);
  if (port_.take_error()) fail("assertion in the design");
  check_diag(in, dut, diag_granted);

  // design's outputs as seen by the supervisor
  if (rst_n) {
    for (int i = 0; i < 6; ++i)
      if (dut.evt & (1 << i)) ++evt_count[i];
    if (dut.req.valid && dut.req.write && !apb_q_) {
      ++rb_writes;
      rb_log.emplace_back(dut.req.addr, dut.req.wdata);
    }
  }
  last_dut = dut;

  const bool frozen = hold_adapt || (freeze_in_rollback && (model.rb_busy() || (cmd & kCmdRbStart)));
  holders.clock(dut.req, rst_n && dut.req.valid && !apb_q_, rng, frozen ? 0.0 : adapt_rate, diag_bus_q_,
                model.now() - 1);
  if (!rst_n) {
    holders.clear_pipe();
    holders.diag_sample.clear();
  }
  diag_bus_q_ = diag_granted;

  const bool snap_was = model.snap_busy();
  const bool rb_was = model.rb_busy();
  const uint8_t raised = rst_n ? model.raised(in) : 0;
  model.clock(in);
  apb_q_ = rst_n && in.apb.valid;
  if (snap_was && !model.snap_busy() && (raised & kEvtSnapDone)) bank_sample[model.snap_bank()] = holders.snap_sample;
  if (!snap_was && model.snap_busy()) holders.snap_sample.clear();
  if (!rb_was && model.rb_busy()) {
    rb_writes = 0;
    rb_log.clear();
  }
  if (rst_n) {
    last_mode_ = in.mode;
    gen.clock(rate_i, mode_i);
  } else {
    last_mode_ = kModeOff;
    gen.reset();
  }
  port_.edge(in);

  apb_gap_ = in.apb.valid ? 1 : std::max(0, apb_gap_ - 1);
  cmd = 0;
  force_apb = false;
  no_apb_write = false;
  diag_flush = false;
  if (++cycles_ > limit_) throw Watchdog();
}

// Behaves as the request register of dk_diag: a held request stays until it is taken
CbusRdReq Bench::make_diag() {
  if (!rst_n) {
    diag_pending_ = CbusRdReq();
    return diag_pending_;
  }
  if (diag_pending_.valid && diag_hold) return diag_pending_;
  diag_pending_ = CbusRdReq();
  if (diag_rate > 0.0 && chance(diag_rate)) {
    diag_pending_.valid = true;
    const auto& mapped = holders.mapped();
    diag_pending_.addr = chance(0.9) ? mapped[size_t(uniform(0, int(mapped.size()) - 1))] : uint16_t(uniform(0, 0x1FFF));
  }
  return diag_pending_;
}

// Diagnostic reads against the rules of the port, independent of the unit model: requests go
// on the bus in the order taken, each read is answered four cycles after its grant with the
// word the holders sampled, and only a flush drops a read.
void Bench::check_diag(const CkptIn& in, const CkptOut& dut, bool granted) {
  const int64_t now = model.now();
  if (!rst_n) {
    diag_order_.clear();
    diag_expect_.clear();
    holders.diag_sample.clear();
    diag_bus_q_ = false;
    return;
  }

  // the read granted in the cycle before is on the bus now, as a read of the oldest request
  if (diag_bus_q_) {
    if (!dut.req.valid || dut.req.write || dut.req.addr != diag_addr_q_) {
      char line[160];
      std::snprintf(line, sizeof(line), "diagnostic read of 0x%04x expected on the bus, seen %d/%d 0x%04x",
                    diag_addr_q_, dut.req.valid, dut.req.write, dut.req.addr);
      fail(line);
    }
  }

  // answers of this cycle
  for (const auto& sample : holders.diag_sample) diag_expect_.push_back(sample);
  holders.diag_sample.clear();
  auto flushed = [&](int64_t grant) {
    for (int64_t f : diag_flush_at_)
      if (f > grant && f <= grant + 3) return true;
    return false;
  };
  while (!diag_expect_.empty() && diag_expect_.front().first + 4 < now) {
    if (!flushed(diag_expect_.front().first)) fail("diagnostic read granted in cycle "
                                                    + std::to_string(diag_expect_.front().first) + " not answered");
    ++diag_dropped;
    diag_expect_.pop_front();
  }
  if (dut.diag_rsp.valid) {
    ++diag_answers;
    if (diag_expect_.empty() || diag_expect_.front().first + 4 != now) {
      fail("diagnostic answer without a read granted four cycles before");
    } else {
      if (dut.diag_rsp.rdata != diag_expect_.front().second) {
        char line[160];
        std::snprintf(line, sizeof(line), "diagnostic answer expected 0x%08x seen 0x%08x",
                      diag_expect_.front().second, dut.diag_rsp.rdata);
        fail(line);
      }
      diag_expect_.pop_front();
    }
  }

  // reads granted in this cycle are on the bus in the next; the buffer is in request order
  if (granted) {
    if (diag_order_.empty()) {
      fail("diagnostic read granted with no request taken");
    } else {
      diag_addr_q_ = diag_order_.front();
      diag_order_.pop_front();
    }
  }
  if (in.diag_flush) {
    ++diag_flushes;
    diag_order_.clear();
    diag_flush_at_.push_back(now);
    if (diag_flush_at_.size() > 8) diag_flush_at_.pop_front();
  } else if (in.diag.valid && dut.diag_ready) {
    ++diag_taken;
    diag_order_.push_back(in.diag.addr & 0x1FFF);
    diag_pending_.valid = false;
  }
  if (diag_order_.size() > 2) fail("more than two diagnostic requests buffered");
}

void Bench::compare(const CkptOut& exp, const CkptOut& dut) {
  auto check = [&](const char* field, long long e, long long s) {
    if (e != s) {
      char line[160];
      std::snprintf(line, sizeof(line), "%s expected 0x%llx seen 0x%llx", field, e, s);
      fail(line);
    }
  };

  check("cbus_req_o.valid", exp.req.valid, dut.req.valid);
  if (exp.req.valid && dut.req.valid) {
    check("cbus_req_o.write", exp.req.write, dut.req.write);
    check("cbus_req_o.addr", exp.req.addr, dut.req.addr);
    if (exp.req.write) check("cbus_req_o.wdata", exp.req.wdata, dut.req.wdata);
  }
  check("evt_o", exp.evt, dut.evt);
  check("status_o.bank[0]", exp.bank[0], dut.bank[0]);
  check("status_o.bank[1]", exp.bank[1], dut.bank[1]);
  check("status_o.snap_busy", exp.snap_busy, dut.snap_busy);
  check("status_o.rb_busy", exp.rb_busy, dut.rb_busy);
  check("diag_ready_o", exp.diag_ready, dut.diag_ready);
  check("diag_rsp_o.valid", exp.diag_rsp.valid, dut.diag_rsp.valid);
  if (exp.diag_rsp.valid && dut.diag_rsp.valid) check("diag_rsp_o.rdata", exp.diag_rsp.rdata, dut.diag_rsp.rdata);
}

// ============================================================================
// Cases
// ============================================================================

std::vector<int> rates() {
  if (kAp) return {1, 2};
  return {0, 1, 2};
}

uint16_t holders_addr_of(Bench& b) {
  const auto& mapped = b.holders.mapped();
  return mapped[size_t(b.uniform(0, int(mapped.size()) - 1))];
}

void start(Bench& b, int rate) {
  b.reset(3);
  b.set_rate(rate);
  b.set_mode(kModeTrain);
  b.run(8);
}

// Encoder and decoder of the model against the positional reference
void case_secded_code(Bench& b) {
  const RefCode ref;
  std::vector<uint32_t> data = {0u, 0xFFFFFFFFu, 0xAAAAAAAAu, 0x55555555u, 0x80000000u, 1u};
  for (int i = 0; i < 4000; ++i) data.push_back(uint32_t(b.rng()));
  for (int i = 0; i < 32; ++i) data.push_back(uint32_t(1) << i);

  for (int i = 0; i < 32; ++i) b.expect(secded_position(i) == ref.data_pos[i], "q(" + std::to_string(i) + ")");
  b.expect(secded_position(0) == 3 && secded_position(4) == 9 && secded_position(31) == 38, "q end points");

  for (uint32_t d : data) {
    const uint64_t code = ref.encode(d);
    char line[120];
    if (secded_encode(d) != code) {
      std::snprintf(line, sizeof(line), "encode 0x%08x expected 0x%010llx seen 0x%010llx", d,
                    (unsigned long long)code, (unsigned long long)secded_encode(d));
      b.fail(line);
    }
    const SecdedResult clean = secded_decode(code);
    b.expect(clean.outcome == Secded::kClean && clean.data == d, "clean word not clean");
  }

  // every single-bit error corrected, every double-bit error detected
  for (size_t n = 0; n < 600; ++n) {
    const uint32_t d = data[n];
    const uint64_t code = ref.encode(d);
    for (int a = 0; a < 39; ++a) {
      const uint64_t one = code ^ (uint64_t(1) << a);
      const SecdedResult r = secded_decode(one);
      b.expect(r.outcome == Secded::kCorrected && r.data == d, "single error at bit " + std::to_string(a));
      b.expect(RefCode::parity(one) == 1, "reference parity of a single error");
      for (int c = a + 1; c < 39; ++c) {
        const SecdedResult two = secded_decode(one ^ (uint64_t(1) << c));
        if (two.outcome != Secded::kUncorrectable) b.fail("double error " + std::to_string(a) + "," + std::to_string(c));
      }
    }
  }

  // decode table: every parity and syndrome, reached through the check bits
  for (int e = 0; e < 2; ++e)
    for (int s = 0; s < 64; ++s) {
      const uint32_t d = uint32_t(b.rng());
      uint64_t word = ref.encode(d);
      for (int j = 0; j < 6; ++j)
        if (s & (1 << j)) word ^= uint64_t(1) << (32 + j);
      if (RefCode::parity(word) != e) word ^= uint64_t(1) << 38;
      b.expect(ref.syndrome(word) == s && RefCode::parity(word) == e, "table word construction");

      Secded want = Secded::kUncorrectable;
      uint32_t want_data = d;
      if (e == 0 && s == 0) want = Secded::kClean;
      if (e == 1 && (s == 0 || (s & (s - 1)) == 0)) want = Secded::kCorrected;
      for (int i = 0; i < 32; ++i)
        if (e == 1 && s == ref.data_pos[i]) {
          want = Secded::kCorrected;
          want_data = d ^ (uint32_t(1) << i);
        }
      const SecdedResult r = secded_decode(word);
      if (r.outcome != want || (want != Secded::kUncorrectable && r.data != want_data))
        b.fail("table row e " + std::to_string(e) + " s " + std::to_string(s));
    }
  b.reset(2);
  b.run(4);
}

// Snapshot, promote, rollback, holders hold the snapshot
void snap_rollback(Bench& b, Apb apb) {
  for (int rate : rates()) {
    start(b, rate);
    for (int round = 0; round < 2; ++round) {
      b.apb = apb;
      b.apb_rate = round ? 1.0 : 0.4;
      b.expect(b.snapshot(), "snapshot did not complete");
      b.issue(kCmdPromote);
      b.run(b.uniform(0, 40));
      b.apb = Apb::kNone;
      b.run(4);
      const auto before = b.scramble();
      b.apb = apb;
      const int64_t done = b.events(kEvtRbDone);
      b.rollback();
      b.expect(b.events(kEvtRbDone) == done + 1, "rb_done count");
      b.expect(b.rb_writes == kWords, "rollback writes " + std::to_string(b.rb_writes));
      b.apb = Apb::kNone;
      b.run(4);
      b.check_holders(kWords, before, "rollback");
    }
  }
}

void case_snap_quiet(Bench& b) { snap_rollback(b, Apb::kNone); }
void case_snap_apb(Bench& b) { snap_rollback(b, Apb::kReads); }

// Every abandon cause, at random points and in the last cycles
void case_abandon_causes(Bench& b) {
  const int fast = kAp ? 1 : 0;   // one strobe per clock
  start(b, fast);
  b.apb = Apb::kNone;
  for (int cause = 0; cause < 6; ++cause)
    for (int when = 0; when < 7; ++when) {
      b.until([&] { return !b.gen.flush; }, 16);
      b.issue(kCmdSnapStart);
      // when: 0 first running cycle, 1 random, 2..6 the last read cycle L and L + 1 .. L + 4,
      // the completion cycle; a flush or mode change takes one set-up cycle before it
      const int lead = cause >= 4 ? 1 : 0;
      if (when == 1) b.run(b.uniform(1, kWords));
      if (when >= 2) {
        const int setup = when - 2 - lead;
        if (setup < 0) {
          b.until([&] { return b.model.snap_issued() == kWords - 2; });
        } else {
          b.until([&] { return b.model.snap_issued() == kWords - 1; });
          b.run(setup);
        }
      }
      if (when == 6) b.expect(b.model.snap_completes_now() || lead, "completion cycle not reached");
      const int64_t abandons = b.events(kEvtSnapAbandon);
      const int64_t dones = b.events(kEvtSnapDone);
      switch (cause) {
        case 0:
          b.issue(kCmdAbandon);
          break;
        case 1:
          b.issue(kCmdInvalidate);
          break;
        case 2:
          b.issue(kCmdRbStart);
          break;
        case 3:
          b.force_apb = true;
          b.forced = {true, true, holders_addr_of(b), uint32_t(b.rng())};
          b.step();
          break;
        case 4:
          b.rate_i = b.gen.rate == fast ? 2 : fast;
          b.step();   // strobe samples the new rate, next cycle flushes
          b.step();
          break;
        default:
          b.mode_i = b.gen.mode == kModeTrain ? kModeData : kModeTrain;
          b.step();   // strobe samples the mode, the next cycle shows it
          b.step();
          break;
      }
      b.until([&] { return !b.model.snap_busy() && !b.model.rb_busy() && !b.gen.flush; }, 20000);
      b.run(b.uniform(2, 6));
      b.expect(b.events(kEvtSnapAbandon) == abandons + 1, "cause " + std::to_string(cause) + " when " + std::to_string(when)
                                                   + ": no snap_abandon");
      b.expect(b.events(kEvtSnapDone) == dones, "cause " + std::to_string(cause) + ": snap_done after the abandon");
      if (cause == 4) b.set_rate(fast);
    }
  b.run(8);
}

// Window writes to the preset words leave a snapshot running, at random
// points and in the completion cycle. The words just outside the two preset
// ranges still abandon it.
void case_preset_write(Bench& b) {
  const int fast = kAp ? 1 : 0;
  start(b, fast);
  b.apb = Apb::kNone;
  auto preset = [&] {
    const int pair = b.uniform(0, 3);
    return uint16_t(pair * 0x400 + (b.chance(0.5) ? 0x1E0 + b.uniform(0, 23) : 0x341 + b.uniform(0, 47)));
  };
  auto write_at = [&](uint16_t addr) {
    b.force_apb = true;
    b.forced = {true, true, addr, uint32_t(b.rng())};
    b.step();
  };

  // when: 0 first running cycle, 1 eight random cycles, 2 last read cycle, 3 completion cycle
  for (int when = 0; when < 4; ++when) {
    b.until([&] { return !b.gen.flush; }, 16);
    const int64_t abandons = b.events(kEvtSnapAbandon);
    const int64_t dones = b.events(kEvtSnapDone);
    b.issue(kCmdSnapStart);
    if (when == 0) write_at(preset());
    if (when == 1)
      for (int i = 0; i < 8; ++i) {
        b.run(b.uniform(1, kWords / 16));
        write_at(preset());
      }
    if (when >= 2) {
      b.until([&] { return b.model.snap_issued() == kWords - 1; });
      if (when == 3) {
        b.run(4);
        b.expect(b.model.snap_completes_now(), "completion cycle not reached");
      }
      write_at(preset());
    }
    b.until([&] { return !b.model.snap_busy() && !b.gen.flush; }, 20000);
    b.run(b.uniform(2, 6));
    b.expect(b.events(kEvtSnapAbandon) == abandons, "preset write " + std::to_string(when) + ": snap_abandon");
    b.expect(b.events(kEvtSnapDone) == dones + 1, "preset write " + std::to_string(when) + ": no snap_done");
  }

  // the neighbours of the ranges: FFE tap 23, unmapped 0x1F8, 0x340 and 0x371, precoder tap 1
  const uint16_t outside[5] = {0x1D7, 0x1F8, 0x340, 0x371, 0x201};
  for (uint16_t word : outside) {
    b.until([&] { return !b.gen.flush; }, 16);
    const int64_t abandons = b.events(kEvtSnapAbandon);
    const int64_t dones = b.events(kEvtSnapDone);
    b.issue(kCmdSnapStart);
    b.run(b.uniform(1, kWords));
    write_at(uint16_t(b.uniform(0, 3) * 0x400 + word));
    b.until([&] { return !b.model.snap_busy() && !b.gen.flush; }, 20000);
    b.run(b.uniform(2, 6));
    b.expect(b.events(kEvtSnapAbandon) == abandons + 1, "write to word " + std::to_string(word) + ": no snap_abandon");
    b.expect(b.events(kEvtSnapDone) == dones, "write to word " + std::to_string(word) + ": snap_done");
  }
  b.run(8);
}

// Bank commands on each reachable state, idle and with a snapshot running
void case_bank_commands(Bench& b) {
  start(b, rates().back());
  b.apb = Apb::kReads;
  const uint8_t codes[3] = {kCmdPromote, kCmdDiscard, kCmdInvalidate};
  auto key = [&] {
    return std::to_string(b.model.bank(0)) + std::to_string(b.model.bank(1)) + (b.model.snap_busy() ? "s" : "i");
  };

  // paths from any state, by complete snapshots and commands
  auto snap = [&] { b.expect(b.snapshot(), "snapshot did not complete"); };
  auto reach = [&](const std::string& state) {
    b.issue(kCmdInvalidate);
    if (state == "00") return;
    snap();
    if (state == "10") return;
    b.issue(kCmdPromote);
    if (state == "20") return;
    snap();
    if (state == "21") return;
    b.issue(kCmdPromote);
    if (state == "02") return;
    snap();
  };

  for (const char* target : {"00i", "10i", "20i", "21i", "02i", "12i", "00s", "20s", "02s"})
    for (int c = 0; c < 3; ++c) {
      const std::string state(target);
      reach(state.substr(0, 2));
      if (state[2] == 's') {
        b.issue(kCmdSnapStart);
        b.run(b.uniform(1, kWords / 2));
      }
      if (key() != state) b.fail("state " + state + " not reached, at " + key());
      b.issue(codes[c]);
      b.until([&] { return !b.model.snap_busy(); });
      b.run(b.uniform(1, 8));
    }
}

// Rollback with no VALID bank
void case_rb_empty(Bench& b) {
  start(b, rates().front());
  b.apb = Apb::kMixed;
  for (int i = 0; i < 6; ++i) {
    const int64_t empties = b.events(kEvtRbEmpty);
    b.issue(kCmdRbStart);
    b.expect(!b.model.rb_busy(), "rollback runs with no VALID bank");
    b.run(2);
    b.expect(b.events(kEvtRbEmpty) == empties + 1, "no rb_empty");
    if (i == 2) {
      b.apb = Apb::kReads;
      b.issue(kCmdSnapStart);
      b.run(b.uniform(1, 100));
    }
    if (i == 3) {
      b.apb = Apb::kReads;
      b.snapshot();
    }
  }
  b.apb = Apb::kNone;
  b.issue(kCmdSnapStart);
  b.until([&] { return !b.model.snap_busy(); });
  b.issue(kCmdInvalidate);
  const int64_t empties = b.events(kEvtRbEmpty);
  b.issue(kCmdRbStart);
  b.run(3);
  b.expect(b.events(kEvtRbEmpty) == empties + 1, "no rb_empty after invalidate");
}

// Inject into one word, roll back and stop after it
void inject_round(Bench& b, CkptInject inject, bool stop_after) {
  b.inject = inject;
  b.apb = Apb::kNone;
  if (!b.snapshot()) {
    b.fail("snapshot did not complete");
    return;
  }
  b.issue(kCmdPromote);
  b.run(2);
  b.inject = CkptInject();
  b.inject.bit_a = b.uniform(0, 63);    // EN clear: no effect
  const auto before = b.scramble();

  std::set<int> flips;
  if (inject.en && inject.index < kWords) {
    if (inject.bit_a < 39) flips.insert(inject.bit_a);
    if (inject.double_bit && inject.bit_b < 39) flips.insert(inject.bit_b);
  }
  const bool single = flips.size() == 1;
  const bool twice = flips.size() == 2;
  const int64_t corrected = b.events(kEvtRbCorrected);
  const int64_t uncorrectable = b.events(kEvtRbUncorrectable);
  const int64_t done = b.events(kEvtRbDone);

  b.issue(kCmdRbStart);
  if (stop_after && !twice) {
    b.until([&] { return b.rb_writes > inject.index || !b.model.rb_busy(); });
    b.issue(kCmdRbStop);
  }
  b.until([&] { return !b.model.rb_busy(); });
  b.run(2);

  char what[120];
  std::snprintf(what, sizeof(what), "inject bit %d/%d double %d index %d", inject.bit_a, inject.bit_b,
                inject.double_bit, inject.index);
  b.expect(b.events(kEvtRbCorrected) - corrected == (single ? 1 : 0), std::string(what) + ": rb_corrected count");
  b.expect(b.events(kEvtRbUncorrectable) - uncorrectable == (twice ? 1 : 0), std::string(what) + ": rb_uncorrectable count");
  if (twice) {
    b.expect(b.rb_writes == inject.index, std::string(what) + ": writes before the bad word "
                                              + std::to_string(b.rb_writes));
    b.expect(b.events(kEvtRbDone) == done, std::string(what) + ": rb_done after an uncorrectable word");
  }
  b.check_holders(b.rb_writes, before, what);
}

void case_inject_single(Bench& b) {
  start(b, rates().front());
  for (int bit = 0; bit < 64; ++bit) {
    if (bit > 42 && bit != 63) continue;
    CkptInject j;
    j.en = true;
    j.bit_a = bit;
    j.index = bit % 3 == 0 ? b.uniform(0, kWords - 1) : b.uniform(0, 40);
    inject_round(b, j, bit % 3 != 0);
  }
  // BIT_B equal to BIT_A, or out of range, with DOUBLE set
  for (int i = 0; i < 6; ++i) {
    CkptInject j;
    j.en = true;
    j.double_bit = true;
    j.bit_a = b.uniform(0, 38);
    j.bit_b = i < 3 ? j.bit_a : b.uniform(39, 63);
    if (i == 5) std::swap(j.bit_a, j.bit_b);
    j.index = b.uniform(0, 60);
    inject_round(b, j, true);
  }
  // INDEX past the last word: nothing is inverted
  CkptInject j;
  j.en = true;
  j.bit_a = 5;
  j.index = kWords + 3;
  inject_round(b, j, false);
}

void case_inject_double(Bench& b) {
  start(b, rates().front());
  int n = 0;
  for (int a = 0; a < 39; ++a)
    for (int c = a + 1; c < 39; ++c) {
      CkptInject j;
      j.en = true;
      j.double_bit = true;
      j.bit_a = n % 2 ? a : c;
      j.bit_b = n % 2 ? c : a;
      j.index = n % 40 == 0 ? b.uniform(0, kWords - 1) : b.uniform(0, 24);
      if (n == 1) j.index = 0;
      if (n == 2) j.index = kWords - 1;
      inject_round(b, j, false);
      if (b.errors > 20) return;
      ++n;
    }
}

// CKPT_INJECT changing in every cycle of a snapshot: it applies at the RAM write
void case_inject_live(Bench& b) {
  start(b, rates().back());
  for (int round = 0; round < 24; ++round) {
    b.apb = round % 2 ? Apb::kReads : Apb::kNone;
    b.inject_noise = true;
    const bool done = b.snapshot();
    b.inject_noise = false;
    b.inject = CkptInject();
    if (!done) {
      b.fail("snapshot did not complete");
      return;
    }
    b.issue(kCmdPromote);
    b.apb = Apb::kNone;
    b.run(2);
    const auto before = b.scramble();
    b.issue(kCmdRbStart);
    b.until([&] { return !b.model.rb_busy(); });
    b.run(2);
    b.check_holders(b.rb_writes, before, "inject_live");
  }
  b.expect(b.events(kEvtRbCorrected) > 0 && b.events(kEvtRbUncorrectable) > 0, "no corrected or uncorrectable word");
}

// rb_stop and flush during a rollback
void case_rb_stop_flush(Bench& b) {
  start(b, rates().front());
  b.expect(b.snapshot(), "snapshot did not complete");
  b.issue(kCmdPromote);
  for (int round = 0; round < 24; ++round) {
    const bool flush = round % 2;
    const int rate = rates()[size_t(round / 2) % rates().size()];
    b.set_rate(rate);
    b.apb = round % 3 ? Apb::kReads : Apb::kNone;
    const auto before = b.scramble();
    const int64_t done = b.events(kEvtRbDone);
    b.issue(kCmdRbStart);
    // stop before the first write, in the first write cycles, mid-way, near the end
    const int pick = round / 2 % 4;
    const int target = pick == 0   ? 0
                       : pick == 1 ? b.uniform(1, 3)
                       : pick == 2 ? b.uniform(4, kWords - 12)
                       : kWords - (flush ? b.uniform(6, 10) : b.uniform(1, 4));
    if (pick == 0) b.run(b.uniform(0, 1));
    else b.until([&] { return b.rb_writes >= target; });
    b.apb = Apb::kNone;
    if (flush) {
      b.rate_i = b.gen.rate == rates().front() ? rates().back() : rates().front();
      b.until([&] { return b.gen.flush; }, 16);
      b.step();
    } else {
      b.issue(kCmdRbStop);
    }
    b.run(4);
    b.expect(!b.model.rb_busy(), "rollback still running");
    b.expect(b.events(kEvtRbDone) == done, "rb_done after a stop");
    b.check_holders(b.rb_writes, before, flush ? "flush" : "rb_stop");
  }
}

// APB traffic at full density during snapshot and rollback
void case_apb_stall(Bench& b) {
  for (int rate : rates()) {
    start(b, rate);
    for (int round = 0; round < 3; ++round) {
      b.apb = Apb::kReads;
      b.apb_rate = round == 0 ? 1.0 : 0.7;
      b.expect(b.snapshot(), "snapshot did not complete");
      b.issue(kCmdPromote);
      b.apb = Apb::kMixed;
      b.rollback();
      b.expect(b.rb_writes == kWords, "rollback writes");
    }
  }
}

// Bank choice after promotion, with explicit states
void case_other_bank(Bench& b) {
  start(b, rates().back());
  b.apb = Apb::kReads;
  auto status = [&](int b0, int b1, const char* what) {
    b.expect(b.model.bank(0) == b0 && b.model.bank(1) == b1, what);
  };
  b.expect(b.snapshot(), "first snapshot");
  status(kBankPending, kBankEmpty, "first snapshot into bank 0");
  b.issue(kCmdPromote);
  status(kBankValid, kBankEmpty, "promote bank 0");
  b.expect(b.snapshot(), "second snapshot");
  status(kBankValid, kBankPending, "second snapshot into bank 1");
  b.issue(kCmdPromote);
  status(kBankEmpty, kBankValid, "promote bank 1");
  b.rollback();
  status(kBankEmpty, kBankValid, "rollback keeps bank 1 VALID");
  b.expect(b.snapshot(), "third snapshot");
  status(kBankPending, kBankValid, "third snapshot into bank 0");
  b.issue(kCmdDiscard);
  status(kBankEmpty, kBankValid, "discard bank 0");
  b.expect(b.snapshot(), "fourth snapshot");
  b.issue(kCmdPromote);
  status(kBankValid, kBankEmpty, "promote bank 0 again");
  const auto before = b.scramble();
  b.apb = Apb::kNone;
  b.rollback();
  b.check_holders(kWords, before, "rollback from bank 0");
}

// Reset in mid-snapshot and mid-rollback, APB request in the first cycle
void case_reset_mid(Bench& b) {
  b.reset_noise = true;
  for (int round = 0; round < 8; ++round) {
    start(b, rates()[size_t(round) % rates().size()]);
    b.apb = Apb::kReads;
    if (round % 2) {
      b.expect(b.snapshot(), "snapshot did not complete");
      b.issue(kCmdPromote);
      b.issue(kCmdRbStart);
      b.run(b.uniform(1, kWords - 1));
    } else {
      b.issue(kCmdSnapStart);
      b.run(b.uniform(1, kWords));
    }
    b.reset(b.uniform(1, 4));
    b.force_apb = true;
    b.forced = {true, round % 4 >= 2, holders_addr_of(b), uint32_t(b.rng())};
    b.step();
    b.expect(b.model.bank(0) == kBankEmpty && b.model.bank(1) == kBankEmpty, "banks after reset");
    b.apb = Apb::kMixed;
    b.run(6);
    const int64_t empties = b.events(kEvtRbEmpty);
    b.issue(kCmdRbStart);
    b.run(2);
    b.expect(b.events(kEvtRbEmpty) == empties + 1, "rb_empty after reset");
    b.apb = Apb::kReads;
    b.expect(b.snapshot(), "snapshot after reset");
    b.expect(b.model.bank(0) == kBankPending, "snapshot after reset into bank 0");
  }
}

// Starts meeting an abandon cause, a flush or the rb_done cycle
void case_start_coincident(Bench& b) {
  const int fast = kAp ? 1 : 0;
  start(b, fast);
  b.apb = Apb::kNone;
  for (int round = 0; round < 4; ++round) {
    // bank 0 PENDING, so a start that is abandoned at once must empty it
    b.coincide = false;
    b.issue(kCmdInvalidate);
    b.expect(b.snapshot(), "snapshot did not complete");
    b.coincide = true;

    // snap_start with an APB write, a flush or a mode change
    b.force_apb = round == 0;
    b.forced = {true, true, holders_addr_of(b), uint32_t(b.rng())};
    if (round == 1) {
      b.rate_i = 2;
      b.step();
    }
    if (round == 2) {
      b.mode_i = b.gen.mode == kModeTrain ? kModeData : kModeTrain;
      b.step();
    }
    const int64_t abandons = b.events(kEvtSnapAbandon);
    b.issue(kCmdSnapStart);
    b.step();
    b.expect(b.events(kEvtSnapAbandon) == abandons + (round < 3 ? 1 : 0), "coinciding start");
    b.until([&] { return !b.model.snap_busy(); });
    b.set_rate(fast);
    b.expect(b.snapshot(), "snapshot did not complete");
    b.issue(kCmdPromote);

    // rb_start in a flush cycle ends at once, then a clean one
    b.rate_i = 2;
    b.step();
    b.issue(kCmdRbStart);
    b.expect(!b.model.rb_busy(), "rb_start in a flush cycle runs");
    b.issue(kCmdRbStart);
    b.until([&] { return b.model.rb_done_now(); });
    // the rb_done cycle belongs to the rollback: rb_start and snap_start are ignored there
    b.issue(round % 2 ? kCmdRbStart : kCmdSnapStart);
    b.run(3);
    b.set_rate(fast);
  }

  // with no VALID bank, rb_start in a flush cycle still reports rb_empty
  b.issue(kCmdInvalidate);
  b.rate_i = 2;
  b.step();
  const int64_t empties = b.events(kEvtRbEmpty);
  b.issue(kCmdRbStart);
  b.run(2);
  b.expect(b.events(kEvtRbEmpty) == empties + 1, "rb_empty in a flush cycle");
}

void case_rb_done_boundary(Bench& b) {
  const int fast = kAp ? 1 : 0;
  start(b, fast);
  b.apb = Apb::kNone;
  b.expect(b.snapshot(), "snapshot did not complete");
  b.issue(kCmdPromote);
  for (int round = 0; round < 4; ++round) {
    const int64_t done = b.events(kEvtRbDone);
    b.issue(kCmdRbStart);
    if (round % 2) {
      b.until([&] { return b.model.rb_done_now(); });
      b.issue(kCmdRbStop);
    } else {
      // the strobe of the last write samples the new rate, so the rb_done cycle flushes
      b.until([&] { return b.model.rb_issued() == kWords - 1; });
      b.rate_i = 2;
      b.step();
      b.expect(b.gen.flush && b.model.rb_done_now(), "flush not in the rb_done cycle");
      b.step();
    }
    b.run(3);
    b.expect(b.events(kEvtRbDone) == done, "rb_done reported in its stop cycle");
    b.set_rate(fast);
  }
}

// ============================================================================
// Coinciding commands
// ============================================================================

// Bank and run rules of one cycle, applied directly in their stated order
struct RuleState {
  int  bank[2] = {kBankEmpty, kBankEmpty};
  bool snap_run = false;
  int  snap_bank = 0;
  bool snap_last = false;   // completion cycle
  bool rb_run = false;
  int  rb_bank = 0;
  bool rb_last = false;     // rb_done cycle
  int  rb_word = 0;         // word of the cycle: 1 corrected, 2 uncorrectable
};

struct RuleCycle {
  uint8_t cmd = 0;
  bool    flush = false;
  bool    apb_write = false;
  bool    mode_change = false;
};

struct RuleResult {
  RuleState next;
  uint8_t   evt = 0;
  bool      rb_empty = false;   // reported in the cycle after
};

RuleResult apply_rules(const RuleState& s, const RuleCycle& c) {
  RuleResult r;
  r.next = s;
  r.next.snap_last = false;
  r.next.rb_last = false;
  r.next.rb_word = 0;
  int* bank = r.next.bank;
  const uint8_t cmd = c.cmd;

  if (cmd & kCmdInvalidate) bank[0] = bank[1] = kBankEmpty;
  if (cmd & kCmdDiscard)
    for (int b = 0; b < 2; ++b)
      if (bank[b] == kBankPending) bank[b] = kBankEmpty;
  if (cmd & kCmdPromote)
    for (int b = 0; b < 2; ++b)
      if (bank[b] == kBankPending) {
        bank[b] = kBankValid;
        bank[1 - b] = kBankEmpty;
        break;
      }

  int valid = -1;
  for (int b = 0; b < 2; ++b)
    if (bank[b] == kBankValid) valid = b;
  const bool cause = (cmd & (kCmdAbandon | kCmdInvalidate | kCmdRbStart)) || c.apb_write || c.flush || c.mode_change;

  // rollback
  bool rb_found = false;
  if (s.rb_run) {
    if ((cmd & kCmdRbStop) || c.flush) {
      r.next.rb_run = false;
    } else if (s.rb_last) {
      r.next.rb_run = false;
      r.evt |= kEvtRbDone;
    } else if (s.rb_word == 1) {
      r.evt |= kEvtRbCorrected;
    } else if (s.rb_word == 2) {
      r.next.rb_run = false;
      r.evt |= kEvtRbUncorrectable;
    }
  } else if (cmd & kCmdRbStart) {
    rb_found = valid >= 0;
    r.rb_empty = !rb_found;
    if (rb_found && !c.flush && !(cmd & kCmdRbStop)) {
      r.next.rb_run = true;
      r.next.rb_bank = valid;
    }
  }

  // snapshot start
  if ((cmd & kCmdSnapStart) && !s.snap_run && !s.rb_run && !rb_found) {
    const int target = valid >= 0 ? 1 - valid : bank[1] == kBankPending ? 1 : 0;
    bank[target] = kBankEmpty;
    if (cause) {
      r.evt |= kEvtSnapAbandon;
    } else {
      r.next.snap_run = true;
      r.next.snap_bank = target;
    }
  }

  // running snapshot
  if (s.snap_run) {
    r.next.snap_run = false;
    if (cause) {
      r.evt |= kEvtSnapAbandon;
      bank[s.snap_bank] = kBankEmpty;
    } else if (s.snap_last) {
      r.evt |= kEvtSnapDone;
      bank[s.snap_bank] = kBankPending;
    } else {
      r.next.snap_run = true;
    }
  }
  return r;
}

class Coincide {
 public:
  explicit Coincide(Bench& bench) : b(bench) {}

  Bench& b;
  int    scenarios = 0;
  int    fast = kAp ? 1 : 0;

  static std::string state_name(const int bank[2]) {
    static const char kName[3] = {'E', 'P', 'V'};
    return std::string(1, kName[bank[0]]) + kName[bank[1]];
  }

  static std::string cmd_name(uint8_t cmd) {
    static const char* const kNames[7] = {"rb_stop", "rb_start", "invalidate", "discard", "promote", "abandon",
                                          "snap_start"};
    std::string name;
    for (int i = 6; i >= 0; --i)
      if (cmd & (1 << i)) name += (name.empty() ? "" : "+") + std::string(kNames[i]);
    return name.empty() ? "none" : name;
  }

  RuleState current() const {
    RuleState s;
    s.bank[0] = b.model.bank(0);
    s.bank[1] = b.model.bank(1);
    s.snap_run = b.model.snap_busy();
    s.snap_bank = b.model.snap_bank();
    s.snap_last = b.model.snap_completes_now();
    s.rb_run = b.model.rb_busy();
    s.rb_bank = b.model.rb_bank();
    s.rb_last = b.model.rb_done_now();
    return s;
  }

  // cheapest path of whole snapshots and bank commands to an idle state
  void reach(const std::string& target) {
    b.coincide = false;
    const uint8_t ops[4] = {kCmdSnapStart, kCmdPromote, kCmdDiscard, kCmdInvalidate};
    std::map<std::string, std::pair<int, std::vector<uint8_t>>> best;
    RuleState from;
    from.bank[0] = b.model.bank(0);
    from.bank[1] = b.model.bank(1);
    std::map<std::string, RuleState> states = {{state_name(from.bank), from}};
    best[state_name(from.bank)] = {0, {}};
    for (int round = 0; round < 8; ++round)
      for (const auto& [name, state] : std::map<std::string, RuleState>(states))
        for (uint8_t op : ops) {
          RuleCycle c;
          c.cmd = op;
          RuleResult r = apply_rules(state, c);
          if (r.next.snap_run) r.next.bank[r.next.snap_bank] = kBankPending;
          r.next.snap_run = false;
          const std::string next = state_name(r.next.bank);
          const int cost = best[name].first + (op == kCmdSnapStart ? 1000 : 1);
          if (!best.count(next) || best[next].first > cost) {
            std::vector<uint8_t> path = best[name].second;
            path.push_back(op);
            best[next] = {cost, path};
            states[next] = r.next;
          }
        }
    if (!best.count(target)) {
      b.fail("state " + target + " not reachable by the rules");
      return;
    }
    for (uint8_t op : best[target].second) {
      if (op == kCmdSnapStart) {
        b.holders.randomize(b.rng);
        b.expect(b.snapshot(), "snapshot on the way to " + target + " did not complete");
      } else {
        b.issue(op);
      }
    }
    b.run(2);
    const int now[2] = {b.model.bank(0), b.model.bank(1)};
    if (state_name(now) != target) b.fail("state " + target + " not reached, at " + state_name(now));
  }

  // rollback writes against the snapshot sampled into the bank
  void check_rb_log(int bank, const std::string& what) {
    const auto& sample = b.bank_sample[bank];
    for (size_t i = 0; i < b.rb_log.size(); ++i) {
      const uint16_t addr = ckpt_word_addr(kAp, int(i));
      const auto word = sample.find(addr);
      const bool ok = b.rb_log[i].first == addr && word != sample.end()
                      && b.rb_log[i].second == b.holders.extend(addr, word->second);
      if (!ok) {
        char line[200];
        std::snprintf(line, sizeof(line), "%s: rollback write %zu (0x%04x 0x%08x) is not word %zu of bank %d",
                      what.c_str(), i, b.rb_log[i].first, b.rb_log[i].second, i, bank);
        b.fail(line);
        return;
      }
    }
  }

  // one cycle of commands with an optional abandon cause: 1 flush, 2 APB write, 3 mode change
  void scenario(const std::string& where, uint8_t cmd, int cause, int rb_word = 0) {
    ++scenarios;
    b.coincide = true;
    if (cause == 1) {
      b.rate_i = b.gen.rate == fast ? 2 : fast;
      b.step();
    } else if (cause == 3) {
      b.mode_i = b.gen.mode == kModeTrain ? kModeData : kModeTrain;
      b.step();
    }
    RuleState s = current();
    s.rb_word = rb_word;
    RuleCycle c;
    c.cmd = cmd;
    c.flush = b.gen.flush;
    c.apb_write = cause == 2;
    c.mode_change = b.mode_change_now();
    static const char* const kCause[4] = {"", " with flush", " with APB write", " with mode change"};
    const std::string what = where + " " + state_name(s.bank) + ": " + cmd_name(cmd) + kCause[cause];
    if ((cause == 1) != c.flush || (cause == 3) != c.mode_change) b.fail(what + ": cause not set up");
    const RuleResult r = apply_rules(s, c);

    if (cause == 2) {
      b.force_apb = true;
      b.forced = {true, true, holders_addr_of(b), uint32_t(b.rng())};
    }
    // A write granted in the cycle before still shows on the bus in this one.
    b.issue(cmd);
    const size_t writes = b.rb_log.size();
    b.step();
    const CkptOut after = b.last_dut;
    b.step();
    const CkptOut later = b.last_dut;
    char line[240];
    if (after.evt != r.evt || bool(later.evt & kEvtRbEmpty) != r.rb_empty) {
      std::snprintf(line, sizeof(line), "%s: events expected %02x then rb_empty %d, seen %02x then %02x", what.c_str(),
                    r.evt, r.rb_empty, after.evt, later.evt);
      b.fail(line);
    }
    if (after.bank[0] != r.next.bank[0] || after.bank[1] != r.next.bank[1] || after.snap_busy != r.next.snap_run
        || after.rb_busy != r.next.rb_run) {
      std::snprintf(line, sizeof(line), "%s: status expected %s snap %d rb %d, seen %s snap %d rb %d", what.c_str(),
                    state_name(r.next.bank).c_str(), r.next.snap_run, r.next.rb_run, state_name(after.bank).c_str(),
                    after.snap_busy, after.rb_busy);
      b.fail(line);
    }
    if (r.next.snap_run && b.model.snap_bank() != r.next.snap_bank) b.fail(what + ": model snapshot bank");
    if (r.next.rb_run && b.model.rb_bank() != r.next.rb_bank) b.fail(what + ": model rollback bank");
    if (cause == 1) b.set_rate(fast);

    // a stopped rollback writes nothing more
    if (s.rb_run && !r.next.rb_run) {
      b.run(3);
      if (b.rb_log.size() != writes) b.fail(what + ": rollback writes after its end");
      check_rb_log(s.rb_bank, what);
    }

    // a running rollback writes its start bank
    if (r.next.rb_run) {
      b.until([&] { return b.rb_log.size() >= 8 || !b.model.rb_busy(); });
      if (b.model.rb_busy()) b.issue(kCmdRbStop);
      check_rb_log(r.next.rb_bank, what);
    }

    // a running snapshot completes into its bank
    if (r.next.snap_run) {
      const int other = b.model.bank(1 - r.next.snap_bank);
      b.until([&] { return !b.model.snap_busy(); });
      b.step();
      if (b.last_dut.bank[r.next.snap_bank] != kBankPending || b.last_dut.bank[1 - r.next.snap_bank] != other)
        b.fail(what + ": snapshot did not complete into bank " + std::to_string(r.next.snap_bank) + ", at "
               + state_name(b.last_dut.bank));
    }
    b.run(2);
  }
};

// Every pair of commands in one cycle, idle on each reachable state, in a
// running snapshot, in its completion cycle, and in the cycles of a rollback
void case_coincide(Bench& b) {
  Coincide t(b);
  start(b, t.fast);
  b.apb = Apb::kNone;

  std::vector<uint8_t> combos;
  for (int i = 0; i < 7; ++i)
    for (int j = i; j < 7; ++j) combos.push_back(uint8_t((1 << i) | (1 << j)));
  const char* const idle[6] = {"EE", "PE", "VE", "VP", "EV", "PV"};

  for (const char* state : idle)
    for (uint8_t cmd : combos) {
      t.reach(state);
      b.apb = b.chance(0.5) ? Apb::kReads : Apb::kNone;
      t.scenario("idle", cmd, 0);
      b.apb = Apb::kNone;
    }

  // start commands meeting an abandon cause
  const uint8_t starts[7] = {kCmdSnapStart,
                             kCmdRbStart,
                             kCmdSnapStart | kCmdRbStart,
                             kCmdSnapStart | kCmdPromote,
                             kCmdSnapStart | kCmdDiscard,
                             kCmdRbStart | kCmdInvalidate,
                             kCmdRbStart | kCmdRbStop};
  for (const char* state : idle)
    for (int cause = 1; cause <= 3; ++cause)
      for (uint8_t cmd : starts) {
        t.reach(state);
        t.scenario("idle", cmd, cause);
      }

  // running snapshot, mid-way and in its completion cycle, into bank 0 and 1
  for (const char* state : {"PE", "VP", "PV"})
    for (int last = 0; last < 2; ++last)
      for (uint8_t cmd : combos) {
        t.reach(state);
        b.apb = b.chance(0.5) ? Apb::kReads : Apb::kNone;
        b.issue(kCmdSnapStart);
        if (last) b.until([&] { return b.model.snap_completes_now(); });
        else b.run(b.uniform(1, kWords / 2));
        if (!b.model.snap_busy()) b.fail(std::string("snapshot from ") + state + " not running");
        t.scenario(last ? "completion" : "snapshot", cmd, 0);
        b.apb = Apb::kNone;
        b.until([&] { return !b.model.snap_busy(); });
      }

  // rollback from bank 0 and 1, in its second cycle, its first write cycle and its rb_done cycle
  for (const char* state : {"VP", "PV"})
    for (int when = 0; when < 3; ++when)
      for (uint8_t cmd : combos) {
        t.reach(state);
        b.issue(kCmdRbStart);
        if (when == 1) b.run(2);
        if (when == 2) b.until([&] { return b.model.rb_done_now(); });
        if (!b.model.rb_busy()) b.fail(std::string("rollback from ") + state + " not running");
        static const char* const kWhen[3] = {"rollback t+1", "rollback u_0", "rb_done"};
        t.scenario(kWhen[when], cmd, 0);
        b.until([&] { return !b.model.rb_busy(); });
      }

  // a corrected and an uncorrectable first word, commands in its write cycle
  for (int word = 1; word <= 2; ++word) {
    b.issue(kCmdInvalidate);
    b.inject = CkptInject();
    b.inject.en = true;
    b.inject.double_bit = word == 2;
    b.inject.bit_a = 5;
    b.inject.bit_b = 36;
    for (uint8_t cmd : combos) {
      t.reach("VP");
      b.issue(kCmdRbStart);
      b.run(2);
      t.scenario(word == 1 ? "corrected u_0" : "uncorrectable u_0", cmd, 0, word);
      b.until([&] { return !b.model.rb_busy(); });
    }
  }
  b.inject = CkptInject();
  std::printf("  [coincide] %d scenarios\n", t.scenarios);
}

// Long random mix
void case_random_mix(Bench& b) {
  start(b, rates().front());
  for (int n = 0; n < 1200; ++n) {
    const int apb = b.uniform(0, 9);
    b.apb = apb < 4 ? Apb::kNone : apb < 8 ? Apb::kReads : Apb::kMixed;
    b.apb_rate = b.chance(0.3) ? 1.0 : 0.3;
    if (b.model.snap_busy() && b.apb == Apb::kMixed && b.chance(0.8)) b.apb = Apb::kReads;
    const bool rb = b.model.rb_busy();
    const bool done_soon = b.model.snap_busy() && b.model.snap_issued() >= kWords - 2;
    const int op = b.uniform(0, 99);
    b.coincide = b.chance(0.3);
    if (op < 22) {
      b.run(b.uniform(50, 1500));
    } else if (op < 30) {
      // two or three commands in one cycle, often in a completion or rb_done cycle
      uint8_t cmd = 0;
      const int count = b.uniform(2, 3);
      for (int i = 0; i < count; ++i) cmd |= uint8_t(1 << b.uniform(0, 6));
      if (b.model.snap_busy() && b.chance(0.5))
        b.until([&] { return b.model.snap_completes_now() || !b.model.snap_busy(); });
      else if (b.model.rb_busy() && b.chance(0.5))
        b.until([&] { return b.model.rb_done_now() || !b.model.rb_busy(); });
      b.issue(cmd);
    } else if (op < 45) {
      b.issue(kCmdSnapStart);
    } else if (op < 55) {
      if (b.coincide || (!rb && !done_soon)) b.issue(kCmdPromote);
    } else if (op < 65) {
      b.issue(kCmdRbStart);
    } else if (op < 70) {
      if (b.coincide || !done_soon) b.issue(kCmdDiscard);
    } else if (op < 75) {
      if (!b.model.snap_busy()) {
        b.inject.en = b.chance(0.7);
        b.inject.double_bit = b.chance(0.5);
        b.inject.bit_a = b.uniform(0, 40);
        b.inject.bit_b = b.uniform(0, 40);
        b.inject.index = b.chance(0.7) ? b.uniform(0, 200) : b.uniform(0, kWords + 4);
      }
    } else if (op < 80) {
      b.issue(kCmdAbandon);
    } else if (op < 84) {
      if (rb) b.issue(kCmdRbStop);
    } else if (op < 88) {
      b.set_mode(b.uniform(0, 3));
    } else if (op < 92) {
      if (!rb) b.set_rate(rates()[size_t(b.uniform(0, int(rates().size()) - 1))]);
    } else if (op < 95) {
      if (b.coincide || !rb) b.issue(kCmdInvalidate);
    } else if (op < 96) {
      b.reset(b.uniform(1, 3));
    } else {
      b.run(b.uniform(1, 20));
    }
    // most rollbacks run to their end
    if (b.model.rb_busy() && b.chance(0.5)) b.until([&] { return !b.model.rb_busy(); });
    if (b.model.snap_busy() && b.chance(0.3)) b.until([&] { return !b.model.snap_busy(); });
    if (!b.coincide) b.until([&] { return !b.model.rb_busy() || b.model.rb_issued() < kWords; }, 200000);
    b.run(1);
    if (b.errors > 20) return;
  }
  b.until([&] { return !b.model.rb_busy() && !b.model.snap_busy(); });

  // every event must have come up
  const char* names[6] = {"rb_done", "rb_uncorrectable", "rb_corrected", "rb_empty", "snap_abandon", "snap_done"};
  std::string counts;
  for (int i = 5; i >= 0; --i) {
    counts += std::string(" ") + names[i] + " " + std::to_string(b.evt_count[i]);
    if (b.evt_count[i] == 0) b.fail(std::string("no ") + names[i] + " in the mix");
  }
  std::printf("  [random_mix] events:%s\n", counts.c_str());
}

// ============================================================================
// Diagnostic reads
// ============================================================================

void diag_drain(Bench& b, const char* what) {
  b.diag_rate = 0.0;
  b.diag_flush_rate = 0.0;
  b.run(12);
  b.expect(b.diag_drained(), std::string(what) + ": diagnostic requests left without a read or an answer");
}

// One read per clock on a free bus, then beside APB reads and writes
void case_diag_stream(Bench& b) {
  for (int rate : rates()) {
    start(b, rate);
    b.apb = Apb::kNone;
    b.diag_rate = 1.0;
    b.run(6);
    const int64_t answers = b.diag_answers;
    const int cycles = 2000;
    int64_t ready_low = 0;
    for (int i = 0; i < cycles; ++i) {
      b.step();
      if (!b.last_dut.diag_ready) ++ready_low;
      if (!b.last_dut.req.valid || b.last_dut.req.write) b.fail("free bus cycle without a diagnostic read");
    }
    b.expect(b.diag_answers - answers == cycles, "answers on a free bus " + std::to_string(b.diag_answers - answers));
    b.expect(ready_low == 0, "diag_ready_o low on a free bus");

    b.apb = Apb::kMixed;
    b.apb_rate = 0.5;
    b.run(3000);
    b.apb = Apb::kNone;
    diag_drain(b, "stream");
  }
  b.expect(b.diag_answers > 0 && b.diag_taken > b.diag_answers - 1, "diagnostic counts");
}

// Snapshot and rollback with diagnostic reads and APB reads beside them
void case_diag_snap_rb(Bench& b) {
  start(b, rates().front());
  for (int round = 0; round < 2; ++round) {
    b.apb = Apb::kReads;
    b.apb_rate = 0.4;
    b.diag_rate = round ? 1.0 : 0.6;
    b.diag_hold = round == 0;
    b.expect(b.snapshot(), "snapshot did not complete");
    b.issue(kCmdPromote);
    b.run(b.uniform(0, 40));
    b.apb = Apb::kNone;
    b.run(4);
    const auto before = b.scramble();
    b.apb = Apb::kReads;
    const int64_t done = b.events(kEvtRbDone);
    b.rollback();
    b.expect(b.events(kEvtRbDone) == done + 1, "rb_done count");
    b.expect(b.rb_writes == kWords, "rollback writes " + std::to_string(b.rb_writes));
    b.apb = Apb::kNone;
    diag_drain(b, "snapshot and rollback");
    b.check_holders(kWords, before, "rollback");
  }
  b.expect(b.diag_answers > 0, "no diagnostic answer");
}

// Flushes of the buffer at random points, with a snapshot and APB traffic running
void case_diag_flush(Bench& b) {
  start(b, rates().back());
  b.apb = Apb::kReads;
  b.apb_rate = 0.3;
  for (int round = 0; round < 6; ++round) {
    b.diag_rate = round % 2 ? 1.0 : 0.7;
    b.diag_hold = round % 3 != 2;
    b.diag_flush_rate = 0.03;
    if (round >= 3) b.issue(kCmdSnapStart);
    b.run(3000);
    // back-to-back flushes and a flush right after the buffer fills
    b.diag_flush_rate = 0.0;
    b.diag_flush = true;
    b.step();
    b.diag_flush = true;
    b.step();
    b.run(b.uniform(1, 6));
    b.diag_flush = true;
    b.step();
    diag_drain(b, "flush");
    b.until([&] { return !b.model.snap_busy(); });
  }
  b.expect(b.diag_flushes > 100 && b.diag_dropped > 0, "flushes " + std::to_string(b.diag_flushes) + " dropped "
                                                           + std::to_string(b.diag_dropped));
}

// Commands, flushes, mode changes and resets with diagnostic reads throughout
void case_diag_random_mix(Bench& b) {
  start(b, rates().front());
  b.diag_rate = 0.8;
  b.diag_flush_rate = 0.005;
  for (int n = 0; n < 300; ++n) {
    b.apb = b.chance(0.5) ? Apb::kReads : Apb::kNone;
    b.apb_rate = 0.3;
    b.diag_hold = b.chance(0.7);
    const int op = b.uniform(0, 99);
    if (op < 25) {
      b.run(b.uniform(50, 800));
    } else if (op < 45) {
      b.issue(kCmdSnapStart);
    } else if (op < 55) {
      b.issue(kCmdPromote);
    } else if (op < 70) {
      b.issue(kCmdRbStart);
    } else if (op < 75) {
      b.issue(kCmdAbandon);
    } else if (op < 80) {
      if (b.model.rb_busy()) b.issue(kCmdRbStop);
    } else if (op < 85) {
      b.set_mode(b.uniform(1, 3));
    } else if (op < 90) {
      if (!b.model.rb_busy()) b.set_rate(rates()[size_t(b.uniform(0, int(rates().size()) - 1))]);
    } else if (op < 93) {
      b.reset(b.uniform(1, 3));
    } else {
      b.run(b.uniform(1, 20));
    }
    if (b.model.rb_busy() && b.chance(0.5)) b.until([&] { return !b.model.rb_busy(); });
    b.run(1);
    if (b.errors > 20) return;
  }
  b.until([&] { return !b.model.rb_busy() && !b.model.snap_busy(); });
  diag_drain(b, "random mix");
  std::printf("  [diag_random_mix] diagnostic taken %lld answered %lld dropped %lld flushes %lld\n",
              (long long)b.diag_taken, (long long)b.diag_answers, (long long)b.diag_dropped,
              (long long)b.diag_flushes);
}

// ============================================================================
// Runner
// ============================================================================

struct Case {
  const char* name;
  void (*body)(Bench&);
};

const Case kCases[] = {
    {"secded_code", case_secded_code},
    {"snap_quiet", case_snap_quiet},
    {"snap_apb", case_snap_apb},
    {"abandon_causes", case_abandon_causes},
    {"preset_write", case_preset_write},
    {"bank_commands", case_bank_commands},
    {"rb_empty", case_rb_empty},
    {"inject_single", case_inject_single},
    {"inject_double", case_inject_double},
    {"inject_live", case_inject_live},
    {"rb_stop_flush", case_rb_stop_flush},
    {"apb_stall", case_apb_stall},
    {"other_bank", case_other_bank},
    {"reset_mid", case_reset_mid},
    {"start_coincident", case_start_coincident},
    {"rb_done_boundary", case_rb_done_boundary},
    {"coincide", case_coincide},
    {"random_mix", case_random_mix},
    {"diag_stream", case_diag_stream},
    {"diag_snap_rb", case_diag_snap_rb},
    {"diag_flush", case_diag_flush},
    {"diag_random_mix", case_diag_random_mix},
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
  int64_t limit = 4000000;
  for (int i = 1; i < argc; ++i) {
    const std::string arg = argv[i];
    if (arg == "--case" && i + 1 < argc) only = argv[++i];
    else if (arg == "--seed" && i + 1 < argc) base = std::strtoull(argv[++i], nullptr, 0);
    else if (arg == "--watchdog" && i + 1 < argc) limit = std::strtoll(argv[++i], nullptr, 0);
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
