// ============================================================================
// ksl_triple_harness.h : Verilator testbench around ksl_triple_top
// ============================================================================
#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "ksl_core.h"
#include "ksl_harness.h"
#include "ksl_probe.h"
#include "ksl_response_monitor.h"
#include "ksl_system.h"
#include "ksl_trace.h"

class Vksl_triple_top;
class VerilatedContext;

// ----------------------------------------------------------------------------
// Triple-build constants
// ----------------------------------------------------------------------------
namespace ksl_triple {
constexpr int COPIES = 3;
constexpr int FIELDS = 45;
constexpr int FIELD_HALT_ACK = 44;
constexpr uint32_t BUILD_VALUE = 0x00000132u;
constexpr uint16_t ST_STATUS = 0x0B0, VOTE_STATUS = 0x0B4, INJ_CMP = 0x064, SW_CMD = 0x060;
constexpr uint16_t REACT_INT2 = 0x108;

// Collector sources of the triple build
constexpr int SRC_ESCALATION = 1, SRC_ECC_UE = 4, SRC_DRAIN_TMO = 10, SRC_HALT_TMO = 11;
constexpr int SRC_DISAGREE = 16, SRC_NO_MAJORITY = 17, SRC_RESTORE_TMO = 19, SRC_RESTORE_DISAGREE = 20;

// Detection limit of the specification, cycles after the trailing core presents the output
constexpr int DETECTION_LIMIT = 4;

std::string hex(uint32_t value);

// Field values of one output bundle, in the compare table order
void field_values(const CoreOutputs& out, uint64_t values[FIELDS]);
const char* field_name(int field);
}  // namespace ksl_triple

// A frame of the vote as the testbench sees it: core 0 at T-2, core 1 at T-1, core 2 at T
struct VoteFrame {
  uint64_t cycle = 0;        // T, the cycle in which core 2 presents the output
  int      field = -1;       // lowest field with a difference
  int      copy = -1;        // disagreeing copy of that field, -1 when the field has no majority
  bool     no_majority = false;   // some field has three different values
  int      no_majority_field = -1;
};

// One restore seen at core 0's ports
struct RestoreSeen {
  uint64_t halt_request = 0;   // c0_halt_req_o rose
  uint64_t resume = 0;         // c0_resume_o, 0 while unfinished
  int      core_resets = 0;    // c0_rst_n_o pulses inside it
  uint64_t resume_copy[3] = {0, 0, 0};
};

// ----------------------------------------------------------------------------
// Harness
// ----------------------------------------------------------------------------
class KslTripleHarness {
 public:
  explicit KslTripleHarness(const HarnessConfig& config);
  ~KslTripleHarness();

  static void set_run_seed(uint32_t seed) { run_seed_ = seed; }

  bool loaded() const { return load_error_.empty(); }
  const std::string& load_error() const { return load_error_; }

  // Running
  void reset(int cycles = 8);
  void step(uint64_t cycles = 1);
  uint64_t run();
  bool program_done() const;
  bool hung() const { return hung_; }
  void schedule_reset(uint64_t at_cycle, int length);

  // Stimulus
  void arm_upset(const Upset& upset);   // upset.core selects the copy (0, 1 or 2)
  bool apb_write(uint16_t address, uint32_t data);
  bool apb_read(uint16_t address, uint32_t& data);
  void apb_write_at_retire(uint32_t pc, int occurrence, uint16_t address, uint32_t data);
  void unlock();
  void queue_write(uint16_t address, uint32_t data) { apb_queue_.push_back({true, address, data}); }
  void park_cores(bool on) { config_.park_cores = on; }
  // The copy drops its halt acknowledge on purpose; the contract check must flag it, and the run passes
  void expect_halt_ack_drop(int copy) { halt_ack_drop_expected_[copy] = true; }
  std::function<void(KslTripleHarness&)> on_cycle;
  std::function<void(KslTripleHarness&, int, CoreOutputs&)> drive_override;
  std::function<void(KslTripleHarness&, const CoreInputs*)> on_inputs;

  // Observation
  uint64_t cycle() const { return cycle_; }
  Vksl_triple_top* dut() { return top_.get(); }
  CoreStandIn& core(int index) { return *cores_[index]; }
  SystemModel& system() { return *system_; }
  const Trace& trace() const { return trace_; }
  const HarnessConfig& config() const { return config_; }
  const std::vector<VoteFrame>& frames() const { return frames_; }           // frames with a difference
  const std::vector<RestoreSeen>& restores() const { return restores_; }
  std::vector<ProbeEvent> sources(int source) const;                         // collector source pulses
  const std::vector<ProbeEvent>& probe() const { return probe_events(); }
  bool fail_safe_seen() const { return fail_safe_seen_; }
  uint64_t fail_safe_cycle() const { return fail_safe_first_; }
  bool toggling_broken() const { return toggle_error_; }
  const ContractMonitor& contract(int core_index) const { return contract_[core_index]; }
  const ResponseMonitor& responses() const { return responses_; }
  uint64_t voted_writes_released() const { return writes_released_; }
  uint8_t fail_safe() const;
  bool irq_fault() const;
  bool reset_request() const;
  bool dut_core_reset_released() const;   // any cN_rst_n_o high
  uint64_t resets_seen(int core_index) const { return core_resets_[core_index]; }
  uint64_t reset_release_cycle() const { return reset_release_; }
  const std::vector<std::string>& reset_errors() const { return reset_errors_; }
  struct CapturedRead {
    uint64_t setup_cycle;
    uint32_t data;
    bool slverr;
  };
  const std::vector<CapturedRead>& captured_reads() const { return captured_; }
  bool assertion_failed() const;

  // End-of-run checks against the Spike run and the port rules
  void check_run(TestResult& result, bool expect_complete = true);

 private:
  struct HeldChannel {
    bool valid = false;
    bool ready = false;
    uint64_t payload = 0;
  };
  struct ApbOp {
    bool write;
    uint16_t address;
    uint32_t data;
    bool capture = false;
  };
  struct RetireWrite {
    uint32_t pc;
    int occurrence;
    uint16_t address;
    uint32_t data;
    int seen;
  };
  struct Presented {
    CoreOutputs out;
    bool in_reset;
    bool awready, wready;
  };
  struct VotedWrite {
    uint64_t frame;
    uint32_t value;
    uint8_t shape;   // AW: size and length, W: strobes
  };

  void drive_inputs();
  void sample_outputs(CoreInputs in[3], SystemInputs& sys);
  void check_held(HeldChannel& channel, bool valid, bool ready, uint64_t payload, const std::string& name);
  bool upset_unrestored(int index) const;
  void monitor_protocol(const CoreInputs in[3], const SystemInputs& sys);
  void monitor_vote(const CoreInputs in[3]);
  void monitor_restore(const CoreInputs in[3]);
  void monitor_release(const SystemInputs& sys);
  void queue_setup();
  void tick();
  bool apb_wait();

  static uint32_t run_seed_;
  HarnessConfig config_;
  std::string load_error_;
  Trace trace_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vksl_triple_top> top_;
  std::unique_ptr<CoreStandIn> cores_[3];
  std::unique_ptr<SystemModel> system_;
  CoreOutputs driven_[3];

  uint64_t cycle_ = 0;
  bool hung_ = false;
  bool rst_n_ = false;
  uint64_t reset_at_ = 0;
  int reset_length_ = 0;
  uint64_t reset_release_ = 0;

  // APB
  int apb_phase_ = 0;
  ApbOp apb_op_{};
  uint32_t apb_rdata_ = 0;
  bool apb_slverr_ = false;
  uint64_t apb_setup_cycle_ = 0;
  std::deque<ApbOp> apb_queue_;
  std::vector<RetireWrite> retire_writes_;
  std::vector<CapturedRead> captured_;

  // Monitors
  std::deque<Presented> history_[3];
  std::vector<VoteFrame> frames_;
  std::vector<RestoreSeen> restores_;
  bool halt_req_last_ = false;
  bool core_rst_last_[3] = {false, false, false};
  uint64_t core_resets_[3] = {0, 0, 0};
  uint8_t last_fail_safe_ = 0;
  bool fail_safe_seen_ = false;
  uint64_t fail_safe_first_ = 0;
  uint64_t fail_safe_cycles_ = 0;
  bool toggle_error_ = false;
  int reset_cycles_ = 0;
  std::vector<std::string> reset_errors_;
  std::vector<std::string> drain_errors_;
  std::vector<std::string> protocol_errors_;
  std::vector<std::string> tolerated_[3];
  HeldChannel held_[3][4];
  HeldChannel held_system_[4];
  ResponseMonitor responses_;
  ContractMonitor contract_[3] = {ContractMonitor(0), ContractMonitor(1), ContractMonitor(2)};
  uint64_t last_core_reset_[3] = {0, 0, 0};
  bool halt_ack_drop_expected_[3] = {false, false, false};

  // Writes taken from the vote, in order, until the system port takes them
  std::deque<VotedWrite> voted_aw_, voted_w_;
  uint64_t writes_released_ = 0;
  std::vector<std::string> release_errors_;
};

// ----------------------------------------------------------------------------
// Test list
// ----------------------------------------------------------------------------
struct TripleTestCase {
  const char* name;
  std::function<void(const std::string& program_dir, TestResult& result)> body;
};

const std::vector<TripleTestCase>& triple_tests();
const std::vector<TripleTestCase>& triple_port_tests();
const std::vector<TripleTestCase>& triple_error_tests();
const std::vector<TripleTestCase>& triple_config_tests();
const std::vector<TripleTestCase>& triple_majority_tests();
const std::vector<TripleTestCase>& triple_escalate_tests();
const std::vector<TripleTestCase>& triple_resume_tests();
