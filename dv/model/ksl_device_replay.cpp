// =============================================================================
// ksl_device_replay.cpp : predicted device traffic through the device model
// =============================================================================
#include "ksl_device_replay.h"

#include <cstdio>
#include <utility>

namespace ksl_model {

namespace {

bool order_visible(uint32_t addr) {
    uint32_t offset = (addr - ksl_dev::BASE) & ~3u;
    return offset == ksl_dev::STATUS || offset == ksl_dev::RX_FIFO || offset == ksl_dev::TX_COUNT ||
           offset == ksl_dev::TX_SUM || offset == ksl_dev::DB_SUM || offset == ksl_dev::SCRATCH;
}

} // namespace

bool DeviceReplay::run(const Prediction& prediction, const MemoryImage& initial, std::string& error) {
    device_.reset();
    memory_ = initial;
    device_.read_memory = [this](uint32_t addr) { return memory_.read_word(addr & ~3u); };

    size_t index = 0;
    for (const Access& access : prediction.traffic) {
        index++;
        if (!access.device) {
            if (access.updates_memory) memory_.write_lanes(access.addr & ~3u, access.data, access.strobe);
            continue;
        }
        char where[96];
        std::snprintf(where, sizeof where, "access %zu (%s 0x%08x)", index - 1, access.write ? "write" : "read",
                      access.addr);
        if (!KslDevice::is_device(access.addr)) {
            error = std::string(where) + ": no device at this address";
            return false;
        }
        bool answered;
        uint32_t data = 0;
        if (access.write) {
            answered = access.size == 2 && device_.store(access.addr, access.data);
        } else {
            answered = access.size == 2 && device_.load(access.addr, data);
        }
        if (answered == access.error) {
            error = std::string(where) + (answered ? ": answered, error predicted" : ": error, none predicted");
            return false;
        }
        if (!access.write && answered) {
            uint32_t mask = 0;
            for (int lane = 0; lane < 4; lane++)
                if (access.data_mask & (1u << lane)) mask |= 0xFFu << (8 * lane);
            if ((data & mask) != (access.data & mask)) {
                char text[96];
                std::snprintf(text, sizeof text, ": device gives 0x%08x, log has 0x%08x", data & mask, access.data & mask);
                error = std::string(where) + text;
                return false;
            }
        }
    }
    return true;
}

bool DeviceReplay::perturb(Prediction& prediction, int candidate) {
    std::vector<size_t> devices;
    for (size_t i = 0; i < prediction.traffic.size(); i++)
        if (prediction.traffic[i].device) devices.push_back(i);
    for (size_t n = 1; n < devices.size(); n++) {
        Access& earlier = prediction.traffic[devices[n - 1]];
        Access& later = prediction.traffic[devices[n]];
        if (later.write || later.error || !later.data_mask || !order_visible(later.addr)) continue;
        bool earlier_changes = earlier.write || (order_visible(earlier.addr) && earlier.addr == later.addr);
        if (!earlier_changes || candidate-- > 0) continue;
        std::swap(earlier, later);
        return true;
    }
    return false;
}

} // namespace ksl_model
