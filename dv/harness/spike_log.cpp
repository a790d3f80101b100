#include <sys/wait.h>

#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <sstream>

#include "harness.h"

namespace {

std::string spike_binary() {
  const char *path = std::getenv("SPIKE");
  return path && *path ? path : "spike";
}

struct TrapName {
  const char *name;
  unsigned cause;
};

const TrapName kTraps[] = {
    {"trap_instruction_address_misaligned", 0},
    {"trap_instruction_access_fault", 1},
    {"trap_illegal_instruction", 2},
    {"trap_breakpoint", 3},
    {"trap_load_address_misaligned", 4},
    {"trap_load_access_fault", 5},
    {"trap_store_address_misaligned", 6},
    {"trap_store_access_fault", 7},
    {"trap_user_ecall", 8},
    {"trap_supervisor_ecall", 9},
    {"trap_virtual_supervisor_ecall", 10},
    {"trap_machine_ecall", 11},
    {"trap_instruction_page_fault", 12},
    {"trap_load_page_fault", 13},
    {"trap_store_page_fault", 15},
};

bool parse_register(const std::string &token, RegWrite &write) {
  if (token.size() < 2) return false;
  char kind = token[0];
  if (kind != 'x' && kind != 'f' && kind != 'c') return false;
  char *end = nullptr;
  unsigned long number = std::strtoul(token.c_str() + 1, &end, 10);
  if (end == token.c_str() + 1) return false;
  if (kind == 'c' && *end != '_') return false;
  if (kind != 'c' && *end != 0) return false;
  write.kind = kind;
  write.number = unsigned(number);
  return true;
}

}  // namespace

bool run_spike(const std::string &elf, const std::string &log_path, const std::string &host_options,
               std::string &err) {
  std::string command = spike_binary() + (host_options.empty() ? "" : " " + host_options) +
                        " --isa=rv64gc --pmpregions=16 --pmpgranularity=4096 --log-commits -l --log=" +
                        log_path + " " + elf + " > " + log_path + ".out 2>&1";
  int status = std::system(command.c_str());
  if (status == -1 || !WIFEXITED(status) || WEXITSTATUS(status) != 0) {
    err = "spike failed (" + command + ")";
    return false;
  }
  return true;
}

// Spike writes one line when it fetches an instruction and a second one when it
// commits it, and an exception line instead of the commit line on a trap. Its
// fast loop over cached instructions writes the commit line alone.
bool parse_spike_log(const std::string &log_path, uint64_t entry, std::vector<LogEntry> &boot,
                     std::vector<LogEntry> &program, std::string &err) {
  std::ifstream file(log_path);
  if (!file) {
    err = "cannot read " + log_path;
    return false;
  }

  std::vector<LogEntry> all;
  bool open = false;
  std::string line;
  while (std::getline(file, line)) {
    size_t colon = line.find(':');
    if (line.compare(0, 4, "core") != 0 || colon == std::string::npos) continue;
    std::string rest = line.substr(colon + 1);
    std::istringstream in(rest);
    std::string first;
    if (!(in >> first)) continue;
    if (first == ">>>>") continue;

    if (first == "exception") {
      std::string name, epc_word, epc_text;
      in >> name >> epc_word >> epc_text;
      if (!name.empty() && name.back() == ',') name.pop_back();
      uint64_t epc = std::strtoull(epc_text.c_str(), nullptr, 16);
      if (!open || all.back().pc != epc) {
        LogEntry fault;
        fault.pc = epc;
        fault.priv = all.empty() ? 3 : all.back().priv;
        all.push_back(fault);
      }
      LogEntry &trap = all.back();
      trap.trap = true;
      trap.cause = 0xffffffff;
      for (const TrapName &known : kTraps)
        if (name == known.name) trap.cause = known.cause;
      if (trap.cause == 0xffffffff) {
        err = "unknown trap " + name + " in " + log_path;
        return false;
      }
      open = false;
      continue;
    }
    if (first == "tval") {
      std::string text;
      in >> text;
      if (!all.empty() && all.back().trap) all.back().tval = std::strtoull(text.c_str(), nullptr, 16);
      continue;
    }
    if (first == "interrupt" || first.rfind("trap_", 0) == 0) {
      err = "unexpected asynchronous trap in " + log_path + ": " + line;
      return false;
    }

    if (first.compare(0, 2, "0x") == 0) {
      std::string bits_text;
      in >> bits_text;
      LogEntry fetched;
      fetched.pc = std::strtoull(first.c_str(), nullptr, 16);
      fetched.bits = uint32_t(std::strtoul(bits_text.c_str() + 1, nullptr, 16));
      fetched.bits_known = true;
      if (ref_length(fetched.bits) == 2) fetched.bits &= 0xffff;
      fetched.priv = all.empty() ? 3 : all.back().priv;
      all.push_back(fetched);
      open = true;
      continue;
    }

    // commit line: priv pc (bits) writes...
    if (first.size() == 1 && first[0] >= '0' && first[0] <= '3') {
      std::string pc_text, bits_text;
      in >> pc_text >> bits_text;
      uint64_t pc = std::strtoull(pc_text.c_str(), nullptr, 16);
      if (!open || all.back().pc != pc) {
        LogEntry fetched;
        fetched.pc = pc;
        fetched.bits = uint32_t(std::strtoul(bits_text.c_str() + 1, nullptr, 16));
        fetched.bits_known = true;
        all.push_back(fetched);
      }
      LogEntry &current = all.back();
      current.priv = unsigned(first[0] - '0');
      current.commit_seen = true;
      std::vector<std::string> tokens;
      std::string token;
      while (in >> token) tokens.push_back(token);
      for (size_t i = 0; i < tokens.size(); i++) {
        if (tokens[i] == "mem") {
          uint64_t address = std::strtoull(tokens[i + 1].c_str(), nullptr, 16);
          bool store = i + 2 < tokens.size() && tokens[i + 2].compare(0, 2, "0x") == 0;
          if (store) {
            const std::string &data = tokens[i + 2];
            current.stores.push_back(
                {address, std::strtoull(data.c_str(), nullptr, 16), unsigned((data.size() - 2) / 2)});
            i += 2;
          } else {
            i += 1;
          }
          continue;
        }
        RegWrite write;
        if (parse_register(tokens[i], write) && i + 1 < tokens.size()) {
          write.value = std::strtoull(tokens[i + 1].c_str(), nullptr, 16);
          current.regs.push_back(write);
          i += 1;
        }
      }
      open = false;
      continue;
    }
  }

  // A fetch fault has no commit line, so its privilege is followed through
  // traps and xRETs from the logged mstatus and medeleg.
  unsigned priv = 3;
  uint64_t mstatus = 0, medeleg = 0;
  for (LogEntry &entry : all) {
    if (entry.commit_seen)
      priv = entry.priv;
    else
      entry.priv = priv;
    if (entry.trap) {
      if (priv <= 1 && ((medeleg >> entry.cause) & 1)) {
        mstatus = (mstatus & ~(1ull << 8)) | (uint64_t(priv & 1) << 8);
        priv = 1;
      } else {
        mstatus = (mstatus & ~(3ull << 11)) | (uint64_t(priv) << 11);
        priv = 3;
      }
      continue;
    }
    int after = -1;
    if (entry.bits == 0x30200073) after = int((mstatus >> 11) & 3);
    if (entry.bits == 0x10200073) after = int((mstatus >> 8) & 1);
    for (const RegWrite &write : entry.regs) {
      if (write.kind != 'c') continue;
      if (write.number == 0x300) mstatus = write.value;
      if (write.number == 0x100) mstatus = (mstatus & ~(1ull << 8)) | (write.value & (1ull << 8));
      if (write.number == 0x302) medeleg = write.value;
    }
    if (after >= 0) priv = unsigned(after);
  }

  // the commit log of the last instruction may be cut when Spike exits
  size_t start = all.size();
  for (size_t i = 0; i < all.size(); i++)
    if (all[i].pc == entry) {
      start = i;
      break;
    }
  if (start == all.size()) {
    err = "entry point never reached in " + log_path;
    return false;
  }
  boot.assign(all.begin(), all.begin() + start);
  program.assign(all.begin() + start, all.end());
  if (!program.empty() && !program.back().trap && open) program.pop_back();
  return true;
}
