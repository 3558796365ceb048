// ============================================================================
// tb_case.cpp : channel case file reader
// ============================================================================

#include "tb_case.h"

#include "tb_bench.h"

#include <cmath>
#include <cstdlib>
#include <fstream>
#include <sstream>

namespace tb {

// Responses are held from grid point 0 at -lead/osr symbols, in ADC LSB per
// DAC code step. Every item is on one line, led by its keyword.
bool CaseFile::load(const std::string& file, std::string& error) {
  path = file;
  std::ifstream stream(file);
  if (!stream) {
    error = "cannot open case file " + file;
    return false;
  }

  int lead = 0;
  bool have_snr = false;
  bool have_delay = false;
  std::string line;
  auto values = [](std::istringstream& in, int count) {
    std::vector<double> v(count);
    for (double& x : v) in >> x;
    return v;
  };

  while (std::getline(stream, line)) {
    std::istringstream in(line);
    std::string key;
    if (!(in >> key) || key[0] == '#') continue;
    if (key == "base") {
      // A fault case holds only its own echo and takes the rest from its base.
      std::string name;
      in >> name;
      const size_t slash = file.find_last_of('/');
      const std::string dir = slash == std::string::npos ? std::string() : file.substr(0, slash + 1);
      CaseFile base;
      if (!base.load(dir + name, error)) return false;
      const std::string own = path;
      *this = base;
      path = own;
      lead = static_cast<int>(std::lround(-base.channel.echo[0].t0 * base.channel.osr));
      have_snr = have_delay = true;
    } else if (key == "fault") {
      CaseFault f;
      in >> f.pair >> f.label >> f.metres >> f.round_trip;
      if (f.label != "open" && f.label != "short") in >> f.ohms >> f.length;
      if (f.pair < 0 || f.pair >= kPairs) break;
      faults.push_back(f);
    } else if (key == "osr") {
      in >> channel.osr;
    } else if (key == "lead") {
      in >> lead;
    } else if (key == "echo" || key == "cable") {
      int pair = 0;
      int count = 0;
      in >> pair >> count;
      if (pair < 0 || pair >= kPairs) break;
      (key == "echo" ? channel.echo[pair] : channel.cable[pair]).h = values(in, count);
    } else if (key == "next") {
      int victim = 0;
      int aggressor = 0;
      int count = 0;
      in >> victim >> aggressor >> count;
      if (victim < 0 || victim >= kPairs || aggressor < 0 || aggressor >= kPairs) break;
      channel.next[victim][aggressor].h = values(in, count);
    } else if (key == "noise") {
      in >> channel.noise_rms;
    } else if (key == "coef") {
      std::string addr;
      int64_t word = 0;
      in >> addr >> word;
      coef[static_cast<uint32_t>(std::strtoul(addr.c_str(), nullptr, 16))] = word;
    } else if (key == "thp") {
      int pair = 0;
      int tap = 0;
      int value = 0;
      in >> pair >> tap >> value;
      if (pair < 0 || pair >= kPairs || tap < 1 || tap > kThpTaps) break;
      thp[pair][tap] = value;
    } else if (key == "delay") {
      int pair = 0;
      in >> pair;
      if (pair < 0 || pair >= kPairs) break;
      in >> delay[pair];
      have_delay = true;
    } else if (key == "snr_ref") {
      int pair = 0;
      in >> pair;
      if (pair < 0 || pair >= kPairs) break;
      in >> snr_clean[pair] >> snr_noisy[pair];
      have_snr = true;
    } else {
      error = "case file " + file + ": unknown item '" + key + "'";
      return false;
    }
    if (in.fail()) {
      error = "case file " + file + ": malformed '" + key + "' line";
      return false;
    }
  }
  if (!stream.eof()) {
    error = "case file " + file + ": pair or tap out of range";
    return false;
  }

  const double t0 = -static_cast<double>(lead) / channel.osr;
  for (int p = 0; p < kPairs; ++p) {
    channel.echo[p].t0 = t0;
    channel.cable[p].t0 = t0;
    for (int q = 0; q < kPairs; ++q) channel.next[p][q].t0 = t0;
    if (channel.echo[p].empty() || channel.cable[p].empty()) {
      error = "case file " + file + ": pair " + std::to_string(p) + " lacks an echo or cable response";
      return false;
    }
  }
  if (!have_snr || !have_delay || coef.empty()) {
    error = "case file " + file + ": no snr_ref, delay or coef items";
    return false;
  }
  return true;
}

// ============================================================================
// Reference of the adaptive receiver
// ============================================================================

bool AdaptRef::load(const std::string& file, std::string& error) {
  std::ifstream stream(file);
  if (!stream) {
    error = "cannot open the adaptive reference " + file;
    return false;
  }
  std::string line;
  while (std::getline(stream, line)) {
    std::istringstream in(line);
    std::string key;
    if (!(in >> key) || key[0] == '#') continue;
    if (key == "settings") {
      std::string word;
      uint32_t* fields[] = {&settings.canc_step,  &settings.ffe_step,   &settings.sched_hold, &settings.sched_settle,
                            &settings.ffe_init,   &settings.export_mse, &settings.export_dwell};
      for (uint32_t* f : fields) {
        in >> word;
        *f = static_cast<uint32_t>(std::strtoul(word.c_str(), nullptr, 0));
      }
    } else if (key == "ref") {
      AdaptCaseRef r;
      std::string build;
      std::string noise;
      in >> r.length >> r.rate >> build >> noise >> r.quiet >> r.train >> r.data;
      for (double& v : r.snr) in >> v;
      for (double& v : r.residual) in >> v;
      if (in.fail()) {
        error = file + ": malformed 'ref' line";
        return false;
      }
      for (double v; in >> v;) r.extra.push_back(v);
      in.clear(in.eof() ? std::ios::eofbit : std::ios::failbit);
      if (!r.extra.empty()) r.export_vector = static_cast<int64_t>(r.extra[0]);
      r.ap = build == "ap";
      r.noisy = noise == "noisy";
      cases.push_back(r);
    } else if (key == "tim_step") {
      std::string word;
      in >> word;
      tim_step = static_cast<uint32_t>(std::strtoul(word.c_str(), nullptr, 0));
    } else if (key == "phase") {
      std::pair<int, std::array<double, kPairs>> row;
      in >> row.first;
      for (double& v : row.second) in >> v;
      phase_table.push_back(row);
    } else {
      error = file + ": unknown item '" + key + "'";
      return false;
    }
    if (in.fail()) {
      error = file + ": malformed '" + key + "' line";
      return false;
    }
  }
  if (cases.empty()) {
    error = file + ": no reference lines";
    return false;
  }
  return true;
}

const AdaptCaseRef& AdaptRef::find(Bench& b, int length, const std::string& rate, bool ap, bool noisy) const {
  for (const AdaptCaseRef& r : cases)
    if (r.length == length && r.rate == rate && r.ap == ap && r.noisy == noisy) return r;
  b.fail("no adaptive reference for " + std::to_string(length) + " m " + rate + (ap ? " ap" : " full") +
         (noisy ? " noisy" : " clean"));
}

}  // namespace tb
