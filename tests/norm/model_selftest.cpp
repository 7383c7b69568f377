// pundit_norm reference model against every vector file named on the command line; runs
// without the RTL, so the model and the generated vectors are checked on their own.
#include <cstdio>
#include <stdexcept>

#include "norm_model.h"
#include "norm_vectors.h"

namespace {
constexpr int kTagW = 8;
constexpr int kMaxReported = 8;
}  // namespace

int main(int argc, char** argv) {
  if (argc < 2) {
    std::printf("FAIL norm.model_vectors: no vector file given\n");
    return 1;
  }
  int status = 0;
  for (int arg = 1; arg < argc; ++arg) {
    const std::string path = argv[arg];
    try {
      const pnorm_model::VectorFile file = pnorm_model::read_vector_file(path, kTagW);
      int mismatches = 0;
      for (const pnorm_model::Vector& vector : file.vectors) {
        const pnorm_model::Result got = pnorm_model::normalize(file.params, vector.operand);
        if (got != vector.expected && ++mismatches <= kMaxReported)
          std::printf("  line %d: %s: model %s, file %s\n", vector.line,
                      pnorm_model::describe(vector.operand).c_str(),
                      pnorm_model::describe(got).c_str(),
                      pnorm_model::describe(vector.expected).c_str());
      }
      std::printf("%s norm.model_vectors %s: %zu vectors, %d mismatches\n",
                  mismatches == 0 ? "PASS" : "FAIL", path.c_str(), file.vectors.size(),
                  mismatches);
      if (mismatches != 0) status = 1;
    } catch (const std::exception& error) {
      std::printf("FAIL norm.model_vectors %s: %s\n", path.c_str(), error.what());
      status = 1;
    }
  }
  return status;
}
