// ============================================================================
// tb_bench.h : top-level testbench, drivers and scoreboards
// ============================================================================

#ifndef TB_BENCH_H
#define TB_BENCH_H

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "dk_model.h"
#include "tb_afe.h"
#include "tb_case.h"
#include "tb_dut.h"
#include "tb_thp.h"

namespace tb {

enum Mode { kOff = 0, kQuiet = 1, kTrain = 2, kData = 3 };
enum Rate { k10G = 0, k5G = 1, k2G5 = 2, kRateNone = 3 };

int strobe_period(int rate);
int dac_delay(int rate);

struct Options {
  std::string test;
  std::string case_dir;
  uint64_t seed = 1;
  bool long_run = false;
  bool guard_dump = false;   // print each pair's guard gain and FFE taps at the end of TRAIN
  bool trace = false;
  uint64_t max_cycles = 2000000;
};

// ============================================================================
// Stimulus records
// ============================================================================

struct LoadWord {
  int pair = 0;
  int tap = 0;
  int coef = 0;
  bool last = false;
};

struct RxRecord {
  uint64_t cycle = 0;
  int64_t slot = -1;        // AFE vector number, -1 for a blank vector
  int mode = 0;             // mode sampled at the ADC strobe
  std::array<std::array<int, 2>, kPairs> soft{};
  std::array<std::array<int, 2>, kPairs> dec{};
};

struct ApbResult {
  uint32_t data = 0;
  bool error = false;
  int waits = 0;
};

// ============================================================================
// Bench
// ============================================================================

class Bench {
 public:
  Bench(const Options& options, VerilatedContext* context);

  // run control
  void step();
  void run(uint64_t cycles);
  void run_strobes(uint64_t strobes);
  [[noreturn]] void fail(const std::string& message);
  void check(bool condition, const std::string& message) {
    if (!condition) fail(message);
  }
  void figure(const std::string& key, double value, const std::string& unit);
  void note(const std::string& text);

  // reset and link control
  void reset(int cycles);
  void set_mode(int mode) { in.mode = static_cast<uint8_t>(mode); }
  void set_rate(int rate) { in.rate = static_cast<uint8_t>(rate); }
  void wait_out_of_reset();
  int rate() const { return rate_; }
  int mode() const { return mode_; }
  VerilatedContext* context() const { return context_; }

  // APB
  ApbResult apb(bool write, uint16_t addr, uint32_t data, uint8_t strb = 0xF);
  uint32_t read(uint16_t addr);
  void write(uint16_t addr, uint32_t data);
  void write_with_ack(uint16_t addr, uint32_t data, uint8_t strb);
  void expect_read(uint16_t addr, uint32_t value, const std::string& what);
  int apb_idle_max = 0;

  // coefficient window
  bool coef_settle = true;
  void coef_write(uint32_t word, uint32_t value);
  uint32_t coef_read(uint32_t word);
  void coef_load(const std::vector<std::pair<uint32_t, uint32_t>>& words, bool zeros = false);
  void coef_load_case(const CaseFile& c, bool ap_subset);

  // load stream
  void load_push(const LoadWord& word) { load_queue_.push_back(word); }
  void load_taps(const std::array<std::array<int, kThpTaps + 1>, kPairs>& taps);
  void load_wait(uint64_t limit = 20000);
  double load_valid_prob = 1.0;
  uint64_t load_accepted = 0;

  // PCS transmit
  double underrun_prob = 0.0;
  std::function<bool(int64_t vector)> underrun_at;
  std::function<int(int pair, int lane)> index_source;
  uint64_t underruns = 0;
  uint64_t tx_vectors = 0;

  // transmit scoreboard with the reference precoder
  bool tx_check = false;
  std::array<std::array<int, kThpTaps + 1>, kPairs> tx_live_taps{};
  std::array<Precoder, kPairs> tx_thp;
  uint64_t tx_checked = 0;

  // AFE and partner
  Channel channel;
  std::unique_ptr<Afe> afe;
  Partner partner;
  bool afe_enabled = true;
  std::function<uint8_t(int64_t vector)> adc_drop;                   // pairs to hold invalid
  std::function<bool(int pair, int64_t n, int& sample)> adc_override; // direct ADC drive
  std::function<uint8_t(uint64_t cycle)> adc_offstrobe;               // off-strobe valids
  int64_t adc_vectors = 0;
  int64_t phase_unwrapped(int pair) const { return phase_track_[pair].value(); }
  int64_t slot_phase(int pair, int64_t slot);
  int64_t last_slot() const { return slot_phase_.empty() ? -1 : slot_phase_.rbegin()->first; }

  // export stream: PCS readiness and the partner's receiver
  double export_ready_prob = 1.0;
  std::function<bool(uint64_t cycle)> export_ready_at;
  bool export_to_partner = true;     // complete sets become the partner's precoder taps
  ExportReceiver exports;

  // receive records
  std::vector<RxRecord> rx;

  // per-cycle hook after the drivers
  std::function<void(Bench&)> hook;

  // state
  Options options;
  std::mt19937_64 rng;
  std::unique_ptr<Dut> dut;
  std::unique_ptr<dk::Model> model;
  dk::PortsIn in;
  dk::PortsOut out;
  uint64_t cycle = 0;
  uint64_t strobes = 0;

 private:
  void drive_pcs();
  void drive_afe();
  void drive_load();
  void compare(const dk::PortsOut& expect, const dk::PortsOut& seen);
  void observe();
  void track_rate_and_mode();

  VerilatedContext* context_;
  std::deque<LoadWord> load_queue_;
  std::array<PhaseTracker, kPairs> phase_track_;
  std::array<int64_t, 16> phase_ring_[kPairs]{};
  std::map<uint64_t, int64_t> pending_adc_;   // cycle -> slot
  std::map<uint64_t, int64_t> adc_slot_at_;   // cycle -> slot
  std::map<uint64_t, int> adc_mode_at_;
  std::map<int64_t, std::array<int64_t, kPairs>> slot_phase_;
  std::map<uint64_t, std::array<std::array<int, 2>, kPairs>> expect_dac_;
  int64_t dac_slots_ = 0;
  int rate_ = 0;
  int mode_ = 0;
  uint32_t coef_addr_ = 0xFFFFFFFF;
};

}  // namespace tb

#endif
