// Unit bench start-up

#pragma once

#include <cstdio>
#include <vector>

#include "verilated.h"

// Draw every flop and RAM word at random before reset to expose a missing reset, with the draw
// picked by +verilator+seed+, then open the stimulus and the log named on the command line.
inline bool tb_start(int argc, char** argv, const char* name, FILE** in, FILE** out) {
  Verilated::randReset(2);
  Verilated::commandArgs(argc, argv);
  printf("%s: +verilator+rand+reset+%d, seed %d\n", name, Verilated::randReset(),
         Verilated::threadContextp()->randSeed());

  // take the two names that are not plusargs
  std::vector<const char*> files;
  for (int k = 1; k < argc; k++)
    if (argv[k][0] != '+') files.push_back(argv[k]);
  if (files.size() < 2) {
    fprintf(stderr, "usage: %s [+verilator+seed+N] stimulus log\n", argv[0]);
    return false;
  }
  *in = fopen(files[0], "r");
  *out = fopen(files[1], "w");
  if (!*in || !*out) {
    fprintf(stderr, "%s: cannot open %s or %s\n", name, files[0], files[1]);
    return false;
  }
  return true;
}
