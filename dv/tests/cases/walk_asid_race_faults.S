# the pages mapped in one space only come first in each round
#define FAULT_PAGES_FIRST
#include "walk_asid_race.S"
