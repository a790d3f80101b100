#include <elf.h>

#include <cstdio>
#include <cstring>
#include <fstream>
#include <iterator>

#include "harness.h"

bool Memory::load_elf(const std::string &path, std::string &err) {
  std::ifstream file(path, std::ios::binary);
  if (!file) {
    err = "cannot open " + path;
    return false;
  }
  std::vector<uint8_t> image((std::istreambuf_iterator<char>(file)), std::istreambuf_iterator<char>());
  if (image.size() < sizeof(Elf64_Ehdr)) {
    err = path + " is not an ELF file";
    return false;
  }

  Elf64_Ehdr header;
  std::memcpy(&header, image.data(), sizeof header);
  if (std::memcmp(header.e_ident, ELFMAG, SELFMAG) != 0 || header.e_ident[EI_CLASS] != ELFCLASS64 ||
      header.e_machine != EM_RISCV) {
    err = path + " is not a 64-bit RISC-V ELF file";
    return false;
  }

  pages_.clear();
  outside_pages_.clear();
  entry_ = header.e_entry;
  for (unsigned i = 0; i < header.e_phnum; i++) {
    Elf64_Phdr segment;
    uint64_t at = header.e_phoff + uint64_t(i) * header.e_phentsize;
    if (at + sizeof segment > image.size()) break;
    std::memcpy(&segment, image.data() + at, sizeof segment);
    if (segment.p_type != PT_LOAD) continue;
    for (uint64_t page = segment.p_paddr / kPageBytes; page * kPageBytes < segment.p_paddr + segment.p_memsz; page++)
      if (!in_dram(page * kPageBytes)) outside_pages_.insert(page);
    for (uint64_t k = 0; k < segment.p_memsz; k++) {
      uint8_t byte = 0;
      if (k < segment.p_filesz && segment.p_offset + k < image.size()) byte = image[segment.p_offset + k];
      write(segment.p_paddr + k, byte, 1);
    }
  }
  initial_ = pages_;
  return true;
}

bool Memory::in_memory(uint64_t address) const {
  return in_dram(address) || outside_pages_.count(address / kPageBytes);
}

std::string Memory::spike_memory_option() const {
  if (outside_pages_.empty()) return "";
  char text[64];
  std::snprintf(text, sizeof text, "-m0x%llx:0x%llx", (unsigned long long)kDramBase, (unsigned long long)kDramBytes);
  std::string option = text;
  for (auto page = outside_pages_.begin(); page != outside_pages_.end();) {
    uint64_t first = *page, count = 0;
    while (page != outside_pages_.end() && *page == first + count) {
      ++page;
      count++;
    }
    std::snprintf(text, sizeof text, ",0x%llx:0x%llx", (unsigned long long)(first * kPageBytes),
                  (unsigned long long)(count * kPageBytes));
    option += text;
  }
  return option;
}

uint8_t Memory::read8(uint64_t address) const {
  auto page = pages_.find(address / kPageBytes);
  if (page == pages_.end()) return 0;
  return page->second[address % kPageBytes];
}

uint32_t Memory::read32(uint64_t address) const {
  uint32_t value = 0;
  for (unsigned i = 0; i < 4; i++) value |= uint32_t(read8(address + i)) << (8 * i);
  return value;
}

uint64_t Memory::read64(uint64_t address) const {
  uint64_t value = 0;
  for (unsigned i = 0; i < 8; i++) value |= uint64_t(read8(address + i)) << (8 * i);
  return value;
}

void Memory::write(uint64_t address, uint64_t data, unsigned bytes) {
  for (unsigned i = 0; i < bytes; i++) {
    uint64_t byte_address = address + i;
    auto &page = pages_[byte_address / kPageBytes];
    if (page.empty()) page.assign(kPageBytes, 0);
    page[byte_address % kPageBytes] = uint8_t(data >> (8 * i));
  }
}

WalkResult sv39_walk(const Memory &memory, uint64_t satp, uint64_t vpn) {
  WalkResult result;
  uint64_t table = (satp & ((1ull << 44) - 1)) * kPageBytes;
  for (int level = 2; level >= 0; level--) {
    uint64_t index = (vpn >> (9 * level)) & 0x1ff;
    uint64_t address = table + index * 8;
    if (!memory.in_memory(address)) {
      result.access_fault = true;
      return result;
    }
    uint64_t pte = memory.read64(address);
    bool valid = pte & 1, read = pte & 2, write = pte & 4, execute = pte & 8;
    uint64_t ppn = (pte >> 10) & ((1ull << 44) - 1);
    if (!valid || (!read && write)) {
      result.page_fault = true;
      return result;
    }
    if (read || execute) {
      if (level > 0 && (ppn & ((1ull << (9 * level)) - 1)) != 0) {
        result.page_fault = true;
        return result;
      }
      result.ppn = ppn & ((1ull << 28) - 1);
      result.level = unsigned(level);
      result.perm = unsigned(pte & 0xff);
      return result;
    }
    if (level == 0) {
      result.page_fault = true;
      return result;
    }
    table = ppn * kPageBytes;
  }
  result.page_fault = true;
  return result;
}

bool translate_fetch(const Memory &memory, uint64_t satp, unsigned priv, uint64_t va, uint64_t &pa) {
  if ((satp >> 60) != 8 || priv == 3) {
    pa = va & ((1ull << 40) - 1);
    return true;
  }
  WalkResult walk = sv39_walk(memory, satp, (va >> 12) & ((1ull << 27) - 1));
  if (walk.page_fault || walk.access_fault) return false;
  uint64_t span = 1ull << (12 + 9 * walk.level);
  pa = (walk.ppn << 12) | (va & (span - 1));
  return true;
}
