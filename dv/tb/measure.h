// =============================================================================
// measure.h  Measurement runs kept out of the regression
// =============================================================================

#pragma once

#include <vector>

#include "tests.h"

namespace tb {

const std::vector<TestCase>& measurement_list();

}  // namespace tb
