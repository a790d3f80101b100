#include "backend.h"

#include <algorithm>
#include <cstdio>
#include <iterator>

#include "walk_race.h"

namespace {

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", (unsigned long long)value);
  return text;
}

bool is_context_csr(unsigned number) {
  return number == 0x180 || (number >= 0x3a0 && number <= 0x3ef);
}

}  // namespace

Backend::Backend(const Options &options, const std::vector<LogEntry> &log, const std::vector<LogEntry> &boot,
                 Memory &memory, std::mt19937 &rng, Stats &stats)
    : options_(options), log_(log), boot_(boot), memory_(memory), rng_(rng), stats_(stats) {
  for (unsigned i = 0; i < options.interrupts; i++) interrupt_points_.push_back(1 + rng_() % std::max<size_t>(log.size() - 1, 1));
  for (unsigned i = 0; i < options.debug_halts; i++) halt_points_.push_back(1 + rng_() % std::max<size_t>(log.size() - 1, 1));
  // the closing self-loop that Spike runs until it polls tohost is left out of the hit rate
  spin_start_ = log.size();
  while (spin_start_ > 1 && log[spin_start_ - 1].pc == log.back().pc) spin_start_--;
  std::sort(interrupt_points_.begin(), interrupt_points_.end());
  std::sort(halt_points_.begin(), halt_points_.end());
  pairs_left_ = options.redirect_pairs;
  late_armed_ = options.late_mispredict > 0;
  reset();
}

void Backend::reset() {
  next_log_ = 0;
  committed_log_ = 0;
  inflight_.clear();
  dropping_ = false;
  redirect_now_ = false;
  bubble_known_ = false;
  after_redirect_ = true;
  mispredict_ = Pending();
  halted_ = false;
  latency_open_ = false;
  fuse_check_ = false;
  block_open_ = false;
  fault_open_ = false;
  pair_next_ = false;

  for (auto &reg : xregs_) reg = 0;
  for (const LogEntry &entry : boot_)
    for (const RegWrite &write : entry.regs)
      if (write.kind == 'x' && write.number) xregs_[write.number] = write.value;
  satp_ = 0;
  priv_ = log_.empty() ? 3 : log_[0].priv;
  // spike resets entry 0 to napot rwx over all memory
  for (unsigned i = 0; i < kPmpEntries; i++) {
    pmpcfg_[i] = 0;
    pmpaddr_[i] = 0;
  }
  pmpcfg_[0] = 0x1f;
  pmpaddr_[0] = kPmpAddrMask;
}

void Backend::fail(uint64_t cycle, const std::string &reason) {
  if (!error_.empty()) return;
  error_ = "cycle " + std::to_string(cycle) + ": " + reason;
}

uint64_t Backend::next_pc(size_t index) const {
  if (index + 1 < log_.size()) return log_[index + 1].pc;
  return log_[index].pc + ref_length(log_[index].bits);
}

void Backend::drive_csrs(Ports &ports) const {
  ports.satp = satp_;
  ports.priv = priv_;
  for (unsigned i = 0; i < kPmpEntries; i++) {
    ports.pmpcfg[i] = pmpcfg_[i];
    ports.pmpaddr[i] = pmpaddr_[i];
  }
}

// Spike logs a pmpaddr write as the value read back after it, which has bits 9 to
// 0 cleared while the entry is off or TOR. Bit 9 still sets the size of a later
// NAPOT range, so the low bits are taken from the CSR instruction instead.
uint64_t Backend::pmpaddr_written(const LogEntry &entry, unsigned index, const uint64_t *xregs) const {
  unsigned funct3 = (entry.bits >> 12) & 7;
  unsigned rs1 = (entry.bits >> 15) & 31;
  uint64_t source = funct3 >= 5 ? rs1 : xregs[rs1];
  uint64_t old = pmpaddr_[index];
  old = (pmpcfg_[index] & 0x10) ? (old | kPmpAddrBelowNapot) : (old & ~kPmpAddrBelowGranule);
  if ((funct3 & 3) == 2) return old | source;
  if ((funct3 & 3) == 3) return old & ~source;
  return source;
}

void Backend::commit_effects(const LogEntry &entry) {
  uint64_t before[32];
  std::copy(std::begin(xregs_), std::end(xregs_), before);
  bool csr_instr = entry.bits_known && (entry.bits & 0x7f) == 0x73 && ((entry.bits >> 12) & 3) != 0;

  for (const RegWrite &write : entry.regs) {
    if (write.kind == 'x' && write.number) xregs_[write.number] = write.value;
    if (write.kind != 'c') continue;
    if (write.number == 0x180) satp_ = write.value;
    if (write.number >= 0x3a0 && write.number <= 0x3af && (write.number & 1) == 0) {
      unsigned base = (write.number - 0x3a0) * 4;
      for (unsigned k = 0; k < 8 && base + k < kPmpEntries; k++) pmpcfg_[base + k] = uint8_t(write.value >> (8 * k));
    }
    if (write.number >= 0x3b0 && write.number < 0x3b0 + kPmpEntries) {
      unsigned index = write.number - 0x3b0;
      uint64_t value = write.value & ~kPmpAddrBelowGranule;
      if (csr_instr && (entry.bits >> 20) == write.number)
        value |= pmpaddr_written(entry, index, before) & kPmpAddrBelowGranule;
      pmpaddr_[index] = value & kPmpAddrMask;
    }
  }
  for (const MemWrite &store : entry.stores) memory_.write(store.address, store.data, store.bytes);
}

void Backend::send(Ports &ports, uint64_t cycle, unsigned cause, const Delivered &named, uint64_t target) {
  ports.redirect_valid = true;
  ports.redirect_cause = cause;
  ports.redirect_ftq_idx = named.ftq_idx;
  ports.redirect_offset = named.offset;
  ports.redirect_target = target;
  ports.redirect_rvc = named.uop.rvc && !named.uop.fault;
  ports.redirect_kind = 0;
  ports.redirect_taken = false;
  ports.redirect_br_target = 0;

  if (cause == RD_MISPREDICT && !named.uop.fault && !named.uop.fused) {
    unsigned length = named.uop.rvc ? 2 : 4;
    unsigned kind = named.uop.br;
    ports.redirect_kind = kind;
    ports.redirect_taken = kind != BR_NONE && target != named.uop.pc + length;
    if (kind == BR_COND || kind == BR_JUMP || kind == BR_CALL)
      ports.redirect_br_target = named.uop.pc + named.uop.imm;
    else if (kind != BR_NONE)
      ports.redirect_br_target = target;
  }

  if (cause == RD_SFENCE_VMA) {
    unsigned rs1 = (named.uop.einstr >> 15) & 31;
    unsigned rs2 = (named.uop.einstr >> 20) & 31;
    ports.sfence_vaddr = xregs_[rs1];
    ports.sfence_asid = unsigned(xregs_[rs2] & 0xffff);
    ports.sfence_rs1_zero = rs1 == 0;
    ports.sfence_rs2_zero = rs2 == 0;
  }

  static const char *const names[] = {"mispredict", "exception", "interrupt", "debug-halt",
                                      "fence.i",    "sfence.vma", "context",   "reserved"};
  if (!options_.quiet)
    std::printf("cycle %llu redirect %s ftq %u offset %u pc %s target %s kind %u taken %d\n",
                (unsigned long long)cycle, names[cause & 7], named.ftq_idx, named.offset, hex(named.uop.pc).c_str(),
                hex(target).c_str(), ports.redirect_kind, ports.redirect_taken);

  redirect_now_ = true;
  walk_race_redirect(cycle, cause);
  stats_.redirects++;
  if (cause != RD_DEBUG_HALT) {
    latency_open_ = true;
    latency_from_ = cycle;
  }
  if (next_log_ < log_.size()) priv_ = log_[next_log_].priv;
}

void Backend::drive(Ports &ports, uint64_t cycle) {
  ports.redirect_valid = false;
  for (unsigned i = 0; i < kSlots; i++) {
    ports.commit_valid[i] = false;
    ports.commit_ftq_idx[i] = 0;
    ports.commit_last[i] = false;
  }
  redirect_now_ = false;
  ports.uop_ready = (rng_() % 100) < options_.ready_percent;
  if (failed()) {
    drive_csrs(ports);
    return;
  }

  // debug halt and its resume
  if (halted_) {
    if (cycle >= resume_cycle_) {
      send(ports, cycle, RD_INTERRUPT, halt_named_, halt_named_.uop.pc);
      halted_ = false;
    }
    drive_csrs(ports);
    return;
  }

  // an interrupt in the cycle after a mispredict, before the front end can write a block
  if (pair_next_) {
    pair_next_ = false;
    if (!inflight_.empty()) {
      Delivered named = inflight_.front();
      next_log_ = named.log_index;
      inflight_.clear();
      mispredict_.valid = false;
      send(ports, cycle, RD_INTERRUPT, named, named.uop.pc);
      stats_.interrupts++;
      stats_.redirect_pairs++;
      drive_csrs(ports);
      return;
    }
  }

  bool want_interrupt = next_interrupt_ < interrupt_points_.size() && committed_log_ >= interrupt_points_[next_interrupt_];
  bool want_halt = next_halt_ < halt_points_.size() && committed_log_ >= halt_points_[next_halt_];
  if ((want_interrupt || want_halt) && !inflight_.empty()) {
    Delivered named = inflight_.front();
    next_log_ = named.log_index;
    inflight_.clear();
    mispredict_.valid = false;
    if (want_interrupt) {
      send(ports, cycle, RD_INTERRUPT, named, named.uop.pc);
      next_interrupt_++;
      stats_.interrupts++;
    } else {
      send(ports, cycle, RD_DEBUG_HALT, named, named.uop.pc);
      halted_ = true;
      halt_named_ = named;
      resume_cycle_ = cycle + 5 + rng_() % 46;
      next_halt_++;
      stats_.debug_halts++;
    }
    drive_csrs(ports);
    return;
  }

  // a mispredict that an interrupt follows leaves its named micro-op uncommitted
  bool pairing = pairs_left_ && !late_armed_ && mispredict_.valid && cycle >= mispredict_.cycle && rng_() % 2 == 0;

  // retire in order, slots not packed
  unsigned slot = 0;
  while (slot < kSlots && !inflight_.empty()) {
    Delivered &head = inflight_.front();
    if (head.commit_cycle > cycle || !head.resolved) break;
    if (head.named && mispredict_.valid && mispredict_.cycle > cycle && !late_armed_) break;
    if (head.named && pairing) break;

    if (head.action == ACT_EXCEPTION) {
      Delivered named = head;
      inflight_.pop_front();
      committed_log_ = named.log_index + 1;
      last_commit_cycle_ = cycle;
      send(ports, cycle, RD_EXCEPTION, named, next_pc(named.log_index));
      stats_.exceptions++;
      break;
    }

    // gaps between commit slots, except for a back end that is always ready and must keep up
    if (options_.ready_percent < 100 && rng_() % 4 == 0 && slot + 1 < kSlots) slot++;
    Delivered done = head;
    inflight_.pop_front();
    ports.commit_valid[slot] = true;
    ports.commit_ftq_idx[slot] = done.ftq_idx;
    ports.commit_last[slot] = done.last || done.named || done.action != ACT_NONE;
    slot++;
    for (unsigned k = 0; k < done.count; k++) commit_effects(log_[done.log_index + k]);
    committed_log_ = done.log_index + done.count;
    stats_.committed += done.count;
    last_commit_cycle_ = cycle;

    uint64_t target = next_pc(done.log_index + done.count - 1);
    if (done.action == ACT_FENCE_I) {
      send(ports, cycle, RD_FENCE_I, done, target);
      break;
    }
    if (done.action == ACT_SFENCE) {
      send(ports, cycle, RD_SFENCE_VMA, done, target);
      break;
    }
    if (done.action == ACT_CONTEXT) {
      send(ports, cycle, RD_CONTEXT, done, target);
      break;
    }
    if (done.named && late_armed_) {
      // protocol error on purpose: the named entry is released before its mispredict arrives
      late_armed_ = false;
      late_pending_ = true;
      late_commit_cycle_ = cycle;
      late_idx_ = done.ftq_idx;
      mispredict_.cycle = cycle + options_.late_mispredict;
    }
    if (done.named) break;
  }

  if (!redirect_now_ && mispredict_.valid && cycle >= mispredict_.cycle) {
    const Delivered &named = mispredict_.named;
    send(ports, cycle, RD_MISPREDICT, named, next_pc(named.log_index + named.count - 1));
    mispredict_.valid = false;
    stats_.mispredicts++;
    stats_.mispredict_cycles.push_back(cycle);
    if (late_pending_) {
      late_pending_ = false;
      late_sent_ = true;
      late_cycle_ = cycle;
    }
    if (pairing) {
      pairs_left_--;
      pair_next_ = true;
    }
  }
  drive_csrs(ports);
}

void Backend::observe(const Ports &ports, uint64_t cycle) {
  if (failed()) return;
  bool any = false;
  for (unsigned i = 0; i < kSlots; i++) any |= ports.uop_valid[i];
  if (ports.uop_ready && !any) stats_.bubble_cycles++;
  if (!ports.uop_ready) stats_.ready_low_cycles.push_back(cycle);

  // event outputs are registered, so they show the previous cycle
  bool bubble = ports.uop_ready && !any;
  if (bubble_known_ && bool(ports.events & 1) != bubble_prev_) {
    fail(cycle, std::string("delivery bubble event is ") + ((ports.events & 1) ? "high" : "low") +
                    " after a cycle with uop_ready_i " + (bubble_ready_prev_ ? "high" : "low") + " and " +
                    (bubble_any_prev_ ? "" : "no ") + "micro-op presented");
    return;
  }
  bubble_known_ = true;
  bubble_prev_ = bubble;
  bubble_ready_prev_ = ports.uop_ready;
  bubble_any_prev_ = any;

  // a fault micro-op ends the stream until the next redirect
  if (fault_open_ && any) {
    fail(cycle, "micro-op at " + hex(ports.uop[0].pc) + " (ftq " + std::to_string(ports.uop_ftq_idx[0]) +
                    " offset " + std::to_string(ports.uop_offset[0]) + ") presented after the fault micro-op at " +
                    hex(fault_pc_) + " (ftq " + std::to_string(fault_idx_) + "), before any redirect");
    return;
  }
  if (ports.uop_ready && !redirect_now_)
    for (unsigned i = 0; i + 1 < kSlots; i++)
      if (ports.uop_valid[i] && ports.uop[i].fault && ports.uop_valid[i + 1]) {
        fail(cycle, "micro-op at " + hex(ports.uop[i + 1].pc) + " presented in slot " + std::to_string(i + 1) +
                        " behind the fault micro-op at " + hex(ports.uop[i].pc));
        return;
      }
  if (redirect_now_) fault_open_ = false;

  // a redirect drops what is presented with it
  if (redirect_now_) {
    dropping_ = false;
    after_redirect_ = true;
    block_open_ = false;
    fuse_check_ = false;
    return;
  }
  if (halted_) {
    if (any) fail(cycle, "micro-op at " + hex(ports.uop[0].pc) + " presented during a debug halt");
    return;
  }
  if (latency_open_ && any) {
    uint64_t latency = cycle - latency_from_;
    stats_.latency_count++;
    stats_.latency_sum += latency;
    stats_.latency_min = std::min(stats_.latency_min, latency);
    stats_.latency_max = std::max(stats_.latency_max, latency);
    uoc_latency_sample(latency, ports.uop_ftq_idx[0], ports.uop[0].pc - 2 * ports.uop_offset[0]);
    latency_open_ = false;
  }

  for (unsigned i = 1; i < kSlots; i++)
    if (ports.uop_valid[i] && !ports.uop_valid[i - 1]) {
      fail(cycle, "micro-op slots not packed (slot " + std::to_string(i) + " valid after an empty slot)");
      return;
    }
  if (!ports.uop_ready) return;

  for (unsigned i = 0; i < kSlots; i++)
    if (ports.uop_valid[i] && ports.uop[i].fault) {
      fault_open_ = true;
      fault_pc_ = ports.uop[i].pc;
      fault_idx_ = ports.uop_ftq_idx[i];
      uoc_fault_delivered(fault_idx_);
    }

  for (unsigned i = 0; i < kSlots && !failed(); i++) {
    if (!ports.uop_valid[i] || dropping_) continue;
    check_uop(ports, i, cycle);
  }
}

uint64_t Backend::uop_length(const Delivered &uop) {
  return uop.count == 2 ? 8 : (uop.uop.rvc ? 2 : 4);
}

uint64_t Backend::predicted_next(const Delivered &uop) {
  return uop.last && uop.pred_taken ? uop.pred_target : uop.uop.pc + uop_length(uop);
}

bool Backend::in_flow(const Delivered &uop, uint64_t next) {
  if (uop.uop.fault) return false;
  if (next == uop.uop.pc + uop_length(uop)) return true;
  switch (uop.uop.br) {
    case BR_COND:
    case BR_JUMP:
    case BR_CALL:
      return next == uop.uop.pc + uop.uop.imm;
    case BR_IND:
    case BR_ICALL:
    case BR_RET:
      return true;
    default:
      return false;
  }
}

std::string Backend::program_name() const {
  if (options_.random_count) return "--random " + std::to_string(options_.random_count);
  return options_.elf;
}

void Backend::stream_error(const Ports &ports, unsigned slot, uint64_t cycle, const Delivered &previous,
                           uint64_t spike_next) {
  const RefUop &seen = ports.uop[slot];
  uint64_t predicted = predicted_next(previous);
  bool fall_through = spike_next == previous.uop.pc + uop_length(previous);
  fail(cycle, "front-end error: program " + program_name() + " seed " + std::to_string(options_.seed) + ", pc " +
                  hex(previous.uop.pc) + " (ftq " + std::to_string(previous.ftq_idx) + " offset " +
                  std::to_string(previous.offset) + (previous.last ? " last" : "") + ", predicted " +
                  (previous.last && previous.pred_taken ? "taken" : "not taken") + " to " + hex(predicted) +
                  ", Spike's next pc " + hex(spike_next) + " is its " + (fall_through ? "fall-through" : "branch target") +
                  "): expected the next micro-op at " + hex(predicted) + ", seen " + hex(seen.pc) + " (ftq " +
                  std::to_string(ports.uop_ftq_idx[slot]) + " offset " + std::to_string(ports.uop_offset[slot]) + ")");
}

void Backend::wrong_path(const Ports &ports, unsigned slot, uint64_t cycle) {
  const LogEntry &entry = log_[next_log_];
  const RefUop &seen = ports.uop[slot];
  if (after_redirect_ || inflight_.empty() || inflight_.back().log_index + inflight_.back().count != next_log_) {
    fail(cycle, "first micro-op after reset or redirect at " + hex(seen.pc) + ", expected " + hex(entry.pc) +
                    " (ftq " + std::to_string(ports.uop_ftq_idx[slot]) + " offset " +
                    std::to_string(ports.uop_offset[slot]) + ")");
    return;
  }

  Delivered &last = inflight_.back();
  uint64_t predicted = predicted_next(last);
  if (predicted == entry.pc) {
    fail(cycle, "micro-ops lost or corrupted: after " + hex(last.uop.pc) + " (ftq " + std::to_string(last.ftq_idx) +
                    " offset " + std::to_string(last.offset) + (last.last ? " last" : "") + ") predicting " +
                    hex(predicted) + ", which is correct, the next micro-op was " + hex(seen.pc) + " (ftq " +
                    std::to_string(ports.uop_ftq_idx[slot]) + " offset " + std::to_string(ports.uop_offset[slot]) +
                    "), expected " + hex(entry.pc));
    return;
  }

  last.named = true;
  last.resolved = true;
  mispredict_.valid = true;
  unsigned span = options_.resolve_max - options_.resolve_min + 1;
  mispredict_.cycle = std::max<uint64_t>(last.deliver_cycle + options_.resolve_min + rng_() % span, cycle + 1);
  mispredict_.named = last;
  dropping_ = true;
}

void Backend::check_uop(const Ports &ports, unsigned slot, uint64_t cycle) {
  if (next_log_ >= log_.size()) {
    dropping_ = true;
    return;
  }
  const LogEntry &entry = log_[next_log_];
  RefUop seen = ports.uop[slot];

  // the successor must sit at the previous micro-op's own predicted next PC wherever Spike's next PC is
  // its fall-through or branch target, because a back end only redirects on a wrong prediction
  if (!after_redirect_ && !inflight_.empty()) {
    const Delivered &previous = inflight_.back();
    if (previous.log_index + previous.count == next_log_ && previous.action == ACT_NONE &&
        in_flow(previous, entry.pc)) {
      uint64_t predicted = predicted_next(previous);
      if (seen.pc != predicted) {
        stream_error(ports, slot, cycle, previous, entry.pc);
        return;
      }
      if (predicted != entry.pc) {
        wrong_path(ports, slot, cycle);
        return;
      }
    }
  }

  if (seen.pc != entry.pc) {
    wrong_path(ports, slot, cycle);
    return;
  }

  // expected micro-op
  RefUop expected;
  unsigned count = 1;
  bool fetch_fault = entry.trap && (entry.cause == CAUSE_FETCH_ACCESS || entry.cause == CAUSE_FETCH_PAGE);
  bool fusable = false;
  if (fetch_fault) {
    expected = ref_fetch_fault(entry.pc, entry.cause, entry.tval);
  } else {
    if (!entry.bits_known) {
      fail(cycle, "log entry at " + hex(entry.pc) + " has no instruction bits");
      return;
    }
    bool legal = ref_decode(entry.pc, entry.bits, expected);
    if (!legal && !(entry.trap && entry.cause == CAUSE_ILLEGAL)) {
      fail(cycle, "reference decoder finds " + hex(entry.bits) + " at " + hex(entry.pc) +
                      " illegal, but Spike executed it");
      return;
    }
    if (legal && !entry.trap && next_log_ + 1 < log_.size()) {
      const LogEntry &next = log_[next_log_ + 1];
      RefUop second, fused;
      if (next.bits_known && !next.trap && ref_decode(next.pc, next.bits, second) &&
          ref_fuse(expected, second, fused)) {
        fusable = true;
        if (seen.fused) {
          expected = fused;
          count = 2;
        }
      }
    }
  }

  unsigned idx = ports.uop_ftq_idx[slot];
  unsigned offset = ports.uop_offset[slot];
  bool last = ports.uop_last[slot];
  std::string where = hex(seen.pc) + " (ftq " + std::to_string(idx) + " offset " + std::to_string(offset) + ")";

  if (fuse_check_ && idx == fuse_idx_) {
    fail(cycle, "fusable pair ending at " + where + " delivered unfused within one block");
    return;
  }
  fuse_check_ = fusable && !seen.fused;
  fuse_idx_ = idx;

  std::string diff = ref_diff(expected, seen);
  if (!diff.empty()) {
    fail(cycle, "micro-op " + where + ": " + diff + " (log bits " + hex(entry.bits) + ")\n  expected " +
                    ref_format(expected) + "\n  seen     " + ref_format(seen));
    return;
  }
  if (!last && (ports.uop_pred_taken[slot] || ports.uop_pred_target[slot])) {
    fail(cycle, "micro-op " + where + " carries a prediction but is not last");
    return;
  }
  if (seen.fault && !last) {
    fail(cycle, "fault micro-op " + where + " is not last in its block");
    return;
  }
  uint64_t last_byte = fetch_fault ? entry.tval : seen.pc + (seen.fused ? 7 : seen.rvc ? 1 : 3);
  std::string kept = walk_context_delivered(seen.pc, last_byte, satp_, entry.priv);
  if (!kept.empty()) {
    fail(cycle, kept);
    return;
  }

  // block bookkeeping
  uint64_t start = seen.pc - 2 * uint64_t(offset);
  if (block_open_ && (idx != block_idx_ || start != block_start_)) {
    fail(cycle, "micro-op " + where + " leaves block ftq " + std::to_string(block_idx_) + " start " +
                    hex(block_start_) + " before its last micro-op");
    return;
  }
  block_open_ = !last;
  block_idx_ = idx;
  block_start_ = start;

  // the previous micro-op is resolved by its successor
  if (!after_redirect_ && !inflight_.empty()) {
    Delivered &previous = inflight_.back();
    if (previous.log_index + previous.count == next_log_) {
      previous.resolved = true;
      uint64_t length = previous.count == 2 ? 8 : (previous.uop.rvc ? 2 : 4);
      if (!log_[previous.log_index + previous.count - 1].trap && previous.uop.pc + length != seen.pc) {
        stats_.taken_branches++;
        stats_.taken_bubbles += stats_.bubble_cycles - previous.bubbles_at_delivery;
      }
    }
  }

  Action action = ACT_NONE;
  if (entry.trap)
    action = ACT_EXCEPTION;
  else if ((expected.einstr & 0x707f) == 0x100f)
    action = ACT_FENCE_I;
  else if ((expected.einstr & 0xfe007fff) == 0x12000073)
    action = ACT_SFENCE;
  else if (expected.einstr == 0x30200073 || expected.einstr == 0x10200073)
    action = ACT_CONTEXT;
  else
    for (const RegWrite &write : entry.regs)
      if (write.kind == 'c' && is_context_csr(write.number)) action = ACT_CONTEXT;
  for (const RegWrite &write : entry.regs)
    if (write.kind == 'c' && write.number == 0x180) walk_race_satp_delivered(write.value);

  Delivered delivered;
  delivered.uop = ports.uop[slot];
  delivered.ftq_idx = idx;
  delivered.offset = offset;
  delivered.last = last;
  delivered.pred_taken = ports.uop_pred_taken[slot];
  delivered.pred_target = ports.uop_pred_target[slot];
  delivered.log_index = next_log_;
  delivered.count = count;
  delivered.deliver_cycle = cycle;
  delivered.commit_cycle = cycle + 2 + rng_() % 5;
  delivered.bubbles_at_delivery = stats_.bubble_cycles;
  delivered.action = action;
  delivered.resolved = action != ACT_NONE || next_log_ + count == log_.size();
  delivered.named = false;
  inflight_.push_back(delivered);

  next_log_ += count;
  after_redirect_ = false;
  if (next_log_ < spin_start_) uoc_delivered(idx);
  stats_.uops++;
  if (stats_.uops_at.size() <= cycle) stats_.uops_at.resize(cycle + 1);
  stats_.uops_at[cycle]++;
  if (seen.fault) stats_.fault_uops++;
  if (fetch_fault) stats_.fetch_fault_uops++;
  if (seen.fused) stats_.fused++;
  if (action != ACT_NONE) dropping_ = true;
}
