// ============================================================================
// ksl_spike_device.cc : test devices as a Spike MMIO plugin
// ============================================================================
#include <riscv/abstract_device.h>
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
