// =============================================================================
// ksl_ref_model.h : transaction-level reference model of the dual build
// =============================================================================
#ifndef KSL_REF_MODEL_H
#define KSL_REF_MODEL_H

#include <cstdint>
#include <map>
#include <ostream>
#include <set>
#include <string>
#include <vector>

namespace ksl_model {

// -----------------------------------------------------------------------------
// Constants from the register map and the interface
// -----------------------------------------------------------------------------
constexpr uint32_t kIdValue        = 0x4B534C10u;
constexpr uint32_t kBuildDual      = 0x00000221u;
constexpr uint32_t kBuildSplit     = 0x00001221u;
constexpr uint32_t kKeyFirst       = 0x4B534C55u;
constexpr uint32_t kKeySecond      = 0xB4ACB3AAu;
constexpr uint32_t kWatchdogKey    = 0x5AFEC0DEu;
constexpr uint32_t kInsnWfi        = 0x10500073u;
constexpr uint32_t kInsnMret       = 0x30200073u;
constexpr uint8_t  kCauseHalt      = 0x3F;
constexpr uint8_t  kCauseNmi       = 0xFF;
constexpr uint8_t  kCauseLoadFault = 0x05;
constexpr int      kWindowCount    = 4;
constexpr int      kFieldCount     = 45;
constexpr int      kRollbackBudget = 200;

enum Register : uint16_t {
    kRegId          = 0x000,
    kRegBuild       = 0x004,
    kRegKey         = 0x008,
    kRegLock        = 0x00C,
    kRegCtrl        = 0x010,
    kRegRbWindow    = 0x014,
    kRegDrainTmo    = 0x018,
    kRegHaltTmo     = 0x01C,
    kRegScrubRate   = 0x020,
    kRegSelftestCfg = 0x024,
    kRegWdgOpen     = 0x028,
    kRegWdgClose    = 0x02C,
    kRegWdgService  = 0x030,
    kRegRestoreTmo  = 0x034,
    kRegHbPeriod    = 0x038,
    kRegWinBase0    = 0x040,
    kRegSwCmd       = 0x060,
    kRegInjCmp      = 0x064,
    kRegInjEcc      = 0x068,
    kRegInjCfg      = 0x06C,
    kRegMmStatus    = 0x070,
    kRegRbStatus    = 0x074,
    kRegOccStatus   = 0x078,
    kRegEccStatus   = 0x07C,
    kRegFfSource    = 0x080,
    kRegFfInfo      = 0x084,
    kRegFaultStatus = 0x088,
    kRegFaultClear  = 0x08C,
    kRegSrcInt      = 0x090,
    kRegSrcExt0     = 0x0A0,
    kRegModeStatus  = 0x0B8,
    kRegReactInt0   = 0x100,
    kRegReactExt0   = 0x140,
};

// P2 registers by index, as INJ_CFG and the integrity source name them
constexpr int kP2Count = 38;
int      p2_index(uint16_t address);   // -1 for any other address
uint16_t p2_address(int index);        // 0 for an index of kP2Count or more

enum Source : int {
    kSrcMismatch   = 0,
    kSrcEscalation = 1,
    kSrcDeparture  = 2,
    kSrcEccCe      = 3,
    kSrcEccUe      = 4,
    kSrcWqOverflow = 5,
    kSrcCsrUnshad  = 6,
    kSrcWriteError = 7,
    kSrcProtocol   = 8,
    kSrcCfgInteg   = 9,
    kSrcDrainTmo   = 10,
    kSrcHaltTmo    = 11,
    kSrcWatchdog   = 12,
    kSrcDeadLink   = 13,
    kSrcSelftest   = 14,
    kSrcSwAlarm    = 15,
    kSrcMode       = 21,
    kSrcReservedFirst = 21,
    kSrcInternal   = 32,
    kSrcCount      = 160,
};

// Escalation causes of source 1, in bits [3:0] of its information word
enum EscalationCause : uint32_t {
    kEscalateWindow      = 1,
    kEscalateRestoreUe   = 2,
    kEscalateDrainTmo    = 3,
    kEscalateDeparture   = 4,
    kEscalateRestoreTmo  = 5,
    kEscalateRollbackOff = 6,
};

// Source 1 information word: cause and the rollback count
uint32_t escalation_info(uint32_t cause, unsigned rollbacks);

// Bits of a source's information word that FF_INFO keeps, from the source
// table. The other bits read 0, and an external source's word is 0.
uint32_t info_mask(int source);
inline uint32_t info_word(int source, uint32_t raw) { return raw & info_mask(source); }

enum Reaction : int {
    kReactDisabled = 0,
    kReactIrq      = 1,
    kReactNmi      = 2,
    kReactRollback = 3,
    kReactReset    = 4,
    kReactFailSafe = 5,
};

// Mismatch code of a compare field index (0..44)
uint8_t field_code(int field);
// Field index of a mismatch code, or -1
int code_field(uint8_t code);
std::string code_name(uint8_t code);
std::string source_name(int source);

// -----------------------------------------------------------------------------
// Configuration
// -----------------------------------------------------------------------------
struct Window {
    uint32_t base   = 0;
    uint32_t mask   = 0;
    bool     enable = false;
};

struct Config {
    // Split-lock configuration, and the mode that the strap chose at reset
    bool     split_build   = false;
    bool     split_mode    = false;
    uint32_t ctrl          = 0x00000003u;
    uint32_t rb_window     = 0x00100000u;
    uint32_t drain_timeout = 0x00000100u;
    uint32_t halt_timeout  = 0x00000040u;
    uint32_t nmi_vector    = 0x00000100u;
    Window   windows[kWindowCount];
    uint32_t react_int[4]  = {0x11511553u, 0x11141551u, 0x00055153u, 0x00000000u};
    uint32_t react_ext[16] = {0x11111111u, 0x11111111u, 0x11111111u, 0x11111111u,
                              0x11111111u, 0x11111111u, 0x11111111u, 0x11111111u,
                              0x11111111u, 0x11111111u, 0x11111111u, 0x11111111u,
                              0x11111111u, 0x11111111u, 0x11111111u, 0x11111111u};

    bool is_normal(uint32_t addr) const;
    // Reaction that takes effect: in split mode a rollback is taken as a reset request
    int  reaction(int source) const;
    int  stored_reaction(int source) const;
    void set_reaction(int source, int code);
    // Value that REACT_INTk reads after a write: bit 3 of every nibble and the
    // nibbles of the reserved sources are not stored
    static uint32_t react_int_stored(int k, uint32_t value, bool split_build = false);
    // In split mode the rollback sequencer never starts
    bool rollback_enabled() const { return (ctrl & 1u) != 0 && !split_mode; }

    // Split-lock configuration with its reset reactions, in either mode
    static Config split_lock(bool split);
    uint32_t build_value() const { return split_build ? kBuildSplit : kBuildDual; }
    // MODE_STATUS after count mode register differences
    uint32_t mode_status(unsigned count) const;
    // APB writes that the mode refuses with PSLVERR: SW_CMD bit 0 and INJ_CMP in split mode
    bool apb_refused(uint16_t address, uint32_t data) const;
    // P2 register writes (address, value) that set this configuration over APB
    std::vector<std::pair<uint16_t, uint32_t>> apb_writes() const;
};

// Shadowed CSR table, in index order
bool csr_shadowed(uint16_t csr);

// -----------------------------------------------------------------------------
// Architectural execution from a Spike commit log
// -----------------------------------------------------------------------------
enum class MemKind : uint8_t { kNone, kLoad, kStore };

struct Retired {
    uint64_t line        = 0;
    uint32_t pc          = 0;
    uint32_t insn        = 0;
    int      length      = 4;
    int      rd          = 0;
    uint32_t rd_data     = 0;
    bool     rd_logged   = false;
    MemKind  mem         = MemKind::kNone;
    uint32_t mem_addr    = 0;
    uint32_t mem_data    = 0;
    int      mem_size    = 0;
    bool     mem_signed  = false;
    std::vector<std::pair<uint16_t, uint32_t>> csr_writes;
    // Exception or interrupt entry: the record did not retire as an instruction
    bool     trap        = false;
    uint8_t  cause       = 0;
    uint32_t tval        = 0;
};

struct Trace {
    std::vector<Retired> records;
    std::string          source;
};

// Reads a log written with --log-commits, with or without -l. Records before
// the first one at start_pc (the boot ROM) are skipped.
bool parse_spike_log(const std::string& path, uint32_t start_pc, Trace& trace, std::string& error);

// Decodes load or store width from the instruction word
bool decode_memory(uint32_t insn, MemKind& kind, int& size, bool& is_signed);
// CSR address written by an explicit CSR instruction, or -1
int  decode_csr_write(uint32_t insn);

// -----------------------------------------------------------------------------
// Memory image
// -----------------------------------------------------------------------------
class MemoryImage {
public:
    void     write(uint32_t addr, uint8_t value);
    uint8_t  read(uint32_t addr) const;
    void     write_bytes(uint32_t addr, const uint8_t* data, size_t length);
    void     write_lanes(uint32_t addr_aligned, uint32_t data, uint8_t strobe);
    uint32_t read_word(uint32_t addr_aligned) const;
    void     clear() { pages_.clear(); }
    // Byte addresses that differ between the images inside [low, high)
    std::vector<uint32_t> diff(const MemoryImage& other, uint32_t low, uint32_t high,
                               const std::set<uint32_t>& ignore, size_t limit) const;
    const std::map<uint32_t, std::vector<uint8_t>>& pages() const { return pages_; }

private:
    std::map<uint32_t, std::vector<uint8_t>> pages_;
};

struct ElfImage {
    uint32_t                        entry = 0;
    MemoryImage                     memory;
    std::map<std::string, uint32_t> symbols;
};

bool load_elf(const std::string& path, ElfImage& image, std::string& error);

// -----------------------------------------------------------------------------
// Predicted system-side traffic
// -----------------------------------------------------------------------------
// One system-side write (any region) or device read, in program order. Data
// and strobe are on the 32-bit lanes of the address.
struct Access {
    bool     write      = false;
    bool     device     = false;
    uint32_t addr       = 0;
    int      size       = 0;
    uint8_t  strobe     = 0;
    uint32_t data       = 0;
    uint8_t  data_mask  = 0;  // bytes of a read's data that the log fixes
    bool     error      = false;
    bool     updates_memory = false;  // a normal write whose data reaches memory
    uint8_t  sequence   = 0;
    size_t   record     = 0;
};

std::string describe(const Access& access);

// -----------------------------------------------------------------------------
// Fault plan and collector expectation
// -----------------------------------------------------------------------------
enum class Tri : uint8_t { kNo, kYes, kEither };
const char* tri_name(Tri value);

struct FaultEvent {
    enum class Kind : uint8_t {
        kUpset,            // stand-in bit flip; changed_output and first_code from the testbench compare
        kInjectCompare,    // INJ_CMP of one field
        kSoftwareRollback, // SW_CMD[0]
        kSoftwareAlarm,    // SW_CMD[2]
        kWriteError,       // error response to a released write
        kConfigFlip,       // INJ_CFG
        kEccSingle,        // INJ_ECC one bit
        kEccDouble,        // INJ_ECC two bits
        kDeparture,        // re-execution made to differ from the I/O log
        kSystemReset,      // rst_n asserted
        kProtocol,         // request answered locally as a protocol violation; info is its address
        kModeUpset,        // one mode register flipped; info holds the three registers after the flip
    };
    Kind     kind           = Kind::kUpset;
    uint64_t cycle          = 0;
    bool     changed_output = true;
    uint8_t  first_code     = 0;
    uint32_t info           = 0;
    std::string note;
};

// Identity of a first fault that the collector may legally show
struct FirstFault {
    int      source = 0;
    uint32_t info   = 0;
    bool     info_known = true;
    bool operator<(const FirstFault& other) const {
        return source != other.source ? source < other.source : info < other.info;
    }
};

struct CollectorExpect {
    uint32_t            sticky_must   = 0;   // SRC_INT bits that must be set
    uint32_t            sticky_may    = 0;   // bits that may be set
    std::set<FirstFault> first_fault;        // empty: FF_SOURCE valid must be 0
    Tri                 multiple      = Tri::kNo;
    Tri                 fail_safe     = Tri::kNo;
    Tri                 reset_request = Tri::kNo;
    Tri                 irq_fault     = Tri::kNo;
    unsigned            rollbacks_min = 0;
    unsigned            rollbacks_max = 0;
    unsigned            mismatch_min  = 0;
    unsigned            mismatch_max  = 0;
    // MODE_STATUS, checked when the readback has it
    bool                mode_known    = false;
    uint32_t            mode_status   = 0;
    bool                mismatch_code_known = false;
    uint8_t             mismatch_code = 0;
    // Source 1 information word, when the escalation and its word are certain
    bool                escalation_known = false;
    uint32_t            escalation_word  = 0;
    // Traffic is complete when no fault stops the program
    bool                traffic_complete = true;
};

// -----------------------------------------------------------------------------
// Collector state, one event at a time
// -----------------------------------------------------------------------------
// Every source sets its sticky bit. An enabled one (code 1 to 7) acts: it takes
// its reaction and is a fault for the first-fault register. Internal sources act
// every time they fire, external ones only when their sticky bit rises. Alarm
// packets and level reports are both fire() of source 32 plus the leaf.
struct SourceFire {
    int      source = 0;
    uint32_t info   = 0;
};

class CollectorModel {
public:
    explicit CollectorModel(const Config& config) : config_(config) {}

    // Sources firing in one cycle; returns those that acted, lowest first
    std::vector<int> fire(std::vector<SourceFire> fired);
    void write_one_to_clear(int word, uint32_t ones);   // word 0 SRC_INT, 1 to 4 SRC_EXT0 to SRC_EXT3
    void fault_clear(uint32_t bits);                     // FAULT_CLEAR
    void set_reaction(int source, int code) { config_.set_reaction(source, code); }

    bool     sticky(int source) const { return (sticky_[source / 32] >> (source % 32)) & 1u; }
    uint32_t sticky_word(int word) const { return sticky_[word]; }
    bool     irq_fault() const;
    const Config& config() const { return config_; }

    bool     ff_valid      = false;
    int      ff_source     = 0;
    uint32_t ff_info       = 0;
    bool     multiple      = false;
    bool     reset_request = false;
    bool     fail_safe     = false;
    unsigned nmi_requests      = 0;
    unsigned rollback_requests = 0;

private:
    Config   config_;
    uint32_t sticky_[5] = {};
};

// -----------------------------------------------------------------------------
// Prediction
// -----------------------------------------------------------------------------
struct DeviceErrorRule {
    uint32_t low  = 0;   // [low, high) answers with an error
    uint32_t high = 0;
    bool     read = true;
    bool     write = false;
    bool     write_applies = false;  // memory still takes the data
};

struct Prediction {
    MemoryImage             memory;        // initial image plus every normal store
    std::vector<Access>     traffic;       // writes and device reads in program order
    std::vector<uint32_t>   unshadowed_csr;
    unsigned                loads_faulted = 0;
    // Loads into x0 at an error address that retire without a trap, because
    // they may retire before their answer
    unsigned                errors_dropped = 0;
    uint32_t                committed_memory = 0;
    CollectorExpect         collector;
    std::vector<std::string> notes;
};

class RefModel {
public:
    explicit RefModel(const Config& config) : config_(config) {}

    void set_initial_memory(const MemoryImage& image) { initial_ = image; }
    void add_error_rule(const DeviceErrorRule& rule) { error_rules_.push_back(rule); }
    // Load access faults at these pcs are taken by the core before the
    // access, so they make no request and are no memory instruction
    void add_fault_before_access(uint32_t pc) { faults_before_access_.insert(pc); }
    // Loads at these pcs are answered with an error inside the subsystem, so
    // they reach no system port but count as memory instructions
    void add_answered_inside(uint32_t pc) { answered_inside_.insert(pc); }

    // Architectural prediction: memory image and ordered traffic
    bool predict(const Trace& trace, Prediction& prediction, std::string& error) const;

    // Collector prediction from a fault plan and what the trace raises
    void predict_collector(const std::vector<FaultEvent>& plan, Prediction& prediction) const;

    const Config& config() const { return config_; }
    bool address_errors(uint32_t addr, bool write) const;
    bool error_write_applies(uint32_t addr) const;

private:
    Config                       config_;
    MemoryImage                  initial_;
    std::vector<DeviceErrorRule> error_rules_;
    std::set<uint32_t>           faults_before_access_;
    std::set<uint32_t>           answered_inside_;
};

} // namespace ksl_model

#endif
