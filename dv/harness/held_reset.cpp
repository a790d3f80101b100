#include "held_reset.h"

namespace {

constexpr uint64_t kRunBefore = 300;
constexpr uint64_t kRunSpread = 900;
constexpr uint64_t kWaitForSix = 200;
constexpr uint64_t kHoldLimit = 4000;

}  // namespace

void HeldResets::restart(uint64_t cycle) {
  holding_ = false;
  due_ = done() ? ~0ull : cycle + kRunBefore + rng_() % kRunSpread;
}

void HeldResets::drive(Ports &ports, uint64_t cycle) {
  if (cycle < due_ || done()) return;
  if (!holding_) hold_start_ = cycle;
  holding_ = true;
  ports.uop_ready = false;
}

bool HeldResets::observe(const Ports &ports, uint64_t cycle) {
  if (!holding_ || !error_.empty()) return false;
  // six micro-ops if the queue gets there, since a stream can stop at a fault or a fence
  bool full = !ports.uop_ready, any = false;
  for (unsigned i = 0; i < kSlots; i++) {
    full &= ports.uop_valid[i];
    any |= ports.uop_valid[i];
  }
  if (full || (any && !ports.uop_ready && cycle - hold_start_ > kWaitForSix)) {
    holding_ = false;
    due_ = ~0ull;
    placed_++;
    return true;
  }
  if (cycle - hold_start_ > kHoldLimit)
    error_ = "cycle " + std::to_string(cycle) + ": uop_ready_i held low since cycle " + std::to_string(hold_start_) +
             " for a reset, and the queue presented no micro-op";
  return false;
}

std::string reset_port_check(const Ports &ports, uint64_t cycle, bool in_reset) {
  unsigned valid = 0;
  for (unsigned i = 0; i < kSlots; i++) valid |= unsigned(ports.uop_valid[i]) << i;
  if (!ports.arvalid && !ports.rready && !ports.tlb_req_valid && !valid) return "";
  char text[200];
  std::snprintf(text, sizeof text,
                "cycle %llu: %s reset: m_axi_arvalid_o %d m_axi_rready_o %d tlb_req_valid_o %d uop_valid_o 0x%02x, "
                "all must be low",
                (unsigned long long)cycle, in_reset ? "in" : "first cycle after", ports.arvalid, ports.rready,
                ports.tlb_req_valid, valid);
  return text;
}
