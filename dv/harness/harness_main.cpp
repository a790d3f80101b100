#include <unistd.h>

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>

#include "backend.h"
#include "harness.h"
#include "held_reset.h"
#include "walk_race.h"
#include "pred_model.h"

#if __has_include("progen.h")
#include "progen.h"
#else
bool progen_build_elf(unsigned n, unsigned seed, const std::string &dir, std::string &elf, std::string &err);
#endif

// the generator and the prediction model link in when their sources are present
bool progen_build_elf(unsigned n, unsigned seed, const std::string &dir, std::string &elf, std::string &err)
    __attribute__((weak));
void pred_model_reset() __attribute__((weak));
bool pred_model_ok() __attribute__((weak));
std::string pred_model_error() __attribute__((weak));
void pred_model_stats(FILE *out) __attribute__((weak));
PredictionBubbles pred_model_bubbles() __attribute__((weak));
void pred_model_mispredicts(FILE *out, uint64_t committed) __attribute__((weak));
BlockStartTraps pred_model_block_start_traps() __attribute__((weak));
uint64_t pred_model_decrements() __attribute__((weak));
uint64_t pred_model_repeated_repairs() __attribute__((weak));

namespace {

constexpr uint64_t kWatchdogCycles = 20000;
constexpr unsigned kInitialReset = 5;
// cycles from a late mispredict at the ports to the checker that samples it once applied
constexpr uint64_t kLateWindow = 3;

void usage() {
  std::fprintf(stderr,
               "usage: nfe_harness (--elf FILE | --random N) [--seed S] [--resolve A:B] [--ready P]\n"
               "                   [--max-cycles C] [--interrupts N] [--debug-halts N] [--axi-errors N]\n"
               "                   [--reset-at C1,C2,...] [--reset-on-held N] [--parity-flips N] [--upc-target X]\n"
               "                   [--satp-race early|redirect] [--expect-stale-walks N] [--check-power-up]\n"
               "                   [--quiet]\n"
               "                   [--fill-at-redirect] [--uoc-parity-flips N] [--expect-delivery UOPS]\n"
               "                   [--expect-hit-rate PERCENT] [--expect-hit-latency CYCLES] [--expect-no-uoc-miss]\n"
               "                   [--expect-decode-latency CYCLES]\n"
               "                   [--expect-block-start-traps N] [--redirect-pairs N] [--late-mispredict CYCLES]\n"
               "                   [--expect-tage-decrements N] [--expect-held-hits N] [--ar-hold-after-priv C]\n"
               "                   [--arready P] [--expect-reads-across-change N]\n");
}

bool parse_options(int argc, char **argv, Options &options) {
  for (int i = 1; i < argc; i++) {
    std::string name = argv[i];
    if (name.rfind("+", 0) == 0) continue;
    if (name == "--check-power-up") {
      options.check_power_up = true;
      continue;
    }
    if (name == "--quiet") {
      options.quiet = true;
      continue;
    }
    if (name == "--fill-at-redirect") {
      options.fill_at_redirect = true;
      continue;
    }
    if (name == "--expect-no-uoc-miss") {
      options.expect_no_uoc_miss = true;
      continue;
    }
    if (i + 1 >= argc) return false;
    std::string value = argv[++i];
    char *end = nullptr;
    unsigned long long number = std::strtoull(value.c_str(), &end, 0);
    bool numeric = end && *end == 0;
    if (name == "--elf")
      options.elf = value;
    else if (name == "--random" && numeric)
      options.random_count = unsigned(number);
    else if (name == "--seed" && numeric)
      options.seed = uint32_t(number);
    else if (name == "--ready" && numeric && number <= 100)
      options.ready_percent = unsigned(number);
    else if (name == "--max-cycles" && numeric)
      options.max_cycles = number;
    else if (name == "--interrupts" && numeric)
      options.interrupts = unsigned(number);
    else if (name == "--debug-halts" && numeric)
      options.debug_halts = unsigned(number);
    else if (name == "--axi-errors" && numeric)
      options.axi_errors = unsigned(number);
    else if (name == "--parity-flips" && numeric)
      options.parity_flips = unsigned(number);
    else if (name == "--uoc-parity-flips" && numeric)
      options.uoc_parity_flips = unsigned(number);
    else if (name == "--expect-delivery")
      options.expect_delivery = std::strtod(value.c_str(), nullptr);
    else if (name == "--expect-hit-rate")
      options.expect_hit_rate = std::strtod(value.c_str(), nullptr);
    else if (name == "--expect-hit-latency" && numeric)
      options.expect_hit_latency = unsigned(number);
    else if (name == "--expect-decode-latency" && numeric)
      options.expect_decode_latency = unsigned(number);
    else if (name == "--expect-block-start-traps" && numeric)
      options.expect_block_start_traps = unsigned(number);
    else if (name == "--redirect-pairs" && numeric)
      options.redirect_pairs = unsigned(number);
    else if (name == "--late-mispredict" && numeric && number > 0)
      options.late_mispredict = unsigned(number);
    else if (name == "--expect-tage-decrements" && numeric)
      options.expect_tage_decrements = number;
    else if (name == "--expect-held-hits" && numeric)
      options.expect_held_hits = number;
    else if (name == "--arready" && numeric && number >= 1 && number <= 100)
      options.arready_percent = unsigned(number);
    else if (name == "--ar-hold-after-priv" && numeric)
      options.ar_hold_after_priv = unsigned(number);
    else if (name == "--expect-reads-across-change" && numeric)
      options.expect_reads_across_change = number;
    else if (name == "--upc-target")
      options.upc_target = std::strtod(value.c_str(), nullptr);
    else if (name == "--resolve") {
      unsigned low = 0, high = 0;
      if (std::sscanf(value.c_str(), "%u:%u", &low, &high) != 2 || low > high) return false;
      options.resolve_min = low;
      options.resolve_max = high;
    } else if (name == "--reset-at") {
      size_t position = 0;
      while (position < value.size()) {
        size_t comma = value.find(',', position);
        if (comma == std::string::npos) comma = value.size();
        options.reset_at.push_back(std::strtoull(value.substr(position, comma - position).c_str(), nullptr, 0));
        position = comma + 1;
      }
      std::sort(options.reset_at.begin(), options.reset_at.end());
    } else if (name == "--reset-on-held" && numeric)
      options.reset_on_held = unsigned(number);
    else if (name == "--satp-race" && (value == "early" || value == "redirect"))
      options.satp_race = value;
    else if (name == "--expect-stale-walks" && numeric)
      options.expect_stale_walks = number;
    else
      return false;
  }
  return !options.elf.empty() != (options.random_count != 0);
}

// every line that holds a byte of an executed instruction, by physical address
std::set<uint64_t> executed_lines(const Memory &elf_image, const std::vector<LogEntry> &log) {
  // each entry is translated with the page tables as they stood when it was fetched
  Memory image = elf_image;
  std::set<uint64_t> lines;
  uint64_t satp = 0;
  for (const LogEntry &entry : log) {
    unsigned length = entry.bits_known ? ref_length(entry.bits) : 4;
    for (uint64_t at : {entry.pc, entry.pc + length - 1}) {
      uint64_t physical = 0;
      if (translate_fetch(image, satp, entry.priv, at, physical)) lines.insert(physical & ~(kLineBytes - 1));
      lines.insert(at & ~(kLineBytes - 1) & ((1ull << 40) - 1));
    }
    for (const RegWrite &write : entry.regs)
      if (write.kind == 'c' && write.number == 0x180) satp = write.value;
    for (const MemWrite &store : entry.stores) image.write(store.address, store.data, store.bytes);
  }
  return lines;
}

// the latest 20,000-cycle window with uop_ready_i always high, no mispredict redirect and no reset
double sustained_delivery(const Stats &stats, uint64_t &from, uint64_t &to) {
  constexpr uint64_t kWindow = 20000;
  std::vector<uint64_t> stops = stats.mispredict_cycles;
  stops.insert(stops.end(), stats.ready_low_cycles.begin(), stats.ready_low_cycles.end());
  stops.insert(stops.end(), stats.reset_cycles.begin(), stats.reset_cycles.end());
  std::sort(stops.begin(), stops.end());
  uint64_t last = stats.uops_at.size();
  while (last && !stats.uops_at[last - 1]) last--;
  uint64_t end = last;
  bool found = false;
  for (;;) {
    if (end < kWindow) break;
    auto inside = std::lower_bound(stops.begin(), stops.end(), end - kWindow);
    if (inside == stops.end() || *inside >= end) {
      found = true;
      break;
    }
    // move the window to end at the last stop inside it
    auto before = std::lower_bound(stops.begin(), stops.end(), end);
    end = *(before - 1);
  }
  if (!found) {
    std::printf("sustained delivery       not measured: no 20,000-cycle window with uop_ready_i high and no "
                "mispredict redirect or reset\n");
    return -1;
  }
  uint64_t uops = 0;
  for (uint64_t c = end - kWindow; c < end; c++) uops += stats.uops_at[c];
  from = end - kWindow;
  to = end - 1;
  std::printf("sustained delivery       %.3f micro-ops per cycle in cycles %llu to %llu (targets at least 5.4 with "
              "8-instruction blocks, 3.7 with a taken branch every 4)\n",
              double(uops) / double(kWindow), (unsigned long long)(end - kWindow), (unsigned long long)(end - 1));
  std::printf("  window of 20,000 cycles with uop_ready_i high and no mispredict redirect or reset, ending at the "
              "last such cycle\n");
  return double(uops) / double(kWindow);
}

struct ResetWindow {
  uint64_t start, end;
};

}  // namespace

void harness_hook_reset() __attribute__((weak));
void dut_set_parity_flips(unsigned count, const uint64_t *committed, uint64_t total);
void dut_set_uoc_parity_flips(unsigned count);
void dut_expect_assertions(bool on);
unsigned dut_assertion_failures(std::string &first);
bool dut_assertions_recorded();
std::string dut_flip_shortfall();
void harness_hook_cycle(uint64_t, const Ports &) __attribute__((weak));
bool harness_hook_final(std::string &) __attribute__((weak));

int main(int argc, char **argv) {
  Options options;
  if (!parse_options(argc, argv, options)) {
    usage();
    return 2;
  }

  std::mt19937 rng(options.seed);
  const char *work_root = std::getenv("NFE_HARNESS_WORK");
  options.work_dir = std::string(work_root && *work_root ? work_root : "build/harness/runs") + "/run." +
                     std::to_string(getpid());
  std::system(("mkdir -p " + options.work_dir).c_str());

  auto finish = [&](bool pass, const std::string &reason) {
    if (pass) {
      std::printf("PASS\n");
      std::system(("rm -rf " + options.work_dir).c_str());
      return 0;
    }
    std::printf("FAIL: %s\n", reason.c_str());
    std::printf("run files kept in %s\n", options.work_dir.c_str());
    return 1;
  };

  // program
  std::string err;
  if (options.random_count) {
    if (!progen_build_elf) return finish(false, "program generator is not linked into this build");
    if (!progen_build_elf(options.random_count, options.seed, options.work_dir, options.elf, err))
      return finish(false, "program generator: " + err);
  }
  Memory memory;
  if (!memory.load_elf(options.elf, err)) return finish(false, err);

  // golden log
  std::string log_path = options.work_dir + "/spike.log";
  std::vector<LogEntry> boot, log;
  if (!run_spike(options.elf, log_path, memory.spike_memory_option(), err)) return finish(false, err);
  if (!parse_spike_log(log_path, memory.entry(), boot, log, err)) return finish(false, err);
  if (log.empty()) return finish(false, "empty commit log");
  if (!options.max_cycles) options.max_cycles = 200000 + 200 * log.size();

  Stats stats;
  AxiSlave axi(memory, rng);
  L2Tlb tlb(memory, rng);
  Backend backend(options, log, boot, memory, rng, stats);
  if (options.axi_errors) axi.set_error_budget(options.axi_errors, executed_lines(memory, log));
  axi.hold_last_beats(options.fill_at_redirect);
  axi.hold_after_privilege_change(options.ar_hold_after_priv);
  axi.set_verbose(!options.quiet);
  axi.set_arready_percent(options.arready_percent);

  std::vector<ResetWindow> resets;
  resets.push_back({0, kInitialReset});
  for (uint64_t at : options.reset_at)
    if (at > resets.back().end + 1) resets.push_back({at, at + 2 + rng() % 4});
  HeldResets held_resets(options.reset_on_held, rng);
  SatpRace race = options.satp_race == "early"      ? SatpRace::early
                  : options.satp_race == "redirect" ? SatpRace::redirect
                                                    : SatpRace::off;
  walk_race_configure(race, log, rng);
  tlb.set_verbose(!options.quiet);

  dut_set_parity_flips(options.parity_flips, &stats.committed, log.size());
  dut_set_uoc_parity_flips(options.uoc_parity_flips);
  if (options.late_mispredict) {
    if (!dut_assertions_recorded()) return finish(false, "--late-mispredict needs a build that records assertion failures");
    dut_expect_assertions(true);
  }
  std::unique_ptr<Dut> dut(make_dut(argc, argv, options.seed));
  Ports ports;
  ports.enable = true;
  ports.boot_addr = memory.entry();

  std::string failure;
  size_t window = 0;
  uint64_t cycle = 0;
  uint64_t progress_cycle = 0;
  for (;; cycle++) {
    bool in_reset = window < resets.size() && cycle >= resets[window].start && cycle < resets[window].end;
    bool first_out = window < resets.size() && cycle == resets[window].end;
    ports.rst = in_reset;

    if (in_reset && cycle == resets[window].start) {
      events_reset(cycle);
      stats.reset_cycles.push_back(cycle);
      memory.reset();
      axi.reset();
      tlb.reset();
      backend.reset();
      if (pred_model_reset) pred_model_reset();
      if (harness_hook_reset) harness_hook_reset();
      walk_race_reset();
    }

    if (in_reset || first_out) {
      // quiet inputs in reset, then one transfer on every input the cycle after
      Ports idle;
      idle.rst = in_reset;
      idle.enable = true;
      idle.boot_addr = memory.entry();
      backend.drive_csrs(idle);
      if (first_out) {
        idle.arready = idle.rvalid = idle.rlast = true;
        std::memset(idle.rdata, 0x5a, sizeof idle.rdata);
        idle.tlb_req_ready = idle.tlb_resp_valid = true;
        idle.tlb_resp_ppn = 0x80000;
        idle.tlb_resp_perm = 0xcf;
        idle.redirect_valid = true;
        idle.redirect_cause = RD_MISPREDICT;
        idle.redirect_target = memory.entry() + 0x2000;
        idle.uop_ready = true;
        for (unsigned i = 0; i < kSlots; i++) {
          idle.commit_valid[i] = true;
          idle.commit_last[i] = true;
        }
      }
      ports = idle;
    } else {
      axi.drive(ports, cycle);
      tlb.drive(ports, cycle);
      backend.drive(ports, cycle);
      axi.align_with_redirect(ports, cycle);
      if (window == resets.size()) held_resets.drive(ports, cycle);
      walk_race_drive(ports, cycle, tlb, backend.next_log());
    }

    dut->evaluate(ports);

    // no edge precedes cycle 0, so the power-up reset is checked from its second cycle unless asked
    if ((in_reset && (cycle > 0 || options.check_power_up)) || first_out) {
      failure = reset_port_check(ports, cycle, in_reset);
    } else if (!in_reset) {
      std::string problem = axi.observe(ports, cycle);
      if (problem.empty()) problem = tlb.observe(ports, cycle);
      if (!problem.empty()) failure = "cycle " + std::to_string(cycle) + ": " + problem;
      events_observe(ports, cycle);
      backend.observe(ports, cycle);
      if (failure.empty()) failure = uoc_stop_error();
      if (backend.failed() && failure.empty()) failure = backend.error();
      walk_race_observe(ports, cycle);
      if (window == resets.size() && held_resets.observe(ports, cycle))
        resets.push_back({cycle + 1, cycle + 3 + rng() % 4});
      if (failure.empty()) failure = held_resets.error();
    }
    if (harness_hook_cycle) harness_hook_cycle(cycle, ports);
    uint64_t late_cycle = 0, late_commit = 0;
    unsigned late_idx = 0;
    bool late = backend.late_sent(late_cycle, late_commit, late_idx);
    if (failure.empty() && pred_model_ok && !pred_model_ok() && !late)
      failure = "cycle " + std::to_string(cycle) + ": prediction model: " + pred_model_error();

    dut->clock();

    // the run ends at the first assertion failure, which must be the FTQ checker's after the late mispredict
    if (options.late_mispredict && failure.empty()) {
      std::string where;
      if (dut_assertion_failures(where)) {
        if (!late)
          failure = "cycle " + std::to_string(cycle) + ": assertion " + where + " failed before the late mispredict";
        else if (where.find("nfe_ftq_chk.sv") == std::string::npos)
          failure = "cycle " + std::to_string(cycle) + ": assertion " + where +
                    " failed after the late mispredict, expected the bound FTQ checker";
        else {
          std::printf("expected protocol error  mispredict of cycle %llu names entry %u, released by the commit of "
                      "cycle %llu; %s failed in cycle %llu\n",
                      (unsigned long long)late_cycle, late_idx, (unsigned long long)late_commit, where.c_str(),
                      (unsigned long long)cycle);
          dut->finish();
          return finish(true, "");
        }
        break;
      }
      if (late && cycle >= late_cycle + kLateWindow) {
        failure = "cycle " + std::to_string(cycle) + ": the mispredict of cycle " + std::to_string(late_cycle) +
                  " names entry " + std::to_string(late_idx) + ", released by the commit of cycle " +
                  std::to_string(late_commit) + ", and no assertion of the bound FTQ checker failed";
        break;
      }
    }
    if (first_out) {
      window++;
      progress_cycle = cycle;
      if (window == resets.size()) held_resets.restart(cycle);
    }

    if (!failure.empty()) break;
    if (!in_reset && backend.done()) {
      if (window < resets.size())
        failure = "reset at cycle " + std::to_string(resets[window].start) + " not reached, the program ended at cycle " +
                  std::to_string(cycle);
      else if (!held_resets.done())
        failure = "--reset-on-held " + std::to_string(held_resets.wanted()) + " asked for, but the program ended at cycle " +
                  std::to_string(cycle) + " after " + std::to_string(held_resets.placed()) + " such resets";
      break;
    }
    progress_cycle = std::max(progress_cycle, backend.last_commit_cycle());
    if (cycle - progress_cycle > kWatchdogCycles) {
      failure = "cycle " + std::to_string(cycle) + ": nothing committed for " + std::to_string(kWatchdogCycles) +
                " cycles (" + std::to_string(stats.committed) + " instructions committed)";
      break;
    }
    if (cycle >= options.max_cycles) {
      failure = "cycle limit " + std::to_string(options.max_cycles) + " reached";
      break;
    }
  }
  dut->clock();
  dut->finish();
  stats.cycles = cycle + 1;
  if (failure.empty()) failure = dut_flip_shortfall();

  if (failure.empty() && harness_hook_final && !harness_hook_final(err)) failure = err;
  std::string event_error;
  if (!events_final(event_error) && failure.empty()) failure = event_error;

  // results
  auto ratio = [](uint64_t a, uint64_t b) { return b ? double(a) / double(b) : 0.0; };
  std::printf("program                  %s (%zu log entries)\n", options.elf.c_str(), log.size());
  std::printf("cycles                   %llu\n", (unsigned long long)stats.cycles);
  std::printf("committed instructions   %llu\n", (unsigned long long)stats.committed);
  std::printf("micro-ops per cycle      %.3f (%llu correct-path micro-ops, %llu fused)\n",
              ratio(stats.uops, stats.cycles), (unsigned long long)stats.uops, (unsigned long long)stats.fused);
  if (options.upc_target > 0)
    std::printf("  target at least %.1f micro-ops per cycle, printed for comparison and not a pass criterion\n",
                options.upc_target);
  std::printf("bubbles per taken branch %.3f (%llu taken transfers predicted right)\n",
              ratio(stats.taken_bubbles, stats.taken_branches), (unsigned long long)stats.taken_branches);
  std::printf("  counted as cycles with uop_ready_i high and no micro-op presented, between the delivery of a\n"
              "  correctly predicted taken transfer and the delivery of its target\n");
  if (pred_model_bubbles) {
    PredictionBubbles b = pred_model_bubbles();
    std::printf("prediction bubbles       micro-BTB taken %llu avg %.3f max %llu (target 0); main-BTB taken %llu avg "
                "%.3f max %llu (target at most 1)\n",
                (unsigned long long)b.micro_taken, ratio(b.micro_bubbles, b.micro_taken),
                (unsigned long long)b.micro_max, (unsigned long long)b.main_taken,
                ratio(b.main_bubbles, b.main_taken), (unsigned long long)b.main_max);
    std::printf("  counted as cycles without an s0 write between the s0 writes of a taken block and its target\n");
    std::printf("  main-BTB taken by TAGE %llu avg %.3f max %llu; by the bimodal base or a non-cond slot %llu avg %.3f "
                "max %llu (target at most 1)\n",
                (unsigned long long)b.main_tagged_taken, ratio(b.main_tagged_bubbles, b.main_tagged_taken),
                (unsigned long long)b.main_tagged_max, (unsigned long long)b.main_other_taken,
                ratio(b.main_other_bubbles, b.main_other_taken), (unsigned long long)b.main_other_max);
    std::printf("  excluded cycles        FTQ full %llu, redirect %llu, replay %llu (%llu taken blocks cut by a redirect, "
                "not averaged)\n",
                (unsigned long long)b.excluded_full, (unsigned long long)b.excluded_redirect,
                (unsigned long long)b.excluded_replay, (unsigned long long)b.cut_taken);
    std::printf("replayed lookups         %llu of %llu cycles with a BTB or indirect write (%llu with any training "
                "write)\n",
                (unsigned long long)b.replays, (unsigned long long)b.replay_writes,
                (unsigned long long)b.training_writes);
    std::printf("  s0 idle cycles without a cause %llu, lookups launched beside a BTB or indirect write to their bank "
                "%llu\n",
                (unsigned long long)b.idle_without_cause, (unsigned long long)b.same_bank_launches);
    std::printf("  lookups launched beside a bimodal or tagged write to a row they read %llu (read before the write)\n",
                (unsigned long long)b.read_old_lookups);
    uint64_t holds = 0;
    for (uint64_t count : b.training_holds) holds += count;
    std::printf("lookups after a redirect %llu, of which %llu met a BTB or indirect write to their bank and held "
                "training for a cycle\n",
                (unsigned long long)b.redirect_lookups, (unsigned long long)holds);
    std::printf("  by redirect cause      mispredict %llu, exception %llu, interrupt %llu, FENCE.I %llu, SFENCE.VMA %llu, "
                "context %llu, correction %llu\n",
                (unsigned long long)b.training_holds[0], (unsigned long long)b.training_holds[1],
                (unsigned long long)b.training_holds[2], (unsigned long long)b.training_holds[4],
                (unsigned long long)b.training_holds[5], (unsigned long long)b.training_holds[6],
                (unsigned long long)b.training_holds[7]);
    if (b.successor_observed)
      std::printf("successor-table hits     %llu (cycles in which s0 wrote a block from the successor table)\n",
                  (unsigned long long)b.successor_hits);
    else
      std::printf("successor-table hits     n/a (no observation signal in this build)\n");
  } else {
    std::printf("prediction bubbles       n/a\n");
    std::printf("replayed lookups         n/a\n");
  }
  uoc_report(stdout);
  uoc_latency_report(stdout, options.random_count ? "--random " + std::to_string(options.random_count) : options.elf,
                     options.seed);
  uint64_t window_from = 0, window_to = 0;
  double delivery = sustained_delivery(stats, window_from, window_to);
  if (options.expect_delivery > 0 && failure.empty() && delivery < options.expect_delivery) {
    char text[160];
    std::snprintf(text, sizeof text, "sustained delivery %s, target at least %.2f micro-ops per cycle",
                  delivery < 0 ? "not measured" : std::to_string(delivery).c_str(), options.expect_delivery);
    failure = text;
  }

  // the kernel fits the micro-op cache only if no block of the window went through the decoder
  uint64_t window_misses = 0, first_miss = 0;
  bool misses_known = delivery >= 0 && uoc_misses_in(window_from, window_to, window_misses, first_miss);
  if (misses_known)
    std::printf("  micro-op cache misses  %llu in the window%s\n", (unsigned long long)window_misses,
                window_misses ? (", the first in cycle " + std::to_string(first_miss)).c_str() : "");
  if (options.expect_no_uoc_miss && failure.empty()) {
    if (!misses_known)
      failure = delivery < 0 ? "micro-op cache misses in the delivery window not checked: no window measured"
                             : "micro-op cache misses in the delivery window cannot be counted in this build";
    else if (window_misses)
      failure = std::to_string(window_misses) + " blocks of the delivery window went through the decoder, the first "
                "in cycle " + std::to_string(first_miss) + ", so the kernel does not fit the micro-op cache";
  }
  double hit_rate = 0;
  if (options.expect_hit_rate > 0 && failure.empty()) {
    if (!uoc_hit_rate(hit_rate))
      failure = "micro-op cache hit rate cannot be measured in this build";
    else if (hit_rate < options.expect_hit_rate)
      failure = "micro-op cache hit rate " + std::to_string(hit_rate) + "%, target at least " +
                std::to_string(options.expect_hit_rate) + "%";
  }
  uint64_t worst_latency = 0, hit_redirects = 0;
  if (options.expect_hit_latency && failure.empty()) {
    if (!uoc_hit_latency(worst_latency, hit_redirects) || !hit_redirects)
      failure = "redirect latency on a micro-op cache hit not measured";
    else if (worst_latency > options.expect_hit_latency)
      failure = "redirect latency on a micro-op cache hit up to " + std::to_string(worst_latency) +
                " cycles, over the limit of " + std::to_string(options.expect_hit_latency);
  }
  uint64_t worst_decode = 0, decode_redirects = 0;
  if (options.expect_decode_latency && failure.empty()) {
    if (!uoc_decode_latency(worst_decode, decode_redirects) || !decode_redirects)
      failure = "redirect latency through the I-cache and decoder with the block's lines present not measured";
    else if (worst_decode > options.expect_decode_latency)
      failure = "redirect latency through the I-cache and decoder with the block's lines present up to " +
                std::to_string(worst_decode) + " cycles, over the limit of " +
                std::to_string(options.expect_decode_latency);
  }
  std::printf("branch MPKI              %.3f (%llu mispredict redirects)\n",
              1000.0 * ratio(stats.mispredicts, stats.committed), (unsigned long long)stats.mispredicts);
  if (pred_model_mispredicts) pred_model_mispredicts(stdout, stats.committed);
  std::printf("redirects                %llu (exceptions %llu, interrupts %llu, debug halts %llu)\n",
              (unsigned long long)stats.redirects, (unsigned long long)stats.exceptions,
              (unsigned long long)stats.interrupts, (unsigned long long)stats.debug_halts);
  if (pred_model_block_start_traps) {
    BlockStartTraps traps = pred_model_block_start_traps();
    uint64_t reached = traps.reached[0] + traps.reached[1];
    std::printf("block-start traps        %llu (%llu exceptions, %llu interrupts)\n", (unsigned long long)reached,
                (unsigned long long)traps.reached[0], (unsigned long long)traps.reached[1]);
    std::printf("  exception and interrupt redirects at offset 0: %llu and %llu, of which %llu and %llu found training "
                "caught up\n",
                (unsigned long long)traps.redirects[0], (unsigned long long)traps.redirects[1],
                (unsigned long long)traps.caught_up[0], (unsigned long long)traps.caught_up[1]);
    std::printf("  counted when training had caught up and the next entry was written in the following cycle and "
                "later trained, %llu of them with an array write in that training step\n",
                (unsigned long long)(traps.writing[0] + traps.writing[1]));
    if (options.expect_block_start_traps && failure.empty() && reached < options.expect_block_start_traps)
      failure = "block-start traps " + std::to_string(reached) + ", expected at least " +
                std::to_string(options.expect_block_start_traps);
  } else {
    std::printf("block-start traps        n/a\n");
    if (options.expect_block_start_traps && failure.empty())
      failure = "block-start traps cannot be measured in this build";
  }
  std::printf("AXI reads %llu (%llu requested in U mode), error lines %llu, L2 TLB walks %llu (%llu with a nonzero "
              "ASID), fault micro-ops %llu (%llu fetch faults)\n",
              (unsigned long long)axi.reads(), (unsigned long long)axi.user_reads(),
              (unsigned long long)axi.error_lines(), (unsigned long long)tlb.walks(),
              (unsigned long long)tlb.asid_walks(), (unsigned long long)stats.fault_uops,
              (unsigned long long)stats.fetch_fault_uops);
  std::printf("  stale-context walks %llu (accepted while satp_i held another ASID or no Sv39 mode); satp_i changed "
              "across a waiting request %llu times\n",
              (unsigned long long)tlb.stale_walks(), (unsigned long long)walk_race_count());
  if (options.expect_stale_walks && failure.empty() && tlb.stale_walks() < options.expect_stale_walks)
    failure = "stale-context walks " + std::to_string(tlb.stale_walks()) + ", expected at least " +
              std::to_string(options.expect_stale_walks);
  uint64_t privilege_checks = 0, either_privilege = 0;
  fill_watch_counts(privilege_checks, either_privilege);
#ifdef NFE_PORTS_ONLY
  const char *allocation_source = "bounded by the privileges priv_i showed since reset in a ports-only build";
#else
  const char *allocation_source = fill_watch_observed()
                                      ? "observed at u_icache_fill_if"
                                      : "bounded by the blocks of the line fetched since the buffer's last beat";
#endif
  std::printf("  arprot bit 0 checked on %llu reads against the lookup that allocated the buffer, %s, either "
              "privilege allowed on %llu; %llu reads presented before a change of priv_i and accepted after it\n",
              (unsigned long long)privilege_checks, allocation_source,
              (unsigned long long)either_privilege, (unsigned long long)axi.reads_across_change());
  if (options.expect_reads_across_change && failure.empty() &&
      axi.reads_across_change() < options.expect_reads_across_change)
    failure = "reads presented before a change of priv_i and accepted after it " +
              std::to_string(axi.reads_across_change()) + ", expected at least " +
              std::to_string(options.expect_reads_across_change);
  events_report(stdout);
  if (pred_model_stats) pred_model_stats(stdout);
  if (options.fill_at_redirect) {
    std::printf("fills timed to a redirect %llu (last beat in the cycle redirect_valid_i is high)\n",
                (unsigned long long)axi.timed_returns());
    if (axi.timed_returns() == 0 && failure.empty())
      failure = "--fill-at-redirect asked for, but no fill returned in the cycle of a redirect";
  }
  if (options.redirect_pairs) {
    uint64_t repeated = pred_model_repeated_repairs ? pred_model_repeated_repairs() : 0;
    std::printf("redirect pairs           %llu interrupts sent in the cycle after a mispredict, %llu repairs followed "
                "by another redirect before any block was written\n",
                (unsigned long long)stats.redirect_pairs, (unsigned long long)repeated);
    if (failure.empty() && !pred_model_repeated_repairs)
      failure = "--redirect-pairs needs the prediction model";
    else if (failure.empty() && repeated < options.redirect_pairs)
      failure = "--redirect-pairs " + std::to_string(options.redirect_pairs) + " asked for, but only " +
                std::to_string(repeated) + " repairs were followed by a redirect before any block was written";
  }
  if (options.expect_tage_decrements && failure.empty()) {
    if (!pred_model_decrements)
      failure = "--expect-tage-decrements needs the prediction model";
    else if (pred_model_decrements() < options.expect_tage_decrements)
      failure = "tagged-table useful decrements " + std::to_string(pred_model_decrements()) + ", expected at least " +
                std::to_string(options.expect_tage_decrements);
  }
  if (options.expect_held_hits && failure.empty() && uoc_held_hits() < options.expect_held_hits)
    failure = "hits held behind a fault micro-op " + std::to_string(uoc_held_hits()) + ", expected at least " +
              std::to_string(options.expect_held_hits);
  if (options.axi_errors && axi.error_lines() == 0 && failure.empty())
    failure = "--axi-errors asked for, but no line could be given an error";
  return finish(failure.empty(), failure);
}
