// ============================================================================
// tb_tests.h : shared scenario helpers
// ============================================================================

#ifndef TB_TESTS_H
#define TB_TESTS_H

#include <functional>
#include <map>
#include <string>

#include "tb_bench.h"

namespace tb {

using TestFn = std::function<void(Bench&)>;
std::map<std::string, TestFn>& test_registry();

struct TestRegistrar {
  TestRegistrar(const std::string& name, TestFn fn) { test_registry()[name] = std::move(fn); }
};

#define TB_TEST(name)                                              \
  static void test_##name(tb::Bench& b);                           \
  static tb::TestRegistrar registrar_##name(#name, test_##name);   \
  static void test_##name(tb::Bench& b)

// ============================================================================
// Helpers
// ============================================================================

const char* rate_name(int rate);
CaseFile load_case(Bench& b, int length, int rate);
void bring_up(Bench& b, int rate);
void change_rate(Bench& b, int rate);
void enter_data(Bench& b, const CaseFile& c, bool partner_data);
void use_channel(Bench& b, const CaseFile& c, bool noise);

struct RxStats {
  int64_t symbols = 0;
  int64_t errors = 0;
  double snr[kPairs] = {};
  double mse_tail[kPairs] = {};   // level squared over the last 4,096 symbols
};

// decisions against the partner and slicer SNR over the second half
RxStats analyze_data(Bench& b, const CaseFile& c, int64_t first_slot, bool require_clean);
double slicer_snr_db(double mse_level2);

uint32_t read_counter(Bench& b, uint16_t addr);

// TRAIN link whose timing loop is carried past a one-symbol limit
void timing_loss_setup(Bench& b);
void timing_loss_ramp(Bench& b);

}  // namespace tb

#endif
