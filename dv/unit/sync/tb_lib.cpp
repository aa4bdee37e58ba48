// CORDIC and sine table testbench driver

#include <cstdio>

#include "Vtb_lib_top.h"
#include "tb_run.h"
#include "verilated.h"

int main(int argc, char** argv) {
  FILE* in = nullptr;
  FILE* out = nullptr;
  if (!tb_start(argc, argv, "tb_lib", &in, &out)) return 2;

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
