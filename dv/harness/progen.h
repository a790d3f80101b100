#ifndef NFE_PROGEN_H
#define NFE_PROGEN_H

#include <string>

// Writes prog.S and prog.ld into dir, builds prog.elf there and returns its path.
bool progen_build_elf(unsigned n_instr, unsigned seed, const std::string &dir, std::string &elf_path,
                      std::string &err);

// Assembly text only, for tests that build it themselves.
std::string progen_assembly(unsigned n_instr, unsigned seed);

#endif
