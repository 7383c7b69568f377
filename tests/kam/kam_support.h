// Helpers shared by the pundit_kam tests: figures measured at the ports (the READY and
// LOCKED edges from irq_o), STATUS fields, and filling the memory with named random words.
#pragma once
#include <cstdint>
#include <string>
#include <vector>

#include "kam_harness.h"

namespace pkam_tb {

// Enables the given causes with a write accepted at the next edge.
void enable_irq(Harness& h, uint32_t causes);
// Waits for the next rise of irq_o after the present clock; returns the edge at which the
// enabled cause set (the rise's edge - 1), or 0 after max_cycles.
uint64_t wait_cause_edge(Harness& h, uint64_t max_cycles);
// After a reset: enables READY before the sequence ends; returns the READY edge minus R.
uint64_t measure_ready(Harness& h);

unsigned status_state(uint32_t status);
unsigned status_contents(uint32_t status);
void expect_status(Harness& h, const std::string& what, CtlState state, Contents contents);

// Writes every word with random data and returns it.
std::vector<uint64_t> fill_words(Harness& h);
// Reads every word and compares it with the expected data.
void expect_words(Harness& h, const std::string& what, const std::vector<uint64_t>& data);
// Every CSR, read through the bus.
std::vector<uint32_t> read_csrs(Harness& h);

}  // namespace pkam_tb
