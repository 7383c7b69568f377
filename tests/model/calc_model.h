// Reference model of the calculator program, written from the specification's calculator
// chapter: ACC, B, OP and mode, one call per key, the display codes and the DIV_ZERO halt.
#pragma once
#include <array>
#include <string>
namespace pcalc_model {

// Key codes of the listings' code table, as the calculator chapter names them.
constexpr unsigned CALC_KEY_DIGIT_LAST = 9;
constexpr unsigned CALC_KEY_ADD = 0xA;
constexpr unsigned CALC_KEY_SUB = 0xB;
constexpr unsigned CALC_KEY_MUL = 0xC;
constexpr unsigned CALC_KEY_DIV = 0xD;
constexpr unsigned CALC_KEY_EQUALS = 0xE;
constexpr unsigned CALC_KEY_CLEAR = 0xF;
// A number is a sign and a magnitude of the documents' three digits.
constexpr int CALC_MAGNITUDE_MAX = 999;
constexpr int CALC_NUMBER_DIGITS = 3;
constexpr int CALC_DISPLAY_DIGITS = 4;
constexpr unsigned CALC_CODE_MINUS = 0xE;
constexpr unsigned CALC_CODE_BLANK = 0xF;

enum class CalcMode { FIRST, OP, SECOND, RESULT, ERROR };
enum class CalcOp { NONE, ADD, SUB, MUL, DIV };

// codes[k] is the code of display digit k (digit 0 the rightmost): 0..9, minus or blank.
struct CalcDisplay {
  std::array<unsigned, CALC_DISPLAY_DIGITS> codes;
  bool operator==(const CalcDisplay& other) const { return codes == other.codes; }
  bool operator!=(const CalcDisplay& other) const { return codes != other.codes; }
};

struct CalcOutcome {
  CalcDisplay display;
  bool div_zero_halt;  // this key halted the sequencer with DIV_ZERO
};

class CalcModel {
 public:
  CalcModel() { start(); }
  // START (and the model's construction): the calculator cleared and the program running.
  void start();
  // One accepted key; while halted the keypad is not read, so nothing changes.
  CalcOutcome key(unsigned code);
  CalcDisplay display() const;
  bool halted() const { return halted_; }
  int acc() const { return acc_; }
  int operand() const { return operand_; }
  CalcOp op() const { return op_; }
  CalcMode mode() const { return mode_; }

 private:
  enum class Apply { FITS, OVERFLOW, DIV_ZERO };
  void clear();
  Apply apply();
  void digit(unsigned value);
  void operation(CalcOp op);
  void equals();
  int acc_ = 0;
  int operand_ = 0;  // the chapter's B
  CalcOp op_ = CalcOp::NONE;
  CalcMode mode_ = CalcMode::FIRST;
  bool halted_ = false;
};

CalcDisplay display_of_number(int value);
CalcDisplay error_display();
CalcDisplay blank_display();
// Digits 3..0 as the chapter's tables print them: "- _ _ 4"; an unknown code as '?'.
std::string display_text(const CalcDisplay& display);
// Key legends of the chapter's key table: 0..9, + - x / = C.
std::string key_legend(unsigned code);
// The code of a legend; -1 for anything else.
int key_of_legend(const std::string& legend);

}  // namespace pcalc_model
