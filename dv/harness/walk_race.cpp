#include "walk_race.h"

#include <cstdio>

namespace {

constexpr unsigned kCsrSatp = 0x180;
constexpr uint64_t kVpnMask = (1ull << 27) - 1;
constexpr unsigned kSv39 = 8;
// log entries searched for the next satp write, and cycles a request may wait for it
constexpr size_t kLookAhead = 48;
constexpr uint64_t kWaitLimit = 64;
constexpr uint64_t kNever = ~0ull;

unsigned asid_of(uint64_t satp) { return unsigned(satp >> 44) & 0xffff; }
bool sv39(uint64_t satp) { return (satp >> 60) == kSv39; }

struct Race {
  SatpRace mode = SatpRace::off;
  const std::vector<LogEntry> *log = nullptr;
  std::mt19937 *rng = nullptr;

  bool armed = false;
  uint64_t value = 0;
  bool raced = false;
  uint64_t change_from = kNever;
  uint64_t hold_until = 0;
  uint64_t release_at = kNever;

  bool waiting = false;
  uint64_t waiting_vpn = 0;
  uint64_t waiting_since = 0;
  uint64_t races = 0;
};

Race race;

// pages of the instructions up to the next satp write, which walks must reach it through
bool satp_write_ahead(size_t next_log, uint64_t vpn) {
  const std::vector<LogEntry> &log = *race.log;
  bool on_path = false;
  for (size_t i = next_log; i < log.size() && i < next_log + kLookAhead; i++) {
    const LogEntry &entry = log[i];
    uint64_t length = entry.bits_known ? ref_length(entry.bits) : 4;
    on_path |= ((entry.pc >> 12) & kVpnMask) == vpn || (((entry.pc + length - 1) >> 12) & kVpnMask) == vpn;
    for (const RegWrite &write : entry.regs)
      if (write.kind == 'c' && write.number == kCsrSatp) return !on_path;
  }
  return false;
}

struct Mark {
  uint64_t cycle;
  uint64_t satp;
};

std::map<std::pair<unsigned, uint64_t>, Mark> marks;

}  // namespace

void walk_race_configure(SatpRace mode, const std::vector<LogEntry> &log, std::mt19937 &rng) {
  race.mode = mode;
  race.log = &log;
  race.rng = &rng;
}

void walk_race_reset() {
  SatpRace mode = race.mode;
  const std::vector<LogEntry> *log = race.log;
  std::mt19937 *rng = race.rng;
  uint64_t races = race.races;
  race = Race();
  race.mode = mode;
  race.log = log;
  race.rng = rng;
  race.races = races;
  walk_context_reset();
}

uint64_t walk_race_count() { return race.races; }

void walk_race_satp_delivered(uint64_t value) {
  if (race.mode == SatpRace::off) return;
  race.armed = true;
  race.raced = false;
  race.value = value;
}

void walk_race_redirect(uint64_t cycle, unsigned cause) {
  if (race.mode == SatpRace::off) return;
  race.armed = false;
  race.change_from = kNever;
  if (race.mode == SatpRace::redirect && race.raced && cause == RD_CONTEXT && race.release_at == kNever) {
    race.release_at = cycle + (*race.rng)() % 3;
    race.hold_until = race.release_at - 1;
  } else if (cause != RD_CONTEXT) {
    race.raced = false;
    race.hold_until = 0;
    race.release_at = kNever;
  }
}

void walk_race_drive(Ports &ports, uint64_t cycle, L2Tlb &tlb, size_t next_log) {
  if (race.mode == SatpRace::off) return;
  if (cycle >= race.change_from) ports.satp = race.value;

  // a new request always waits its first cycle, so that its page is known before it can be taken
  bool low;
  if (race.armed && !race.raced)
    low = true;
  else if (race.raced && (cycle <= race.hold_until || (race.mode == SatpRace::redirect && race.release_at == kNever)))
    low = true;
  else if (race.raced && cycle >= race.release_at) {
    tlb.force_ready(ports, true);
    return;
  } else if (!race.waiting)
    low = true;
  else
    low = cycle - race.waiting_since < kWaitLimit && satp_write_ahead(next_log, race.waiting_vpn);
  if (low) tlb.force_ready(ports, false);
}

void walk_race_observe(const Ports &ports, uint64_t cycle) {
  if (race.mode == SatpRace::off) return;
  bool accepted = ports.tlb_req_valid && ports.tlb_req_ready;
  bool waiting = ports.tlb_req_valid && !ports.tlb_req_ready;
  if (waiting && !race.waiting) race.waiting_since = cycle;
  race.waiting = waiting;
  race.waiting_vpn = ports.tlb_req_vpn & kVpnMask;

  if (accepted && race.raced && cycle > race.hold_until) {
    race.raced = false;
    race.release_at = kNever;
  }
  if (!race.armed || race.raced || !waiting) return;

  // satp_i shows the written value from the next cycle while the request waits a few cycles more
  race.raced = true;
  race.races++;
  if (race.mode == SatpRace::early) {
    race.change_from = cycle + 1;
    race.hold_until = cycle + 1 + 1 + (*race.rng)() % 4;
  } else {
    race.release_at = kNever;
  }
}

void walk_context_reset() { marks.clear(); }

void walk_context_walk(uint64_t cycle, uint64_t vpn, unsigned request_asid, uint64_t satp, const WalkResult &result) {
  vpn &= kVpnMask;
  if (!sv39(satp) || asid_of(satp) != request_asid) {
    marks[{request_asid, vpn}] = {cycle, satp};
    return;
  }

  // a proper walk lets the ITLB hold the page again, and its leaf covers a superpage
  if (result.page_fault || result.access_fault) {
    marks.erase({request_asid, vpn});
    return;
  }
  unsigned shift = 9 * result.level;
  bool global = result.perm & 0x20;
  for (auto mark = marks.begin(); mark != marks.end();) {
    bool covered = (mark->first.second >> shift) == (vpn >> shift) && (global || mark->first.first == request_asid);
    if (covered)
      mark = marks.erase(mark);
    else
      ++mark;
  }
}

std::string walk_context_delivered(uint64_t pc, uint64_t last_byte, uint64_t satp, unsigned priv) {
  if (marks.empty() || !sv39(satp) || priv == 3) return "";
  for (uint64_t address : {pc, last_byte}) {
    auto mark = marks.find({asid_of(satp), (address >> 12) & kVpnMask});
    if (mark == marks.end()) continue;
    char text[400];
    std::snprintf(text, sizeof text,
                  "micro-op at 0x%llx delivered under ASID 0x%x from page 0x%llx, which has not been walked under that "
                  "ASID since the walk of cycle %llu was accepted with satp_i 0x%llx (%s); the ITLB must keep nothing "
                  "of that walk",
                  (unsigned long long)pc, asid_of(satp), (unsigned long long)(address >> 12), (unsigned long long)mark->second.cycle,
                  (unsigned long long)mark->second.satp, sv39(mark->second.satp) ? "another ASID" : "no Sv39 mode");
    return text;
  }
  return "";
}
