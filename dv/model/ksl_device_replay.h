// =============================================================================
// ksl_device_replay.h : predicted device traffic through the device model
// =============================================================================
#ifndef KSL_DEVICE_REPLAY_H
#define KSL_DEVICE_REPLAY_H

#include "../tb/ksl_devices.h"
#include "ksl_ref_model.h"

#include <string>

namespace ksl_model {

// Runs the device accesses of a prediction, in order, through the testbench's
// device behaviour while rebuilding memory for descriptor reads. Every read
// must return what the log recorded and every error must be predicted.
class DeviceReplay {
public:
    bool run(const Prediction& prediction, const MemoryImage& initial, std::string& error);
    // Swaps the n-th adjacent pair of device accesses whose order a read can see
    static bool perturb(Prediction& prediction, int candidate);
    const KslDevice& device() const { return device_; }

private:
    KslDevice   device_;
    MemoryImage memory_;
};

} // namespace ksl_model

#endif
