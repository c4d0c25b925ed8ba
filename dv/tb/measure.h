// =============================================================================
// measure.h  Measurement runs kept out of the regression
// =============================================================================

#pragma once

#include <vector>

#include "tests.h"

namespace tb {

class Harness;

const std::vector<TestCase>& measurement_list();

// Sustained run of the reduced build, also in the regression list
void sustain_classes_d5(Harness& h);

}  // namespace tb
