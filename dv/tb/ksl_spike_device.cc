// ============================================================================
// ksl_spike_device.cc : test devices as a Spike MMIO plugin
// ============================================================================
#include <riscv/abstract_device.h>
#include <riscv/csrs.h>
#include <riscv/extension.h>
#include <riscv/sim.h>

#include <cstring>
#include <sstream>

#include "ksl_devices.h"

class ksl_device_t : public abstract_device_t {
 public:
  explicit ksl_device_t(const sim_t* sim) : sim_(static_cast<simif_t*>(const_cast<sim_t*>(sim))) {
    device_.read_memory = [this](uint32_t address) {
      uint32_t value = 0;
      char* host = sim_->addr_to_mem(address);
      if (host) std::memcpy(&value, host, 4);
      return value;
    };
  }

  // Device registers take word accesses only; anything else faults
  bool load(reg_t offset, size_t len, uint8_t* bytes) override {
    uint32_t data = 0;
    uint32_t address = ksl_dev::BASE + static_cast<uint32_t>(offset);
    if (len != 4 || !device_.load(address, data)) return false;
    std::memcpy(bytes, &data, 4);
    return true;
  }

  bool store(reg_t offset, size_t len, const uint8_t* bytes) override {
    uint32_t data = 0;
    uint32_t address = ksl_dev::BASE + static_cast<uint32_t>(offset);
    if (len != 4) return false;
    std::memcpy(&data, bytes, 4);
    return device_.store(address, data);
  }

  reg_t size() override { return ksl_dev::SIZE; }

 private:
  simif_t* sim_;
  KslDevice device_;
};

static ksl_device_t* ksl_device_parse(const void*, const sim_t* sim, reg_t* base, const std::vector<std::string>&) {
  *base = ksl_dev::BASE;
  return new ksl_device_t(sim);
}

static std::string ksl_device_dts(const sim_t*, const std::vector<std::string>&) {
  std::stringstream text;
  text << std::hex << "    ksl_device@" << ksl_dev::BASE << " {\n"
       << "      compatible = \"ksl,device\";\n"
       << "      reg = <0x0 0x" << ksl_dev::BASE << " 0x0 0x" << ksl_dev::SIZE << ">;\n"
       << "    };\n";
  return text.str();
}

REGISTER_DEVICE(ksl_device, ksl_device_parse, ksl_device_dts)

// ----------------------------------------------------------------------------
// Line enable CSRs
// ----------------------------------------------------------------------------
// Spike has no interrupt lines beyond its own causes, so it learns mirqen0 and mirqen1 (0x7C0, 0x7C1) as plain
// read/write CSRs. The test programs keep them consistent with the software interrupt that stands for a line.
// Spike enables the extension through the ISA string (xkslirqen), not through --extension.
class ksl_irqen_t : public extension_t {
 public:
  std::vector<insn_desc_t> get_instructions(const processor_t&) override { return {}; }
  std::vector<disasm_insn_t*> get_disasms(const processor_t*) override { return {}; }
  std::vector<csr_t_p> get_csrs(processor_t& proc) const override {
    return {std::make_shared<basic_csr_t>(&proc, 0x7C0, 0), std::make_shared<basic_csr_t>(&proc, 0x7C1, 0)};
  }
  const char* name() const override { return "kslirqen"; }
};

REGISTER_EXTENSION(kslirqen, []() { return new ksl_irqen_t; })
