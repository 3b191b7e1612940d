// The register test of dv/top/test_regs.cpp on a gate-level netlist, without its
// counter phase. That phase waits for the burst detector to warm up on a tone over
// some 1.6 million cycles, which a netlist of this size does not reach in a useful
// time. Every other phase runs as written in dv/top/test_regs.cpp, in its order.
#include <cmath>
#include <cstdio>
#include <map>
#include <string>

#include "adc_source.h"
#include "apb_driver.h"
#include "axi_memory.h"
#include "bench.h"
#include "register_map.h"

// The phases are private members of the test class: open them to this file alone,
// after every header that the test includes has been read.
#define private public
#define main regs_full_main
#include "test_regs.cpp"
#undef main
#undef private

int main(int argc, char **argv) {
  RegsTest test(argc, argv);
  test.power_on();
  test.reset_values("after the first reset");
  test.unmapped_addresses();
  test.read_only_writes();
  test.read_write_fields();
  test.refused_writes();
  test.unaligned_addresses();
  test.strobed_ring_writes();
  test.interrupts();
  test.antenna_enables();
  test.erasure_settings();
  test.reset_in_transfer(true, false, "in the setup cycle of a write", LRX_DMA_STATUS);
  test.reset_in_transfer(true, true, "in the access cycle of a write", LRX_ANT_ENABLE);
  test.reset_in_transfer(false, true, "in the access cycle of a read", LRX_DMA_STATUS);
  test.reset_in_transfer(true, true, "in the access cycle of a write, ERASURE_CTRL read first", kErasureCtrl);
  test.bench_.check(test.memory_.bursts() == 0, "%llu AXI bursts in a test without records",
                    (unsigned long long)test.memory_.bursts());
  test.bench_.note("gate level: the counter phase of test_regs.cpp is left out");
  return test.bench_.finish();
}
