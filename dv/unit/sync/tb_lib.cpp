// CORDIC and sine table testbench driver

#include <cstdio>
#include <vector>

#include "Vtb_lib_top.h"
#include "verilated.h"

int main(int argc, char** argv) {
  // Draw every flop at random before reset to expose a missing reset. +verilator+seed+ picks
  // the draw.
  Verilated::randReset(2);
  Verilated::commandArgs(argc, argv);
  printf("tb_lib: +verilator+rand+reset+%d, seed %d\n", Verilated::randReset(),
         Verilated::threadContextp()->randSeed());

  // open the stimulus and the log
  std::vector<const char*> files;
  for (int k = 1; k < argc; k++)
    if (argv[k][0] != '+') files.push_back(argv[k]);
  if (files.size() < 2) {
    fprintf(stderr, "usage: %s [+verilator+seed+N] stimulus log\n", argv[0]);
    return 2;
  }
  FILE* in = fopen(files[0], "r");
  FILE* out = fopen(files[1], "w");
  if (!in || !out) return 2;

  // log the CORDIC and sine table outputs of each cycle
  Vtb_lib_top* dut = new Vtb_lib_top;
  dut->i_rst_n = 0;
  dut->i_valid = 0;
  unsigned long cycle = 0;
  auto tick = [&]() {
    dut->i_clk = 0;
    dut->eval();
    if (dut->o_angle_valid)
      fprintf(out, "C %lu %d %u\n", cycle, (int)(short)dut->o_angle, (unsigned)dut->o_mag);
    if (dut->o_trig_valid)
      fprintf(out, "S %lu %d %d\n", cycle, (int)(short)dut->o_cos, (int)(short)dut->o_sin);
    dut->i_clk = 1;
    dut->eval();
    cycle++;
  };
  // Clock once in reset before logging, because the outputs show power-up values until the
  // first edge.
  dut->i_clk = 0;
  dut->eval();
  dut->i_clk = 1;
  dut->eval();

  // reset, then drive one input a cycle
  for (int k = 0; k < 4; k++) tick();
  dut->i_rst_n = 1;
  int re, im, phase;
  while (fscanf(in, "%d %d %d", &re, &im, &phase) == 3) {
    dut->i_valid = 1;
    dut->i_re = re & 0xffffff;
    dut->i_im = im & 0xffffff;
    dut->i_phase = phase & 0xffff;
    fprintf(out, "IN %lu\n", cycle);
    tick();
  }
  // drain and close
  dut->i_valid = 0;
  for (int k = 0; k < 40; k++) tick();
  fclose(out);
  dut->final();
  delete dut;
  return 0;
}
