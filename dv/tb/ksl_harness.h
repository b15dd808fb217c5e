// ============================================================================
// ksl_harness.h : Verilator testbench around ksl_dual_top
// ============================================================================
#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "ksl_core.h"
#include "ksl_response_monitor.h"
#include "ksl_system.h"
#include "ksl_trace.h"

class Vksl_dual_top;
class VerilatedContext;

// ----------------------------------------------------------------------------
// Register map used by the testbench
// ----------------------------------------------------------------------------
namespace ksl_reg {
constexpr uint16_t ID = 0x000, BUILD = 0x004, KEY = 0x008, LOCK = 0x00C, CTRL = 0x010, RB_WINDOW = 0x014;
constexpr uint16_t DRAIN_TMO = 0x018, HALT_TMO = 0x01C, RESTORE_TMO = 0x034, WIN_BASE0 = 0x040, WIN_MASK0 = 0x044;
constexpr uint16_t SW_CMD = 0x060, INJ_CMP = 0x064, INJ_ECC = 0x068, MM_STATUS = 0x070, RB_STATUS = 0x074;
constexpr uint16_t OCC_STATUS = 0x078, ECC_STATUS = 0x07C;
constexpr uint16_t FF_SOURCE = 0x080, FF_INFO = 0x084, FAULT_STATUS = 0x088, FAULT_CLEAR = 0x08C, SRC_INT = 0x090;
constexpr uint16_t REACT_INT0 = 0x100;
constexpr uint32_t KEY_FIRST = 0x4B534C55u, KEY_SECOND = 0xB4ACB3AAu;
constexpr uint32_t ID_VALUE = 0x4B534C10u;
}  // namespace ksl_reg

// ----------------------------------------------------------------------------
// Settings of one run
// ----------------------------------------------------------------------------
struct HarnessConfig {
  std::string program_dir;           // folder with NAME.elf, NAME.sym and NAME.log
  std::string program;
  uint32_t    seed = 1;              // Verilator random reset and model seeds
  CoreConfig  core;
  SystemConfig system;
  uint64_t    watchdog = 200000;     // cycles before a run counts as hung
  int         drain_cycles = 400;    // cycles run after the HTIF write
  bool        set_window = true;     // window 0 over the program RAM after reset
  std::vector<std::pair<uint16_t, uint32_t>> setup_writes;  // after unlock
  std::vector<uint32_t> answered_inside;   // pcs of accesses that the subsystem answers without the system
  std::vector<uint32_t> errored_reads;     // pcs of device reads that the system answers with an error, Spike not
  bool        poll_occupancy = false;  // OCC_STATUS read whenever APB is idle, highest values kept
  int         poll_parity = -1;        // with poll_occupancy, reads set up only in cycles of this parity (0, 1)
  bool        park_cores = false;      // stand-ins held in reset, core ports driven by drive_override alone
  std::vector<std::string> plusargs;   // design plusargs, such as those of the test-only faults in dv/faults
  // Contract breaks that a test plants on purpose (text of the contract check's message). They must be
  // flagged, and are then reported as notes.
  std::vector<std::string> planted_breaks;
#ifdef KSL_SPLIT_LOCK
  bool        split_strap = false;     // split_lock_i from the start, sampled in reset
  std::string program1;                // core 1's own program in split mode (empty: program)
  SystemConfig system1;                // memory behind m1_instr and m1_data, sharing the device of system
#endif
};

// The stream program with loads, stores and fetches back to back, every ready high and memory answering in
// one or two cycles
HarnessConfig stream_system(uint32_t seed);

struct MismatchEvent {
  uint64_t cycle;
  uint8_t  code;
};

struct RollbackEvent {
  uint64_t detect;                   // first cycle of rollback_busy
  uint64_t resume = 0;               // cycle of core 0's resume pulse
  uint8_t  code = 0;
};

// One test's verdict
struct TestResult {
  std::string name;
  std::vector<std::string> failures;
  std::vector<std::string> notes;
  void expect(bool condition, const std::string& what) {
    if (!condition) failures.push_back(what);
  }
  bool pass() const { return failures.empty(); }
};

// One response beat seen at a core's port
struct ResponseBeat {
  uint64_t cycle;
  uint8_t  id, resp;
  uint32_t data;
  bool     last;
};

// Single-beat read answered once, with its ID, OKAY and the word
inline void expect_read_answer(TestResult& part, const std::string& name, const std::vector<ResponseBeat>& beats,
                               uint8_t id, uint32_t word) {
  part.expect(beats.size() == 1, name + "got " + std::to_string(beats.size()) + " data read beats, expected 1");
  if (beats.size() == 1)
    part.expect(beats[0].id == id && beats[0].resp == 0 && beats[0].last && beats[0].data == word,
                name + "data read answered with the wrong ID, response or data");
}

// Fetch burst from the reset pc answered beat by beat from the image
inline void expect_fetch_answer(TestResult& part, const std::string& name, const std::vector<ResponseBeat>& beats,
                                uint8_t id, size_t count, const std::vector<uint8_t>& image) {
  part.expect(beats.size() == count,
              name + "got " + std::to_string(beats.size()) + " fetch beats, expected " + std::to_string(count));
  for (size_t beat = 0; beat < beats.size() && beat < count; beat++) {
    uint32_t word = ksl::read_image_word(image, ksl::RESET_PC + 4u * static_cast<uint32_t>(beat));
    part.expect(beats[beat].id == id && beats[beat].resp == 0 && beats[beat].data == word &&
                    beats[beat].last == (beat + 1 == count),
                name + "fetch beat " + std::to_string(beat) + " has the wrong ID, response, data or RLAST");
  }
}

// ----------------------------------------------------------------------------
// Requests driven in place of a stand-in
// ----------------------------------------------------------------------------
// Attributes as the stand-ins present them: one-word INCR, normal non-cacheable bufferable, fetches marked as
// instruction accesses
constexpr uint8_t DRIVEN_SIZE = 2, DRIVEN_BURST = 1, DRIVEN_CACHE = 2, DRIVEN_FETCH_PROT = 4;

// No request, every response ready high
inline void clear_requests(CoreOutputs& out) {
  out = CoreOutputs();
  out.rready = out.irready = out.bready = true;
}

inline void request_read(CoreOutputs& out, uint8_t id, uint32_t address, uint8_t cache = DRIVEN_CACHE) {
  out.arvalid = true;
  out.arid = id;
  out.araddr = address;
  out.arsize = DRIVEN_SIZE;
  out.arburst = DRIVEN_BURST;
  out.arcache = cache;
}

inline void request_write_address(CoreOutputs& out, uint8_t id, uint32_t address, uint8_t cache = DRIVEN_CACHE) {
  out.awvalid = true;
  out.awid = id;
  out.awaddr = address;
  out.awsize = DRIVEN_SIZE;
  out.awburst = DRIVEN_BURST;
  out.awcache = cache;
}

inline void request_write_data(CoreOutputs& out, uint32_t data) {
  out.wvalid = out.wlast = true;
  out.wdata = data;
  out.wstrb = 0xF;
}

inline void request_fetch(CoreOutputs& out, uint8_t id, uint32_t address, int beats) {
  out.iarvalid = true;
  out.iarid = id;
  out.iaraddr = address;
  out.iarlen = static_cast<uint8_t>(beats - 1);
  out.iarsize = DRIVEN_SIZE;
  out.iarburst = DRIVEN_BURST;
  out.iarcache = DRIVEN_CACHE;
  out.iarprot = DRIVEN_FETCH_PROT;
}

// ----------------------------------------------------------------------------
// Harness
// ----------------------------------------------------------------------------
class KslHarness {
 public:
  explicit KslHarness(const HarnessConfig& config);
  ~KslHarness();

  // Run-wide seed (+verilator+seed+N) mixed into the random start state of every design instance
  static void set_run_seed(uint32_t seed) { run_seed_ = seed; }

  bool loaded() const { return load_error_.empty(); }
  const std::string& load_error() const { return load_error_; }

  // Running
  void reset(int cycles = 8);                 // rst_n low, then the window setup over APB
  void step(uint64_t cycles = 1);
  uint64_t run();                             // to the end of the program, the watchdog or a fatal error
  bool program_done() const;                  // HTIF write seen and drain time spent
  bool hung() const { return hung_; }
  void schedule_reset(uint64_t at_cycle, int length);  // rst_n pulse in mid-run
  void reload_memory();                       // image and devices back to the start

  // Stimulus
  void arm_upset(const Upset& upset);
  bool apb_write(uint16_t address, uint32_t data);           // false on PSLVERR
  bool apb_read(uint16_t address, uint32_t& data);           // false on PSLVERR
  void apb_write_at_retire(uint32_t pc, int occurrence, uint16_t address, uint32_t data);
  void unlock();
  bool apb_idle() const { return apb_queue_.empty() && apb_phase_ == 0; }
  void queue_read(uint16_t address) { apb_queue_.push_back({false, address, 0, true}); }  // result in captured_reads
  void queue_write(uint16_t address, uint32_t data) { apb_queue_.push_back({true, address, data}); }
  // Read that starts while rst_n is low and waits for PREADY, result in captured_reads
  void queue_read_across_reset(uint16_t address) { apb_queue_.push_front({false, address, 0, true, false, true}); }
  void park_cores(bool on) { config_.park_cores = on; }
  // A parked copy counts as in its reset for the contract check, unless the test drives its ports itself
  void check_parked_ports(bool on) { check_parked_ = on; }
  void set_extra_irq(uint64_t lines) { extra_irq_ = lines; }
  void set_extra_nmi(bool high) { extra_nmi_ = high; }
  void set_alarm_pins(const uint32_t pins[4]) { for (int word = 0; word < 4; word++) alarm_pins_[word] = pins[word]; }
  void answer_inside(uint32_t pc) { config_.answered_inside.push_back(pc); }
  std::function<void(KslHarness&)> on_cycle;                 // after every clock edge
  std::function<void(KslHarness&, int, CoreOutputs&)> drive_override;   // core outputs before they are driven
  std::function<void(KslHarness&, const CoreInputs*)> on_inputs;       // design outputs of this cycle, before the edge

  // Observation
  uint64_t cycle() const { return cycle_; }
  Vksl_dual_top* dut() { return top_.get(); }
  CoreStandIn& core(int index) { return *cores_[index]; }
  const CoreStandIn& core(int index) const { return *cores_[index]; }
  SystemModel& system() { return *system_; }
  const Trace& trace() const { return trace_; }
  const HarnessConfig& config() const { return config_; }
  const std::vector<MismatchEvent>& mismatches() const { return mismatches_; }
  const std::vector<RollbackEvent>& rollbacks() const { return rollbacks_; }  // one per rollback_busy period
  const std::vector<uint8_t>& fail_safe_history() const { return fail_safe_history_; }
  uint8_t fail_safe() const;
  bool irq_fault() const;
  bool reset_request() const;
  bool fail_safe_seen() const { return fail_safe_seen_; }
  bool toggling_broken() const { return toggle_error_; }
  uint64_t resets_seen(int core_index) const { return core_resets_[core_index]; }
  int max_hold_occupancy() const { return max_hold_; }   // OCC_STATUS[2:0], with poll_occupancy
  int max_log_occupancy() const { return max_log_; }     // OCC_STATUS[11:8]
  uint64_t occupancy_reads() const { return occupancy_reads_; }
  struct OccupancySample {
    uint64_t cycle;   // access phase
    uint32_t value;   // OCC_STATUS
  };
  const std::vector<OccupancySample>& occupancy_samples() const { return occupancy_samples_; }
  const ContractMonitor& contract(int core_index) const { return contract_[core_index]; }
  const ResponseMonitor& responses() const { return responses_; }
  const CoreOutputs& driven(int core_index) const { return driven_[core_index]; }   // after drive_override

  // APB reads made in the first cycle after a scheduled rst_n pulse (ID register)
  struct CapturedRead {
    uint64_t setup_cycle;
    uint32_t data;
    bool slverr;
  };
  const std::vector<CapturedRead>& captured_reads() const { return captured_; }
  uint64_t reset_release_cycle() const { return reset_release_; }
  const std::vector<std::string>& reset_errors() const { return reset_errors_; }   // ports busy with rst_n low

  // Measurements: detection latency of every upset and rollback time of every rollback
  struct Latency {
    uint64_t presented;   // cycle the trailing core presented the difference
    uint64_t detected;    // cycle of mismatch_valid
  };
  const std::vector<Latency>& latencies() const { return latencies_; }

#ifdef KSL_SPLIT_LOCK
  // Split-lock configuration
  void set_split_strap(bool split) { strap_ = split; }
  bool split_strap() const { return strap_; }
  bool split_mode() const { return split_sampled_; }       // strap of the last cycle of reset
  SystemModel& system1() { return *system1_; }
  const Trace& trace1() const { return trace1_; }
  const std::vector<std::string>& m1_idle_errors() const { return m1_idle_errors_; }
#endif

  // Standard end-of-run checks against the Spike run
  void check_run(TestResult& result, bool expect_complete = true);
  void check_timing(TestResult& result);
  void report_measurements(const std::string& test) const;

 private:
  // A valid that is not yet accepted must stay high with the same payload
  struct HeldChannel {
    bool valid = false;
    bool ready = false;
    uint64_t payload = 0;
  };
  void check_held(HeldChannel& channel, bool valid, bool ready, uint64_t payload, const char* name);
  void monitor_protocol(const CoreInputs in[2], const SystemInputs& sys);

  void drive_inputs();
  void sample_outputs(CoreInputs in[2], SystemInputs& system_in);
  void tick();
  bool apb_wait();
#ifdef KSL_SPLIT_LOCK
  void drive_split();
  void sample_split(SystemInputs& system_in);
  void monitor_split(const SystemInputs& system_in);
  void check_split(TestResult& result, bool expect_complete);
  void follow_mode();
#endif

  static uint32_t run_seed_;
  HarnessConfig config_;
  std::string load_error_;
  Trace trace_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vksl_dual_top> top_;
  std::unique_ptr<CoreStandIn> cores_[2];
  std::unique_ptr<SystemModel> system_;

  uint64_t cycle_ = 0;
  bool hung_ = false;
  bool rst_n_ = false;
  uint64_t reset_at_ = 0;
  int reset_length_ = 0;
  uint64_t done_at_ = 0;
  uint64_t extra_irq_ = 0;
  bool extra_nmi_ = false;
  uint32_t alarm_pins_[4] = {0, 0, 0, 0};

  // APB driver
  struct ApbOp {
    bool write;
    uint16_t address;
    uint32_t data;
    bool capture = false;
    bool occupancy = false;
    bool across_reset = false;
  };
  void queue_setup();
  int apb_phase_ = 0;   // 0 idle, 1 setup, 2 access
  ApbOp apb_op_{};
  uint32_t apb_rdata_ = 0;
  bool apb_slverr_ = false;
  struct RetireWrite {
    uint32_t pc;
    int occurrence;
    uint16_t address;
    uint32_t data;
    int seen;
  };
  std::vector<RetireWrite> retire_writes_;
  std::deque<ApbOp> apb_queue_;
  std::vector<CapturedRead> captured_;
  uint64_t apb_setup_cycle_ = 0;
  uint64_t reset_release_ = 0;

  // Monitors
  std::vector<MismatchEvent> mismatches_;
  std::vector<RollbackEvent> rollbacks_;
  std::vector<Latency> latencies_;
  std::vector<uint8_t> fail_safe_history_;
  uint8_t last_fail_safe_ = 0;
  bool fail_safe_seen_ = false;
  bool toggle_error_ = false;
  bool busy_last_ = false;
  bool core_rst_last_[2] = {false, false};
  uint64_t core_resets_[2] = {0, 0};
  uint64_t upset_presented_seen_[2] = {0, 0};
  int reset_cycles_ = 0;
  uint64_t fail_safe_cycles_ = 0;
  bool trace_cycles_ = false;   // KSL_TRACE set: per-cycle log of core 0 and m_data
  std::vector<std::string> reset_errors_;
  std::vector<std::string> drain_errors_;
  std::vector<std::string> protocol_errors_;
  HeldChannel held_[2][4];          // stand-in fetch AR, AW, W, data AR
  HeldChannel held_system_[4];      // design m_instr AR, m_data AW, W, AR
  ResponseMonitor responses_;
  CoreOutputs driven_[2];
  bool check_parked_ = false;
  ContractMonitor contract_[2] = {ContractMonitor(0), ContractMonitor(1)};
  bool upset_open_[2] = {false, false};        // upset presented and no restore since
  uint64_t upset_stamp_[2] = {0, 0};
  int max_hold_ = 0;
  int max_log_ = 0;
  uint64_t occupancy_reads_ = 0;
  std::vector<OccupancySample> occupancy_samples_;
#ifdef KSL_SPLIT_LOCK
  Trace trace1_;
  std::unique_ptr<SystemModel> system1_;
  bool strap_ = false;
  bool split_sampled_ = false;
  bool core1_split_ = false;        // trace that core 1's stand-in replays
  HeldChannel held_m1_[4];          // m1_instr AR, m1_data AW, W, AR
  std::vector<std::string> m1_idle_errors_;
  std::vector<std::string> core1_before_;   // errors of core 1's stand-in before a change of mode replaced it
#endif
};

// ----------------------------------------------------------------------------
// Test list
// ----------------------------------------------------------------------------
struct TestCase {
  const char* name;
  std::function<void(const std::string& program_dir, TestResult& result)> body;
};

const std::vector<TestCase>& top_tests();
