// =============================================================================
// ksl_campaign_targets.h : stand-in state flipped by the upset campaigns
// =============================================================================
#pragma once

#include <cstdint>
#include <random>

#include "../tb/ksl_core.h"

inline constexpr UpsetTarget kCampaignTargets[] = {
    UpsetTarget::REGISTER,        UpsetTarget::PC,             UpsetTarget::FETCH_ARADDR,
    UpsetTarget::FETCH_ARLEN,     UpsetTarget::FETCH_ARSIZE,   UpsetTarget::FETCH_ARBURST,
    UpsetTarget::FETCH_ARID,      UpsetTarget::DATA_ARADDR,    UpsetTarget::DATA_AWADDR,
    UpsetTarget::DATA_WDATA,      UpsetTarget::DATA_WSTRB,     UpsetTarget::RETIRE_PC,
    UpsetTarget::RETIRE_INSN,     UpsetTarget::RETIRE_RD_ADDR, UpsetTarget::RETIRE_RD_DATA,
    UpsetTarget::RETIRE_CSR_DATA, UpsetTarget::RETIRE_TRAP,    UpsetTarget::RETIRE_CAUSE,
};
inline constexpr int kCampaignTargetCount = sizeof kCampaignTargets / sizeof kCampaignTargets[0];

// Target, register index and bit of one upset, drawn in that order
inline Upset draw_campaign_upset(std::mt19937& random, int core) {
    Upset upset;
    upset.target = kCampaignTargets[random() % kCampaignTargetCount];
    upset.core = core;
    upset.index = 1 + static_cast<int>(random() % 31);
    upset.bit = static_cast<int>(random() % static_cast<uint32_t>(upset_target_bits(upset.target)));
    return upset;
}
