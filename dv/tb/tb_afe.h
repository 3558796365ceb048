// ============================================================================
// tb_afe.h : channel, AFE and link-partner models
// ============================================================================

#ifndef TB_AFE_H
#define TB_AFE_H

#include <array>
#include <cstdint>
#include <functional>
#include <random>
#include <string>
#include <vector>

#include "tb_thp.h"

namespace tb {

constexpr int kPairs = 4;

// ============================================================================
// Channel description
// ============================================================================

// Responses are sampled every 1/osr symbol from time t0 (symbols), in ADC LSB
// per DAC code step of the sending DAC.
struct Response {
  double t0 = 0.0;
  std::vector<double> h;
  bool empty() const { return h.empty(); }
};

// linear interpolation on the response grid, zero outside
double response_at(const Response& r, int osr, double t);

struct Channel {
  int osr = 1;
  std::array<Response, kPairs> echo;
  std::array<std::array<Response, kPairs>, kPairs> next;  // [victim][aggressor]
  std::array<Response, kPairs> cable;
  double noise_rms = 0.0;  // ADC LSB
};

// ============================================================================
// AFE
// ============================================================================

struct AfeConfig {
  std::array<int, kPairs> skew{};           // phase codes added per pair
  double wander_amplitude = 0.0;            // codes, sinusoid
  double wander_period = 0.0;               // symbols
  double walk_step = 0.0;                   // codes per symbol, random walk
  double walk_limit = 0.0;                  // codes
  double freq_error = 0.0;                  // codes per symbol
  int64_t freq_start = 0;                   // symbol where the ramp starts
  double freq_limit = 0.0;                  // codes
  bool freq_far_only = false;               // ramp on the partner's signal only
  double far_offset = 0.0;                  // codes added to the partner's signal only
  double offset = 0.0;                      // ADC LSB added to every sample
  double drift = 0.0;                       // ADC LSB per symbol, baseline ramp
  int64_t drift_start = 0;                  // symbol where the ramp starts
  double drift_limit = 0.0;                 // ADC LSB
  double echo_step = 0.0;                   // dB, hybrid echo gain change
  int64_t echo_step_at = 0;                 // symbol where the step applies
  double echo_drift = 0.0;                  // dB per symbol, hybrid echo gain ramp
  int64_t echo_drift_start = 0;             // symbol where the ramp starts
  double echo_drift_limit = 0.0;            // dB
  bool noise = true;
  std::function<double(int pair, int64_t n)> impulse;  // ADC LSB added to symbol n of the pair
};

class Afe {
 public:
  Afe(const Channel& channel, uint64_t seed);

  AfeConfig& config() { return config_; }
  void reset_cache() { fir_valid_.fill(false); }

  // symbol histories: own DAC codes and the partner's codes
  void push_own(int pair, int code) { own_[pair].push_back(code); }
  void push_partner(int pair, int code) { partner_[pair].push_back(code); }
  int64_t symbols(int pair) const { return static_cast<int64_t>(own_[pair].size()); }

  // ADC sample of symbol n of the pair at the unwrapped interpolator phase
  int sample(int pair, int64_t n, int64_t phase);
  double clean(int pair, int64_t n, double phi) { return clean(pair, n, phi, phi); }
  double clean(int pair, int64_t n, double phi, double phi_far);
  int64_t effective_phase(int pair, int64_t n, int64_t phase) const;
  double freq_ramp(int64_t n) const;
  double echo_gain(int64_t n) const;

  // ADC rounding error of symbol n of the pair, in LSB
  double rounding(int pair, int64_t n) const {
    return n >= 0 && n < static_cast<int64_t>(rounding_[pair].size()) ? rounding_[pair][n] : 0.0;
  }

  int64_t future_misses() const { return future_misses_; }
  int64_t clipped() const { return clipped_; }
  double walk() const { return walk_; }

 private:
  struct Fir {
    int kmin = 0;
    std::vector<double> g;
  };
  static Fir make_fir(const Response& r, int osr, double phi);
  static double apply(const Fir& fir, const std::vector<double>& x, int64_t n, int64_t& misses);

  const Channel& channel_;
  AfeConfig config_;
  std::mt19937_64 rng_;
  std::normal_distribution<double> gauss_{0.0, 1.0};

  std::array<std::vector<double>, kPairs> own_;
  std::array<std::vector<double>, kPairs> partner_;
  double walk_ = 0.0;

  std::array<int64_t, kPairs> fir_phase_{};
  std::array<int64_t, kPairs> fir_far_phase_{};
  std::array<bool, kPairs> fir_valid_{};
  std::array<Fir, kPairs> fir_echo_;
  std::array<std::array<Fir, kPairs>, kPairs> fir_next_;
  std::array<Fir, kPairs> fir_cable_;
  std::array<std::vector<float>, kPairs> rounding_;
  int64_t future_misses_ = 0;
  int64_t clipped_ = 0;
};

// ============================================================================
// Phase unwrapping
// ============================================================================

// The interpolator rotates continuously, so 1023 to 0 is one code forward.
class PhaseTracker {
 public:
  int64_t update(int code) {
    if (!seen_) {
      seen_ = true;
      last_ = code;
      unwrapped_ = code;
      return unwrapped_;
    }
    int delta = (code - last_) & 1023;
    if (delta >= 512) delta -= 1024;
    unwrapped_ += delta;
    last_ = code;
    return unwrapped_;
  }
  int64_t value() const { return unwrapped_; }

 private:
  bool seen_ = false;
  int last_ = 0;
  int64_t unwrapped_ = 0;
};

// ============================================================================
// Link partner
// ============================================================================

enum class PartnerMode { kSilent, kPam2, kData };

class Partner {
 public:
  explicit Partner(uint64_t seed) : rng_(seed) {}

  void set_taps(int pair, const std::array<int, kThpTaps + 1>& taps) { thp_[pair].set_taps(taps); }
  void set_mode(PartnerMode mode);
  PartnerMode mode() const { return mode_; }

  // next symbol of the pair, returns the code
  int next(int pair);

  // index and mode of symbol n of the pair
  int index(int pair, int64_t n) const { return idx_[pair][n]; }
  bool data(int pair, int64_t n) const { return is_data_[pair][n]; }
  int64_t count(int pair) const { return static_cast<int64_t>(idx_[pair].size()); }
  int64_t data_start() const { return data_start_; }

 private:
  std::mt19937_64 rng_;
  PartnerMode mode_ = PartnerMode::kSilent;
  std::array<DirectPrecoder, kPairs> thp_;
  std::array<std::vector<int8_t>, kPairs> idx_;
  std::array<std::vector<bool>, kPairs> is_data_;
  int64_t data_start_ = -1;
};

}  // namespace tb

#endif
