// ============================================================================
// tb_bench.cpp : top-level testbench, drivers and scoreboards
// ============================================================================

#include "tb_bench.h"

#include <cstdio>
#include <cstdlib>
#include <sstream>

#include "tb_regmap.h"

namespace tb {

int strobe_period(int rate) {
  if (kApBuild) return rate == k2G5 ? 2 : 1;
  return rate == k10G ? 1 : (rate == k5G ? 2 : 4);
}

int dac_delay(int rate) { return rate == k2G5 ? 8 : 4; }

static bool rate_supported(int rate) {
  if (rate == kRateNone) return false;
  if (rate == k10G) return !kApBuild;
  return true;
}

static int default_rate() { return kApBuild ? k5G : k10G; }

// ============================================================================
// Construction and reporting
// ============================================================================

Bench::Bench(const Options& opts, VerilatedContext* context)
    : partner(opts.seed * 7919 + 3), options(opts), rng(opts.seed), context_(context) {
  dut = std::make_unique<Dut>(context);
  model = std::make_unique<dk::Model>(kApBuild);

  // Verilator acts on reset edges only. Run three clocks with rst_ni high from
  // the random initial state, so the synchronized reset is high and the
  // first step gives every asynchronous reset a falling edge to act on.
  // Assertions stay off until that reset, since the state is random.
  context_->assertOn(false);
  dk::PortsIn idle;
  idle.rst_n = true;
  dut->drive(idle);
  for (int i = 0; i < 3; ++i) {
    dut->set_clock(false);
    dut->eval();
    dut->set_clock(true);
    dut->eval();
  }
  afe = std::make_unique<Afe>(channel, opts.seed * 104729 + 11);
  in.rst_n = false;
  in.rate = static_cast<uint8_t>(default_rate());
  rate_ = default_rate();
}

void Bench::fail(const std::string& message) {
  std::printf("RESULT FAIL %s: %s\n", options.test.c_str(), message.c_str());
  std::fflush(stdout);
  std::exit(1);
}

void Bench::figure(const std::string& key, double value, const std::string& unit) {
  std::printf("FIGURE %s %s %.2f %s\n", options.test.c_str(), key.c_str(), value, unit.c_str());
}

void Bench::note(const std::string& text) { std::printf("NOTE %s: %s\n", options.test.c_str(), text.c_str()); }

// ============================================================================
// Port comparison
// ============================================================================

void Bench::compare(const dk::PortsOut& e, const dk::PortsOut& s) {
  auto mismatch = [&](const std::string& port, long expect, long seen) {
    std::ostringstream text;
    text << "cycle " << cycle << " port " << port << " expected " << expect << " seen " << seen;
    fail(text.str());
  };
  auto scalar = [&](const char* port, long expect, long seen) {
    if (expect != seen) mismatch(port, expect, seen);
  };

  scalar("tx_ready_o", e.tx_ready, s.tx_ready);
  scalar("ld_ready_o", e.ld_ready, s.ld_ready);
  scalar("dac_valid_o", e.dac_valid, s.dac_valid);
  scalar("rx_valid_o", e.rx_valid, s.rx_valid);
  for (int p = 0; p < kPairs; ++p) {
    for (int l = 0; l < kLanes; ++l) {
      const std::string at = "[" + std::to_string(p) + "][" + std::to_string(l) + "]";
      if (e.dac_valid && s.dac_valid && ((e.dac_data[p][l] ^ s.dac_data[p][l]) & 0x3FF))
        mismatch("dac_data_o" + at, e.dac_data[p][l], s.dac_data[p][l]);
      if (e.rx_valid && s.rx_valid) {
        if ((e.rx_soft[p][l] ^ s.rx_soft[p][l]) & 0xFFF) mismatch("rx_soft_o" + at, e.rx_soft[p][l], s.rx_soft[p][l]);
        if ((e.rx_dec[p][l] ^ s.rx_dec[p][l]) & 0xF) mismatch("rx_dec_o" + at, e.rx_dec[p][l], s.rx_dec[p][l]);
      }
    }
    if ((e.phase[p] ^ s.phase[p]) & 0x3FF) mismatch("phase_o[" + std::to_string(p) + "]", e.phase[p], s.phase[p]);
  }
  scalar("pready_o", e.pready, s.pready);
  scalar("pslverr_o", e.pslverr, s.pslverr);
  if (e.prdata != s.prdata) mismatch("prdata_o", e.prdata, s.prdata);
  scalar("irq_o", e.irq, s.irq);
  scalar("full_retrain_o", e.full_retrain, s.full_retrain);
  scalar("fr_req_o", e.fr_req, s.fr_req);
  scalar("ex_valid_o", e.ex_valid, s.ex_valid);
  if (e.ex_valid && s.ex_valid) {
    scalar("ex_pair_o", e.ex_pair, s.ex_pair);
    scalar("ex_tap_o", e.ex_tap, s.ex_tap);
    scalar("ex_coef_o", e.ex_coef, s.ex_coef);
    scalar("ex_last_o", e.ex_last, s.ex_last);
  }
}

static bool same_outputs(const dk::PortsOut& a, const dk::PortsOut& b) {
  if (a.tx_ready != b.tx_ready || a.ld_ready != b.ld_ready || a.dac_valid != b.dac_valid ||
      a.rx_valid != b.rx_valid || a.prdata != b.prdata || a.pready != b.pready || a.pslverr != b.pslverr ||
      a.irq != b.irq || a.full_retrain != b.full_retrain || a.fr_req != b.fr_req || a.ex_valid != b.ex_valid)
    return false;
  for (int p = 0; p < kPairs; ++p) {
    if (a.phase[p] != b.phase[p]) return false;
    for (int l = 0; l < kLanes; ++l)
      if (a.dac_data[p][l] != b.dac_data[p][l] || a.rx_soft[p][l] != b.rx_soft[p][l] || a.rx_dec[p][l] != b.rx_dec[p][l])
        return false;
  }
  return true;
}

// ============================================================================
// Drivers
// ============================================================================

void Bench::track_rate_and_mode() {
  if (!in.rst_n) {
    rate_ = default_rate();
    mode_ = kOff;
    pending_adc_.clear();
    expect_dac_.clear();
    for (auto& thp : tx_thp) thp.clear();
    return;
  }
  if (!out.tx_ready) return;

  // strobe cycle: the new rate applies after the flush cycle
  if (rate_supported(in.rate) && in.rate != rate_) {
    rate_ = in.rate;
    pending_adc_.clear();
    for (auto it = expect_dac_.begin(); it != expect_dac_.end();)
      it = (it->first > cycle + 1) ? expect_dac_.erase(it) : std::next(it);
  }
}

void Bench::drive_pcs() {
  if (!out.tx_ready) {
    in.tx_valid = rng() & 1;
    for (int p = 0; p < kPairs; ++p)
      for (int l = 0; l < 2; ++l) in.tx_idx[p][l] = rng() & 0xF;
    return;
  }

  const int64_t vector = static_cast<int64_t>(tx_vectors);
  bool underrun = underrun_at ? underrun_at(vector) : false;
  if (underrun_prob > 0.0 && std::uniform_real_distribution<double>(0.0, 1.0)(rng) < underrun_prob) underrun = true;
  in.tx_valid = !underrun;

  const bool data_entry = in.mode == kData && mode_ != kData;
  if (data_entry)
    for (int p = 0; p < kPairs; ++p) tx_thp[p].set_taps(tx_live_taps[p]);

  std::array<std::array<int, 2>, kPairs> codes{};
  for (int p = 0; p < kPairs; ++p) {
    for (int l = 0; l < 2; ++l) {
      in.tx_idx[p][l] = static_cast<uint8_t>(index_source && l < kLanes ? index_source(p, l) : (rng() & 0xF));
      if (l >= kLanes) continue;
      const int index = in.tx_idx[p][l] & 0xF;
      int code = 0;
      if (in.mode == kQuiet || in.mode == kTrain) {
        code = underrun ? 0 : ((index & 1) ? 288 : -288);
      } else if (in.mode == kData) {
        code = tx_thp[p].step(underrun ? 0 : 2 * index - 15);
      }
      codes[p][l] = code;
    }
  }
  expect_dac_[cycle + dac_delay(rate_)] = codes;

  ++tx_vectors;
  if (underrun && in.mode != kOff) ++underruns;
  mode_ = in.mode;
}

void Bench::drive_afe() {
  for (int p = 0; p < kPairs; ++p) phase_ring_[p][cycle % 16] = phase_track_[p].update(out.phase[p]);

  // DAC vector leaves: record codes and the partner's symbols
  if (out.dac_valid) {
    const int64_t slot = dac_slots_++;
    for (int p = 0; p < kPairs; ++p) {
      for (int l = 0; l < kLanes; ++l) {
        afe->push_own(p, out.dac_data[p][l]);
        afe->push_partner(p, partner.next(p));
      }
    }
    pending_adc_[cycle + 8] = slot;

    auto it = expect_dac_.find(cycle);
    if (tx_check) {
      if (it == expect_dac_.end()) fail("cycle " + std::to_string(cycle) + " DAC vector with no transmit strobe " +
                                        std::to_string(dac_delay(rate_)) + " clocks before");
      for (int p = 0; p < kPairs; ++p)
        for (int l = 0; l < kLanes; ++l)
          if (((it->second[p][l] ^ out.dac_data[p][l]) & 0x3FF) != 0)
            fail("cycle " + std::to_string(cycle) + " dac_data_o[" + std::to_string(p) + "][" + std::to_string(l) +
                 "] reference precoder " + std::to_string(it->second[p][l]) + " seen " + std::to_string(out.dac_data[p][l]));
      ++tx_checked;
    }
    if (it != expect_dac_.end()) expect_dac_.erase(it);
  }
  while (!expect_dac_.empty() && expect_dac_.begin()->first + 16 < cycle) expect_dac_.erase(expect_dac_.begin());

  in.adc_valid = 0;
  for (int p = 0; p < kPairs; ++p)
    for (int l = 0; l < 2; ++l) in.adc_data[p][l] = static_cast<int16_t>(static_cast<int>(rng() & 0x3FF) - 512);

  if (out.tx_ready) {
    int64_t slot = -1;
    auto it = pending_adc_.find(cycle);
    if (it != pending_adc_.end()) slot = it->second;

    const uint8_t drop = adc_drop ? adc_drop(adc_vectors) : 0;
    in.adc_valid = static_cast<uint8_t>(0xF & ~drop);
    std::array<int64_t, kPairs> used{};
    for (int p = 0; p < kPairs; ++p) {
      const int64_t phase = cycle >= 4 ? phase_ring_[p][(cycle - 4) % 16] : 0;
      used[p] = afe->effective_phase(p, slot < 0 ? 0 : slot * kLanes, phase);
      for (int l = 0; l < kLanes; ++l) {
        const int64_t n = slot * kLanes + l;
        int sample = 0;
        if (adc_override && adc_override(p, n, sample)) {
        } else if (slot >= 0 && afe_enabled) {
          sample = afe->sample(p, n, phase);
        }
        in.adc_data[p][l] = static_cast<int16_t>(sample);
      }
    }
    if (slot >= 0) slot_phase_[slot] = used;
    adc_slot_at_[cycle] = slot;
    adc_mode_at_[cycle] = in.mode;
    ++adc_vectors;
  } else if (adc_offstrobe) {
    in.adc_valid = adc_offstrobe(cycle) & 0xF;
  }

  if (pending_adc_.size() > 64) pending_adc_.erase(pending_adc_.begin());
  while (!adc_slot_at_.empty() && adc_slot_at_.begin()->first + 64 < cycle) adc_slot_at_.erase(adc_slot_at_.begin());
  while (!adc_mode_at_.empty() && adc_mode_at_.begin()->first + 64 < cycle) adc_mode_at_.erase(adc_mode_at_.begin());
}

int64_t Bench::slot_phase(int pair, int64_t slot) {
  auto it = slot_phase_.find(slot);
  if (it == slot_phase_.end()) fail("no ADC vector was presented for slot " + std::to_string(slot));
  return it->second[pair];
}

void Bench::drive_load() {
  if (!load_queue_.empty() && std::uniform_real_distribution<double>(0.0, 1.0)(rng) < load_valid_prob) {
    const LoadWord& w = load_queue_.front();
    in.ld_valid = true;
    in.ld_pair = static_cast<uint8_t>(w.pair);
    in.ld_tap = static_cast<uint8_t>(w.tap);
    in.ld_coef = static_cast<int16_t>(w.coef);
    in.ld_last = w.last;
  } else {
    in.ld_valid = false;
    in.ld_pair = rng() & 3;
    in.ld_tap = rng() & 0x3F;
    in.ld_coef = static_cast<int16_t>(rng());
    in.ld_last = rng() & 1;
  }
}

// ============================================================================
// Cycle
// ============================================================================

void Bench::observe() {
  if (!in.rst_n) {
    exports.abandon();
  } else if (exports.cycle(cycle, out.ex_valid, in.ex_ready, out.ex_pair, out.ex_tap, out.ex_coef, out.ex_last)) {
    if (export_to_partner && partner.mode() != PartnerMode::kData)
      for (int p = 0; p < kPairs; ++p) partner.set_taps(p, exports.taps()[p]);
  }
  if (!exports.error().empty()) fail(exports.error());

  if (in.ld_valid && out.ld_ready) {
    load_queue_.pop_front();
    ++load_accepted;
  }

  if (out.rx_valid) {
    RxRecord r;
    r.cycle = cycle;
    auto it = adc_slot_at_.find(cycle - 20);
    if (it != adc_slot_at_.end()) r.slot = it->second;
    auto mt = adc_mode_at_.find(cycle - 20);
    r.mode = mt != adc_mode_at_.end() ? mt->second : -1;
    for (int p = 0; p < kPairs; ++p)
      for (int l = 0; l < kLanes; ++l) {
        r.soft[p][l] = out.rx_soft[p][l];
        r.dec[p][l] = out.rx_dec[p][l];
      }
    rx.push_back(r);
  }
}

void Bench::step() {
  dut->set_clock(false);
  dut->drive_reset(in.rst_n);
  dut->eval();
  if (!in.rst_n) context_->assertOn(true);
  out = dut->sample();
  const dk::PortsOut expect = model->outputs(in.rst_n);

  track_rate_and_mode();
  if (in.rst_n) {
    drive_pcs();
    drive_afe();
  } else {
    for (int p = 0; p < kPairs; ++p) phase_ring_[p][cycle % 16] = phase_track_[p].update(out.phase[p]);
    in.adc_valid = rng() & 0xF;
    in.tx_valid = rng() & 1;
  }
  drive_load();
  if (export_ready_at) {
    in.ex_ready = export_ready_at(cycle);
  } else {
    in.ex_ready = export_ready_prob >= 1.0 || std::uniform_real_distribution<double>(0.0, 1.0)(rng) < export_ready_prob;
  }
  if (hook) hook(*this);

  dut->drive(in);
  dut->eval();
  const dk::PortsOut again = dut->sample();
  if (!same_outputs(out, again)) fail("cycle " + std::to_string(cycle) + " an output changed with the inputs of the same cycle");

  compare(expect, out);
  if (out.tx_ready) ++strobes;
  observe();

  model->clock(in);
  dut->set_clock(true);
  dut->eval();
  context_->timeInc(1);
  ++cycle;
  if (cycle > options.max_cycles) fail("watchdog: " + std::to_string(options.max_cycles) + " cycles");
}

void Bench::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles; ++i) step();
}

void Bench::run_strobes(uint64_t count) {
  const uint64_t target = strobes + count;
  while (strobes < target) step();
}

void Bench::reset(int cycles) {
  in.rst_n = false;
  run(cycles);
  in.rst_n = true;
}

void Bench::wait_out_of_reset() {
  for (int i = 0; !(out.tx_ready || out.ld_ready); ++i) {
    if (i > 64) fail("block not out of reset 64 cycles after rst_ni rose");
    step();
  }
  coef_addr_ = 0xFFFFFFFF;
}

// ============================================================================
// APB
// ============================================================================

ApbResult Bench::apb(bool write, uint16_t addr, uint32_t data, uint8_t strb) {
  in.psel = true;
  in.penable = false;
  in.pwrite = write;
  in.paddr = addr;
  in.pwdata = write ? data : static_cast<uint32_t>(rng());
  in.pstrb = write ? strb : 0;
  in.pprot = rng() & 7;
  step();

  in.penable = true;
  ApbResult result;
  for (;;) {
    step();
    if (out.pready) break;
    if (++result.waits > 4000) fail("APB access to " + std::to_string(addr) + " never completed");
  }
  result.data = out.prdata;
  result.error = out.pslverr;
  if (options.trace)
    std::printf("TRACE cycle %llu APB %s 0x%03X data 0x%08X strb %X waits %d%s\n", static_cast<unsigned long long>(cycle - 1),
                write ? "write" : "read ", addr, write ? data : result.data, strb, result.waits, result.error ? " PSLVERR" : "");

  in.psel = false;
  in.penable = false;
  in.paddr = rng() & 0xFFF;
  in.pwdata = static_cast<uint32_t>(rng());
  if (apb_idle_max > 0) run(rng() % (apb_idle_max + 1));
  return result;
}

uint32_t Bench::read(uint16_t addr) {
  const ApbResult r = apb(false, addr, 0);
  if (r.error) fail("read of 0x" + std::to_string(addr) + " returned PSLVERR");
  return r.data;
}

void Bench::write(uint16_t addr, uint32_t data) {
  const ApbResult r = apb(true, addr, data);
  if (r.error) fail("write of register " + std::to_string(addr) + " returned PSLVERR");
}

// fr_ack_i high in the setup cycle, so its event lands in the access cycle,
// which must complete the write
void Bench::write_with_ack(uint16_t addr, uint32_t data, uint8_t strb) {
  in.psel = true;
  in.penable = false;
  in.pwrite = true;
  in.paddr = addr;
  in.pwdata = data;
  in.pstrb = strb;
  in.fr_ack = true;
  step();
  in.fr_ack = false;
  in.penable = true;
  step();
  check(out.pready && !out.pslverr, "write of register " + std::to_string(addr) + " did not complete in its first access cycle");
  in.psel = false;
  in.penable = false;
}

void Bench::expect_read(uint16_t addr, uint32_t value, const std::string& what) {
  const uint32_t seen = read(addr);
  if (seen != value) {
    char text[160];
    std::snprintf(text, sizeof text, "%s at 0x%03X: expected 0x%08X seen 0x%08X", what.c_str(), addr, value, seen);
    fail(text);
  }
}

// ============================================================================
// Coefficient window
// ============================================================================

void Bench::coef_write(uint32_t word, uint32_t value) {
  if (coef_addr_ != word) {
    write(reg::kCoefAddr, word | reg::kCoefAutoInc);
    coef_addr_ = word;
  }
  write(reg::kCoefWdata, value);
  write(reg::kCommit, 1);
  ++coef_addr_;

  // Let the commit strobe pass before the next window access. Whether an
  // access set up in the commit strobe itself waits is tested on its own.
  if (coef_settle) {
    for (int i = 0; i < 8 && !out.tx_ready; ++i) step();
    step();
  }
}

uint32_t Bench::coef_read(uint32_t word) {
  if (coef_addr_ != word) {
    write(reg::kCoefAddr, word | reg::kCoefAutoInc);
    coef_addr_ = word;
  }
  write(reg::kCoefCmd, 1);
  ++coef_addr_;
  return read(reg::kCoefRdata);
}

void Bench::coef_load(const std::vector<std::pair<uint32_t, uint32_t>>& words, bool zeros) {
  for (const auto& w : words)
    if (zeros || w.second != 0) coef_write(w.first, w.second);
}

void Bench::coef_load_case(const CaseFile& c, bool ap_subset) {
  std::vector<std::pair<uint32_t, uint32_t>> words;
  for (const auto& w : c.coef) {
    const uint32_t off = w.first & 0x3FF;
    if (ap_subset && off < 0x100 && off >= 128) continue;
    if (ap_subset && off >= 0x100 && off < 0x1C0 && (off - 0x100) % 0x40 >= 32) continue;
    words.emplace_back(w.first, static_cast<uint32_t>(w.second));
  }
  coef_load(words);
}

// ============================================================================
// Load stream
// ============================================================================

void Bench::load_taps(const std::array<std::array<int, kThpTaps + 1>, kPairs>& taps) {
  for (int p = 0; p < kPairs; ++p)
    for (int k = 1; k <= kThpTaps; ++k) load_push({p, k, taps[p][k], p == kPairs - 1 && k == kThpTaps});
}

void Bench::load_wait(uint64_t limit) {
  const uint64_t end = cycle + limit;
  while (!load_queue_.empty()) {
    step();
    if (cycle > end) fail("load stream stalled with " + std::to_string(load_queue_.size()) + " words left");
  }
}

}  // namespace tb
