// ============================================================================
// ksl_trace.h : Spike commit log, program image and symbols
// ============================================================================
#pragma once

#include <cstdint>
#include <map>
#include <string>
#include <vector>

// ----------------------------------------------------------------------------
// Constants of the core contract
// ----------------------------------------------------------------------------
namespace ksl {

constexpr uint32_t RESET_PC      = 0x80000000u;
constexpr uint32_t RAM_BASE      = 0x80000000u;
constexpr uint32_t RAM_SIZE      = 0x00010000u;
constexpr uint32_t NMI_VECTOR    = 0x80000100u;
constexpr uint32_t INSN_WFI      = 0x10500073u;
constexpr uint32_t INSN_MRET     = 0x30200073u;
constexpr uint8_t  CAUSE_HALT    = 0x3F;
constexpr uint8_t  CAUSE_NMI     = 0xFF;
constexpr uint8_t  CAUSE_LOAD_ACCESS = 5;
constexpr uint32_t MSTATUS_MASK  = 0x00001888u;  // MIE, MPIE, MPP

constexpr int      SHADOW_CSRS   = 9;
constexpr uint16_t SHADOW_CSR_ADDR[SHADOW_CSRS] = {0x300, 0x304, 0x305, 0x340, 0x341, 0x342, 0x343, 0x7C0, 0x7C1};
enum ShadowCsr { CSR_MSTATUS, CSR_MIE, CSR_MTVEC, CSR_MSCRATCH, CSR_MEPC, CSR_MCAUSE, CSR_MTVAL, CSR_MIRQEN0, CSR_MIRQEN1 };

int shadow_csr_index(uint16_t address);
uint8_t interrupt_cause(int line);

}  // namespace ksl

// ----------------------------------------------------------------------------
// One retire record of the reference run
// ----------------------------------------------------------------------------
struct TraceEntry {
  enum Kind { INSN, EXCEPTION, INTERRUPT, NMI };
  enum Access { NONE, LOAD, STORE };

  Kind     kind       = INSN;
  uint32_t pc         = 0;
  uint32_t insn       = 0;
  uint8_t  length     = 4;
  uint8_t  cause      = 0;
  uint32_t tval       = 0;
  int      line       = -1;      // interrupt line
  uint8_t  rd         = 0;
  uint32_t rd_value   = 0;
  bool     csr_we     = false;   // the record's CSR field
  uint16_t csr_addr   = 0;
  uint32_t csr_value  = 0;
  Access   access     = NONE;
  uint32_t address    = 0;
  uint32_t store_data = 0;
  uint8_t  size       = 0;       // bytes
  bool     load_signed = false;
  bool     device     = false;
  bool     fence_i    = false;
  bool     wfi        = false;
  bool     mret       = false;

  // Shadowed CSR writes seen by Spike, including the implicit ones of mret
  std::vector<std::pair<uint16_t, uint32_t>> csr_writes;

  bool requests_data() const { return access != NONE; }
};

// Architectural state before an entry, restricted to what the shadow holds
struct ArchState {
  uint32_t pc          = 0;
  uint32_t x[32]       = {};
  uint32_t csr[ksl::SHADOW_CSRS] = {};
  uint32_t defined_x   = 0;
  uint32_t defined_csr = 0;
};

struct DeviceAccess {
  bool     write   = false;
  uint32_t address = 0;
  uint32_t data    = 0;
  bool     error   = false;
  uint64_t cycle   = 0;
  bool     fetch   = false;
  uint32_t pc      = 0;        // instruction of the access, in the Spike run only
  bool     data_known = true;   // false for a read into x0, whose value Spike does not log
};

// ----------------------------------------------------------------------------
// Reference trace
// ----------------------------------------------------------------------------
class Trace {
 public:
  bool load(const std::string& directory, const std::string& program, std::string& error);

  uint32_t symbol(const std::string& name) const;
  bool has_symbol(const std::string& name) const { return symbols_.count(name) != 0; }
  int find_pc(uint32_t pc, int occurrence = 0) const;

  // Memory as Spike left it, and the device traffic in program order
  std::vector<uint8_t> final_ram() const;
  std::vector<DeviceAccess> device_traffic() const;

  std::string name;
  std::vector<TraceEntry> entries;
  std::vector<ArchState> before;     // state before entry k (size entries+1)
  std::vector<uint8_t> image;        // initial RAM image
  uint32_t tohost = 0;
  int tohost_entry = -1;

 private:
  bool load_elf(const std::string& path, std::string& error);
  bool load_symbols(const std::string& path, std::string& error);
  bool load_log(const std::string& path, std::string& error);
  void decode_access(TraceEntry& entry) const;
  bool build_states(std::string& error);

  std::map<std::string, uint32_t> symbols_;
};

// Instruction helpers shared by the stand-ins
namespace ksl {
uint32_t source_registers(uint32_t insn);   // bit mask of x registers read
bool is_control_transfer(uint32_t insn);
uint32_t read_image_word(const std::vector<uint8_t>& image, uint32_t address);
}
