// ============================================================================
// ksl_devices.h : device registers shared by testbench and Spike
// ============================================================================
#pragma once

#include <cstdint>
#include <functional>

// ----------------------------------------------------------------------------
// Address map
// ----------------------------------------------------------------------------
namespace ksl_dev {

constexpr uint32_t BASE         = 0x40000000u;
constexpr uint32_t SIZE         = 0x00001000u;
constexpr uint32_t STATUS       = 0x000;  // read clears
constexpr uint32_t SET          = 0x004;
constexpr uint32_t TX_FIFO      = 0x008;
constexpr uint32_t RX_FIFO      = 0x00C;  // read pops
constexpr uint32_t TX_COUNT     = 0x010;
constexpr uint32_t TX_SUM       = 0x014;
constexpr uint32_t DOORBELL     = 0x018;
constexpr uint32_t DB_SUM       = 0x01C;
constexpr uint32_t SCRATCH      = 0x020;
constexpr uint32_t NMI          = 0x024;
constexpr uint32_t IRQ          = 0x028;
constexpr uint32_t LINE         = 0x02C;  // line that the software interrupt stands for
constexpr uint32_t ERROR_FIRST  = 0xF00;  // every access from here up fails

constexpr uint32_t CLINT_MSIP   = 0x02000000u;
constexpr int      CLINT_LINE   = 3;      // irq_i line standing for Spike's software interrupt

constexpr uint32_t STATUS_DOORBELL = 0x100;
constexpr uint32_t STATUS_TX       = 0x200;
constexpr uint32_t DESCRIPTOR_WORDS = 4;

}  // namespace ksl_dev

// ----------------------------------------------------------------------------
// Device state
// ----------------------------------------------------------------------------
// A device access returns false for the error range, which Spike turns into an
// access fault and the testbench into SLVERR.
struct KslDevice {
  uint32_t status   = 0;
  uint32_t tx_count = 0;
  uint32_t tx_sum   = 0;
  uint32_t rx_count = 0;
  uint32_t db_sum   = 0;
  uint32_t scratch  = 0;
  uint32_t nmi      = 0;
  uint32_t irq      = 0;
  uint32_t msip     = 0;
  uint32_t line     = ksl_dev::CLINT_LINE;

  std::function<uint32_t(uint32_t)> read_memory;

  static bool is_device(uint32_t address) {
    return (address >= ksl_dev::BASE && address < ksl_dev::BASE + ksl_dev::SIZE) ||
           (address & ~3u) == ksl_dev::CLINT_MSIP;
  }

  static bool is_error(uint32_t address) {
    return address >= ksl_dev::BASE + ksl_dev::ERROR_FIRST && address < ksl_dev::BASE + ksl_dev::SIZE;
  }

  void reset() {
    status = tx_count = tx_sum = rx_count = db_sum = scratch = nmi = irq = msip = 0;
    line = ksl_dev::CLINT_LINE;
  }

  bool load(uint32_t address, uint32_t& data) {
    if (is_error(address)) return false;
    if ((address & ~3u) == ksl_dev::CLINT_MSIP) {
      data = msip;
      return true;
    }
    switch ((address - ksl_dev::BASE) & ~3u) {
      case ksl_dev::STATUS:   data = status; status = 0; break;
      case ksl_dev::RX_FIFO:  data = 0xC0DE0000u + rx_count++; break;
      case ksl_dev::TX_COUNT: data = tx_count; break;
      case ksl_dev::TX_SUM:   data = tx_sum; break;
      case ksl_dev::DB_SUM:   data = db_sum; break;
      case ksl_dev::SCRATCH:  data = scratch; break;
      case ksl_dev::NMI:      data = nmi; break;
      case ksl_dev::IRQ:      data = irq; break;
      case ksl_dev::LINE:     data = line; break;
      default:                data = 0; break;
    }
    return true;
  }

  bool store(uint32_t address, uint32_t data) {
    if (is_error(address)) return false;
    if ((address & ~3u) == ksl_dev::CLINT_MSIP) {
      msip = data & 1u;
      return true;
    }
    switch ((address - ksl_dev::BASE) & ~3u) {
      case ksl_dev::SET:
        status |= data;
        break;
      case ksl_dev::TX_FIFO:
        tx_count++;
        tx_sum = (tx_sum * 31u) ^ data;
        status |= ksl_dev::STATUS_TX;
        break;
      case ksl_dev::DOORBELL: {
        // Descriptor sampled when the doorbell lands
        uint32_t sum = 0;
        for (uint32_t word = 0; word < ksl_dev::DESCRIPTOR_WORDS; word++)
          sum = (sum * 131u) ^ (read_memory ? read_memory(data + 4 * word) : 0u);
        db_sum = sum;
        status |= ksl_dev::STATUS_DOORBELL;
        break;
      }
      case ksl_dev::SCRATCH: scratch = data; break;
      case ksl_dev::NMI:     nmi = data & 1u; break;
      case ksl_dev::IRQ:     irq = data; break;
      case ksl_dev::LINE:    line = data & 63u; break;
      default: break;
    }
    return true;
  }
};
