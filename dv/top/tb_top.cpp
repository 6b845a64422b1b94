// Simulator harness of bw_top
#include <cstdio>
#include <cstdlib>
#include <string>

#include "Vbw_top.h"
#include "tb_cover.h"
#include "tb_harness.h"
#include "tb_runner.h"
#include "verilated.h"

namespace {

class VerilatedDut : public tb::Dut {
 public:
  explicit VerilatedDut(VerilatedContext* context) : context_(context), top_(new Vbw_top(context, "bw_top")) {}
  ~VerilatedDut() override {
    top_->final();
    delete top_;
  }

  void settle(tb::Io& io) override {
    push(io);
    top_->clk = 0;
    top_->eval();
    pull(io);
  }

  void clock(tb::Io& io) override {
    push(io);
    top_->clk = 1;
    top_->eval();
    context_->timeInc(1);
    top_->clk = 0;
    top_->eval();
    context_->timeInc(1);
    pull(io);
    if (context_->gotError()) {
      context_->gotError(false);
      ++assertion_failures;
      std::printf("ERROR: an assertion failed in the design (see the message above)\n");
    }
  }

  int assertion_failures = 0;

 private:
  void push(const tb::Io& io) {
    top_->rst_n = io.rst_n;
    top_->time_of_day = io.time_of_day;
    top_->s_axis_tdata = io.s_tdata;
    top_->s_axis_tkeep = io.s_tkeep;
    top_->s_axis_tvalid = io.s_tvalid;
    top_->s_axis_tlast = io.s_tlast;
    top_->s_axis_tuser = io.s_tuser;
    top_->m_axis_tready = io.m_tready;
    top_->s_apb_psel = io.psel;
    top_->s_apb_penable = io.penable;
    top_->s_apb_pwrite = io.pwrite;
    top_->s_apb_paddr = io.paddr;
    top_->s_apb_pwdata = io.pwdata;
    top_->s_apb_pstrb = io.pstrb;
    top_->s_apb_pprot = io.pprot;
  }
  void pull(tb::Io& io) {
    io.s_tready = top_->s_axis_tready;
    for (int i = 0; i < 4; ++i) io.m_tdata[i] = top_->m_axis_tdata[i];
    io.m_tkeep = top_->m_axis_tkeep;
    io.m_tvalid = top_->m_axis_tvalid;
    io.m_tlast = top_->m_axis_tlast;
    io.pready = top_->s_apb_pready;
    io.prdata = top_->s_apb_prdata;
    io.pslverr = top_->s_apb_pslverr;
    io.irq = top_->irq;
  }

  VerilatedContext* context_;
  Vbw_top* top_;
};

std::string plusarg(VerilatedContext* context, const char* name, const char* fallback) {
  std::string key = std::string(name) + "=";
  const char* match = context->commandArgsPlusMatch(key.c_str());
  if (!match || !*match) return fallback;
  std::string text(match);
  return text.substr(key.size() + 1);
}

}  // namespace

int main(int argc, char** argv) {
  VerilatedContext* context = new VerilatedContext;
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  std::string tests = plusarg(context, "test", "smoke");
  uint64_t seed = std::strtoull(plusarg(context, "seed", "1").c_str(), nullptr, 0);
  std::string cases = plusarg(context, "cases", "dv/tests/cases");
  uint64_t tod_step = std::strtoull(plusarg(context, "tod_step", "1").c_str(), nullptr, 0);
  int status = 0;
  {
    VerilatedDut dut(context);
    status = tb::run_tests(&dut, tests, seed, cases, tod_step ? tod_step : 1);
    tb::cover_print();
    if (dut.assertion_failures) {
      std::printf("%d assertion failures\n", dut.assertion_failures);
      status = 1;
    }
#if VM_COVERAGE
    // Write while the model, which holds the counters, still exists
    context->coveragep()->write("coverage.dat");
#endif
  }
  delete context;
  return status;
}
