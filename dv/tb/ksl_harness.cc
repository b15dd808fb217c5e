// ============================================================================
// ksl_harness.cc : Verilator testbench around ksl_dual_top
// ============================================================================
#include "ksl_harness.h"
#include "ksl_core_ports.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <sstream>

#include "Vksl_dual_top.h"
#include "Vksl_dual_top___024root.h"
#include "verilated.h"

namespace {

constexpr int DETECTION_LIMIT = 4;
constexpr int ROLLBACK_LIMIT = 200;
constexpr size_t FAIL_SAFE_HISTORY = 64;
constexpr uint64_t FAIL_SAFE_RUN_ON = 3000;
constexpr int APB_LIMIT = 1000;

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08x", value);
  return text;
}

}  // namespace

HarnessConfig stream_system(uint32_t seed) {
  HarnessConfig config;
  config.program = "stream";
  config.seed = seed;
  config.core.data_depth = 4;
  config.core.ready_percent = 100;
  config.system.read_min = 1;
  config.system.read_max = 2;
  config.system.write_min = 1;
  config.system.write_max = 2;
  config.system.ready_percent = 100;
  config.system.valid_percent = 100;
  return config;
}

// ----------------------------------------------------------------------------
// Construction
// ----------------------------------------------------------------------------
uint32_t KslHarness::run_seed_ = 0;

KslHarness::KslHarness(const HarnessConfig& config) : config_(config) {
  std::string error;
  if (!trace_.load(config.program_dir, config.program, error)) {
    load_error_ = error;
    return;
  }
#ifdef KSL_SPLIT_LOCK
  if (!trace1_.load(config.program_dir, config.program1.empty() ? config.program : config.program1, error)) {
    load_error_ = "core 1: " + error;
    return;
  }
#endif
  context_ = std::make_unique<VerilatedContext>();
  context_->randReset(2);
  context_->randSeed(static_cast<int>(config.seed + 7919u * run_seed_));
  context_->fatalOnError(false);
  // Set even when empty: the test-only faults read their plusargs at time zero.
  std::vector<const char*> args{"ksl_top"};
  for (const auto& arg : config.plusargs) args.push_back(arg.c_str());
  context_->commandArgs(static_cast<int>(args.size()), args.data());
  top_ = std::make_unique<Vksl_dual_top>(context_.get(), "top");
  CoreConfig core_config = config.core;
  core_config.seed = config.seed * 2654435761u + 1;
  cores_[0] = std::make_unique<CoreStandIn>(0, &trace_, core_config);
  cores_[1] = std::make_unique<CoreStandIn>(1, &trace_, core_config);
  for (auto& monitor : contract_) {
    monitor.check_ports(true, false);
    monitor.faults_before_access(config.core.faults_before_access);
  }
  SystemConfig system_config = config.system;
  system_config.seed = config.seed * 40503u + 11;
  system_ = std::make_unique<SystemModel>(system_config);
  system_->load_image(trace_.image);
  system_->tohost_address = trace_.tohost;
  trace_cycles_ = std::getenv("KSL_TRACE") != nullptr;
#ifdef KSL_SPLIT_LOCK
  SystemConfig split_config = config.system1;
  split_config.seed = config.seed * 69069u + 13;
  system1_ = std::make_unique<SystemModel>(split_config);
  system1_->share_device(*system_);
  system1_->load_image(trace1_.image);
  system1_->tohost_address = trace1_.tohost;
  strap_ = split_sampled_ = config.split_strap;
  follow_mode();
#endif
}

KslHarness::~KslHarness() {
  if (top_) top_->final();
}

void KslHarness::reload_memory() {
  system_->load_image(trace_.image);
  system_->reset_device();
#ifdef KSL_SPLIT_LOCK
  system1_->load_image(trace1_.image);
#endif
}

// ----------------------------------------------------------------------------
// Cycle
// ----------------------------------------------------------------------------
void KslHarness::drive_inputs() {
  Vksl_dual_top* top = top_.get();
  top->rst_n = rst_n_;
  driven_[0] = cores_[0]->outputs();
  driven_[1] = cores_[1]->outputs();
  if (drive_override) {
    drive_override(*this, 0, driven_[0]);
    drive_override(*this, 1, driven_[1]);
  }
  KSL_DRIVE_CORE(0, top, driven_[0]);
  KSL_DRIVE_CORE(1, top, driven_[1]);

  const SystemOutputs& sys = system_->outputs();
  top->m_instr_arready = sys.instr_arready;
  top->m_instr_rvalid = sys.instr_r.valid;
  top->m_instr_rid = sys.instr_r.id;
  top->m_instr_rdata = sys.instr_r.data;
  top->m_instr_rresp = sys.instr_r.resp;
  top->m_instr_rlast = sys.instr_r.last;
  top->m_data_awready = sys.awready;
  top->m_data_wready = sys.wready;
  top->m_data_bvalid = sys.bvalid;
  top->m_data_bid = sys.bid;
  top->m_data_bresp = sys.bresp;
  top->m_data_arready = sys.data_arready;
  top->m_data_rvalid = sys.data_r.valid;
  top->m_data_rid = sys.data_r.id;
  top->m_data_rdata = sys.data_r.data;
  top->m_data_rresp = sys.data_r.resp;
  top->m_data_rlast = sys.data_r.last;

  top->irq_i = system_->irq_lines() | extra_irq_;
  top->nmi_i = system_->nmi_line() || extra_nmi_;
  for (int word = 0; word < 4; word++) top->alarm_i[word] = alarm_pins_[word];

  // APB
  top->s_apb_psel = apb_phase_ != 0;
  top->s_apb_penable = apb_phase_ == 2;
  top->s_apb_pwrite = apb_op_.write;
  top->s_apb_paddr = apb_op_.address;
  top->s_apb_pwdata = apb_op_.data;
  top->s_apb_pstrb = 0xF;
  top->s_apb_pprot = 0;
#ifdef KSL_SPLIT_LOCK
  drive_split();
#endif
}

void KslHarness::sample_outputs(CoreInputs in[2], SystemInputs& sys) {
  Vksl_dual_top* top = top_.get();
  KSL_SAMPLE_CORE(0, top, in[0]);
  KSL_SAMPLE_CORE(1, top, in[1]);
  sys.instr_ar.valid = top->m_instr_arvalid;
  sys.instr_ar.id = top->m_instr_arid;
  sys.instr_ar.addr = top->m_instr_araddr;
  sys.instr_ar.len = top->m_instr_arlen;
  sys.instr_ar.size = top->m_instr_arsize;
  sys.instr_ar.burst = top->m_instr_arburst;
  sys.instr_rready = top->m_instr_rready;
  sys.awvalid = top->m_data_awvalid;
  sys.awid = top->m_data_awid;
  sys.awaddr = top->m_data_awaddr;
  sys.awlen = top->m_data_awlen;
  sys.awsize = top->m_data_awsize;
  sys.awburst = top->m_data_awburst;
  sys.wvalid = top->m_data_wvalid;
  sys.wdata = top->m_data_wdata;
  sys.wstrb = top->m_data_wstrb;
  sys.wlast = top->m_data_wlast;
  sys.bready = top->m_data_bready;
  sys.data_ar.valid = top->m_data_arvalid;
  sys.data_ar.id = top->m_data_arid;
  sys.data_ar.addr = top->m_data_araddr;
  sys.data_ar.len = top->m_data_arlen;
  sys.data_ar.size = top->m_data_arsize;
  sys.data_ar.burst = top->m_data_arburst;
  sys.data_rready = top->m_data_rready;
}

// ----------------------------------------------------------------------------
// Protocol monitors
// ----------------------------------------------------------------------------
void KslHarness::check_held(HeldChannel& channel, bool valid, bool ready, uint64_t payload, const char* name) {
  if (channel.valid && !channel.ready && (!valid || payload != channel.payload) && protocol_errors_.size() < 8)
    protocol_errors_.push_back(std::string(name) + " changed before its handshake in cycle " + std::to_string(cycle_));
  channel = {valid, ready, payload};
}

void KslHarness::monitor_protocol(const CoreInputs in[2], const SystemInputs& sys) {
  auto pack = [](uint64_t a, uint64_t b, uint64_t c, uint64_t d) { return a ^ (b << 32) ^ (c << 40) ^ (d << 48); };

  // Core ports as driven: the core contract, checked on a copy while no upset has touched it since the core
  // reset of its last restore.
  for (int index = 0; index < 2; index++) {
    const CoreOutputs& out = driven_[index];
    uint64_t stamp = cores_[index]->upset_presented();
    if (stamp && stamp != upset_stamp_[index]) {
      upset_stamp_[index] = stamp;
      upset_open_[index] = true;
    }
    bool parked = config_.park_cores && !check_parked_;
    contract_[index].clock(out, in[index], !rst_n_ || !in[index].rst_n || parked, upset_open_[index], cycle_);
    if (upset_open_[index] && rst_n_ && !in[index].rst_n && cycle_ >= upset_stamp_[index]) upset_open_[index] = false;
    int skew = index == 0 ? 0 : 2;
#ifdef KSL_SPLIT_LOCK
    if (split_sampled_) skew = 0;
#endif
    responses_.clock(cycle_, index, skew, !rst_n_, in[index], out);
    if (!rst_n_ || !in[index].rst_n) {
      for (auto& channel : held_[index]) channel = HeldChannel();
      continue;
    }
    std::string core = "core " + std::to_string(index) + " ";
    check_held(held_[index][0], out.iarvalid, in[index].iarready,
               pack(out.iaraddr, out.iarlen, out.iarsize | (out.iarburst << 3), out.iarid), (core + "fetch AR").c_str());
    check_held(held_[index][1], out.awvalid, in[index].awready, pack(out.awaddr, out.awsize, out.awid, out.awlen),
               (core + "AW").c_str());
    check_held(held_[index][2], out.wvalid, in[index].wready, pack(out.wdata, out.wstrb, out.wlast, 0),
               (core + "W").c_str());
    check_held(held_[index][3], out.arvalid, in[index].arready, pack(out.araddr, out.arsize, out.arid, out.arlen),
               (core + "data AR").c_str());
  }

  // Design as the system-side manager
  if (!rst_n_) {
    for (auto& channel : held_system_) channel = HeldChannel();
    return;
  }
  const SystemOutputs& answer = system_->outputs();
  check_held(held_system_[0], sys.instr_ar.valid, answer.instr_arready,
             pack(sys.instr_ar.addr, sys.instr_ar.len, sys.instr_ar.size | (sys.instr_ar.burst << 3), sys.instr_ar.id),
             "m_instr AR");
  check_held(held_system_[1], sys.awvalid, answer.awready, pack(sys.awaddr, sys.awlen, sys.awsize, sys.awid), "m_data AW");
  check_held(held_system_[2], sys.wvalid, answer.wready, pack(sys.wdata, sys.wstrb, sys.wlast, 0), "m_data W");
  check_held(held_system_[3], sys.data_ar.valid, answer.data_arready,
             pack(sys.data_ar.addr, sys.data_ar.len, sys.data_ar.size, sys.data_ar.id), "m_data AR");
}

void KslHarness::tick() {
  Vksl_dual_top* top = top_.get();

  // scheduled rst_n pulse
  if (reset_length_ > 0 && cycle_ >= reset_at_) {
    rst_n_ = cycle_ >= reset_at_ + static_cast<uint64_t>(reset_length_);
    if (cycle_ == reset_at_) {
      // The system interconnect is reset with the block: responses still owed are dropped
      system_->drop_transactions();
#ifdef KSL_SPLIT_LOCK
      system1_->drop_transactions();
#endif
      apb_queue_.clear();
    }
    if (rst_n_) {
      reset_length_ = 0;
      reset_release_ = cycle_;
      ApbOp read_id{false, ksl_reg::ID, 0, true};
      apb_queue_.push_back(read_id);
      queue_setup();
    }
  }
  if (!rst_n_ && apb_phase_ != 0 && !apb_op_.across_reset) {
    apb_phase_ = 0;
    apb_slverr_ = true;
  }
  // An APB read takes two cycles, so a run samples OCC_STATUS every second cycle at most. Two runs of
  // opposite parity cover every cycle when their traffic agrees.
  bool poll_now = config_.poll_parity < 0 || static_cast<int>(cycle_ & 1u) == config_.poll_parity;
  if (config_.poll_occupancy && poll_now && apb_phase_ == 0 && rst_n_ && apb_queue_.empty()) {
    ApbOp poll{false, ksl_reg::OCC_STATUS, 0};
    poll.occupancy = true;
    apb_queue_.push_back(poll);
  }
  if (apb_phase_ == 0 && !apb_queue_.empty() && (rst_n_ || apb_queue_.front().across_reset)) {
    apb_op_ = apb_queue_.front();
    apb_queue_.pop_front();
    apb_phase_ = 1;
    apb_setup_cycle_ = cycle_;
  }

#ifdef KSL_SPLIT_LOCK
  follow_mode();
#endif
  top->clk = 0;
  drive_inputs();
  top->eval();

  CoreInputs in[2];
  SystemInputs sys;
  sample_outputs(in, sys);
#ifdef KSL_SPLIT_LOCK
  SystemInputs sys1;
  sample_split(sys1);
#endif
  if (on_inputs) on_inputs(*this, in);

  // monitors
  bool pready = top->s_apb_pready;
  monitor_protocol(in, sys);
#ifdef KSL_SPLIT_LOCK
  monitor_split(sys1);
#endif
  auto* root = top->rootp;
  bool mismatch = rst_n_ && root->ksl_dual_top__DOT__mismatch_valid;
  bool busy = rst_n_ && root->ksl_dual_top__DOT__rollback_busy;
  if (mismatch) {
    uint8_t code = static_cast<uint8_t>(root->ksl_dual_top__DOT__mismatch_code);
    mismatches_.push_back({cycle_, code});
    for (int index = 0; index < 2; index++) {
      uint64_t presented = cores_[index]->upset_presented();
      if (!presented || upset_presented_seen_[index] == presented) continue;
      uint64_t trailing = presented + (index == 0 ? 2 : 0);
      if (cycle_ >= trailing) {
        latencies_.push_back({trailing, cycle_});
        upset_presented_seen_[index] = presented;
      }
    }
  }
  if (busy && !busy_last_) {
    // Detection is the mismatch event that started the rollback, when there is one
    bool from_mismatch = !mismatches_.empty() && mismatches_.back().cycle + 4 >= cycle_;
    rollbacks_.push_back({from_mismatch ? mismatches_.back().cycle : cycle_, 0,
                          from_mismatch ? mismatches_.back().code : uint8_t(0)});
  }
  busy_last_ = busy;
  if (in[0].resume && rst_n_) {
    // Resume comes only after the system side has drained
    int owed = system_->outstanding();
    if (owed && drain_errors_.size() < 4)
      drain_errors_.push_back("core 0 resumed in cycle " + std::to_string(cycle_) + " with " + std::to_string(owed) +
                              " system transactions still owed");
    for (auto it = rollbacks_.rbegin(); it != rollbacks_.rend(); ++it)
      if (it->resume == 0) {
        it->resume = cycle_;
        break;
      }
  }
  uint8_t fail_safe_now = top->fail_safe_o;
  if (rst_n_ && cycle_ > 4) {
    if (fail_safe_now == 0) {
      fail_safe_seen_ = true;
    } else if (fail_safe_seen_ || (fail_safe_now != 1 && fail_safe_now != 2) ||
               (last_fail_safe_ != 0 && fail_safe_now == last_fail_safe_)) {
      toggle_error_ = true;
    }
  }
  if (!rst_n_) fail_safe_seen_ = false;
  last_fail_safe_ = rst_n_ ? fail_safe_now : 0;
  fail_safe_history_.push_back(fail_safe_now);
  if (fail_safe_history_.size() > FAIL_SAFE_HISTORY) fail_safe_history_.erase(fail_safe_history_.begin());
  for (int index = 0; index < 2; index++) {
    bool core_rst_n = rst_n_ && in[index].rst_n;
    if (core_rst_last_[index] && !core_rst_n && rst_n_) core_resets_[index]++;
    core_rst_last_[index] = core_rst_n;
  }

  // APB completion
  if (apb_phase_ == 2 && top->s_apb_pready) {
    apb_rdata_ = top->s_apb_prdata;
    apb_slverr_ = top->s_apb_pslverr;
    apb_phase_ = 0;
    if (apb_op_.capture) captured_.push_back({apb_setup_cycle_, apb_rdata_, apb_slverr_});
    if (apb_op_.occupancy && !apb_slverr_) {
      max_hold_ = std::max(max_hold_, static_cast<int>(apb_rdata_ & 0x7u));
      max_log_ = std::max(max_log_, static_cast<int>((apb_rdata_ >> 8) & 0xFu));
      occupancy_reads_++;
      occupancy_samples_.push_back({cycle_, apb_rdata_});
    }
  } else if (apb_phase_ == 1) {
    apb_phase_ = 2;
  }

  // retire-triggered register writes
  if (in[0].rst_n && cores_[0]->outputs().retire_valid) {
    for (auto& write : retire_writes_) {
      if (cores_[0]->outputs().retire_pc != write.pc || cores_[0]->outputs().retire_trap) continue;
      if (write.seen++ == write.occurrence) apb_queue_.push_back({true, write.address, write.data});
    }
  }

  if (trace_cycles_) {
    const CoreOutputs& out = cores_[0]->outputs();
    if (out.retire_valid)
      std::printf("%8llu c0 retire pc %08x insn %08x rd x%u=%08x%s cause %02x\n", static_cast<unsigned long long>(cycle_),
                  out.retire_pc, out.retire_insn, out.retire_rd_addr, out.retire_rd_data, out.retire_trap ? " trap" : "",
                  out.retire_cause);
    if (sys.awvalid && system_->outputs().awready)
      std::printf("%8llu m_data aw %08x\n", static_cast<unsigned long long>(cycle_), sys.awaddr);
    if (sys.data_ar.valid && system_->outputs().data_arready)
      std::printf("%8llu m_data ar %08x\n", static_cast<unsigned long long>(cycle_), sys.data_ar.addr);
    if (sys.bready && system_->outputs().bvalid)
      std::printf("%8llu m_data b\n", static_cast<unsigned long long>(cycle_));
    if (mismatch) std::printf("%8llu mismatch code %02x\n", static_cast<unsigned long long>(cycle_), mismatches_.back().code);
    if (in[0].resume) std::printf("%8llu c0 resume\n", static_cast<unsigned long long>(cycle_));
    if (cores_[0]->outputs().awvalid && in[0].awready)
      std::printf("%8llu c0 aw %08x\n", static_cast<unsigned long long>(cycle_), cores_[0]->outputs().awaddr);
    if (cores_[0]->outputs().arvalid && in[0].arready)
      std::printf("%8llu c0 ar %08x\n", static_cast<unsigned long long>(cycle_), cores_[0]->outputs().araddr);
    if (cores_[0]->outputs().irready && in[0].irvalid)
      std::printf("%8llu c0 fetch beat id %u resp %u last %u\n", static_cast<unsigned long long>(cycle_), in[0].irid,
                  in[0].irresp, in[0].irlast);
    if (sys.instr_ar.valid && system_->outputs().instr_arready)
      std::printf("%8llu m_instr ar %08x len %u\n", static_cast<unsigned long long>(cycle_), sys.instr_ar.addr, sys.instr_ar.len);
    if (cores_[0]->outputs().iarvalid && in[0].iarready)
      std::printf("%8llu c0 fetch %08x len %u\n", static_cast<unsigned long long>(cycle_), cores_[0]->outputs().iaraddr,
                  cores_[0]->outputs().iarlen);
  }

  top->clk = 1;
  top->eval();
  context_->timeInc(1);

  // Ports are idle from the first edge that samples rst_n low, so from the second cycle with rst_n low.
  // Payload and interrupt lines toward a core in reset are undefined and not checked.
  if (!rst_n_) {
    reset_cycles_++;
    if (reset_cycles_ > 1) {
      bool idle = !in[0].rst_n && !in[1].rst_n && !sys.instr_ar.valid && !sys.data_ar.valid && !sys.awvalid &&
                  !sys.wvalid && !sys.instr_rready && !sys.data_rready && !sys.bready;
      for (int index = 0; index < 2; index++)
        idle = idle && !in[index].iarready && !in[index].irvalid && !in[index].arready && !in[index].rvalid &&
               !in[index].awready && !in[index].wready && !in[index].bvalid;
      idle = idle && !pready;
#ifdef KSL_SPLIT_LOCK
      bool m1_busy = sys1.instr_ar.valid || sys1.data_ar.valid || sys1.awvalid || sys1.wvalid || sys1.instr_rready ||
                     sys1.data_rready || sys1.bready;
      idle = idle && !m1_busy;
#endif
      if (!idle && reset_errors_.size() < 4) {
        std::string busy;
        auto note = [&busy](bool active, const char* name) {
          if (active) busy += std::string(busy.empty() ? "" : " ") + name;
        };
        note(in[0].rst_n, "c0_rst_n_o");
        note(in[1].rst_n, "c1_rst_n_o");
        note(sys.instr_ar.valid || sys.data_ar.valid || sys.awvalid || sys.wvalid, "m_valid");
        note(sys.instr_rready || sys.data_rready || sys.bready, "m_ready");
        for (int index = 0; index < 2; index++) {
          std::string core = index ? "c1_" : "c0_";
          if (in[index].iarready || in[index].arready || in[index].awready || in[index].wready)
            busy += " " + core + "ready";
          if (in[index].irvalid || in[index].rvalid || in[index].bvalid) busy += " " + core + "valid";
        }
        note(pready, "pready");
#ifdef KSL_SPLIT_LOCK
        note(m1_busy, "m1");
#endif
        reset_errors_.push_back("ports not idle in cycle " + std::to_string(cycle_) + " with rst_n low (reset cycle " +
                                std::to_string(reset_cycles_) + "): " + busy);
      }
    }
    in[0].rst_n = in[1].rst_n = false;
    in[0].halt_req = in[1].halt_req = false;
  } else {
    reset_cycles_ = 0;
  }
  if (in[0].resume && rst_n_) {
    int limit = std::min(cores_[0]->furthest(), cores_[1]->furthest());
    cores_[0]->set_rewind_limit(limit);
    cores_[1]->set_rewind_limit(limit);
  }
  if (config_.park_cores) in[0].rst_n = in[1].rst_n = false;
  cores_[0]->clock(in[0], cycle_);
  cores_[1]->clock(in[1], cycle_);
  system_->clock(sys, cycle_);
  // The system side is reset with the block, so a handshake at the first edge of rst_n low is dropped too
  if (!rst_n_) system_->drop_transactions();
#ifdef KSL_SPLIT_LOCK
  system1_->clock(sys1, cycle_);
  if (!rst_n_) system1_->drop_transactions();
#endif
  cycle_++;
  if (on_cycle) on_cycle(*this);
}

void KslHarness::step(uint64_t cycles) {
  for (uint64_t index = 0; index < cycles; index++) tick();
}

void KslHarness::reset(int cycles) {
  rst_n_ = false;
  step(cycles);
  rst_n_ = true;
  queue_setup();
}

void KslHarness::queue_setup() {
  if (!config_.set_window && config_.setup_writes.empty()) return;
  unlock();
  if (config_.set_window) {
    apb_queue_.push_back({true, ksl_reg::WIN_BASE0, ksl::RAM_BASE | 1u});
    apb_queue_.push_back({true, ksl_reg::WIN_MASK0, ~(ksl::RAM_SIZE - 1)});
  }
  for (const auto& write : config_.setup_writes) apb_queue_.push_back({true, write.first, write.second});
}

void KslHarness::schedule_reset(uint64_t at_cycle, int length) {
  reset_at_ = at_cycle;
  reset_length_ = length;
}

bool KslHarness::program_done() const {
  bool done = system_->tohost_cycle != 0 && cycle_ >= system_->tohost_cycle + config_.drain_cycles;
#ifdef KSL_SPLIT_LOCK
  if (split_sampled_)
    done = done && system1_->tohost_cycle != 0 && cycle_ >= system1_->tohost_cycle + config_.drain_cycles;
#endif
  return done;
}

uint64_t KslHarness::run() {
  uint64_t start = cycle_;
  while (!program_done()) {
    if (cycle_ - start >= config_.watchdog) {
      hung_ = true;
      break;
    }
    if (!cores_[0]->fatal().empty() || !cores_[1]->fatal().empty()) break;
    if (fail_safe_seen_ && ++fail_safe_cycles_ > FAIL_SAFE_RUN_ON) break;
    tick();
  }
  return cycle_ - start;
}

// ----------------------------------------------------------------------------
// APB
// ----------------------------------------------------------------------------
bool KslHarness::apb_wait() {
  // Blocking accesses give up after a bound, so a design that never answers cannot hang the testbench
  for (int guard = 0; guard < APB_LIMIT && (!apb_queue_.empty() || apb_phase_ != 0); guard++) tick();
  return apb_queue_.empty() && apb_phase_ == 0 && !apb_slverr_;
}

bool KslHarness::apb_write(uint16_t address, uint32_t data) {
  apb_queue_.push_back({true, address, data});
  return apb_wait();
}

bool KslHarness::apb_read(uint16_t address, uint32_t& data) {
  apb_queue_.push_back({false, address, 0});
  bool answered = apb_wait();
  data = apb_rdata_;
  return answered;
}

void KslHarness::apb_write_at_retire(uint32_t pc, int occurrence, uint16_t address, uint32_t data) {
  retire_writes_.push_back({pc, occurrence, address, data, 0});
}

void KslHarness::unlock() {
  apb_queue_.push_back({true, ksl_reg::KEY, ksl_reg::KEY_FIRST});
  apb_queue_.push_back({true, ksl_reg::KEY, ksl_reg::KEY_SECOND});
}

void KslHarness::arm_upset(const Upset& upset) { cores_[upset.core & 1]->arm_upset(upset); }

uint8_t KslHarness::fail_safe() const { return top_->fail_safe_o; }
bool KslHarness::irq_fault() const { return top_->irq_fault_o; }
bool KslHarness::reset_request() const { return top_->reset_req_o; }

// ----------------------------------------------------------------------------
// Checks
// ----------------------------------------------------------------------------
void KslHarness::check_run(TestResult& result, bool expect_complete) {
  for (int index = 0; index < 2; index++) {
    for (const auto& text : cores_[index]->fatal()) result.failures.push_back(text);
    for (const auto& error : cores_[index]->errors()) result.failures.push_back(error.text);
  }
  for (const auto& text : system_->errors) result.failures.push_back("system port: " + text);
  for (const auto& fetch : system_->fetch_outside)
    result.failures.push_back("fetch left normal memory at " + hex(fetch.address));

  if (expect_complete) {
    result.expect(!hung_, "cycle watchdog expired after " + std::to_string(config_.watchdog) + " cycles (hang)");
    result.expect(system_->tohost_cycle != 0, "program end (HTIF write) never reached memory");

    // device traffic in program order, restarting at a rst_n pulse
    std::vector<DeviceAccess> expected;
    for (auto access : trace_.device_traffic()) {
      if (std::find(config_.answered_inside.begin(), config_.answered_inside.end(), access.pc) !=
          config_.answered_inside.end())
        continue;
      const auto& faults = config_.core.faults_before_access;
      if (access.error && std::find(faults.begin(), faults.end(), access.pc) != faults.end()) continue;
      if (!access.write && std::find(config_.errored_reads.begin(), config_.errored_reads.end(), access.pc) !=
                               config_.errored_reads.end()) {
        access.error = true;
        access.data = 0;
      }
      expected.push_back(access);
    }
    // Windows that the test sets over device addresses
    std::vector<AddressRange> normal;
    for (const auto& base : config_.setup_writes) {
      if (base.first < ksl_reg::WIN_BASE0 || base.first >= ksl_reg::WIN_BASE0 + 32 || (base.first & 4u) || !(base.second & 1u))
        continue;
      for (const auto& mask : config_.setup_writes)
        if (mask.first == base.first + 4u) {
          uint32_t low = base.second & mask.second & 0xFFFFF000u;
          normal.push_back({low, low + (~(mask.second | 0xFFFu) + 0x1000u)});
        }
    }
    check_system_traffic(trace_, *system_, expected, reset_release_, result.failures, normal);
  }
  result.expect(!toggle_error_, "fail_safe_o stopped alternating 01/10 without a fail-safe");
  for (const auto& text : drain_errors_) result.failures.push_back(text);
  for (const auto& text : protocol_errors_) result.failures.push_back("protocol: " + text);
  std::vector<bool> planted_seen(config_.planted_breaks.size(), false);
  for (const auto& monitor : contract_)
    for (const auto& text : monitor.errors()) {
      bool planted = false;
      for (size_t index = 0; index < config_.planted_breaks.size(); index++)
        if (text.find(config_.planted_breaks[index]) != std::string::npos) planted = planted_seen[index] = true;
      if (planted) result.notes.push_back("planted contract break flagged: " + text);
      else result.failures.push_back("core contract: " + text);
    }
  for (size_t index = 0; index < config_.planted_breaks.size(); index++)
    result.expect(planted_seen[index], "planted contract break \"" + config_.planted_breaks[index] + "\" was not flagged");
#ifdef KSL_SPLIT_LOCK
  check_split(result, expect_complete);
#endif
  if (context_->gotError()) result.failures.push_back("design assertion or $stop/$error reported (see log)");
}

void KslHarness::check_timing(TestResult& result) {
  for (const auto& latency : latencies_) {
    int cycles = static_cast<int>(latency.detected - latency.presented);
    result.expect(cycles <= DETECTION_LIMIT, "detection latency " + std::to_string(cycles) +
                                                 " cycles after the trailing core (limit " +
                                                 std::to_string(DETECTION_LIMIT) + ")");
  }
  for (const auto& rollback : rollbacks_) {
    if (!rollback.resume && fail_safe_seen_) {
      result.notes.push_back("rollback from cycle " + std::to_string(rollback.detect) + " ended in fail-safe");
      continue;
    }
    if (!rollback.resume) {
      result.failures.push_back("rollback detected at cycle " + std::to_string(rollback.detect) + " never resumed");
      continue;
    }
    int cycles = static_cast<int>(rollback.resume - rollback.detect);
    result.expect(cycles < ROLLBACK_LIMIT, "rollback time " + std::to_string(cycles) + " cycles (limit under " +
                                               std::to_string(ROLLBACK_LIMIT) + ")");
  }
}

void KslHarness::report_measurements(const std::string& test) const {
  int worst_latency = -1, worst_rollback = -1;
  for (const auto& latency : latencies_)
    worst_latency = std::max(worst_latency, static_cast<int>(latency.detected - latency.presented));
  for (const auto& rollback : rollbacks_)
    if (rollback.resume) worst_rollback = std::max(worst_rollback, static_cast<int>(rollback.resume - rollback.detect));
  for (const auto& latency : latencies_)
    std::printf("MEASURE %s detection_latency %d cycles (presented %llu, detected %llu)\n", test.c_str(),
                static_cast<int>(latency.detected - latency.presented),
                static_cast<unsigned long long>(latency.presented), static_cast<unsigned long long>(latency.detected));
  for (const auto& rollback : rollbacks_)
    std::printf("MEASURE %s rollback_time %s cycles (detected %llu, code 0x%02x)\n", test.c_str(),
                rollback.resume ? std::to_string(rollback.resume - rollback.detect).c_str() : "unfinished",
                static_cast<unsigned long long>(rollback.detect), rollback.code);
  if (worst_latency >= 0)
    std::printf("MEASURE %s detection_latency worst %d target <= %d\n", test.c_str(), worst_latency, DETECTION_LIMIT);
  if (worst_rollback >= 0)
    std::printf("MEASURE %s rollback_time worst %d target < %d\n", test.c_str(), worst_rollback, ROLLBACK_LIMIT);
}

#ifdef KSL_SPLIT_LOCK
// ----------------------------------------------------------------------------
// Split-lock configuration
// ----------------------------------------------------------------------------
void KslHarness::follow_mode() {
  if (!rst_n_) split_sampled_ = strap_;
  if (split_sampled_ == core1_split_) return;

  // A new mode takes effect while core 1 is still in reset, so its stand-in starts over on the other program
  for (const auto& text : cores_[1]->fatal()) core1_before_.push_back(text);
  for (const auto& error : cores_[1]->errors()) core1_before_.push_back(error.text);
  CoreConfig core_config = config_.core;
  core_config.seed = config_.seed * 2654435761u + 1;
  cores_[1] = std::make_unique<CoreStandIn>(1, split_sampled_ ? &trace1_ : &trace_, core_config);
  core1_split_ = split_sampled_;
}

void KslHarness::drive_split() {
  Vksl_dual_top* top = top_.get();
  const SystemOutputs& sys = system1_->outputs();
  top->split_lock_i = strap_;
  top->m1_instr_arready = sys.instr_arready;
  top->m1_instr_rvalid = sys.instr_r.valid;
  top->m1_instr_rid = sys.instr_r.id;
  top->m1_instr_rdata = sys.instr_r.data;
  top->m1_instr_rresp = sys.instr_r.resp;
  top->m1_instr_rlast = sys.instr_r.last;
  top->m1_data_awready = sys.awready;
  top->m1_data_wready = sys.wready;
  top->m1_data_bvalid = sys.bvalid;
  top->m1_data_bid = sys.bid;
  top->m1_data_bresp = sys.bresp;
  top->m1_data_arready = sys.data_arready;
  top->m1_data_rvalid = sys.data_r.valid;
  top->m1_data_rid = sys.data_r.id;
  top->m1_data_rdata = sys.data_r.data;
  top->m1_data_rresp = sys.data_r.resp;
  top->m1_data_rlast = sys.data_r.last;
}

void KslHarness::sample_split(SystemInputs& sys) {
  Vksl_dual_top* top = top_.get();
  sys.instr_ar.valid = top->m1_instr_arvalid;
  sys.instr_ar.id = top->m1_instr_arid;
  sys.instr_ar.addr = top->m1_instr_araddr;
  sys.instr_ar.len = top->m1_instr_arlen;
  sys.instr_ar.size = top->m1_instr_arsize;
  sys.instr_ar.burst = top->m1_instr_arburst;
  sys.instr_rready = top->m1_instr_rready;
  sys.awvalid = top->m1_data_awvalid;
  sys.awid = top->m1_data_awid;
  sys.awaddr = top->m1_data_awaddr;
  sys.awlen = top->m1_data_awlen;
  sys.awsize = top->m1_data_awsize;
  sys.awburst = top->m1_data_awburst;
  sys.wvalid = top->m1_data_wvalid;
  sys.wdata = top->m1_data_wdata;
  sys.wstrb = top->m1_data_wstrb;
  sys.wlast = top->m1_data_wlast;
  sys.bready = top->m1_data_bready;
  sys.data_ar.valid = top->m1_data_arvalid;
  sys.data_ar.id = top->m1_data_arid;
  sys.data_ar.addr = top->m1_data_araddr;
  sys.data_ar.len = top->m1_data_arlen;
  sys.data_ar.size = top->m1_data_arsize;
  sys.data_ar.burst = top->m1_data_arburst;
  sys.data_rready = top->m1_data_rready;
}

void KslHarness::monitor_split(const SystemInputs& sys) {
  if (!rst_n_) {
    for (auto& channel : held_m1_) channel = HeldChannel();
    return;
  }

  // Lock mode: the second managers stay idle
  bool active = sys.instr_ar.valid || sys.data_ar.valid || sys.awvalid || sys.wvalid || sys.instr_rready ||
                sys.data_rready || sys.bready;
  if (!split_sampled_ && active && m1_idle_errors_.size() < 4)
    m1_idle_errors_.push_back("m1 valid or ready high in lock mode in cycle " + std::to_string(cycle_));

  auto pack = [](uint64_t a, uint64_t b, uint64_t c, uint64_t d) { return a ^ (b << 32) ^ (c << 40) ^ (d << 48); };
  const SystemOutputs& answer = system1_->outputs();
  check_held(held_m1_[0], sys.instr_ar.valid, answer.instr_arready,
             pack(sys.instr_ar.addr, sys.instr_ar.len, sys.instr_ar.size | (sys.instr_ar.burst << 3), sys.instr_ar.id),
             "m1_instr AR");
  check_held(held_m1_[1], sys.awvalid, answer.awready, pack(sys.awaddr, sys.awlen, sys.awsize, sys.awid), "m1_data AW");
  check_held(held_m1_[2], sys.wvalid, answer.wready, pack(sys.wdata, sys.wstrb, sys.wlast, 0), "m1_data W");
  check_held(held_m1_[3], sys.data_ar.valid, answer.data_arready,
             pack(sys.data_ar.addr, sys.data_ar.len, sys.data_ar.size, sys.data_ar.id), "m1_data AR");
}

void KslHarness::check_split(TestResult& result, bool expect_complete) {
  for (const auto& text : core1_before_) result.failures.push_back("before the change of mode: " + text);
  for (const auto& text : m1_idle_errors_) result.failures.push_back(text);
  for (const auto& text : system1_->errors) result.failures.push_back("m1 port: " + text);
  for (const auto& fetch : system1_->fetch_outside)
    result.failures.push_back("core 1 fetch left its memory at " + hex(fetch.address));
  if (!split_sampled_) return;

  // Core 1's program against its own Spike run, on its own managers
  if (expect_complete) {
    result.expect(system1_->tohost_cycle != 0, "core 1's program end (HTIF write) never reached its memory");
    std::vector<std::string> failures;
    check_system_traffic(trace1_, *system1_, trace1_.device_traffic(), reset_release_, failures);
    for (const auto& text : failures) result.failures.push_back("m1: " + text);
  }
}
#endif
