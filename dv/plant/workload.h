// Activity workloads read from the text files in the test cases folder.
#pragma once

#include <cstdint>
#include <string>
#include <vector>

namespace lm {

// A workload is a loop of segments. Each segment plays one named profile of
// event rates (events per core clock cycle, event 0 being the cycles) for a
// number of block cycles. Core c sees the loop shifted by c x stagger cycles.
// A profile may also hold wake requests for the vector and matrix units,
// raised for as long as the profile plays.
struct WorkloadSegment {
  uint64_t cycles = 0;
  unsigned profile = 0;
};

class Workload {
 public:
  static constexpr unsigned kMaxEvents = 16;

  bool load(const std::string& path, std::string* error);
  bool parse(const std::string& text, std::string* error);

  const std::string& name() const { return name_; }
  uint64_t period() const { return period_; }
  const std::vector<double>& rates(unsigned core, uint64_t cycle) const;
  // Wake request bits of the core in that cycle, bit 0 vector, bit 1 matrix.
  uint32_t wake(unsigned core, uint64_t cycle) const;
  // Mean rate of one event over the loop, for calibration.
  double mean_rate(unsigned event) const;

 private:
  std::string name_;
  std::vector<std::string> profile_names_;
  std::vector<std::vector<double>> profiles_;
  std::vector<uint32_t> profile_wake_;
  std::vector<WorkloadSegment> segments_;
  std::vector<uint64_t> segment_start_;
  uint64_t period_ = 0;
  uint64_t stagger_ = 0;

  unsigned segment_at(unsigned core, uint64_t cycle) const;
};

}  // namespace lm
