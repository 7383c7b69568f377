// Reader of the pundit_norm vector files in tests/cases/: the parameter line of the header
// and one operand with its expected result per line.
#pragma once
#include <string>
#include <vector>

#include "norm_model.h"

namespace pnorm_model {

struct Vector {
  int line = 0;
  Operand operand;
  Result expected;
};

struct VectorFile {
  Params params{};
  std::vector<Vector> vectors;
};

// Throws std::runtime_error on a missing file, a missing parameter line or a bad line.
VectorFile read_vector_file(const std::string& path, int tag_w);

}  // namespace pnorm_model
