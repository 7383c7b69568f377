// What the tube shows: every character code with decimal point and comma on every grid,
// every raw pattern, the chapter's leading-zero examples, random entries against the model,
// and LZB_EN taking effect at the frame boundary.
#include <sstream>

#include "vfd_support.h"

namespace pvfd_tb {

namespace {
const ScanTiming FAST{2, 65, 1, 4095};

// Shows the entries (index = grid) and returns the first whole frame after the swap.
TubeCapture::Frame shown(Harness& h, const std::vector<uint32_t>& entries) {
  h.show(entries);
  const uint64_t from = h.cycles();
  const uint64_t frame = static_cast<uint64_t>(h.grids()) * h.model().active_s() *
      h.model().active_p();
  auto found = [from](Harness& hh) -> const TubeCapture::Frame* {
    for (const TubeCapture::Frame* f : hh.tube().complete_frames())
      if (f->start >= from) return f;
    return nullptr;
  };
  if (!h.wait_until([&](Harness& hh) { return found(hh) != nullptr; }, 3 * frame)) {
    h.fail("no whole frame after the swap");
    return TubeCapture::Frame{};
  }
  return *found(h);
}

// Expected anodes of a decoded entry straight from the chapter's character table.
uint32_t table_anodes(unsigned code, bool dp, bool comma) {
  return CHAR_TABLE[code].segments | (dp ? ANODE_DP : 0) | (comma ? ANODE_COMMA : 0);
}

// Parses an entry list written as in the chapter's examples, left (grid n-1) to right.
std::vector<uint32_t> parse_entries(const std::string& text) {
  std::vector<uint32_t> left_to_right;
  std::istringstream words(text);
  std::string word;
  while (words >> word) {
    bool dp = false, comma = false;
    while (!word.empty() && (word.back() == '.' || word.back() == ',')) {
      (word.back() == '.' ? dp : comma) = true;
      word.pop_back();
    }
    uint32_t value = entry(CHAR_BLANK);
    if (word == "minus") value = entry(CHAR_MINUS);
    else if (word == "raw") value = raw_entry(CHAR_TABLE[CHAR_ZERO].segments);  // a raw "0"
    else if (word.size() == 1 && word[0] >= '0' && word[0] <= '9')
      value = entry(static_cast<unsigned>(word[0] - '0'));
    else if (word == "O") value = entry(CHAR_UPPER_O);
    else if (word == "E") value = entry(CHAR_E);
    else if (word == "r") value = entry(CHAR_LOWER_R);
    else if (word == "o") value = entry(CHAR_LOWER_O);
    else if (word == "F") value = entry(CHAR_F);
    else if (word == "L") value = entry(CHAR_L);
    if (dp) value |= ENTRY_DP;
    if (comma) value |= ENTRY_COMMA;
    left_to_right.push_back(value);
  }
  return std::vector<uint32_t>(left_to_right.rbegin(), left_to_right.rend());
}

// The chapter's "shown" column as a viewer reads it: O and a raw zero look like 0.
std::string viewer_text(std::string shown) {
  for (char& letter : shown)
    if (letter == 'O') letter = '0';
  std::string out;
  std::istringstream words(shown);
  std::string word;
  while (words >> word) {
    if (word == "raw") word = "0";
    out += (out.empty() ? "" : " ") + word;
  }
  return out;
}

struct LzbCase {
  const char* entries;  // grid n-1 .. grid 0
  const char* shown;
  bool lzb;
};

// The chapter's examples at GRIDS = 8; wider tubes get leading zeros (blanked too).
const LzbCase CHAPTER_CASES[] = {
    {"0 0 0 0 0 0 0 0", "_ _ _ _ _ _ _ 0", true},
    {"0 0 0 1 2 0 0 5", "_ _ _ 1 2 0 0 5", true},
    {"0 0 0 0 0 0. 2 5", "_ _ _ _ _ 0. 2 5", true},
    {"0 0 0 0 0 0 0 0.", "_ _ _ _ _ _ _ 0.", true},
    {"minus 0 0 0 0 4 2 0", "- _ _ _ _ 4 2 0", true},
    {"0 0 0 E r r o r", "_ _ _ E r r o r", true},
    {"0 0, 0 0 0, 0 0 1", "_ _ _ _ _ _ _ 1", true},
    {"0 0 1, 0 0 0, 0 0", "_ _ 1, 0 0 0, 0 0", true},
    {"0 0 0 0 0 O F L", "_ _ _ _ _ O F L", true},
    {"raw 0 0 0 0 0 0 7", "raw 0 0 0 0 0 0 7", true},
    {"0 0 0 1 2 0 0 5", "0 0 0 1 2 0 0 5", false},
    {"minus 0 0 0 0 4 2 0", "- 0 0 0 0 4 2 0", false},
};

// Two-grid cases for GRIDS = 2, from the same rules.
const LzbCase TWO_GRID_CASES[] = {
    {"0 0", "_ 0", true},     {"0 5", "_ 5", true},   {"0. 5", "0. 5", true},
    {"minus 0", "- 0", true}, {"0 0.", "_ 0.", true}, {"0, 0", "_ 0", true},
    {"O 0", "O 0", true},     {"raw 0", "raw 0", true}, {"0 0", "0 0", false},
};
}  // namespace

// Every code 0x00..0x1F, with each DP and comma combination, in every grid (grid k of a
// frame shows code c + k), against the chapter's character table; LZB_EN off.
PVFD_TEST(character_codes) {
  Harness h(grids, SEED_ALDER, "character_codes");
  program(h, FAST);
  enable_scan(h);
  size_t checked = 0;
  for (unsigned variant = 0; variant < 4; ++variant) {
    const bool dp = variant & 1, comma = variant & 2;
    for (unsigned base = 0; base < CHAR_COUNT; ++base) {
      std::vector<uint32_t> entries;
      for (int k = 0; k < grids; ++k) entries.push_back(entry((base + k) % CHAR_COUNT, dp, comma));
      const TubeCapture::Frame frame = shown(h, entries);
      if (frame.anodes.empty()) break;
      for (int k = 0; k < grids; ++k) {
        const unsigned code = (base + static_cast<unsigned>(k)) % CHAR_COUNT;
        ++checked;
        h.expect_eq("grid " + std::to_string(k) + " code " + hex(code) +
                        (dp ? " DP" : "") + (comma ? " comma" : ""),
                    table_anodes(code, dp, comma), frame.anodes[static_cast<size_t>(k)]);
      }
    }
  }
  h.note("grid_codes=" + std::to_string(checked));
  h.report(failures, notes);
}

// All 512 raw patterns over the grids, with LZB_EN off and on (raw is never blanked).
PVFD_TEST(raw_patterns) {
  Harness h(grids, SEED_BIRCH, "raw_patterns");
  program(h, FAST);
  for (int lzb = 0; lzb < 2; ++lzb) {
    h.set(ADDR_CTRL, 0);
    h.clock(2);
    h.tube().restart();
    enable_scan(h, lzb != 0);
    for (uint32_t base = 0; base <= ANODE_MASK; base += static_cast<uint32_t>(grids)) {
      std::vector<uint32_t> entries;
      for (int k = 0; k < grids; ++k) entries.push_back(raw_entry(base + static_cast<uint32_t>(k)));
      const TubeCapture::Frame frame = shown(h, entries);
      if (frame.anodes.empty()) break;
      for (int k = 0; k < grids; ++k)
        h.expect_eq("raw pattern on grid " + std::to_string(k),
                    (base + static_cast<uint32_t>(k)) & ANODE_MASK,
                    frame.anodes[static_cast<size_t>(k)]);
    }
  }
  h.report(failures, notes);
}

// The chapter's leading-zero examples, read as a viewer reads the tube.
PVFD_TEST(leading_zero_examples) {
  Harness h(grids, SEED_CEDAR, "leading_zero_examples");
  program(h, FAST);
  std::vector<LzbCase> cases;
  const int width = grids >= 8 ? 8 : 2;
  if (grids >= 8) cases.assign(std::begin(CHAPTER_CASES), std::end(CHAPTER_CASES));
  else cases.assign(std::begin(TWO_GRID_CASES), std::end(TWO_GRID_CASES));
  for (const LzbCase& test_case : cases) {
    h.set(ADDR_CTRL, 0);
    h.clock(2);
    h.tube().restart();
    enable_scan(h, test_case.lzb);
    std::vector<uint32_t> entries = parse_entries(test_case.entries);
    std::string expected = viewer_text(test_case.shown);
    for (int pad = width; pad < grids; ++pad) {
      entries.push_back(entry(CHAR_ZERO));
      expected = (test_case.lzb ? "_ " : "0 ") + expected;
    }
    const TubeCapture::Frame frame = shown(h, entries);
    if (frame.text() != expected)
      h.fail(std::string("LZB_EN=") + (test_case.lzb ? "1" : "0") + " entries \"" +
             test_case.entries + "\": expected \"" + expected + "\", shown \"" + frame.text() +
                 "\"");
  }
  h.note("cases=" + std::to_string(cases.size()));
  h.report(failures, notes);
}

// Random entries drawn towards the blanking rules' corners, LZB_EN 0 and 1, against the
// model's decoder.
PVFD_TEST(leading_zero_random) {
  Harness h(grids, SEED_DAMSON, "leading_zero_random");
  program(h, FAST);
  for (int trial = 0; trial < 60; ++trial) {
    const bool lzb = trial % 2;
    h.set(ADDR_CTRL, 0);
    h.clock(2);
    h.tube().restart();
    enable_scan(h, lzb);
    std::vector<uint32_t> entries;
    for (int k = 0; k < grids; ++k) {
      const unsigned pick = static_cast<unsigned>(h.rng() % 16);
      uint32_t value = entry(CHAR_ZERO);
      if (pick == 8) value = entry(CHAR_MINUS);
      if (pick == 9) value = entry(0x0A + static_cast<unsigned>(h.rng() % 4));
      if (pick == 10) value = entry(h.rng() % 2 ? CHAR_BLANK : 0x1F);
      if (pick == 11) value = entry(1 + static_cast<unsigned>(h.rng() % 9));
      if (pick == 12) value = entry(static_cast<unsigned>(h.rng() % CHAR_COUNT));
      if (pick == 13) value = raw_entry(static_cast<uint32_t>(h.rng()));
      if (pick == 14) value |= ENTRY_DP;
      if (h.rng() % 4 == 0) value |= ENTRY_COMMA;
      if (h.rng() % 4 == 0 && !(value & ENTRY_RAW)) value |= (h.rng() % 4) << 5;  // kept bits
      entries.push_back(value);
    }
    const TubeCapture::Frame frame = shown(h, entries);
    const std::vector<uint32_t> expected = patterns_of(entries, lzb);
    for (int k = 0; k < grids && !frame.anodes.empty(); ++k)
      h.expect_eq("trial " + std::to_string(trial) + " grid " + std::to_string(k),
                  expected[static_cast<size_t>(k)], frame.anodes[static_cast<size_t>(k)]);
  }
  h.report(failures, notes);
}

// CTRL.LZB_EN written mid-frame: the frame under way keeps its setting, the next one changes;
// a write accepted at the boundary edge waits a frame.
PVFD_TEST(lzb_takes_effect_at_boundary) {
  Harness h(grids, SEED_ELDER, "lzb_takes_effect_at_boundary");
  program(h, FAST);
  std::vector<uint32_t> entries(static_cast<size_t>(grids), entry(CHAR_ZERO));
  entries[0] = entry(5);
  h.show(entries);
  const std::string plain = TubeCapture::Frame{0, patterns_of(entries, false), {}, true}.text();
  const std::string blanked = TubeCapture::Frame{0, patterns_of(entries, true), {}, true}.text();
  const uint64_t frame = static_cast<uint64_t>(grids) * FAST.slot_clocks();
  for (int trial = 0; trial < 8; ++trial) {
    const bool to_lzb = trial % 2 == 0;
    const uint64_t first = enable_scan(h, !to_lzb);
    const uint64_t offset = trial < 4 ? frame - 1 + static_cast<uint64_t>(trial / 2)
                                      : 3 + h.rng() % (frame - 6);
    h.set_max_gap(0);
    h.run_to(first + offset - 1);
    h.set(ADDR_CTRL, CTRL_SCAN_EN | (to_lzb ? CTRL_LZB_EN : 0));
    const uint64_t accept = h.last_accept_edge();
    h.set_max_gap(2);
    h.run_to(first + 3 * frame + 2);
    // Frame n starts at first + n*frame; it changes from the first frame edge after accept.
    for (const TubeCapture::Frame* f : h.tube().complete_frames()) {
      if (f->start < first) continue;
      const uint64_t edge = f->start - FAST.b * FAST.p;
      const bool lzb_now = edge > accept ? to_lzb : !to_lzb;
      const std::string want = lzb_now ? blanked : plain;
      if (f->text() != want)
        h.fail("frame at edge " + std::to_string(edge - first) + ", LZB_EN write accepted at " +
               std::to_string(accept - first) + ": expected \"" + want + "\", shown \"" +
               f->text() + "\"");
    }
    h.set(ADDR_CTRL, 0);
    h.clock(2);
    h.tube().restart();
  }
  h.report(failures, notes);
}

}  // namespace pvfd_tb
