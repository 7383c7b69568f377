// Reference model of the calculator program (see calc_model.h); each rule is the key-rules
// table of the specification's calculator chapter, mode by mode.
#include "calc_model.h"

#include <cstdlib>

namespace pcalc_model {
namespace {
constexpr int DECIMAL_BASE = 10;
// Typing shifts in from the right only while B has room for another digit.
constexpr int TYPING_LIMIT = CALC_MAGNITUDE_MAX / DECIMAL_BASE;
constexpr int SIGN_DIGIT = CALC_DISPLAY_DIGITS - 1;
constexpr char LEGENDS[] = "0123456789+-x/=C";

bool fits(long long value) { return value >= -CALC_MAGNITUDE_MAX && value <= CALC_MAGNITUDE_MAX; }

CalcOp op_of_key(unsigned code) {
  switch (code) {
    case CALC_KEY_ADD:
      return CalcOp::ADD;
    case CALC_KEY_SUB:
      return CalcOp::SUB;
    case CALC_KEY_MUL:
      return CalcOp::MUL;
    default:
      return CalcOp::DIV;
  }
}
}  // namespace

CalcDisplay blank_display() {
  CalcDisplay display;
  display.codes.fill(CALC_CODE_BLANK);
  return display;
}

CalcDisplay error_display() {
  CalcDisplay display = blank_display();
  display.codes[SIGN_DIGIT] = CALC_CODE_MINUS;
  return display;
}

CalcDisplay display_of_number(int value) {
  CalcDisplay display = blank_display();
  int magnitude = std::abs(value);
  // Leading zeros blanked; zero itself is one 0 in digit 0.
  for (int digit = 0; digit < CALC_NUMBER_DIGITS; ++digit) {
    if (digit == 0 || magnitude != 0)
      display.codes[digit] = static_cast<unsigned>(magnitude % DECIMAL_BASE);
    magnitude /= DECIMAL_BASE;
  }
  if (value < 0) display.codes[SIGN_DIGIT] = CALC_CODE_MINUS;
  return display;
}

std::string display_text(const CalcDisplay& display) {
  std::string text;
  for (int digit = SIGN_DIGIT; digit >= 0; --digit) {
    const unsigned code = display.codes[digit];
    if (code <= CALC_KEY_DIGIT_LAST)
      text += static_cast<char>('0' + code);
    else if (code == CALC_CODE_MINUS)
      text += '-';
    else if (code == CALC_CODE_BLANK)
      text += '_';
    else
      text += '?';
    if (digit != 0) text += ' ';
  }
  return text;
}

std::string key_legend(unsigned code) {
  if (code >= sizeof LEGENDS - 1) return "?";
  return std::string(1, LEGENDS[code]);
}

int key_of_legend(const std::string& legend) {
  if (legend.size() != 1) return -1;
  for (unsigned code = 0; code < sizeof LEGENDS - 1; ++code)
    if (LEGENDS[code] == legend[0]) return static_cast<int>(code);
  return -1;
}

void CalcModel::start() {
  clear();
  halted_ = false;
}

void CalcModel::clear() {
  acc_ = 0;
  operand_ = 0;
  op_ = CalcOp::NONE;
  mode_ = CalcMode::FIRST;
}

CalcDisplay CalcModel::display() const {
  if (halted_) return error_display();
  switch (mode_) {
    case CalcMode::FIRST:
    case CalcMode::SECOND:
      return display_of_number(operand_);
    case CalcMode::OP:
    case CalcMode::RESULT:
      return display_of_number(acc_);
    default:
      return error_display();
  }
}

// R = ACC OP B on the signed values; ACC takes R only when it fits.
CalcModel::Apply CalcModel::apply() {
  long long result = operand_;
  switch (op_) {
    case CalcOp::ADD:
      result = static_cast<long long>(acc_) + operand_;
      break;
    case CalcOp::SUB:
      result = static_cast<long long>(acc_) - operand_;
      break;
    case CalcOp::MUL:
      result = static_cast<long long>(acc_) * operand_;
      break;
    case CalcOp::DIV:
      if (operand_ == 0) {
        halted_ = true;
        return Apply::DIV_ZERO;
      }
      // C++ division truncates toward zero, as the chapter's divide does.
      result = static_cast<long long>(acc_) / operand_;
      break;
    case CalcOp::NONE:
      break;
  }
  if (!fits(result)) {
    mode_ = CalcMode::ERROR;
    return Apply::OVERFLOW;
  }
  acc_ = static_cast<int>(result);
  return Apply::FITS;
}

void CalcModel::digit(unsigned value) {
  switch (mode_) {
    case CalcMode::FIRST:
    case CalcMode::SECOND:
      if (operand_ <= TYPING_LIMIT) operand_ = operand_ * DECIMAL_BASE + static_cast<int>(value);
      break;
    case CalcMode::OP:
      operand_ = static_cast<int>(value);
      mode_ = CalcMode::SECOND;
      break;
    case CalcMode::RESULT:
      operand_ = static_cast<int>(value);
      op_ = CalcOp::NONE;
      mode_ = CalcMode::FIRST;
      break;
    case CalcMode::ERROR:
      break;
  }
}

void CalcModel::operation(CalcOp op) {
  switch (mode_) {
    case CalcMode::FIRST:
      acc_ = operand_;
      break;
    case CalcMode::SECOND:
      if (apply() != Apply::FITS) return;
      break;
    case CalcMode::OP:
    case CalcMode::RESULT:
      break;
    case CalcMode::ERROR:
      return;
  }
  op_ = op;
  operand_ = acc_;
  mode_ = CalcMode::OP;
}

void CalcModel::equals() {
  switch (mode_) {
    case CalcMode::FIRST:
      acc_ = operand_;
      mode_ = CalcMode::RESULT;
      break;
    case CalcMode::OP:
    case CalcMode::SECOND:
    case CalcMode::RESULT:
      if (apply() == Apply::FITS) mode_ = CalcMode::RESULT;
      break;
    case CalcMode::ERROR:
      break;
  }
}

CalcOutcome CalcModel::key(unsigned code) {
  if (halted_) return {error_display(), false};
  if (code <= CALC_KEY_DIGIT_LAST)
    digit(code);
  else if (code == CALC_KEY_EQUALS)
    equals();
  else if (code == CALC_KEY_CLEAR)
    clear();
  else
    operation(op_of_key(code));
  // A divide by zero shows the error pattern, then halts.
  if (halted_) return {error_display(), true};
  return {display(), false};
}

}  // namespace pcalc_model
