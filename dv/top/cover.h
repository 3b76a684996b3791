// ============================================================================
// cover.h: cover points of the top-level tests
// ============================================================================
#pragma once
#include <cstdint>
#include <string>
#include <vector>

namespace bench::cover {

// every cover point of the test plan, in report order
const std::vector<std::string>& points();

// counts one hit; an undeclared name is a harness fault and throws
void hit(const std::string& name);

// hits of one point so far in this run
uint64_t count(const std::string& name);

// appends "point count" lines for every point to the file named by AGR_COVER_FILE;
// returns false when the variable is set and the file cannot be written
bool write_report();

}  // namespace bench::cover
