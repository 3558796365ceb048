// ============================================================================
// tb_afe.cpp : channel, AFE and link-partner models
// ============================================================================

#include "tb_afe.h"

#include <algorithm>
#include <cmath>

namespace tb {

double response_at(const Response& r, int osr, double t) {
  const double pos = (t - r.t0) * osr;
  if (pos < 0.0 || pos > static_cast<double>(r.h.size() - 1)) return 0.0;
  const int64_t j = static_cast<int64_t>(std::floor(pos));
  const double f = pos - static_cast<double>(j);
  const int64_t size = static_cast<int64_t>(r.h.size());
  const double h0 = (j >= 0 && j < size) ? r.h[j] : 0.0;
  const double h1 = (j + 1 >= 0 && j + 1 < size) ? r.h[j + 1] : 0.0;
  return h0 * (1.0 - f) + h1 * f;
}

// ============================================================================
// AFE
// ============================================================================

Afe::Afe(const Channel& channel, uint64_t seed) : channel_(channel), rng_(seed) {}

int64_t Afe::effective_phase(int pair, int64_t n, int64_t phase) const {
  double extra = config_.skew[pair];
  if (config_.wander_period > 0.0)
    extra += config_.wander_amplitude * std::sin(2.0 * M_PI * static_cast<double>(n) / config_.wander_period);
  extra += walk_;
  if (!config_.freq_far_only) extra += freq_ramp(n);
  return phase + static_cast<int64_t>(std::lround(extra));
}

double Afe::freq_ramp(int64_t n) const {
  if (config_.freq_error == 0.0) return 0.0;
  double ramp = config_.freq_error * static_cast<double>(std::max<int64_t>(0, n - config_.freq_start));
  if (config_.freq_limit > 0.0) ramp = std::max(-config_.freq_limit, std::min(config_.freq_limit, ramp));
  return ramp;
}

double Afe::echo_gain(int64_t n) const {
  double db = n >= config_.echo_step_at ? config_.echo_step : 0.0;
  if (config_.echo_drift != 0.0) {
    double ramp = config_.echo_drift * static_cast<double>(std::max<int64_t>(0, n - config_.echo_drift_start));
    if (config_.echo_drift_limit > 0.0) ramp = std::max(-config_.echo_drift_limit, std::min(config_.echo_drift_limit, ramp));
    db += ramp;
  }
  return db == 0.0 ? 1.0 : std::pow(10.0, db / 20.0);
}

Afe::Fir Afe::make_fir(const Response& r, int osr, double phi) {
  Fir fir;
  if (r.h.empty()) return fir;
  const double t_end = r.t0 + static_cast<double>(r.h.size() - 1) / osr;
  const int kmin = static_cast<int>(std::ceil(r.t0 - phi));
  const int kmax = static_cast<int>(std::floor(t_end - phi));
  fir.kmin = kmin;
  for (int k = kmin; k <= kmax; ++k) {
    fir.g.push_back(response_at(r, osr, k + phi));
  }
  return fir;
}

double Afe::apply(const Fir& fir, const std::vector<double>& x, int64_t n, int64_t& misses) {
  double y = 0.0;
  const int64_t size = static_cast<int64_t>(x.size());
  for (size_t i = 0; i < fir.g.size(); ++i) {
    const int64_t m = n - (fir.kmin + static_cast<int64_t>(i));
    if (m < 0) continue;
    if (m >= size) {
      if (fir.g[i] != 0.0) ++misses;
      continue;
    }
    y += fir.g[i] * x[m];
  }
  return y;
}

double Afe::clean(int pair, int64_t n, double phi, double phi_far) {
  const int osr = channel_.osr;
  const int64_t code = static_cast<int64_t>(std::lround(phi * 1024.0));
  const int64_t code_far = static_cast<int64_t>(std::lround(phi_far * 1024.0));
  if (!fir_valid_[pair] || fir_phase_[pair] != code) {
    fir_echo_[pair] = make_fir(channel_.echo[pair], osr, phi);
    for (int q = 0; q < kPairs; ++q)
      if (q != pair) fir_next_[pair][q] = make_fir(channel_.next[pair][q], osr, phi);
    fir_phase_[pair] = code;
  }
  if (!fir_valid_[pair] || fir_far_phase_[pair] != code_far) {
    fir_cable_[pair] = make_fir(channel_.cable[pair], osr, phi_far);
    fir_far_phase_[pair] = code_far;
  }
  fir_valid_[pair] = true;

  double y = echo_gain(n) * apply(fir_echo_[pair], own_[pair], n, future_misses_);
  for (int q = 0; q < kPairs; ++q)
    if (q != pair) y += apply(fir_next_[pair][q], own_[q], n, future_misses_);
  y += apply(fir_cable_[pair], partner_[pair], n, future_misses_);
  return y;
}

int Afe::sample(int pair, int64_t n, int64_t phase) {
  if (pair == 0 && config_.walk_step > 0.0) {
    walk_ += (rng_() & 1) ? config_.walk_step : -config_.walk_step;
    walk_ = std::max(-config_.walk_limit, std::min(config_.walk_limit, walk_));
  }

  const int64_t near = effective_phase(pair, n, phase);
  const double far_extra = (config_.freq_far_only ? freq_ramp(n) : 0.0) + config_.far_offset;
  const int64_t far = near + std::lround(far_extra);
  double y = clean(pair, n, static_cast<double>(near) / 1024.0, static_cast<double>(far) / 1024.0);
  if (config_.noise && channel_.noise_rms > 0.0) y += channel_.noise_rms * gauss_(rng_);
  if (config_.offset != 0.0) y += config_.offset;
  if (config_.impulse) y += config_.impulse(pair, n);
  if (config_.drift != 0.0) {
    double ramp = config_.drift * static_cast<double>(std::max<int64_t>(0, n - config_.drift_start));
    if (config_.drift_limit > 0.0) ramp = std::max(-config_.drift_limit, std::min(config_.drift_limit, ramp));
    y += ramp;
  }

  long v = static_cast<long>(std::floor(y + 0.5));
  if (v > 511 || v < -512) ++clipped_;
  v = std::max(-512L, std::min(511L, v));
  if (n >= 0) {
    if (static_cast<int64_t>(rounding_[pair].size()) <= n) rounding_[pair].resize(n + 1, 0.0f);
    rounding_[pair][n] = static_cast<float>(v - y);
  }
  return static_cast<int>(v);
}

// ============================================================================
// Link partner
// ============================================================================

void Partner::set_mode(PartnerMode mode) {
  if (mode == PartnerMode::kData && mode_ != PartnerMode::kData) {
    for (auto& thp : thp_) thp.clear();
    data_start_ = count(0);
  }
  mode_ = mode;
}

int Partner::next(int pair) {
  const int index = static_cast<int>(rng_() & 0xF);
  int code = 0;
  switch (mode_) {
    case PartnerMode::kSilent:
      break;
    case PartnerMode::kPam2:
      code = (index & 1) ? 288 : -288;
      break;
    case PartnerMode::kData:
      code = thp_[pair].step(2 * index - 15);
      break;
  }
  idx_[pair].push_back(static_cast<int8_t>(mode_ == PartnerMode::kPam2 ? (index & 1) : index));
  is_data_[pair].push_back(mode_ == PartnerMode::kData);
  return code;
}

}  // namespace tb
