// CORDIC and sine table testbench driver

#include <cstdio>

#include "Vtb_lib_top.h"
#include "verilated.h"

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  if (argc < 3) {
    fprintf(stderr, "usage: %s stimulus log\n", argv[0]);
    return 2;
  }
  FILE* in = fopen(argv[1], "r");
  FILE* out = fopen(argv[2], "w");
  if (!in || !out) return 2;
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
  for (int k = 0; k < 4; k++) tick();
  dut->i_rst_n = 1;
  int re, im, ph;
  while (fscanf(in, "%d %d %d", &re, &im, &ph) == 3) {
    dut->i_valid = 1;
    dut->i_re = re & 0xffffff;
    dut->i_im = im & 0xffffff;
    dut->i_phase = ph & 0xffff;
    fprintf(out, "IN %lu\n", cycle);
    tick();
  }
  dut->i_valid = 0;
  for (int k = 0; k < 40; k++) tick();
  fclose(out);
  dut->final();
  delete dut;
  return 0;
}
