// ============================================================================
// ksl_triple_harness.cc : Verilator testbench around ksl_triple_top
// ============================================================================
#include "ksl_triple_harness.h"
#include "ksl_core_ports.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <initializer_list>
#include <map>
#include <sstream>

#include "Vksl_triple_top.h"
#include "verilated.h"

namespace {

constexpr uint64_t FAIL_SAFE_RUN_ON = 3000;
constexpr int APB_LIMIT = 1000;
constexpr size_t FRAME_LIMIT = 4096;

}  // namespace

using ksl_triple::hex;

std::string ksl_triple::hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08x", value);
  return text;
}

// ----------------------------------------------------------------------------
// Compare fields
// ----------------------------------------------------------------------------
namespace ksl_triple {

void field_values(const CoreOutputs& a, uint64_t values[FIELDS]) {
  const uint64_t all[FIELDS] = {
      a.iarvalid, a.iarid, a.iaraddr, a.iarlen, a.iarsize, a.iarburst, a.iarlock, a.iarcache, a.iarprot, a.irready,
      a.awvalid, a.awid, a.awaddr, a.awlen, a.awsize, a.awburst, a.awlock, a.awcache, a.awprot,
      a.wvalid, a.wdata, a.wstrb, a.wlast, a.bready,
      a.arvalid, a.arid, a.araddr, a.arlen, a.arsize, a.arburst, a.arlock, a.arcache, a.arprot, a.rready,
      a.retire_valid, a.retire_pc, a.retire_insn, a.retire_rd_addr, a.retire_rd_data, a.retire_csr_we,
      a.retire_csr_addr, a.retire_csr_data, a.retire_trap, a.retire_cause,
      a.halt_ack};
  std::copy(all, all + FIELDS, values);
}

const char* field_name(int field) {
  static const char* const names[FIELDS] = {
      "instr arvalid", "instr arid", "instr araddr", "instr arlen", "instr arsize", "instr arburst", "instr arlock",
      "instr arcache", "instr arprot", "instr rready",
      "awvalid", "awid", "awaddr", "awlen", "awsize", "awburst", "awlock", "awcache", "awprot",
      "wvalid", "wdata", "wstrb", "wlast", "bready",
      "data arvalid", "data arid", "data araddr", "data arlen", "data arsize", "data arburst", "data arlock",
      "data arcache", "data arprot", "data rready",
      "retire valid", "retire pc", "retire insn", "retire rd_addr", "retire rd_data", "retire csr_we",
      "retire csr_addr", "retire csr_data", "retire trap", "retire cause",
      "halt_ack"};
  return field >= 0 && field < FIELDS ? names[field] : "none";
}

}  // namespace ksl_triple

// ----------------------------------------------------------------------------
// Construction
// ----------------------------------------------------------------------------
uint32_t KslTripleHarness::run_seed_ = 0;

KslTripleHarness::KslTripleHarness(const HarnessConfig& config) : config_(config) {
  // Parsed runs are kept per process, because campaigns build thousands of harnesses on a few programs
  static std::map<std::string, Trace> loaded_traces;
  std::string key = config.program_dir + "/" + config.program;
  auto cached = loaded_traces.find(key);
  if (cached != loaded_traces.end()) {
    trace_ = cached->second;
  } else {
    std::string error;
    if (!trace_.load(config.program_dir, config.program, error)) {
      load_error_ = error;
      return;
    }
    loaded_traces[key] = trace_;
  }
  probe_events().clear();
  context_ = std::make_unique<VerilatedContext>();
  context_->randReset(2);
  context_->randSeed(static_cast<int>(config.seed + 7919u * run_seed_));
  context_->fatalOnError(false);
  std::vector<const char*> args{"ksl_triple_top"};
  for (const auto& arg : config.plusargs) args.push_back(arg.c_str());
  context_->commandArgs(static_cast<int>(args.size()), args.data());
  top_ = std::make_unique<Vksl_triple_top>(context_.get(), "top");

  // Every copy makes the same choices, as the contract's determinism rule needs
  CoreConfig core_config = config.core;
  core_config.seed = config.seed * 2654435761u + 1;
  // The triple build's contract keeps RREADY and BREADY high from reset
  core_config.ready_percent = 100;
  for (int index = 0; index < ksl_triple::COPIES; index++) {
    cores_[index] = std::make_unique<CoreStandIn>(index, &trace_, core_config);
    contract_[index].check_ports(true, true);
  }
  SystemConfig system_config = config.system;
  system_config.seed = config.seed * 40503u + 11;
  system_ = std::make_unique<SystemModel>(system_config);
  system_->load_image(trace_.image);
  system_->tohost_address = trace_.tohost;
}

KslTripleHarness::~KslTripleHarness() {
  if (top_) top_->final();
}

// ----------------------------------------------------------------------------
// Ports
// ----------------------------------------------------------------------------
void KslTripleHarness::drive_inputs() {
  Vksl_triple_top* top = top_.get();
  top->rst_n = rst_n_;
  for (int index = 0; index < ksl_triple::COPIES; index++) {
    driven_[index] = cores_[index]->outputs();
    if (drive_override) drive_override(*this, index, driven_[index]);
  }
  KSL_DRIVE_CORE(0, top, driven_[0]);
  KSL_DRIVE_CORE(1, top, driven_[1]);
  KSL_DRIVE_CORE(2, top, driven_[2]);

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

  top->irq_i = system_->irq_lines();
  top->nmi_i = system_->nmi_line();
  for (int word = 0; word < 4; word++) top->alarm_i[word] = 0;

  top->s_apb_psel = apb_phase_ != 0;
  top->s_apb_penable = apb_phase_ == 2;
  top->s_apb_pwrite = apb_op_.write;
  top->s_apb_paddr = apb_op_.address;
  top->s_apb_pwdata = apb_op_.data;
  top->s_apb_pstrb = 0xF;
  top->s_apb_pprot = 0;
}

void KslTripleHarness::sample_outputs(CoreInputs in[3], SystemInputs& sys) {
  Vksl_triple_top* top = top_.get();
  KSL_SAMPLE_CORE(0, top, in[0]);
  KSL_SAMPLE_CORE(1, top, in[1]);
  KSL_SAMPLE_CORE(2, top, in[2]);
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
// Monitors
// ----------------------------------------------------------------------------
void KslTripleHarness::check_held(HeldChannel& channel, bool valid, bool ready, uint64_t payload,
                                  const std::string& name) {
  if (channel.valid && !channel.ready && (!valid || payload != channel.payload) && protocol_errors_.size() < 8)
    protocol_errors_.push_back(name + " changed before its handshake in cycle " + std::to_string(cycle_));
  channel = {valid, ready, payload};
}

// A copy is exempt from its upset on until the core reset of the restore that replaces its state
bool KslTripleHarness::upset_unrestored(int index) const {
  uint64_t upset = cores_[index]->upset_presented();
  return upset != 0 && last_core_reset_[index] < upset;
}

void KslTripleHarness::monitor_protocol(const CoreInputs in[3], const SystemInputs& sys) {
  auto pack = [](uint64_t a, uint64_t b, uint64_t c, uint64_t d) { return a ^ (b << 32) ^ (c << 40) ^ (d << 48); };

  // Stand-ins keep the valid/payload rule and the core contract, outside an upset that no restore has replaced
  for (int index = 0; index < ksl_triple::COPIES; index++) {
    const CoreOutputs& out = driven_[index];
    bool core_reset = !rst_n_ || !in[index].rst_n;
    if (core_reset) last_core_reset_[index] = cycle_;
    bool exempt = upset_unrestored(index);
    contract_[index].clock(out, in[index], core_reset || config_.park_cores, exempt, cycle_);
    responses_.clock(cycle_, index, index, !rst_n_, in[index], out);
    if (core_reset || exempt) {
      for (auto& channel : held_[index]) channel = HeldChannel();
      continue;
    }
    std::string core = "core " + std::to_string(index) + " ";
    check_held(held_[index][0], out.iarvalid, in[index].iarready,
               pack(out.iaraddr, out.iarlen, out.iarsize | (out.iarburst << 3), out.iarid), core + "fetch AR");
    check_held(held_[index][1], out.awvalid, in[index].awready, pack(out.awaddr, out.awsize, out.awid, out.awlen),
               core + "AW");
    check_held(held_[index][2], out.wvalid, in[index].wready, pack(out.wdata, out.wstrb, out.wlast, 0), core + "W");
    check_held(held_[index][3], out.arvalid, in[index].arready, pack(out.araddr, out.arsize, out.arid, out.arlen),
               core + "data AR");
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
  if (sys.awvalid && sys.awid != 0 && protocol_errors_.size() < 8)
    protocol_errors_.push_back("m_data_awid is " + std::to_string(sys.awid) + " in cycle " + std::to_string(cycle_));
}

// The testbench's own vote: core 0's outputs of T-2 and core 1's of T-1 against core 2's of T
void KslTripleHarness::monitor_vote(const CoreInputs in[3]) {
  for (int index = 0; index < ksl_triple::COPIES; index++) {
    history_[index].push_back({driven_[index], !rst_n_ || !in[index].rst_n, in[index].awready, in[index].wready});
    if (history_[index].size() > 3) history_[index].pop_front();
  }
  if (history_[0].size() < 3) return;
  const Presented& copy0 = history_[0][0];
  const Presented& copy1 = history_[1][1];
  const Presented& copy2 = history_[2][2];
  if (copy0.in_reset || copy1.in_reset || copy2.in_reset) return;

  uint64_t values[3][ksl_triple::FIELDS];
  ksl_triple::field_values(copy0.out, values[0]);
  ksl_triple::field_values(copy1.out, values[1]);
  ksl_triple::field_values(copy2.out, values[2]);
  VoteFrame frame;
  frame.cycle = cycle_;
  for (int field = 0; field < ksl_triple::FIELDS; field++) {
    uint64_t a = values[0][field], b = values[1][field], c = values[2][field];
    if (a == b && b == c) continue;
    int copy = a == b ? 2 : a == c ? 1 : b == c ? 0 : -1;
    if (frame.field < 0) {
      frame.field = field;
      frame.copy = copy;
    }
    if (copy < 0 && !frame.no_majority) {
      frame.no_majority = true;
      frame.no_majority_field = field;
    }
  }
  if (frame.field >= 0 && frames_.size() < FRAME_LIMIT) frames_.push_back(frame);

  // Write channels taken in this frame: voted valid, core 0's ready in t, and a majority in every field
  auto vote = [](uint64_t a, uint64_t b, uint64_t c, bool& agreed) {
    agreed = agreed && (a == b || a == c || b == c);
    return a == b || a == c ? a : b;
  };
  auto channel = [&](std::initializer_list<uint64_t> a, std::initializer_list<uint64_t> b,
                     std::initializer_list<uint64_t> c, std::vector<uint64_t>& voted) {
    bool agreed = true;
    auto pa = a.begin(), pb = b.begin(), pc = c.begin();
    for (; pa != a.end(); ++pa, ++pb, ++pc) voted.push_back(vote(*pa, *pb, *pc, agreed));
    return agreed;
  };
  const CoreOutputs &x = copy0.out, &y = copy1.out, &z = copy2.out;
  std::vector<uint64_t> aw, w;
  bool aw_agreed = channel({x.awvalid, x.awaddr, x.awsize, x.awlen, x.awid, x.awburst, x.awlock, x.awcache, x.awprot},
                           {y.awvalid, y.awaddr, y.awsize, y.awlen, y.awid, y.awburst, y.awlock, y.awcache, y.awprot},
                           {z.awvalid, z.awaddr, z.awsize, z.awlen, z.awid, z.awburst, z.awlock, z.awcache, z.awprot}, aw);
  bool w_agreed = channel({x.wvalid, x.wdata, x.wstrb, x.wlast}, {y.wvalid, y.wdata, y.wstrb, y.wlast},
                          {z.wvalid, z.wdata, z.wstrb, z.wlast}, w);
  if (aw[0] && copy0.awready && aw_agreed)
    voted_aw_.push_back({cycle_, static_cast<uint32_t>(aw[1]), static_cast<uint8_t>(aw[2] | (aw[3] << 3))});
  if (w[0] && copy0.wready && w_agreed)
    voted_w_.push_back({cycle_, static_cast<uint32_t>(w[1]), static_cast<uint8_t>(w[2])});
}

// Every write on the system port is the oldest write taken from the vote and not yet released
void KslTripleHarness::monitor_release(const SystemInputs& sys) {
  if (!rst_n_) {
    voted_aw_.clear();
    voted_w_.clear();
    return;
  }
  const SystemOutputs& answer = system_->outputs();
  auto release = [&](std::deque<VotedWrite>& voted, uint32_t value, uint8_t shape, const char* channel) {
    std::string at = std::string(channel) + " in cycle " + std::to_string(cycle_) + " carries " + hex(value) + "/" +
                     std::to_string(shape);
    if (voted.empty()) {
      if (release_errors_.size() < 8) release_errors_.push_back(at + " with no voted write waiting");
      return;
    }
    const VotedWrite& oldest = voted.front();
    if ((oldest.value != value || oldest.shape != shape) && release_errors_.size() < 8)
      release_errors_.push_back(at + ", the oldest voted write (frame " + std::to_string(oldest.frame) + ") carries " +
                                hex(oldest.value) + "/" + std::to_string(oldest.shape));
    voted.pop_front();
  };
  if (sys.awvalid && answer.awready) {
    release(voted_aw_, sys.awaddr, static_cast<uint8_t>(sys.awsize | (sys.awlen << 3)), "m_data AW address/size");
    writes_released_++;
  }
  if (sys.wvalid && answer.wready) release(voted_w_, sys.wdata, sys.wstrb, "m_data W data/strobes");
}

void KslTripleHarness::monitor_restore(const CoreInputs in[3]) {
  if (!rst_n_) {
    halt_req_last_ = false;
    return;
  }
  if (in[0].halt_req && !halt_req_last_) {
    RestoreSeen restore;
    restore.halt_request = cycle_;
    restores_.push_back(restore);
  }
  halt_req_last_ = in[0].halt_req;
  if (restores_.empty()) return;
  RestoreSeen& open = restores_.back();
  if (!in[0].rst_n && core_rst_last_[0]) open.core_resets++;

  // A trailing copy's pulse belongs to the restore that core 0 resumed, also when the next halt request has
  // risen in between
  for (int index = 0; index < ksl_triple::COPIES; index++) {
    if (!in[index].resume) continue;
    RestoreSeen* owner = &open;
    for (auto it = restores_.rbegin(); index > 0 && it != restores_.rend(); ++it)
      if (it->resume && !it->resume_copy[index]) {
        owner = &*it;
        break;
      }
    if (!owner->resume_copy[index]) owner->resume_copy[index] = cycle_;
  }
  if (in[0].resume && !open.resume) {
    open.resume = cycle_;
    int owed = system_->outstanding();
    if (owed && drain_errors_.size() < 4)
      drain_errors_.push_back("core 0 resumed in cycle " + std::to_string(cycle_) + " with " + std::to_string(owed) +
                              " system transactions still owed");
  }
}

std::vector<ProbeEvent> KslTripleHarness::sources(int source) const {
  std::vector<ProbeEvent> found;
  for (const auto& event : probe_events())
    if (event.kind == ProbeKind::Source && static_cast<int>(event.value) == source) found.push_back(event);
  return found;
}

// ----------------------------------------------------------------------------
// Cycle
// ----------------------------------------------------------------------------
void KslTripleHarness::tick() {
  Vksl_triple_top* top = top_.get();

  // Scheduled rst_n pulse; the interconnect is reset with the block
  if (reset_length_ > 0 && cycle_ >= reset_at_) {
    rst_n_ = cycle_ >= reset_at_ + static_cast<uint64_t>(reset_length_);
    if (cycle_ == reset_at_) {
      system_->drop_transactions();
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
  if (!rst_n_ && apb_phase_ != 0) {
    apb_phase_ = 0;
    apb_slverr_ = true;
  }
  if (apb_phase_ == 0 && rst_n_ && !apb_queue_.empty()) {
    apb_op_ = apb_queue_.front();
    apb_queue_.pop_front();
    apb_phase_ = 1;
    apb_setup_cycle_ = cycle_;
  }

  top->clk = 0;
  drive_inputs();
  top->eval();

  CoreInputs in[3];
  SystemInputs sys;
  sample_outputs(in, sys);
  if (on_inputs) on_inputs(*this, in);
  bool pready = top->s_apb_pready;
  monitor_protocol(in, sys);
  monitor_vote(in);
  monitor_restore(in);
  monitor_release(sys);

  uint8_t fail_safe_now = top->fail_safe_o;
  if (rst_n_ && cycle_ > 4) {
    if (fail_safe_now == 0) {
      if (!fail_safe_seen_) fail_safe_first_ = cycle_;
      fail_safe_seen_ = true;
    } else if (fail_safe_seen_ || (fail_safe_now != 1 && fail_safe_now != 2) ||
               (last_fail_safe_ != 0 && fail_safe_now == last_fail_safe_)) {
      toggle_error_ = true;
    }
  }
  if (!rst_n_) fail_safe_seen_ = false;
  last_fail_safe_ = rst_n_ ? fail_safe_now : 0;
  for (int index = 0; index < ksl_triple::COPIES; index++) {
    bool core_rst_n = rst_n_ && in[index].rst_n;
    if (core_rst_last_[index] && !core_rst_n && rst_n_) core_resets_[index]++;
    core_rst_last_[index] = core_rst_n;
  }

  // APB completion
  if (apb_phase_ == 2 && pready) {
    apb_rdata_ = top->s_apb_prdata;
    apb_slverr_ = top->s_apb_pslverr;
    apb_phase_ = 0;
    if (apb_op_.capture) captured_.push_back({apb_setup_cycle_, apb_rdata_, apb_slverr_});
  } else if (apb_phase_ == 1) {
    apb_phase_ = 2;
  }

  if (in[0].rst_n && rst_n_ && driven_[0].retire_valid && !driven_[0].retire_trap) {
    for (auto& write : retire_writes_) {
      if (driven_[0].retire_pc != write.pc) continue;
      if (write.seen++ == write.occurrence) apb_queue_.push_back({true, write.address, write.data});
    }
  }

  top->clk = 1;
  top->eval();
  context_->timeInc(1);

  // Ports are idle from the first edge that samples rst_n low
  if (!rst_n_) {
    reset_cycles_++;
    if (reset_cycles_ > 1) {
      bool idle = !sys.instr_ar.valid && !sys.data_ar.valid && !sys.awvalid && !sys.wvalid && !sys.instr_rready &&
                  !sys.data_rready && !sys.bready && !pready;
      std::string busy;
      for (int index = 0; index < ksl_triple::COPIES; index++) {
        std::string core = "c" + std::to_string(index) + "_";
        if (in[index].rst_n) busy += " " + core + "rst_n_o";
        if (in[index].iarready || in[index].arready || in[index].awready || in[index].wready) busy += " " + core + "ready";
        if (in[index].irvalid || in[index].rvalid || in[index].bvalid) busy += " " + core + "valid";
      }
      if ((!idle || !busy.empty()) && reset_errors_.size() < 4)
        reset_errors_.push_back("ports not idle in cycle " + std::to_string(cycle_) + " with rst_n low:" + busy +
                                (idle ? "" : " (system side or PREADY)"));
    }
    for (auto& input : in) {
      input.rst_n = false;
      input.halt_req = false;
    }
  } else {
    reset_cycles_ = 0;
  }
  // The rewind limit is the median copy's progress: a restore moves a copy that fell behind after its upset
  // forward to the voted state, which a limit at the slowest copy would not reach.
  if (in[0].resume && rst_n_) {
    int furthest[3] = {cores_[0]->furthest(), cores_[1]->furthest(), cores_[2]->furthest()};
    std::sort(furthest, furthest + 3);
    for (auto& core : cores_) core->set_rewind_limit(furthest[1]);
  }

  // A copy's own errors between its upset and the restore that replaces its state belong to the upset
  for (int index = 0; index < ksl_triple::COPIES; index++) {
    if (!in[index].resume || !rst_n_ || !cores_[index]->upset_presented()) continue;
    for (const auto& error : cores_[index]->errors()) tolerated_[index].push_back(error.text);
  }
  if (config_.park_cores)
    for (auto& input : in) input.rst_n = false;
  for (int index = 0; index < ksl_triple::COPIES; index++) cores_[index]->clock(in[index], cycle_);
  system_->clock(sys, cycle_);
  cycle_++;
  if (on_cycle) on_cycle(*this);
}

void KslTripleHarness::step(uint64_t cycles) {
  for (uint64_t index = 0; index < cycles; index++) tick();
}

void KslTripleHarness::reset(int cycles) {
  rst_n_ = false;
  step(cycles);
  rst_n_ = true;
  queue_setup();
}

void KslTripleHarness::queue_setup() {
  if (!config_.set_window && config_.setup_writes.empty()) return;
  unlock();
  if (config_.set_window) {
    apb_queue_.push_back({true, ksl_reg::WIN_BASE0, ksl::RAM_BASE | 1u});
    apb_queue_.push_back({true, ksl_reg::WIN_MASK0, ~(ksl::RAM_SIZE - 1)});
  }
  for (const auto& write : config_.setup_writes) apb_queue_.push_back({true, write.first, write.second});
}

void KslTripleHarness::schedule_reset(uint64_t at_cycle, int length) {
  reset_at_ = at_cycle;
  reset_length_ = length;
}

bool KslTripleHarness::program_done() const {
  return system_->tohost_cycle != 0 && cycle_ >= system_->tohost_cycle + config_.drain_cycles;
}

uint64_t KslTripleHarness::run() {
  uint64_t start = cycle_;
  while (!program_done()) {
    if (cycle_ - start >= config_.watchdog) {
      hung_ = true;
      break;
    }
    bool fatal = false;
    for (auto& core : cores_) fatal = fatal || !core->fatal().empty();
    if (fatal) break;
    if (fail_safe_seen_ && ++fail_safe_cycles_ > FAIL_SAFE_RUN_ON) break;
    tick();
  }
  return cycle_ - start;
}

// ----------------------------------------------------------------------------
// APB
// ----------------------------------------------------------------------------
bool KslTripleHarness::apb_wait() {
  for (int guard = 0; guard < APB_LIMIT && (!apb_queue_.empty() || apb_phase_ != 0); guard++) tick();
  return apb_queue_.empty() && apb_phase_ == 0 && !apb_slverr_;
}

bool KslTripleHarness::apb_write(uint16_t address, uint32_t data) {
  apb_queue_.push_back({true, address, data});
  return apb_wait();
}

bool KslTripleHarness::apb_read(uint16_t address, uint32_t& data) {
  apb_queue_.push_back({false, address, 0});
  bool answered = apb_wait();
  data = apb_rdata_;
  return answered;
}

void KslTripleHarness::apb_write_at_retire(uint32_t pc, int occurrence, uint16_t address, uint32_t data) {
  retire_writes_.push_back({pc, occurrence, address, data, 0});
}

void KslTripleHarness::unlock() {
  apb_queue_.push_back({true, ksl_reg::KEY, ksl_reg::KEY_FIRST});
  apb_queue_.push_back({true, ksl_reg::KEY, ksl_reg::KEY_SECOND});
}

void KslTripleHarness::arm_upset(const Upset& upset) { cores_[upset.core % ksl_triple::COPIES]->arm_upset(upset); }

uint8_t KslTripleHarness::fail_safe() const { return top_->fail_safe_o; }
bool KslTripleHarness::irq_fault() const { return top_->irq_fault_o; }
bool KslTripleHarness::reset_request() const { return top_->reset_req_o; }
bool KslTripleHarness::dut_core_reset_released() const {
  return top_->c0_rst_n_o || top_->c1_rst_n_o || top_->c2_rst_n_o;
}
bool KslTripleHarness::assertion_failed() const { return context_ && context_->gotError(); }

// ----------------------------------------------------------------------------
// Checks against the Spike run
// ----------------------------------------------------------------------------
void KslTripleHarness::check_run(TestResult& result, bool expect_complete) {
  for (int index = 0; index < ksl_triple::COPIES; index++) {
    for (const auto& text : cores_[index]->fatal()) result.failures.push_back(text);
    for (const auto& error : cores_[index]->errors())
      if (std::find(tolerated_[index].begin(), tolerated_[index].end(), error.text) == tolerated_[index].end())
        result.failures.push_back(error.text);
  }
  for (const auto& text : system_->errors) result.failures.push_back("system port: " + text);
  for (const auto& fetch : system_->fetch_outside)
    result.failures.push_back("fetch left normal memory at " + hex(fetch.address));

  if (expect_complete) {
    result.expect(!hung_, "cycle watchdog expired after " + std::to_string(config_.watchdog) + " cycles (hang)");
    result.expect(system_->tohost_cycle != 0, "program end (HTIF write) never reached memory");

    // Device traffic in program order; a rst_n pulse restarts the program
    std::vector<DeviceAccess> expected = trace_.device_traffic();
    check_system_traffic(trace_, *system_, expected, reset_release_, result.failures);
  }

  // Every finished restore resumes the three copies one cycle apart, each at a point of the Spike run
  for (const auto& restore : restores_) {
    if (!restore.resume) continue;
    for (int index = 1; index < ksl_triple::COPIES; index++)
      result.expect(restore.resume_copy[index] == restore.resume + static_cast<uint64_t>(index),
                    "core " + std::to_string(index) + " resumed in cycle " + std::to_string(restore.resume_copy[index]) +
                        ", core 0 in " + std::to_string(restore.resume) + " (expected " + std::to_string(index) +
                        " cycles later)");
  }
  result.expect(!toggle_error_, "fail_safe_o stopped alternating 01/10 without a fail-safe");
  for (const auto& text : drain_errors_) result.failures.push_back(text);
  for (const auto& text : protocol_errors_) result.failures.push_back("protocol: " + text);
  for (int index = 0; index < ksl_triple::COPIES; index++) {
    bool flagged = false;
    for (const auto& text : contract_[index].errors()) {
      bool drop = text.find("dropped its halt acknowledge") != std::string::npos;
      flagged = flagged || drop;
      if (!drop || !halt_ack_drop_expected_[index]) result.failures.push_back("core contract: " + text);
    }
    if (halt_ack_drop_expected_[index] && !flagged)
      result.failures.push_back("core " + std::to_string(index) +
                                " dropped its halt acknowledge and the contract check did not flag it");
  }
  for (const auto& text : release_errors_) result.failures.push_back("voted release: " + text);
  if (assertion_failed()) result.failures.push_back("design assertion or $stop/$error reported (see log)");
}
