// ============================================================================
// follower_model.cpp: ideal follower time and ingress operand recovery
// ============================================================================
#include "follower_model.h"

#include <algorithm>

namespace agr_model {

namespace {

constexpr int OP_SUB = 1;
constexpr int OP_ADD = 2;

}  // namespace

void ResidenceLine::clear() {
  time_fs_.clear();
  value_.clear();
}

void ResidenceLine::add_edge(uint64_t time_fs, uint64_t value) {
  time_fs_.push_back(time_fs);
  value_.push_back(value);
}

bool ResidenceLine::at(uint64_t time_fs, uint64_t* base, long double* fraction) const {
  if (time_fs_.size() < 2 || time_fs < time_fs_.front() || time_fs > time_fs_.back()) return false;

  // last edge at or before time_fs
  const auto after = std::upper_bound(time_fs_.begin(), time_fs_.end(), time_fs);
  size_t edge = static_cast<size_t>(after - time_fs_.begin()) - 1;
  if (edge + 1 >= time_fs_.size()) edge = time_fs_.size() - 2;

  const uint64_t step = value_[edge + 1] - value_[edge];
  const long double span = static_cast<long double>(time_fs_[edge + 1] - time_fs_[edge]);
  const long double into = static_cast<long double>(time_fs - time_fs_[edge]);
  *base = value_[edge];
  *fraction = static_cast<long double>(step) * into / span;
  return true;
}

long double residence_error(uint64_t operand, uint64_t base, long double fraction) {
  const int64_t whole = static_cast<int64_t>(operand - base);
  return static_cast<long double>(whole) - fraction;
}

uint64_t recover_follower(int op, uint64_t predicted_f, uint64_t predicted_field, uint64_t seen_field) {
  const uint64_t difference = seen_field - predicted_field;
  if (op == OP_ADD) return predicted_f + difference;
  if (op == OP_SUB) return predicted_f - difference;
  return predicted_f;
}

}  // namespace agr_model
