// fj_top from power-up: reset, then idle ports with random readies. The harness fails the
// run on any control output that is X or Z once reset has been released.
#include <cinttypes>
#include <cstdint>

#include "Vfj_top.h"
#include "sim.h"

int main(int argc, char** argv) {
  fj::Sim<Vfj_top> sim("reset_idle", argc, argv, 2000);
  uint64_t reset_cycles = 8;
  uint64_t idle_cycles = 200;
  sim.plusarg("reset_cycles", reset_cycles);
  sim.plusarg("idle_cycles", idle_cycles);

  // idle inputs: no register access, no DRAM response
  auto& top = sim.top();
  top.s_axil_awvalid = 0;
  top.s_axil_wvalid = 0;
  top.s_axil_bready = 1;
  top.s_axil_arvalid = 0;
  top.s_axil_rready = 1;
  top.m_axi_bvalid = 0;
  top.m_axi_rvalid = 0;

  sim.reset(reset_cycles);
  for (uint64_t cycle = 0; cycle < idle_cycles && sim.running(); ++cycle) {
    top.m_axi_awready = sim.rng().chance(0.5);
    top.m_axi_wready = sim.rng().chance(0.5);
    top.m_axi_arready = sim.rng().chance(0.5);
    sim.step();
  }

  // nothing may move without a request
  sim.check(!top.m_axi_awvalid && !top.m_axi_arvalid && !top.m_axi_wvalid, "DRAM request while idle");
  sim.check(!top.s_axil_bvalid && !top.s_axil_rvalid, "register response without a request");
  sim.check(top.irq == 0, "interrupt 0x%x while idle", static_cast<unsigned>(top.irq));
  return sim.finish();
}
