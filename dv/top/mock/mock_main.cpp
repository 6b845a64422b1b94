// Stand-in for bw_top driven by a second model, to check the testbench itself
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <random>
#include <string>

#include "../tb_cover.h"
#include "../tb_harness.h"
#include "../tb_runner.h"

namespace {

class ModelDut : public tb::Dut {
 public:
  explicit ModelDut(uint64_t seed) : rng_(seed ^ 0x5A5A) {}

  void settle(tb::Io& io) override {
    io.s_tready = ready_;
    // A CMD write takes one wait state, and no transfer completes in reset or in the
    // cycle after it
    bool access = io.psel && io.penable;
    bool waits = io.pwrite && io.paddr == bw::REG_CMD && !cmd_waited_;
    io.pready = access && !waits && io.rst_n && !after_reset_;
    io.prdata = 0;
    io.pslverr = 0;
    if (io.pready && model_) {
      if (io.pwrite) {
        io.pslverr = pending_err_;
      } else {
        io.pslverr = !bw::Model::reg_mapped(io.paddr);
        io.prdata = read(io.paddr);
      }
    }
    // Interrupt output from the stand-in's own registers
    uint32_t enable = 0;
    if (model_) model_->reg_read(bw::REG_IRQ_ENABLE, &enable);
    io.irq = model_ && (model_->irq_raw() & enable) ? 1 : 0;
    io.m_tkeep = 0xFFFF;
    io.m_tvalid = out_valid_;
    io.m_tlast = out_beat_ == 1;
    for (int i = 0; i < 4; ++i) {
      uint32_t w = 0;
      for (int b = 0; b < 4; ++b) w |= uint32_t(out_[size_t(16 * out_beat_ + 4 * i + b)]) << (8 * b);
      io.m_tdata[i] = w;
    }
    // Compute the write response ahead of the edge
    if (io.psel && !io.penable && io.pwrite && model_) pending_write_ = true;
    if (io.psel && io.penable && io.pwrite && model_ && pending_write_) {
      if (io.paddr == bw::REG_CMD) {
        bool refused = false;
        model_->cmd_write(io.pwdata, io.time_of_day, &refused, io.pstrb);
        if (!refused) last_cmd_ = model_->last_command_id();
        pending_err_ = refused;
      } else {
        pending_err_ = model_->reg_write(io.paddr, io.pwdata, io.pstrb);
      }
      pending_write_ = false;
      io.pslverr = io.pready && pending_err_;
    }
  }

  void clock(tb::Io& io) override {
    ++cycle_;
    cmd_waited_ = io.psel && io.penable && !io.pready;
    after_reset_ = !io.rst_n;
    if (!io.rst_n) {
      delete model_;
      bw::Params p;
      p.auction_kinds = true;
      model_ = new bw::Model(p);
      init_left_ = 500;
      last_cmd_ = -1;
      ready_ = 0;
      out_valid_ = 0;
      out_beat_ = 0;
      beats_.clear();
      return;
    }
    model_->advance(io.time_of_day, cycle_);
    if (io.s_tvalid && ready_) {
      beats_.push_back(bw::Beat{io.s_tdata, io.s_tkeep, bool(io.s_tlast), bool(io.s_tuser)});
      if (io.s_tlast) {
        model_->frame(beats_, io.time_of_day);
        beats_.clear();
      }
    }
    if (out_valid_ && io.m_tready) {
      if (out_beat_ == 1) {
        out_valid_ = 0;
        out_beat_ = 0;
      } else {
        out_beat_ = 1;
      }
    }
    if (init_left_ > 0) {
      --init_left_;
      ready_ = 0;
    } else {
      ready_ = (rng_() % 100) < 95;
      if (!out_valid_ && (rng_() % 8) == 0 && model_->next_indicative(cycle_, uint32_t(rng_()), &out_)) {
        // Planted indicative faults: a wrong volume, or a version ahead of the book
        ++indicatives_;
        if (fault_ == 3 && indicatives_ % 50 == 0) out_[16] ^= 0x01;
        if (fault_ == 4 && indicatives_ % 50 == 0) out_[6] = uint8_t(out_[6] + 1);
        out_valid_ = 1;
        out_beat_ = 0;
      } else if (!out_valid_ && (rng_() % 4) != 0) {
        bw::Msg m;
        if (model_->next_expected(&m, uint32_t(rng_()))) {
          // Planted faults prove that the scoreboard catches a wrong byte or a wrong order
          ++sent_;
          if (fault_ == 1 && sent_ % 3000 == 0) m[20 + sent_ % 8] ^= 0x10;
          if (fault_ == 2 && sent_ % 3000 == 0 && model_->next_expected(&held_, 0)) {
            out_ = held_;
            swapped_ = m;
            have_swapped_ = true;
            out_valid_ = 1;
            out_beat_ = 0;
            settle(io);
            return;
          }
          if (have_swapped_) {
            have_swapped_ = false;
            held_ = m;
            m = swapped_;
            swapped_ = held_;
            have_swapped_ = true;
          }
          if (std::getenv("BW_MOCK_TRACE")) std::fprintf(stderr, "M %d %s\n", model_->orders_live(), bw::describe_msg(m).c_str());
          out_ = m;
          out_valid_ = 1;
          out_beat_ = 0;
        }
      }
    }
    settle(io);
  }

 private:
  uint32_t read(uint32_t addr) {
    uint32_t value = 0;
    if (addr == bw::REG_STATUS) {
      bool busy = last_cmd_ >= 0 && model_->command_result(last_cmd_) < 0;
      return (init_left_ == 0 ? 1u : 0u) | (busy ? 2u : 0u);
    }
    if (addr == bw::REG_HOLD_USE) return uint32_t(model_->held_now()) | (256u << 16);
    model_->reg_read(addr, &value);
    return value;
  }

  std::mt19937_64 rng_;
  bw::Model* model_ = nullptr;
  uint64_t cycle_ = 0;
  int init_left_ = 0;
  uint8_t ready_ = 0;
  uint8_t out_valid_ = 0;
  int out_beat_ = 0;
  bw::Msg out_{};
  std::vector<bw::Beat> beats_;
  bool pending_write_ = false;
  bool cmd_waited_ = false;
  bool after_reset_ = false;
  bool pending_err_ = false;
  int last_cmd_ = -1;
  int fault_ = std::getenv("BW_MOCK_FAULT") ? std::atoi(std::getenv("BW_MOCK_FAULT")) : 0;
  uint64_t sent_ = 0;
  uint64_t indicatives_ = 0;
  bw::Msg held_{};
  bw::Msg swapped_{};
  bool have_swapped_ = false;
};

}  // namespace

int main(int argc, char** argv) {
  std::string tests = "smoke";
  uint64_t seed = 1;
  std::string cases = "dv/tests/cases";
  for (int i = 1; i < argc; ++i) {
    std::string a = argv[i];
    if (a.rfind("+test=", 0) == 0) tests = a.substr(6);
    if (a.rfind("+seed=", 0) == 0) seed = std::strtoull(a.c_str() + 6, nullptr, 0);
    if (a.rfind("+cases=", 0) == 0) cases = a.substr(7);
  }
  ModelDut dut(seed);
  int status = tb::run_tests(&dut, tests, seed, cases, 1);
  tb::cover_print();
  return status;
}
