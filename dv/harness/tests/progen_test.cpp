#include <sys/wait.h>

#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <string>

#include "progen.h"

// builds seeds 1 to 20 at two sizes and runs each in spike to completion
int main(int argc, char **argv) {
  std::string dir = argc > 1 ? argv[1] : "progen";
  const char *env = getenv("SPIKE");
  std::string spike = env && *env ? env : "spike";
  int failures = 0;
  for (unsigned n : {2000u, 20000u}) {
    for (unsigned seed = 1; seed <= 20; seed++) {
      std::string elf, err;
      if (!progen_build_elf(n, seed, dir, elf, err)) {
        printf("seed %2u n %5u: BUILD FAIL %s\n", seed, n, err.c_str());
        failures++;
        continue;
      }
      std::string log = elf + ".spike";
      std::string cmd = "timeout 120 " + spike + " --isa=rv64gc --pmpregions=16 --pmpgranularity=4096 -l --log=" +
                        log + " " + elf + " > " + log + ".out 2>&1";
      int rc = system(cmd.c_str());
      unsigned long count = 0;
      std::ifstream f(log);
      std::string text;
      while (std::getline(f, text))
        if (text.compare(0, 4, "core") == 0 && text.find("exception") == std::string::npos &&
            text.find("trap") == std::string::npos)
          count++;
      bool pass = WIFEXITED(rc) && WEXITSTATUS(rc) == 0;
      printf("seed %2u n %5u: %s, %lu instructions\n", seed, n, pass ? "pass" : "FAIL", count);
      if (!pass) failures++;
    }
  }
  printf("%s: %d failure(s)\n", failures ? "FAIL" : "PASS", failures);
  return failures ? 1 : 0;
}
