// =============================================================================
// ksl_model_selfcheck.cpp : reference model against Spike, without RTL
// =============================================================================
#include "ksl_device_replay.h"
#include "ksl_ref_model.h"
#include "ksl_scoreboard.h"

#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <sys/wait.h>
#include <fstream>
#include <sstream>
#include <string>
#include <vector>

using namespace ksl_model;

namespace {

struct Options {
    std::string spike = "spike";
    std::string objcopy = "riscv64-unknown-elf-objcopy";
    std::string spike_flags;
    std::string work = ".";
    uint32_t    ram_base = 0x80000000u;
    uint32_t    ram_size = 0x00010000u;
    bool        split = false;
    std::vector<std::string> programs;
};

struct Tally {
    int passed = 0;
    int failed = 0;
    void record(bool pass, const std::string& name, const std::string& detail) {
        std::printf("%s %s%s%s\n", pass ? "PASS" : "FAIL", name.c_str(), detail.empty() ? "" : ": ", detail.c_str());
        (pass ? passed : failed)++;
    }
};

std::string base_name(const std::string& path) {
    size_t slash = path.find_last_of('/');
    std::string name = slash == std::string::npos ? path : path.substr(slash + 1);
    size_t dot = name.rfind('.');
    return dot == std::string::npos ? name : name.substr(0, dot);
}

int run(const std::string& command) {
    int status = std::system(command.c_str());
    return status == -1 ? -1 : WEXITSTATUS(status);
}

// Spike's final memory over [base, base + size), one 32-bit word per line
bool read_signature(const std::string& path, uint32_t base, MemoryImage& image, size_t& words) {
    std::ifstream input(path);
    if (!input) return false;
    words = 0;
    for (std::string line; std::getline(input, line);) {
        if (line.empty()) continue;
        uint32_t value = static_cast<uint32_t>(std::strtoul(line.c_str(), nullptr, 16));
        image.write_lanes(base + 4 * static_cast<uint32_t>(words), value, 0xF);
        words++;
    }
    return true;
}

// -----------------------------------------------------------------------------
// One program
// -----------------------------------------------------------------------------
void check_program(const Options& options, const std::string& elf_path, Tally& tally) {
    std::string name = "model_selfcheck." + base_name(elf_path);
    std::string stem = options.work + "/" + base_name(elf_path);
    std::string error;

    ElfImage elf;
    if (!load_elf(elf_path, elf, error)) {
        tally.record(false, name, error);
        return;
    }

    // Spike run with the whole RAM as its signature
    std::string marked = stem + ".sig.elf";
    char symbols[160];
    std::snprintf(symbols, sizeof symbols,
                  " --strip-symbol=begin_signature --strip-symbol=end_signature"
                  " --add-symbol begin_signature=0x%08x,global --add-symbol end_signature=0x%08x,global ",
                  options.ram_base, options.ram_base + options.ram_size);
    if (run(options.objcopy + symbols + elf_path + " " + marked) != 0) {
        tally.record(false, name, "objcopy failed");
        return;
    }
    std::string log = stem + ".selfcheck.log";
    std::string signature = stem + ".signature";
    std::remove(signature.c_str());
    std::string command = options.spike + " --isa=rv32imc " + options.spike_flags + " -l --log-commits --log=" + log +
                          " +signature=" + signature + " +signature-granularity=4 " + marked + " > " + stem +
                          ".spike.out 2>&1";
    if (run(command) != 0) {
        tally.record(false, name, "spike failed: " + command);
        return;
    }

    Trace trace;
    if (!parse_spike_log(log, elf.entry, trace, error)) {
        tally.record(false, name, "log: " + error);
        return;
    }

    // Prediction from the log alone
    Config config;
    config.windows[0].base = options.ram_base;
    config.windows[0].mask = ~(options.ram_size - 1u);
    config.windows[0].enable = true;
    RefModel model(config);
    model.set_initial_memory(elf.memory);
    model.add_error_rule({ksl_dev::BASE + ksl_dev::ERROR_FIRST, ksl_dev::BASE + ksl_dev::SIZE, true, true});
    Prediction prediction;
    if (!model.predict(trace, prediction, error)) {
        std::string detail = error;
        for (const std::string& note : prediction.notes) detail += "; " + note;
        tally.record(false, name + ".predict", detail);
        return;
    }
    size_t device_accesses = 0;
    for (const Access& access : prediction.traffic)
        if (access.device) device_accesses++;

    // Memory image against Spike's own memory
    MemoryImage spike_memory;
    size_t words = 0;
    if (!read_signature(signature, options.ram_base, spike_memory, words) || words * 4 != options.ram_size) {
        tally.record(false, name + ".memory", "signature dump missing or short (" + std::to_string(words) + " words)");
    } else {
        Observation observation;
        observation.memory = spike_memory;
        observation.memory_low = options.ram_base;
        observation.memory_high = options.ram_base + options.ram_size;
        for (const char* symbol : {"tohost", "fromhost"}) {
            auto found = elf.symbols.find(symbol);
            if (found != elf.symbols.end())
                for (uint32_t byte = 0; byte < 8; byte++) observation.memory_ignore.insert(found->second + byte);
        }
        CheckResult memory = check_memory(prediction, elf.memory, observation, 0);
        tally.record(memory.pass(), name + ".memory",
                     memory.pass() ? std::to_string(trace.records.size()) + " records" : memory.summary());

        // The compare must see a one-byte change
        Prediction altered = prediction;
        uint32_t probe = options.ram_base + options.ram_size - 64;
        altered.memory.write(probe, static_cast<uint8_t>(altered.memory.read(probe) ^ 0x01));
        CheckResult sensitivity = check_memory(altered, elf.memory, observation, 0);
        tally.record(!sensitivity.pass(), name + ".memory_sensitivity", "");
    }

    // The log that the stand-ins replay must give the same prediction
    std::string replay_log = elf_path.substr(0, elf_path.rfind('.')) + ".log";
    if (std::ifstream(replay_log)) {
        Trace replayed;
        Prediction second;
        bool same = parse_spike_log(replay_log, elf.entry, replayed, error) && model.predict(replayed, second, error);
        if (same) {
            Observation observation;
            observation.memory = second.memory;
            observation.memory_low = options.ram_base;
            observation.memory_high = options.ram_base + options.ram_size;
            for (const Access& access : second.traffic) {
                ObservedAccess seen;
                seen.write = access.write;
                seen.addr = access.addr;
                seen.size = access.size;
                seen.strobe = access.strobe;
                seen.data = access.data;
                observation.traffic.push_back(seen);
            }
            CheckResult traffic = check_traffic(prediction, config, observation);
            CheckResult memory = check_memory(prediction, elf.memory, observation, 0);
            same = traffic.pass() && memory.pass();
            error = traffic.summary() + memory.summary();
        }
        tally.record(same, name + ".replay_log", same ? replay_log : error);
    }

    // Device order: replaying the predicted traffic must give the logged reads
    DeviceReplay replay;
    std::string replay_error;
    bool ordered = replay.run(prediction, elf.memory, replay_error);
    tally.record(ordered, name + ".device_order",
                 ordered ? std::to_string(device_accesses) + " device accesses" : replay_error);
    bool has_reads = false;
    for (const Access& access : prediction.traffic)
        if (access.device && !access.write && access.data_mask && !access.error) has_reads = true;
    if (ordered && has_reads) {
        // Moving one access must break the replay where reads depend on order
        bool detected = false;
        int tried = 0;
        for (; tried < 8 && !detected; tried++) {
            Prediction altered = prediction;
            if (!DeviceReplay::perturb(altered, tried)) break;
            DeviceReplay second;
            std::string ignored;
            detected = !second.run(altered, elf.memory, ignored);
        }
        if (tried > 0)
            tally.record(detected, name + ".device_order_sensitivity",
                         detected ? "" : "no swapped pair changed a read");
    }
}

// -----------------------------------------------------------------------------
// Collector reactions on small fault plans
// -----------------------------------------------------------------------------
FaultEvent upset(uint64_t cycle, uint8_t code) {
    FaultEvent fault;
    fault.kind = FaultEvent::Kind::kUpset;
    fault.cycle = cycle;
    fault.first_code = code;
    return fault;
}

void check_collector_cases(Tally& tally) {
    auto verdict = [&](const char* name, bool pass, const CollectorExpect& expect) {
        char detail[200];
        std::snprintf(detail, sizeof detail, "sticky 0x%x rollbacks %u..%u fail-safe %s irq %s first-fault %zu",
                      expect.sticky_must, expect.rollbacks_min, expect.rollbacks_max, tri_name(expect.fail_safe),
                      tri_name(expect.irq_fault), expect.first_fault.size());
        tally.record(pass, std::string("model_collector.") + name, pass ? "" : detail);
    };
    Config config;
    RefModel model(config);

    // One recovered upset
    Prediction one;
    model.predict_collector({upset(1000, 0x52)}, one);
    const CollectorExpect& a = one.collector;
    verdict("single_upset",
            a.sticky_must == 1u && a.rollbacks_min == 1 && a.rollbacks_max == 1 && a.fail_safe == Tri::kNo &&
                a.irq_fault == Tri::kNo && a.first_fault.size() == 1 && a.first_fault.begin()->source == 0 &&
                a.first_fault.begin()->info == 0x52 && a.mismatch_code_known && a.mismatch_code == 0x52 &&
                a.traffic_complete,
            a);

    // An upset that changed no compared output
    Prediction latent;
    FaultEvent quiet = upset(1000, 0);
    quiet.changed_output = false;
    model.predict_collector({quiet}, latent);
    const CollectorExpect& b = latent.collector;
    verdict("latent_upset", b.sticky_must == 0 && b.rollbacks_max == 0 && b.first_fault.empty(), b);

    // Three rollbacks inside RB_WINDOW escalate
    Prediction three;
    model.predict_collector({upset(1000, 0x21), upset(40000, 0x52), upset(80000, 0x31)}, three);
    const CollectorExpect& c = three.collector;
    verdict("escalation",
            c.sticky_must == 3u && c.fail_safe == Tri::kYes && !c.traffic_complete && c.multiple == Tri::kYes &&
                c.first_fault.size() == 1 && c.first_fault.begin()->info == 0x21,
            c);

    // Three rollbacks spread wider than RB_WINDOW do not
    Config narrow;
    narrow.rb_window = 20000;
    Prediction spread;
    RefModel(narrow).predict_collector({upset(1000, 0x21), upset(40000, 0x52), upset(80000, 0x31)}, spread);
    const CollectorExpect& d = spread.collector;
    verdict("no_escalation",
            d.sticky_must == 1u && d.fail_safe == Tri::kNo && d.rollbacks_min == 3 && d.rollbacks_max == 3, d);

    // Write bus error: interrupt reaction, information is the address
    Prediction bus;
    FaultEvent error;
    error.kind = FaultEvent::Kind::kWriteError;
    error.cycle = 500;
    error.info = 0x40000F00u;
    model.predict_collector({error}, bus);
    const CollectorExpect& e = bus.collector;
    verdict("write_error",
            e.sticky_must == 0x80u && e.irq_fault == Tri::kYes && e.fail_safe == Tri::kNo && e.rollbacks_max == 0 &&
                e.first_fault.size() == 1 && e.first_fault.begin()->info == 0x40000F00u,
            e);

    // Configuration integrity goes to fail-safe, software rollback counts
    Prediction config_flip;
    FaultEvent flip;
    flip.kind = FaultEvent::Kind::kConfigFlip;
    flip.cycle = 300;
    FaultEvent request;
    request.kind = FaultEvent::Kind::kSoftwareRollback;
    request.cycle = 100;
    model.predict_collector({request, flip}, config_flip);
    const CollectorExpect& f = config_flip.collector;
    verdict("config_flip", f.sticky_must == (1u << 9) && f.fail_safe == Tri::kYes && f.rollbacks_min == 1, f);

    // Reactions rewritten: mismatch as reset request
    Config reset_config;
    reset_config.react_int[0] = (reset_config.react_int[0] & ~0xFu) | 4u;
    Prediction reset;
    RefModel(reset_config).predict_collector({upset(1000, 0x52)}, reset);
    const CollectorExpect& g = reset.collector;
    verdict("reaction_table", g.reset_request == Tri::kYes && g.fail_safe == Tri::kNo && g.rollbacks_min == 1 &&
                                  RefModel(reset_config).config().reaction(0) == kReactReset &&
                                  config.reaction(1) == kReactFailSafe && config.reaction(12) == kReactReset &&
                                  config.reaction(16) == kReactRollback && config.reaction(17) == kReactFailSafe &&
                                  config.reaction(32) == kReactIrq,
            reset.collector);

    // Departure goes to fail-safe and stops the program
    Prediction departure;
    FaultEvent departed;
    departed.kind = FaultEvent::Kind::kDeparture;
    departed.cycle = 2000;
    model.predict_collector({upset(1000, 0x52), departed}, departure);
    const CollectorExpect& h = departure.collector;
    verdict("departure",
            h.sticky_must == 0x5u && h.fail_safe == Tri::kYes && !h.traffic_complete && h.multiple == Tri::kYes &&
                h.first_fault.size() == 1 && h.first_fault.begin()->source == 0,
            h);

    // A disabled internal source: sticky only, no first fault, no reaction
    Config quiet_config;
    quiet_config.set_reaction(kSrcWriteError, kReactDisabled);
    Prediction disabled;
    RefModel(quiet_config).predict_collector({error}, disabled);
    const CollectorExpect& k = disabled.collector;
    verdict("disabled_internal",
            k.sticky_must == 0x80u && k.first_fault.empty() && k.multiple == Tri::kNo && k.irq_fault == Tri::kNo, k);

    // Event-level collector: repeats, disabled sources, clears
    auto state = [&](const CollectorModel& model) {
        char text[200];
        std::snprintf(text, sizeof text, "ff %d/%d info 0x%x multiple %d irq %d reset %d rollbacks %u sticky %08x %08x",
                      model.ff_valid, model.ff_source, model.ff_info, model.multiple, model.irq_fault(),
                      model.reset_request, model.rollback_requests, model.sticky_word(0), model.sticky_word(2));
        return std::string(text);
    };
    Config alarms_config;
    alarms_config.set_reaction(32 + 40, kReactDisabled);
    alarms_config.set_reaction(32 + 41, kReactReset);
    CollectorModel collector(alarms_config);
    bool pass = collector.fire({{32 + 40, 0}}).empty() && collector.sticky(32 + 40) && !collector.ff_valid &&
                !collector.irq_fault();
    tally.record(pass, "model_collector.disabled_external", pass ? "" : state(collector));
    pass = collector.fire({{32 + 41, 0}}).size() == 1 && collector.ff_valid && collector.ff_source == 73 &&
           !collector.multiple && collector.reset_request;
    collector.fault_clear(3);
    pass = pass && collector.fire({{32 + 41, 0}}).empty() && !collector.ff_valid && !collector.reset_request;
    tally.record(pass, "model_collector.external_repeat", pass ? "" : state(collector));
    collector.write_one_to_clear(2, 1u << 9);
    pass = collector.fire({{32 + 41, 0}}).size() == 1 && collector.ff_source == 73 && collector.reset_request;
    tally.record(pass, "model_collector.external_after_clear", pass ? "" : state(collector));
    collector.set_reaction(32 + 40, kReactIrq);
    pass = collector.irq_fault() && collector.fire({{32 + 40, 0}}).empty();
    tally.record(pass, "model_collector.enabled_with_sticky_set", pass ? "" : state(collector));
    CollectorModel internal(config);
    pass = internal.fire({{kSrcSwAlarm, 0}}).size() == 1 && !internal.multiple &&
           internal.fire({{kSrcSwAlarm, 0}}).size() == 1 && internal.multiple && internal.ff_source == kSrcSwAlarm;
    internal.fault_clear(1);
    pass = pass && internal.fire({{kSrcSwAlarm, 0}, {kSrcWriteError, 0x40u}}).size() == 2 && internal.multiple &&
           internal.ff_source == kSrcWriteError && internal.ff_info == 0x40u;
    tally.record(pass, "model_collector.internal_repeat", pass ? "" : state(internal));

    // FF_INFO keeps the bits that the source table names, bit 14 of source 14 included
    CollectorModel masked(config);
    masked.fire({{kSrcSelftest, 0xFFFFFFFFu}});
    pass = masked.ff_source == kSrcSelftest && masked.ff_info == 0x7FFFu && info_mask(kSrcEscalation) == 0xFFFF000Fu &&
           info_mask(kSrcWqOverflow) == 0 && info_mask(kSrcMode) == 7u && info_mask(22) == 0 && info_mask(32) == 0 &&
           escalation_info(kEscalateRollbackOff, 3) == 0x00030006u && escalation_info(1, 70000) == 0xFFFF0001u;
    tally.record(pass, "model_collector.info_masks", pass ? "" : state(masked));

    // CTRL bit 0 clear: a mismatch escalates with cause 6 whatever the reaction of source 0
    FaultEvent injected;
    injected.kind = FaultEvent::Kind::kInjectCompare;
    injected.cycle = 500;
    injected.first_code = 0x56;
    for (int code : {kReactDisabled, kReactIrq, kReactRollback, kReactReset}) {
        Config off;
        off.ctrl = 0x2;
        off.set_reaction(kSrcMismatch, code);
        Prediction escalated;
        RefModel(off).predict_collector({injected}, escalated);
        const CollectorExpect& m = escalated.collector;
        FirstFault first = m.first_fault.empty() ? FirstFault{-1, 0, false} : *m.first_fault.begin();
        bool captured = code == kReactDisabled ? first.source == kSrcEscalation && first.info == 0x6u
                                               : first.source == kSrcMismatch && first.info == 0x56u;
        pass = m.sticky_must == 3u && m.fail_safe == Tri::kYes && !m.traffic_complete && m.rollbacks_max == 0 &&
               m.mismatch_min == 1 && m.mismatch_max == 1 && m.escalation_known && m.escalation_word == 0x6u &&
               m.first_fault.size() == 1 && captured &&
               m.multiple == (code == kReactDisabled ? Tri::kNo : Tri::kYes) &&
               m.reset_request == (code == kReactReset ? Tri::kYes : Tri::kNo) &&
               m.irq_fault == (code == kReactIrq ? Tri::kYes : Tri::kNo);
        verdict(("rollback_off_code" + std::to_string(code)).c_str(), pass, m);
    }

    // CTRL bit 0 clear: a software request and a rollback reaction are ignored
    Config off;
    off.ctrl = 0x2;
    off.set_reaction(kSrcSwAlarm, kReactRollback);
    FaultEvent alarm;
    alarm.kind = FaultEvent::Kind::kSoftwareAlarm;
    alarm.cycle = 700;
    Prediction ignored;
    RefModel(off).predict_collector({request, alarm}, ignored);
    const CollectorExpect& n = ignored.collector;
    verdict("rollback_off_ignored",
            n.sticky_must == (1u << kSrcSwAlarm) && n.fail_safe == Tri::kNo && n.traffic_complete &&
                n.rollbacks_max == 0 && !n.escalation_known && n.first_fault.size() == 1 &&
                n.first_fault.begin()->source == kSrcSwAlarm && n.multiple == Tri::kNo,
            n);

    // Register map: reserved reaction nibbles and P2 indices
    pass = Config::react_int_stored(2, 0xFFFFFFFFu) == 0x00077777u && Config::react_int_stored(3, 0xFFFFFFFFu) == 0 &&
           Config::react_int_stored(0, 0xFFFFFFFFu) == 0x77777777u && config.reaction(21) == kReactDisabled;
    tally.record(pass, "model_config.reserved_nibbles", "");
    pass = p2_index(kRegRestoreTmo) == 36 && p2_index(kRegHbPeriod) == 37 && p2_address(36) == kRegRestoreTmo &&
           p2_address(37) == kRegHbPeriod && p2_address(38) == 0 && p2_index(0x180) == -1 &&
           p2_index(kRegReactExt0 + 60) == 35 && p2_index(kRegWinBase0 + 28) == 15;
    for (int index = 0; index < kP2Count; index++) pass = pass && p2_index(p2_address(index)) == index;
    tally.record(pass, "model_config.p2_index", "");

    // Field index to code
    bool codes = field_code(0) == 0x10 && field_code(9) == 0x19 && field_code(10) == 0x20 && field_code(19) == 0x30 &&
                 field_code(23) == 0x34 && field_code(24) == 0x40 && field_code(34) == 0x50 &&
                 field_code(43) == 0x59 && field_code(44) == 0x60;
    for (int field = 0; field < kFieldCount; field++)
        if (code_field(field_code(field)) != field) codes = false;
    tally.record(codes, "model_collector.field_codes", "");
}

// -----------------------------------------------------------------------------
// Split-lock configuration
// -----------------------------------------------------------------------------
void check_split_cases(Tally& tally) {
    auto verdict = [&](const char* name, bool pass, const CollectorExpect& expect) {
        char detail[200];
        std::snprintf(detail, sizeof detail,
                      "sticky 0x%x rollbacks %u..%u mismatches %u..%u fail-safe %s reset %s irq %s mode 0x%08x",
                      expect.sticky_must, expect.rollbacks_min, expect.rollbacks_max, expect.mismatch_min,
                      expect.mismatch_max, tri_name(expect.fail_safe), tri_name(expect.reset_request),
                      tri_name(expect.irq_fault), expect.mode_status);
        tally.record(pass, std::string("model_split.") + name, pass ? "" : detail);
    };
    Config lock = Config::split_lock(false);
    Config split = Config::split_lock(true);
    Config dual;

    // Register values of the configuration
    bool pass = dual.build_value() == 0x221u && lock.build_value() == 0x1221u && split.build_value() == 0x1221u &&
                dual.mode_status(3) == 0 && lock.mode_status(0) == 2u && split.mode_status(0) == 3u &&
                split.mode_status(2) == 0x00020003u && split.mode_status(70000) == 0xFFFF0003u;
    tally.record(pass, "model_split.registers", "");

    // Source 21: stored and fail-safe only in the split-lock configuration
    pass = dual.reaction(kSrcMode) == kReactDisabled && lock.reaction(kSrcMode) == kReactFailSafe &&
           split.reaction(kSrcMode) == kReactFailSafe && lock.react_int[2] == 0x00555153u &&
           Config::react_int_stored(2, 0xFFFFFFFFu, true) == 0x00777777u &&
           Config::react_int_stored(2, 0xFFFFFFFFu, false) == 0x00077777u;
    tally.record(pass, "model_split.source21_reaction", "");

    // A rollback reaction is taken as a reset request in split mode only
    pass = split.stored_reaction(kSrcMismatch) == kReactRollback && split.reaction(kSrcMismatch) == kReactReset &&
           lock.reaction(kSrcMismatch) == kReactRollback && split.reaction(kSrcSwAlarm) == lock.reaction(kSrcSwAlarm) &&
           !split.rollback_enabled() && lock.rollback_enabled();
    tally.record(pass, "model_split.rollback_as_reset", "");
    Config alarm_rollback = Config::split_lock(true);
    alarm_rollback.set_reaction(32 + 7, kReactRollback);
    CollectorModel collector(alarm_rollback);
    pass = collector.fire({{32 + 7, 0}}).size() == 1 && collector.reset_request && collector.rollback_requests == 0 &&
           collector.ff_source == 32 + 7;
    tally.record(pass, "model_split.alarm_rollback_reaction", "");

    // Refused APB writes
    pass = split.apb_refused(kRegSwCmd, 1) && split.apb_refused(kRegSwCmd, 0x5) && !split.apb_refused(kRegSwCmd, 0x4) &&
           split.apb_refused(kRegInjCmp, 0x80000003u) && split.apb_refused(kRegInjCmp, 0) &&
           !lock.apb_refused(kRegSwCmd, 1) && !lock.apb_refused(kRegInjCmp, 0x80000003u) &&
           !split.apb_refused(kRegInjEcc, 0x80000001u);
    tally.record(pass, "model_split.apb_refused", "");

    // An upset of a core changes nothing that the block sees in split mode, and rolls back in lock mode
    FaultEvent core_upset = upset(1000, 0x52);
    Prediction quiet;
    RefModel(split).predict_collector({core_upset}, quiet);
    const CollectorExpect& a = quiet.collector;
    verdict("core_upset_split",
            a.sticky_must == 0 && a.sticky_may == 0 && a.rollbacks_max == 0 && a.mismatch_max == 0 &&
                a.first_fault.empty() && a.fail_safe == Tri::kNo && a.mode_known && a.mode_status == 3u,
            a);
    Prediction locked;
    RefModel(lock).predict_collector({core_upset}, locked);
    const CollectorExpect& b = locked.collector;
    verdict("core_upset_lock",
            b.sticky_must == 1u && b.rollbacks_min == 1 && b.rollbacks_max == 1 && b.mismatch_min == 1 &&
                b.mode_known && b.mode_status == 2u,
            b);

    // Software rollback and INJ_CMP have no effect in split mode
    FaultEvent request;
    request.kind = FaultEvent::Kind::kSoftwareRollback;
    request.cycle = 100;
    FaultEvent inject;
    inject.kind = FaultEvent::Kind::kInjectCompare;
    inject.cycle = 200;
    inject.first_code = 0x50;
    Prediction refused;
    RefModel(split).predict_collector({request, inject}, refused);
    const CollectorExpect& c = refused.collector;
    verdict("refused_requests", c.rollbacks_max == 0 && c.mismatch_max == 0 && c.sticky_must == 0, c);

    // CTRL bit 0 clear: lock mode escalates with cause 6 as the dual build does, split mode sees no mismatch
    Config lock_off = Config::split_lock(false);
    lock_off.ctrl = 0x2;
    Config split_off = Config::split_lock(true);
    split_off.ctrl = 0x2;
    Prediction lock_escalated, split_quiet;
    RefModel(lock_off).predict_collector({inject}, lock_escalated);
    RefModel(split_off).predict_collector({inject}, split_quiet);
    const CollectorExpect& l = lock_escalated.collector;
    verdict("rollback_off_lock",
            l.sticky_must == 3u && l.fail_safe == Tri::kYes && l.escalation_known && l.escalation_word == 0x6u &&
                l.first_fault.size() == 1 && l.first_fault.begin()->source == kSrcMismatch &&
                l.first_fault.begin()->info == 0x50u,
            l);
    verdict("rollback_off_split",
            split_quiet.collector.sticky_may == 0 && split_quiet.collector.fail_safe == Tri::kNo &&
                !split_quiet.collector.escalation_known,
            split_quiet.collector);

    // A mode register upset raises source 21 with the three registers, counted in MODE_STATUS
    FaultEvent mode;
    mode.kind = FaultEvent::Kind::kModeUpset;
    mode.cycle = 500;
    mode.info = 0x6;
    Prediction flipped;
    RefModel(split).predict_collector({mode}, flipped);
    const CollectorExpect& d = flipped.collector;
    verdict("mode_upset_fail_safe",
            d.sticky_must == (1u << kSrcMode) && d.fail_safe == Tri::kYes && d.first_fault.size() == 1 &&
                d.first_fault.begin()->source == kSrcMode && d.first_fault.begin()->info == 0x6 &&
                d.mode_status == 0x00010003u,
            d);
    Config interrupt = Config::split_lock(false);
    interrupt.set_reaction(kSrcMode, kReactIrq);
    mode.info = 0x1;
    Prediction two;
    FaultEvent again = mode;
    again.cycle = 900;
    again.info = 0x2;
    RefModel(interrupt).predict_collector({mode, again}, two);
    const CollectorExpect& e = two.collector;
    verdict("mode_upset_interrupt",
            e.sticky_must == (1u << kSrcMode) && e.fail_safe == Tri::kNo && e.irq_fault == Tri::kYes &&
                e.multiple == Tri::kYes && e.first_fault.size() == 1 && e.first_fault.begin()->info == 0x1 &&
                e.mode_status == 0x00020002u,
            e);
    Prediction none;
    RefModel(dual).predict_collector({mode}, none);
    verdict("mode_upset_dual", none.collector.sticky_may == 0 && !none.collector.mode_known, none.collector);

    // The sticky bit of source 21 clears only where it exists
    CollectorModel sticky(interrupt);
    sticky.fire({{kSrcMode, 0x4}});
    bool set = sticky.sticky(kSrcMode) && sticky.irq_fault();
    sticky.write_one_to_clear(0, 1u << kSrcMode);
    tally.record(set && !sticky.sticky(kSrcMode) && !sticky.irq_fault(), "model_split.source21_sticky", "");
}

} // namespace

int main(int argc, char** argv) {
    Options options;
    for (int i = 1; i < argc; i++) {
        std::string argument = argv[i];
        auto value = [&](const char* flag) -> const char* {
            size_t length = std::strlen(flag);
            return argument.compare(0, length, flag) == 0 ? argv[i] + length : nullptr;
        };
        if (const char* text = value("--spike=")) options.spike = text;
        else if (const char* text = value("--objcopy=")) options.objcopy = text;
        else if (const char* text = value("--spike-flags=")) options.spike_flags = text;
        else if (const char* text = value("--work=")) options.work = text;
        else if (const char* text = value("--ram-base=")) options.ram_base = static_cast<uint32_t>(std::strtoul(text, nullptr, 0));
        else if (const char* text = value("--ram-size=")) options.ram_size = static_cast<uint32_t>(std::strtoul(text, nullptr, 0));
        else if (argument == "--split") options.split = true;
        else options.programs.push_back(argument);
    }

    Tally tally;
    if (options.split) check_split_cases(tally);
    else check_collector_cases(tally);
    if (options.programs.empty()) tally.record(false, "model_selfcheck", "no programs given");
    for (const std::string& program : options.programs) check_program(options, program, tally);
    std::printf("%d passed, %d failed\n", tally.passed, tally.failed);
    return tally.failed ? 1 : 0;
}
