// Clock, reset and watchdog
#include "fm_sim.h"

#include <cstdarg>
#include <cstdio>

namespace fmh {

std::string format(const char *pattern, ...) {
  char buffer[1024];
  va_list arguments;
  va_start(arguments, pattern);
  std::vsnprintf(buffer, sizeof(buffer), pattern, arguments);
  va_end(arguments);
  return buffer;
}

Sim::Sim(VerilatedContext &context, uint64_t seed, const std::string &waves)
    : env(seed), dut(new Vfm_dut(&context)), context_(context) {
  agents_ = {&dram, &apb, &qchannel, &irq};
  apb.on_write = [this](uint32_t address, uint32_t data, bool error) {
    if (!error) reference.apb_write(address, data);
  };
  set_trace_sink(&reference);
#ifdef FM_WAVES
  if (!waves.empty()) {
    context.traceEverOn(true);
    waves_.reset(new VerilatedFstC);
    dut->trace(waves_.get(), 99);
    waves_->open(waves.c_str());
  }
#else
  if (!waves.empty()) throw TestFailure("waves requested, but the harness was built without FM_WAVES");
#endif
  dut->i_clk = 0;
  dut->i_rst_n = 0;
  dut->i_test_en = 0;
  for (Agent *agent : agents_) agent->drive(*dut);
  dut->eval();
}

Sim::~Sim() {
#ifdef FM_WAVES
  if (waves_) waves_->close();
#endif
  dut->final();
}

void Sim::step() {
  if (env.cycle >= budget) {
    throw TestFailure(format("watchdog: the test ran past its budget of %llu cycles",
                             static_cast<unsigned long long>(budget)));
  }
  if (env.reset) ++env.reset_length;

  dut->i_rst_n = !env.reset;
  dut->i_test_en = test_en;
  for (Agent *agent : agents_) agent->drive(*dut);
  dut->i_clk = 0;
  dut->eval();
  context_.timeInc(1);
#ifdef FM_WAVES
  if (waves_) waves_->dump(context_.time());
#endif

  for (Agent *agent : agents_) agent->edge(*dut);
  if (on_edge) on_edge(*dut);
  dut->i_clk = 1;
  dut->eval();
  context_.timeInc(1);
#ifdef FM_WAVES
  if (waves_) waves_->dump(context_.time());
#endif
  ++env.cycle;

  reference.check();
  if (context_.gotError()) {
    env.error("an RTL assertion failed, see the message above");
    context_.gotError(false);
  }
  check_errors();
}

void Sim::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles; ++i) step();
}

void Sim::check_errors() {
  if (!env.errors.empty()) throw TestFailure(env.errors.front());
}

void Sim::assert_reset() {
  env.reset = true;
  env.reset_length = 0;
}

void Sim::release_reset() { env.reset = false; }

void Sim::reset() {
  assert_reset();
  run(kResetCycles);
  release_reset();
}

ApbResult Sim::apb_access(bool write, uint32_t address, uint32_t data, uint32_t strobe) {
  apb.start(write, address, data, strobe);
  wait([this] { return !apb.busy(); }, ApbHost::kTimeout + 4, format("APB access to 0x%03x", address));
  return apb.result();
}

uint32_t Sim::apb_read(uint32_t address) {
  const ApbResult result = apb_access(false, address, 0);
  if (result.error) throw TestFailure(format("APB read of 0x%03x answered with PSLVERR", address));
  return result.data;
}

void Sim::apb_write(uint32_t address, uint32_t data) {
  const ApbResult result = apb_access(true, address, data);
  if (result.error) throw TestFailure(format("APB write of 0x%03x answered with PSLVERR", address));
}

}  // namespace fmh
