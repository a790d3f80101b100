#pragma once

#include "harness.h"

// resets raised while the queue presents micro-ops and uop_ready_i is low
class HeldResets {
 public:
  HeldResets(unsigned wanted, std::mt19937 &rng) : wanted_(wanted), rng_(rng) {}
  void restart(uint64_t cycle);
  void drive(Ports &ports, uint64_t cycle);
  // true when a reset is to start in the next cycle
  bool observe(const Ports &ports, uint64_t cycle);
  bool done() const { return placed_ >= wanted_; }
  unsigned wanted() const { return wanted_; }
  unsigned placed() const { return placed_; }
  const std::string &error() const { return error_; }

 private:
  unsigned wanted_;
  std::mt19937 &rng_;
  unsigned placed_ = 0;
  uint64_t due_ = ~0ull;
  uint64_t hold_start_ = 0;
  bool holding_ = false;
  std::string error_;
};

// the outputs that must stay low while rst_i is high and in the cycle after it falls
std::string reset_port_check(const Ports &ports, uint64_t cycle, bool in_reset);
