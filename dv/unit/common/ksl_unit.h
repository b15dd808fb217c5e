// =============================================================================
// ksl_unit.h : shared unit testbench runner and checks
// =============================================================================
#pragma once

#include <verilated.h>

#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <map>
#include <memory>
#include <stdexcept>
#include <string>
#include <vector>

// -----------------------------------------------------------------------------
// Random source
// -----------------------------------------------------------------------------
struct Rng {
    uint64_t state;
    explicit Rng(uint64_t seed) : state(seed * 0x9E3779B97F4A7C15ull + 0x2545F4914F6CDD1Dull) {
        if (state == 0) state = 1;
        for (int i = 0; i < 4; i++) next();
    }
    uint64_t next() {
        state ^= state << 13;
        state ^= state >> 7;
        state ^= state << 17;
        return state;
    }
    uint32_t u32() { return static_cast<uint32_t>(next() >> 32); }
    uint32_t below(uint32_t n) { return n ? u32() % n : 0; }
    uint32_t range(uint32_t lo, uint32_t hi) { return lo + below(hi - lo + 1); }
    bool pct(unsigned percent) { return below(100) < percent; }
};

// -----------------------------------------------------------------------------
// Failure bookkeeping
// -----------------------------------------------------------------------------
struct WatchdogExpired : std::runtime_error {
    explicit WatchdogExpired(const std::string& what) : std::runtime_error(what) {}
};

struct Checker {
    std::string test;
    uint64_t    cycle    = 0;
    uint64_t    limit    = 0;
    int         errors   = 0;
    uint64_t    checks   = 0;
    VerilatedContext* context = nullptr;

    void fail(const char* format, ...) __attribute__((format(printf, 2, 3))) {
        if (errors < 12) {
            char text[512];
            va_list args;
            va_start(args, format);
            vsnprintf(text, sizeof text, format, args);
            va_end(args);
            printf("  %s cycle %llu: %s\n", test.c_str(), (unsigned long long)cycle, text);
        }
        errors++;
    }

    // Compare one observed value against the model.
    bool eq(const char* what, uint64_t seen, uint64_t expected) {
        checks++;
        if (seen == expected) return true;
        fail("%s seen 0x%llx expected 0x%llx", what, (unsigned long long)seen,
             (unsigned long long)expected);
        return false;
    }

    bool expect(bool condition, const char* what) {
        checks++;
        if (!condition) fail("%s", what);
        return condition;
    }

    // Called once per clock; a cycle budget overrun is a test failure.
    void tick() {
        cycle++;
        if (limit && cycle > limit) {
            char text[96];
            snprintf(text, sizeof text, "cycle watchdog expired after %llu cycles",
                     (unsigned long long)limit);
            throw WatchdogExpired(text);
        }
        if (context && context->gotError()) throw std::runtime_error("assertion failed in a bound checker");
    }
};

// -----------------------------------------------------------------------------
// Wide vector access
// -----------------------------------------------------------------------------
template <typename W>
inline void put_bits(W& wide, unsigned lo, unsigned width, uint64_t value) {
    for (unsigned i = 0; i < width; i++) {
        unsigned bit  = lo + i;
        uint32_t mask = 1u << (bit % 32);
        if ((value >> i) & 1) wide[bit / 32] |= mask;
        else wide[bit / 32] &= ~mask;
    }
}

template <typename W>
inline uint64_t get_bits(const W& wide, unsigned lo, unsigned width) {
    uint64_t value = 0;
    for (unsigned i = 0; i < width; i++) {
        unsigned bit = lo + i;
        if ((wide[bit / 32] >> (bit % 32)) & 1) value |= 1ull << i;
    }
    return value;
}

// -----------------------------------------------------------------------------
// Test registry and main
// -----------------------------------------------------------------------------
using TestBody = std::function<void(VerilatedContext*, Checker&, uint64_t seed)>;

struct TestEntry {
    TestBody body;
    uint64_t cycle_limit;
};

inline std::map<std::string, TestEntry>& test_registry() {
    static std::map<std::string, TestEntry> registry;
    return registry;
}

struct TestRegistration {
    TestRegistration(const char* name, uint64_t limit, TestBody body) {
        test_registry()[name] = TestEntry{body, limit};
    }
};

#define KSL_TEST(name, limit)                                                        \
    static void name(VerilatedContext*, Checker&, uint64_t);                         \
    static TestRegistration name##_registration(#name, limit, name);                 \
    static void name(VerilatedContext* context, Checker& check, uint64_t seed)

inline int run_unit_main(int argc, char** argv) {
    std::string name;
    uint64_t    seed = 1;
    bool        assertions = true;
    for (int i = 1; i < argc; i++) {
        if (!strncmp(argv[i], "+test=", 6)) name = argv[i] + 6;
        if (!strncmp(argv[i], "+seed=", 6)) seed = strtoull(argv[i] + 6, nullptr, 0);
        // bound checkers off, to see what the bench alone catches
        if (!strcmp(argv[i], "+noassert")) assertions = false;
    }
    auto found = test_registry().find(name);
    if (found == test_registry().end()) {
        printf("FAIL %s (no such test)\n", name.c_str());
        return 2;
    }

    auto context = std::make_unique<VerilatedContext>();
    context->commandArgs(argc, argv);
    context->fatalOnError(false);
    context->assertOn(assertions);

    Checker check;
    check.test    = name;
    check.limit   = found->second.cycle_limit;
    check.context = context.get();
    std::string reason;
    try {
        found->second.body(context.get(), check, seed);
    } catch (const WatchdogExpired& error) {
        reason = error.what();
    } catch (const std::exception& error) {
        reason = error.what();
    }
    if (reason.empty() && context->gotError()) reason = "assertion failed in a bound checker";

    if (reason.empty() && check.errors == 0 && check.checks > 0) {
        printf("PASS %s (%llu checks, %llu cycles)\n", name.c_str(),
               (unsigned long long)check.checks, (unsigned long long)check.cycle);
        return 0;
    }
    if (reason.empty() && check.errors == 0) reason = "no check was made";
    if (reason.empty()) reason = std::to_string(check.errors) + " check(s) failed";
    printf("FAIL %s (%s)\n", name.c_str(), reason.c_str());
    return 1;
}
