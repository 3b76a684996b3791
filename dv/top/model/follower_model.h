// ============================================================================
// follower_model.h: ideal follower time and ingress operand recovery
// ============================================================================
#pragma once
#include <cstddef>
#include <cstdint>
#include <vector>

namespace agr_model {

// Residence counter as a continuous function of time. Each rising core edge at time_fs gives the value
// that the counter takes at that edge; between two edges the value is linear in time.
class ResidenceLine {
 public:
  void clear();
  void add_edge(uint64_t time_fs, uint64_t value);  // edges in time order
  size_t edges() const { return time_fs_.size(); }

  // Value at time_fs as an integer base in 2^-16 ns plus a fraction of a unit count (0 <= fraction <
  // the step of that edge). Returns false outside the first and last edge.
  bool at(uint64_t time_fs, uint64_t* base, long double* fraction) const;

 private:
  std::vector<uint64_t> time_fs_;
  std::vector<uint64_t> value_;
};

// Signed distance operand - (base + fraction) in 2^-16 ns, the operand taken modulo 2^64
long double residence_error(uint64_t operand, uint64_t base, long double fraction);

// The follower value F that a path used, recovered from correctionField. predicted_field is the field
// that the model computed with follower value predicted_f, seen_field the field that left the path, and
// op the operation (1 subtract, 2 add). Everything else in the field is the same in both.
uint64_t recover_follower(int op, uint64_t predicted_f, uint64_t predicted_field, uint64_t seen_field);

}  // namespace agr_model
