// Workload file reader.
#include "workload.h"

#include <fstream>
#include <sstream>

namespace lm {

bool Workload::load(const std::string& path, std::string* error) {
  std::ifstream file(path);
  if (!file) {
    if (error) *error = "cannot open " + path;
    return false;
  }
  std::stringstream text;
  text << file.rdbuf();
  return parse(text.str(), error);
}

bool Workload::parse(const std::string& text, std::string* error) {
  profile_names_.clear();
  profiles_.clear();
  profile_wake_.clear();
  segments_.clear();
  segment_start_.clear();
  period_ = 0;
  stagger_ = 0;

  std::istringstream lines(text);
  std::string line;
  unsigned number = 0;
  auto fail = [&](const std::string& what) {
    if (error) *error = "line " + std::to_string(number) + ": " + what;
    return false;
  };

  while (std::getline(lines, line)) {
    ++number;
    const auto hash = line.find('#');
    if (hash != std::string::npos) line.erase(hash);
    std::istringstream words(line);
    std::string keyword;
    if (!(words >> keyword)) continue;

    if (keyword == "name") {
      words >> name_;
    } else if (keyword == "stagger") {
      if (!(words >> stagger_)) return fail("stagger needs a cycle count");
    } else if (keyword == "profile") {
      std::string profile_name;
      if (!(words >> profile_name)) return fail("profile needs a name");
      std::vector<double> rates(kMaxEvents, 0.0);
      unsigned event = 0;
      double rate = 0;
      while (words >> rate) {
        if (event >= kMaxEvents) return fail("more than 16 event rates");
        if (rate < 0) return fail("negative rate");
        rates[event++] = rate;
      }
      if (event == 0) return fail("profile without rates");
      profile_names_.push_back(profile_name);
      profiles_.push_back(rates);
      profile_wake_.push_back(0);
    } else if (keyword == "wake") {
      std::string profile_name;
      if (!(words >> profile_name)) return fail("wake needs a profile");
      unsigned index = 0;
      while (index < profile_names_.size() && profile_names_[index] != profile_name) ++index;
      if (index == profile_names_.size()) return fail("unknown profile " + profile_name);
      std::string unit;
      uint32_t bits = 0;
      while (words >> unit) {
        if (unit == "vector") {
          bits |= 1u;
        } else if (unit == "matrix") {
          bits |= 2u;
        } else {
          return fail("unknown wake unit " + unit);
        }
      }
      if (bits == 0) return fail("wake without a unit");
      profile_wake_[index] = bits;
    } else if (keyword == "segment") {
      WorkloadSegment segment;
      std::string profile_name;
      if (!(words >> segment.cycles >> profile_name) || segment.cycles == 0) {
        return fail("segment needs a cycle count and a profile");
      }
      bool found = false;
      for (unsigned i = 0; i < profile_names_.size(); ++i) {
        if (profile_names_[i] == profile_name) {
          segment.profile = i;
          found = true;
        }
      }
      if (!found) return fail("unknown profile " + profile_name);
      segment_start_.push_back(period_);
      period_ += segment.cycles;
      segments_.push_back(segment);
    } else {
      return fail("unknown keyword " + keyword);
    }
  }
  if (segments_.empty()) return fail("no segment");
  return true;
}

unsigned Workload::segment_at(unsigned core, uint64_t cycle) const {
  const uint64_t t = (cycle + core * stagger_) % period_;
  // Segments are few, so a linear walk is cheap enough.
  unsigned index = 0;
  while (index + 1 < segments_.size() && segment_start_[index + 1] <= t) ++index;
  return index;
}

const std::vector<double>& Workload::rates(unsigned core, uint64_t cycle) const {
  return profiles_[segments_[segment_at(core, cycle)].profile];
}

uint32_t Workload::wake(unsigned core, uint64_t cycle) const {
  return profile_wake_[segments_[segment_at(core, cycle)].profile];
}

double Workload::mean_rate(unsigned event) const {
  double sum = 0;
  for (const auto& segment : segments_) {
    sum += profiles_[segment.profile][event] * static_cast<double>(segment.cycles);
  }
  return sum / static_cast<double>(period_);
}

}  // namespace lm
