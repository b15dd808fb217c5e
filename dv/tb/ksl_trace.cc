// ============================================================================
// ksl_trace.cc : Spike commit log, program image and symbols
// ============================================================================
#include "ksl_trace.h"

#include <cstdio>
#include <cstring>
#include <fstream>
#include <sstream>

#include "ksl_devices.h"

namespace ksl {

int shadow_csr_index(uint16_t address) {
  for (int index = 0; index < SHADOW_CSRS; index++)
    if (SHADOW_CSR_ADDR[index] == address) return index;
  return -1;
}

uint8_t interrupt_cause(int line) { return static_cast<uint8_t>(0x80 | (16 + line)); }

uint32_t read_image_word(const std::vector<uint8_t>& image, uint32_t address) {
  uint32_t value = 0;
  for (int byte = 0; byte < 4; byte++) {
    uint32_t offset = address + byte - RAM_BASE;
    if (offset < image.size()) value |= static_cast<uint32_t>(image[offset]) << (8 * byte);
  }
  return value;
}

// ----------------------------------------------------------------------------
// Register use
// ----------------------------------------------------------------------------
uint32_t source_registers(uint32_t insn) {
  auto bit = [](uint32_t reg) { return reg ? (1u << reg) : 0u; };
  if ((insn & 3) != 3) {
    uint32_t quadrant = insn & 3;
    uint32_t funct3 = (insn >> 13) & 7;
    uint32_t rd_full = (insn >> 7) & 31;
    uint32_t rs2_full = (insn >> 2) & 31;
    uint32_t rs1_short = 8 + ((insn >> 7) & 7);
    uint32_t rs2_short = 8 + ((insn >> 2) & 7);
    if (quadrant == 0) {
      if (funct3 == 0) return bit(2);
      if (funct3 == 2) return bit(rs1_short);
      if (funct3 == 6) return bit(rs1_short) | bit(rs2_short);
      return 0;
    }
    if (quadrant == 1) {
      if (funct3 == 0 || funct3 == 1) return funct3 == 1 ? 0 : bit(rd_full);
      if (funct3 == 3 && rd_full == 2) return bit(2);
      if (funct3 == 4) {
        uint32_t op = (insn >> 10) & 3;
        return op == 3 ? bit(rs1_short) | bit(rs2_short) : bit(rs1_short);
      }
      if (funct3 == 6 || funct3 == 7) return bit(rs1_short);
      return 0;
    }
    if (funct3 == 0) return bit(rd_full);
    if (funct3 == 2) return bit(2);
    if (funct3 == 4) {
      if (rs2_full == 0) return bit(rd_full);
      return ((insn >> 12) & 1) ? bit(rd_full) | bit(rs2_full) : bit(rs2_full);
    }
    if (funct3 == 6) return bit(2) | bit(rs2_full);
    return 0;
  }
  uint32_t opcode = insn & 0x7F;
  uint32_t rs1 = (insn >> 15) & 31;
  uint32_t rs2 = (insn >> 20) & 31;
  switch (opcode) {
    case 0x37: case 0x17: case 0x6F: return 0;
    case 0x67: case 0x03: case 0x13: return bit(rs1);
    case 0x73: return ((insn >> 12) & 4) ? 0 : bit(rs1);
    case 0x23: case 0x63: case 0x33: return bit(rs1) | bit(rs2);
    default: return 0;
  }
}

bool is_control_transfer(uint32_t insn) {
  if ((insn & 3) != 3) {
    uint32_t quadrant = insn & 3;
    uint32_t funct3 = (insn >> 13) & 7;
    if (quadrant == 1) return funct3 == 1 || funct3 == 5 || funct3 == 6 || funct3 == 7;
    if (quadrant == 2 && funct3 == 4) return ((insn >> 2) & 31) == 0;
    return false;
  }
  uint32_t opcode = insn & 0x7F;
  return opcode == 0x63 || opcode == 0x67 || opcode == 0x6F;
}

}  // namespace ksl

// ----------------------------------------------------------------------------
// Files
// ----------------------------------------------------------------------------
bool Trace::load(const std::string& directory, const std::string& program, std::string& error) {
  name = program;
  std::string base = directory + "/" + program;
  if (!load_elf(base + ".elf", error)) return false;
  if (!load_symbols(base + ".sym", error)) return false;
  tohost = symbol("tohost");
  if (!load_log(base + ".log", error)) return false;
  return build_states(error);
}

bool Trace::load_elf(const std::string& path, std::string& error) {
  std::ifstream file(path, std::ios::binary);
  if (!file) {
    error = "cannot open " + path;
    return false;
  }
  std::vector<uint8_t> data((std::istreambuf_iterator<char>(file)), std::istreambuf_iterator<char>());
  if (data.size() < 52 || std::memcmp(data.data(), "\x7f" "ELF", 4) != 0 || data[4] != 1) {
    error = path + " is not a 32-bit ELF file";
    return false;
  }
  auto half = [&](size_t at) { return static_cast<uint32_t>(data[at] | (data[at + 1] << 8)); };
  auto word = [&](size_t at) { return half(at) | (half(at + 2) << 16); };
  uint32_t phoff = word(28);
  uint32_t phentsize = half(42);
  uint32_t phnum = half(44);
  image.assign(ksl::RAM_SIZE, 0);
  for (uint32_t index = 0; index < phnum; index++) {
    size_t header = phoff + index * phentsize;
    if (word(header) != 1) continue;
    uint32_t offset = word(header + 4);
    uint32_t paddr = word(header + 12);
    uint32_t filesz = word(header + 16);
    for (uint32_t byte = 0; byte < filesz; byte++) {
      uint32_t address = paddr + byte - ksl::RAM_BASE;
      if (address < image.size() && offset + byte < data.size()) image[address] = data[offset + byte];
    }
  }
  return true;
}

bool Trace::load_symbols(const std::string& path, std::string& error) {
  std::ifstream file(path);
  if (!file) {
    error = "cannot open " + path;
    return false;
  }
  std::string line;
  while (std::getline(file, line)) {
    std::istringstream fields(line);
    std::string value, type, label;
    if (fields >> value >> type >> label) symbols_[label] = static_cast<uint32_t>(std::stoul(value, nullptr, 16));
  }
  return true;
}

uint32_t Trace::symbol(const std::string& label) const {
  auto found = symbols_.find(label);
  return found == symbols_.end() ? 0 : found->second;
}

int Trace::find_pc(uint32_t pc, int occurrence) const {
  for (size_t index = 0; index < entries.size(); index++)
    if (entries[index].pc == pc && entries[index].kind == TraceEntry::INSN && occurrence-- == 0)
      return static_cast<int>(index);
  return -1;
}

// ----------------------------------------------------------------------------
// Log
// ----------------------------------------------------------------------------
static uint8_t exception_cause(const std::string& text) {
  static const std::pair<const char*, uint8_t> names[] = {
      {"trap_instruction_address_misaligned", 0}, {"trap_instruction_access_fault", 1},
      {"trap_illegal_instruction", 2},            {"trap_breakpoint", 3},
      {"trap_load_address_misaligned", 4},        {"trap_load_access_fault", 5},
      {"trap_store_address_misaligned", 6},       {"trap_store_access_fault", 7},
      {"trap_machine_ecall", 11}};
  for (const auto& name : names)
    if (text == name.first) return name.second;
  return 0xFE;
}

void Trace::decode_access(TraceEntry& entry) const {
  uint32_t insn = entry.insn;
  entry.size = 0;
  if ((insn & 3) != 3) {
    uint32_t quadrant = insn & 3;
    uint32_t funct3 = (insn >> 13) & 7;
    if ((quadrant == 0 || quadrant == 2) && funct3 == 2) entry.access = TraceEntry::LOAD;
    if ((quadrant == 0 || quadrant == 2) && funct3 == 6) entry.access = TraceEntry::STORE;
    if (entry.access != TraceEntry::NONE) entry.size = 4;
    return;
  }
  uint32_t opcode = insn & 0x7F;
  uint32_t funct3 = (insn >> 12) & 7;
  if (opcode == 0x03) {
    entry.access = TraceEntry::LOAD;
    entry.size = static_cast<uint8_t>(1u << (funct3 & 3));
    entry.load_signed = (funct3 & 4) == 0;
  } else if (opcode == 0x23) {
    entry.access = TraceEntry::STORE;
    entry.size = static_cast<uint8_t>(1u << (funct3 & 3));
  }
}

bool Trace::load_log(const std::string& path, std::string& error) {
  std::ifstream file(path);
  if (!file) {
    error = "cannot open " + path;
    return false;
  }
  const std::string prefix = "core   0: ";
  std::string line;
  bool started = false;
  int after_tohost = -1;
  uint32_t last_disasm_pc = 0, last_disasm_insn = 0;
  int software_line = ksl_dev::CLINT_LINE;
  while (std::getline(file, line)) {
    if (line.compare(0, prefix.size(), prefix) != 0) continue;
    std::string rest = line.substr(prefix.size());
    std::istringstream fields(rest);

    // Disassembly line, kept for the bits of a trapping instruction
    if (rest.compare(0, 2, "0x") == 0) {
      std::string pc_text, insn_text;
      fields >> pc_text >> insn_text;
      last_disasm_pc = static_cast<uint32_t>(std::stoul(pc_text, nullptr, 16));
      last_disasm_insn = static_cast<uint32_t>(std::stoul(insn_text.substr(1), nullptr, 16));
      continue;
    }

    // Trap
    if (rest.compare(0, 10, "exception ") == 0) {
      if (!started) continue;
      size_t comma = rest.find(',');
      size_t epc_at = rest.find("epc ");
      if (comma == std::string::npos || epc_at == std::string::npos) {
        error = "unparsed trap line: " + line;
        return false;
      }
      std::string what = rest.substr(10, comma - 10);
      TraceEntry entry;
      entry.pc = static_cast<uint32_t>(std::stoul(rest.substr(epc_at + 4), nullptr, 16));
      if (what.compare(0, 11, "interrupt #") == 0) {
        // Spike's software interrupt stands for the line that the program selected in the device
        entry.kind = TraceEntry::INTERRUPT;
        entry.line = std::stoi(what.substr(11));
        if (entry.line == 3) entry.line = software_line;
        entry.cause = ksl::interrupt_cause(entry.line);
      } else {
        entry.kind = TraceEntry::EXCEPTION;
        entry.cause = exception_cause(what);
        if (entry.cause == 0xFE) {
          error = "unknown trap in log: " + what;
          return false;
        }
        if (last_disasm_pc == entry.pc) entry.insn = last_disasm_insn & 0xFFFFFFFFu;
        if ((entry.insn & 3) != 3) entry.insn &= 0xFFFF;
        entry.length = (entry.insn & 3) == 3 ? 4 : 2;
        std::map<std::string, uint32_t>::const_iterator marker;
        for (const auto& symbol_entry : symbols_)
          if (symbol_entry.first.compare(0, 9, "nmi_point") == 0 && symbol_entry.second == entry.pc &&
              entry.cause == 11) {
            entry.kind = TraceEntry::NMI;
            entry.cause = ksl::CAUSE_NMI;
            entry.insn = 0;
          }
        if (entry.cause == ksl::CAUSE_LOAD_ACCESS) decode_access(entry);
      }
      entries.push_back(entry);
      continue;
    }
    if (rest.find("tval ") != std::string::npos && rest.find_first_not_of(' ') == rest.find("tval")) {
      if (started && !entries.empty() && entries.back().kind == TraceEntry::EXCEPTION) {
        entries.back().tval = static_cast<uint32_t>(std::stoul(rest.substr(rest.find("tval ") + 5), nullptr, 16));
        if (entries.back().access == TraceEntry::LOAD) entries.back().address = entries.back().tval;
      }
      continue;
    }

    // Commit
    std::string privilege, pc_text, insn_text;
    if (!(fields >> privilege >> pc_text >> insn_text) || privilege != "3") continue;
    TraceEntry entry;
    entry.pc = static_cast<uint32_t>(std::stoul(pc_text, nullptr, 16));
    if (!started) {
      if (entry.pc != ksl::RESET_PC) continue;
      started = true;
    }
    entry.insn = static_cast<uint32_t>(std::stoul(insn_text.substr(1, insn_text.size() - 2), nullptr, 16));
    entry.length = (entry.insn & 3) == 3 ? 4 : 2;
    decode_access(entry);
    entry.fence_i = (entry.insn & 0x707F) == 0x100F;
    entry.wfi = entry.insn == ksl::INSN_WFI;
    entry.mret = entry.insn == ksl::INSN_MRET;
    bool csr_instruction = (entry.insn & 0x7F) == 0x73 && ((entry.insn >> 12) & 3) != 0;
    std::string token;
    while (fields >> token) {
      if (token == "mem") {
        std::string address_text, data_text;
        fields >> address_text;
        entry.address = static_cast<uint32_t>(std::stoul(address_text, nullptr, 16));
        if (entry.access == TraceEntry::STORE) {
          fields >> data_text;
          entry.store_data = static_cast<uint32_t>(std::stoul(data_text, nullptr, 16));
        }
      } else if (token[0] == 'x') {
        std::string value;
        fields >> value;
        entry.rd = static_cast<uint8_t>(std::stoi(token.substr(1)));
        entry.rd_value = static_cast<uint32_t>(std::stoul(value, nullptr, 16));
      } else if (token[0] == 'c' && token.find('_') != std::string::npos) {
        std::string value;
        fields >> value;
        uint16_t csr = static_cast<uint16_t>(std::stoi(token.substr(1, token.find('_') - 1)));
        uint32_t csr_value = static_cast<uint32_t>(std::stoul(value, nullptr, 16));
        if (ksl::shadow_csr_index(csr) >= 0) entry.csr_writes.push_back({csr, csr_value});
        if (csr_instruction && csr == (entry.insn >> 20)) {
          entry.csr_we = true;
          entry.csr_addr = csr;
          entry.csr_value = csr_value;
        }
      }
    }
    if (entry.rd == 0) entry.rd_value = 0;
    entry.device = entry.access != TraceEntry::NONE && KslDevice::is_device(entry.address);
    if (entry.access == TraceEntry::STORE && entry.address == ksl_dev::BASE + ksl_dev::LINE)
      software_line = static_cast<int>(entry.store_data & 63u);
    entries.push_back(entry);

    if (entry.access == TraceEntry::STORE && entry.address == tohost && tohost_entry < 0) {
      tohost_entry = static_cast<int>(entries.size()) - 1;
      after_tohost = 8;
    } else if (after_tohost > 0 && --after_tohost == 0) {
      break;
    }
  }
  for (auto& entry : entries)
    if (entry.kind == TraceEntry::EXCEPTION && entry.access == TraceEntry::LOAD)
      entry.device = KslDevice::is_device(entry.address);
  if (!started || tohost_entry < 0) {
    error = path + ": no run to the HTIF exit";
    return false;
  }
  return true;
}

// ----------------------------------------------------------------------------
// Derived state
// ----------------------------------------------------------------------------
// The run starts from the contract's reset state (every register zero), not from the registers that Spike's
// boot code leaves behind. The two runs agree only while no register is read before the program writes it.
bool Trace::build_states(std::string& error) {
  ArchState state;
  state.defined_x = ~1u;
  uint32_t written = 1;
  before.clear();
  for (const auto& entry : entries) {
    state.pc = entry.pc;
    before.push_back(state);
    if (entry.kind == TraceEntry::INSN) {
      uint32_t unwritten = ksl::source_registers(entry.insn) & ~written;
      if (unwritten) {
        int reg = __builtin_ctz(unwritten);
        char text[48];
        std::snprintf(text, sizeof text, "x%d read at pc 0x%08x", reg, entry.pc);
        error = name + ": " + text + " before the program writes it, so the Spike run does not start from the reset state";
        return false;
      }
      if (entry.rd) {
        written |= 1u << entry.rd;
        state.x[entry.rd] = entry.rd_value;
        state.defined_x |= 1u << entry.rd;
      }
      for (const auto& write : entry.csr_writes) {
        int index = ksl::shadow_csr_index(write.first);
        state.csr[index] = write.second;
        state.defined_csr |= 1u << index;
      }
    } else {
      // A line is taken only while its mirqen bit is set, so a reference run that took a disabled line is unusable
      if (entry.kind == TraceEntry::INTERRUPT) {
        int word = entry.line < 32 ? ksl::CSR_MIRQEN0 : ksl::CSR_MIRQEN1;
        bool enabled = (state.defined_csr >> word & 1u) && (state.csr[word] >> (entry.line & 31) & 1u);
        if (!enabled) {
          char text[96];
          std::snprintf(text, sizeof text, "interrupt line %d taken at pc 0x%08x with its mirqen bit clear", entry.line,
                        entry.pc);
          error = name + ": " + text;
          return false;
        }
      }
      uint32_t mstatus = state.csr[ksl::CSR_MSTATUS];
      uint32_t mie = (mstatus >> 3) & 1;
      mstatus = (mstatus & ~0x1888u) | (mie << 7) | 0x1800u;
      state.csr[ksl::CSR_MSTATUS] = mstatus;
      state.csr[ksl::CSR_MEPC] = entry.pc;
      state.csr[ksl::CSR_MCAUSE] = ((entry.cause & 0x80u) << 24) | (entry.cause & 0x7Fu);
      state.csr[ksl::CSR_MTVAL] = entry.tval;
      state.defined_csr |= (1u << ksl::CSR_MSTATUS) | (1u << ksl::CSR_MEPC) | (1u << ksl::CSR_MCAUSE) |
                           (1u << ksl::CSR_MTVAL);
    }
  }
  state.pc = 0;
  before.push_back(state);
  return true;
}

std::vector<uint8_t> Trace::final_ram() const {
  std::vector<uint8_t> ram = image;
  for (const auto& entry : entries) {
    if (entry.kind != TraceEntry::INSN || entry.access != TraceEntry::STORE) continue;
    for (int byte = 0; byte < entry.size; byte++) {
      uint32_t offset = entry.address + byte - ksl::RAM_BASE;
      if (offset < ram.size()) ram[offset] = static_cast<uint8_t>(entry.store_data >> (8 * byte));
    }
  }
  return ram;
}

std::vector<DeviceAccess> Trace::device_traffic() const {
  std::vector<DeviceAccess> traffic;
  for (const auto& entry : entries) {
    if (!entry.device) continue;
    DeviceAccess access;
    access.write = entry.access == TraceEntry::STORE;
    access.address = entry.address;
    access.data = access.write ? entry.store_data : entry.rd_value;
    access.error = entry.kind == TraceEntry::EXCEPTION;
    if (access.error) access.data = 0;
    access.data_known = access.write || access.error || entry.rd != 0;
    access.pc = entry.pc;
    traffic.push_back(access);
  }
  return traffic;
}
