// Reader of the pundit_norm vector files: fields as gen_norm_vectors.py writes them.
#include "norm_vectors.h"

#include <fstream>
#include <sstream>
#include <stdexcept>

namespace pnorm_model {
namespace {

std::vector<uint8_t> parse_nibbles(const std::string& text, size_t digits, int line) {
  if (text.size() != digits)
    throw std::runtime_error("line " + std::to_string(line) + ": coefficient of " +
                             std::to_string(text.size()) + " digits");
  std::vector<uint8_t> nibbles(digits);
  for (size_t i = 0; i < digits; ++i)
    nibbles[digits - 1 - i] = static_cast<uint8_t>(std::stoi(text.substr(i, 1), nullptr, 16));
  return nibbles;
}

int parse_named(const std::string& header, const std::string& name) {
  const size_t at = header.find(" " + name + "=");
  if (at == std::string::npos) throw std::runtime_error("no " + name + " in the parameter line");
  return std::stoi(header.substr(at + name.size() + 2));
}

}  // namespace

VectorFile read_vector_file(const std::string& path, int tag_w) {
  std::ifstream in(path);
  if (!in) throw std::runtime_error("cannot open " + path);
  VectorFile file;
  bool have_params = false;
  std::string text;
  int line = 0;
  while (std::getline(in, text)) {
    ++line;
    if (text.rfind("# params ", 0) == 0) {
      file.params = {parse_named(text, "IN_DIGITS"), parse_named(text, "OUT_DIGITS"),
                     parse_named(text, "EXP_W"),     parse_named(text, "EMIN"),
                     parse_named(text, "EMAX"),      tag_w};
      have_params = true;
      continue;
    }
    if (text.empty() || text[0] == '#') continue;
    if (!have_params) throw std::runtime_error(path + ": no parameter line before the vectors");
    std::istringstream fields(text);
    int in_sign = 0, out_sign = 0, point = 0;
    long long in_exp = 0, out_exp = 0;
    unsigned fmt = 0, prec = 0, rnd = 0, flags = 0;
    std::string in_coef, separator, out_coef, flag_text;
    fields >> in_sign >> in_coef >> in_exp >> fmt >> prec >> rnd >> separator >> out_sign >>
        out_coef >> out_exp >> point >> flag_text;
    if (!fields || separator != ";")
      throw std::runtime_error(path + ": line " + std::to_string(line) + " is malformed");
    flags = static_cast<unsigned>(std::stoul(flag_text, nullptr, 16));
    Vector vector;
    vector.line = line;
    vector.operand.sign = in_sign != 0;
    vector.operand.coef = parse_nibbles(in_coef, file.params.in_digits, line);
    vector.operand.exp = in_exp;
    vector.operand.fmt = fmt;
    vector.operand.prec = prec;
    vector.operand.rnd = rnd;
    vector.expected.sign = out_sign != 0;
    vector.expected.coef = parse_nibbles(out_coef, file.params.out_digits, line);
    vector.expected.exp = out_exp;
    vector.expected.point = point;
    vector.expected.flags = flags;
    file.vectors.push_back(vector);
  }
  if (!have_params) throw std::runtime_error(path + ": no parameter line");
  return file;
}

}  // namespace pnorm_model
